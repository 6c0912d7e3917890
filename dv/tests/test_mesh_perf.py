# ============================================================================
# test_mesh_perf.py : mesh router figures at the top level
# ============================================================================

import cocotb

import dv.model.pb_mesh_model as mm
from dv.model.pb_mesh_model import EAST, LINKS, LOCAL, NORTH, PORT_NAMES, SOUTH, WEST
from dv.tb.mesh_router_env import MeshRouterEnv

CENTRE = (3, 4)

# Targets, in flits or events per cycle and in cycles
TARGET_STREAM = 0.98
TARGET_MULTICAST_CYCLES = 1
TARGET_INJECTION = 0.95
TARGET_LIST_GAP = 0
TARGET_EJECTION = 0.95
TARGET_HOP = 3
TARGET_SPIKE_TO_EVENT = 10

# Cycles left out at each end of a stream, so that a rate is steady state
SETTLE_CYCLES = 16


def figure(env, name, value, target, passed):
    text = f"{value:.3f}" if isinstance(value, float) else str(value)
    line = f"FIGURE {name}: {text} ({target})"
    print(line, flush=True)
    env.log.info(line)
    env.check(passed, f"{name} is {text}, target {target}")


def rate(cycles, first, last):
    """Deliveries per cycle within [first, last)."""
    inside = [cycle for cycle in cycles if first <= cycle < last]
    return len(inside) / (last - first) if last > first else 0.0


def events_on(env, port):
    if port == LOCAL:
        return [cycle for cycle, _, _ in env.event_log]
    return [cycle for cycle, flit in env.links[port].received if not flit.marker]


def gaps(cycles):
    """Longest run of idle cycles between two deliveries."""
    ordered = sorted(cycles)
    return max((later - earlier - 1 for earlier, later in zip(ordered, ordered[1:])), default=0)


def single(env, port):
    tiles = [bit for bit in range(mm.MESH_TILES) if env.model.regions[port] >> bit & 1]
    return 1 << env.random.choice(tiles)


async def start(dut, step=0x100):
    env = MeshRouterEnv(dut, *CENTRE)
    await env.start(step=step)
    return env


# ============================================================================
# Five unicast streams
# ============================================================================
@cocotb.test()
async def perf_five_streams(dut):
    env = await start(dut)
    step = env.model.step
    targets = {SOUTH: NORTH, NORTH: SOUTH, WEST: EAST, EAST: WEST}

    await env.load_tables({0: (0, 255)}, {k: (env.model.regions[LOCAL], k) for k in range(255)})
    env.plan(step, [0, 0, 0, 0])
    streams = {port: [mm.event_flit(port << 10 | k, step, single(env, output)) for k in range(800)]
               for port, output in targets.items()}
    await env.run_steps(1, lambda link, number: streams[link.port])

    cycles = {output: events_on(env, output) for output in mm.PORTS}
    first = max(min(values) for values in cycles.values()) + SETTLE_CYCLES
    last = min(max(values) for values in cycles.values()) - SETTLE_CYCLES
    env.log.info("five streams overlap in cycles %d to %d", first, last)
    env.check(last - first > 200, f"streams overlap for only {last - first} cycles")
    for output in mm.PORTS:
        value = rate(cycles[output], first, last)
        figure(env, f"stream_{PORT_NAMES[output]}_per_cycle", value, f">= {TARGET_STREAM}", value >= TARGET_STREAM)
    await env.check_counters()
    env.finish()


# ============================================================================
# Five-way multicast
# ============================================================================
@cocotb.test()
async def perf_multicast_five(dut):
    env = await start(dut)
    step = env.model.step
    records = {}
    for k in range(200):
        mask = sum(single(env, port) for port in mm.PORTS)
        records[k] = (mask, k)
    await env.load_tables({0: (0, 200)}, records)
    env.plan(step, [0])
    await env.run_steps(1)

    # The link copies of one head leave in the cycle it is granted
    sent = {}
    for port in LINKS:
        for cycle, flit in env.links[port].received:
            if not flit.marker:
                sent.setdefault(flit.axon, []).append(cycle)
    env.check(len(sent) == 200 and all(len(cycles) == 4 for cycles in sent.values()), "copies missing")
    spread = max(max(cycles) - min(cycles) for cycles in sent.values())
    figure(env, "multicast_five_head_cycles", spread + 1, f"<= {TARGET_MULTICAST_CYCLES}",
           spread + 1 <= TARGET_MULTICAST_CYCLES)
    await env.check_counters()
    env.finish()


# ============================================================================
# Injection
# ============================================================================
async def injection(dut, name, counts, spikes):
    env = await start(dut)
    step = env.model.step
    neurons = {}
    records = {}
    base = 0
    for neuron, count in enumerate(counts):
        neurons[neuron] = (base, count)
        for k in range(count):
            records[base + k] = (single(env, EAST), (base + k) & 0xFFF)
        base += count
    await env.load_tables(neurons, records)
    env.plan(step, [env.random.randrange(len(counts)) for _ in range(spikes)])
    await env.run_steps(1)

    cycles = events_on(env, EAST)
    first, last = min(cycles) + SETTLE_CYCLES, max(cycles) - SETTLE_CYCLES
    value = rate(cycles, first, last)
    figure(env, f"injection_{name}_per_cycle", value, f">= {TARGET_INJECTION}", value >= TARGET_INJECTION)
    longest = gaps([cycle for cycle in cycles if first <= cycle < last])
    figure(env, f"injection_{name}_gap_cycles", longest, f"<= {TARGET_LIST_GAP}", longest <= TARGET_LIST_GAP)
    await env.check_counters()
    env.finish()


@cocotb.test()
async def perf_injection_one_record(dut):
    await injection(dut, "one_record", [1] * 64, 400)


@cocotb.test()
async def perf_injection_many_records(dut):
    await injection(dut, "many_records", [2, 3, 4, 5, 7, 9, 12, 16] * 4, 120)


# ============================================================================
# Ejection
# ============================================================================
@cocotb.test()
async def perf_ejection(dut):
    env = await start(dut)
    west = env.links[WEST]
    west.send(*[mm.event_flit(k & 0xFFF, env.model.step, env.model.regions[LOCAL]) for k in range(800)])
    await env.drain()

    cycles = events_on(env, LOCAL)
    first, last = min(cycles) + SETTLE_CYCLES, max(cycles) - SETTLE_CYCLES
    value = rate(cycles, first, last)
    figure(env, "ejection_per_cycle", value, f">= {TARGET_EJECTION}", value >= TARGET_EJECTION)
    await env.check_counters()
    env.finish()


# ============================================================================
# Zero-load latency
# ============================================================================
@cocotb.test()
async def perf_zero_load_latency(dut):
    env = await start(dut)
    step = env.model.step

    # One hop, link input to link output, one flit at a time
    pairs = ((WEST, EAST), (EAST, WEST), (SOUTH, NORTH), (NORTH, SOUTH), (WEST, NORTH), (EAST, SOUTH))
    hops = []
    for source, output in pairs:
        link = env.links[source]
        link.send(mm.event_flit(source << 4 | output, step, single(env, output)))
        await env.drain()
        sent = link.sent[-1][0]
        arrived = env.links[output].received[-1][0]
        hops.append(arrived - sent)
    env.log.info("hop cycles by input and output: %s",
                 ", ".join(f"{PORT_NAMES[s]}{PORT_NAMES[o]} {h}" for (s, o), h in zip(pairs, hops)))
    figure(env, "hop_cycles", max(hops), f"<= {TARGET_HOP}", max(hops) <= TARGET_HOP)

    # Spike handshake to event valid on the same tile
    await env.load_tables({9: (77, 1)}, {77: (env.model.regions[LOCAL], 0x99)})
    env.plan(step, [9])
    await env.run_steps(1)
    spike_cycle = env.spike_log[-1][0]
    event_cycle = env.event_log[-1][0]
    figure(env, "spike_to_event_cycles", event_cycle - spike_cycle, f"<= {TARGET_SPIKE_TO_EVENT}",
           event_cycle - spike_cycle <= TARGET_SPIKE_TO_EVENT)
    await env.check_counters()
    env.finish()
