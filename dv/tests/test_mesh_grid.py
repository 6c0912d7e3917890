# ============================================================================
# test_mesh_grid.py : routers in a mesh against the transaction model
# ============================================================================

import cocotb

import dv.model.pb_mesh_model as mm
import dv.tb.mesh_regs as regs
from dv.tb.mesh_grid_env import MeshGridEnv, TrafficPlan, source_axon
from dv.tb.measure import figure

HOP_RATE_TARGET = 0.95
HOP_LATENCY_TARGET = 3
LOCAL_LATENCY_TARGET = 10


async def run_and_check(env, plan, steps_at_once=None):
    """Run plan in pieces, checking events, order, barrier order, link
    flits and counters against the model."""
    since = env.mark()
    links = env.link_events()
    results = []
    piece = steps_at_once or len(plan)
    for first in range(0, len(plan), piece):
        results += await env.run_steps(plan[first:first + piece])
    env.check_events(results, since)
    env.check_barrier_order(since)
    env.check_spikes_sent(since)
    env.check_link_flits(links, results)
    env.check_contract_clean()
    await env.check_counters()
    return results


# ============================================================================
# Random traffic
# ============================================================================
@cocotb.test()
async def grid_random_run(dut):
    """Random tables of every kind, random stalls at every tile, and S
    wrapping through 0."""
    env = MeshGridEnv(dut)
    start = 0xFFF4
    await env.start(step=start)
    plan = TrafficPlan(env, neurons=48, longest=4)
    await plan.load()
    env.random_stalls()
    await run_and_check(env, plan.spikes(36, most=16), steps_at_once=12)
    env.finish()


@cocotb.test()
async def grid_multicast_hot(dut):
    """Broadcast and multicast records with one hot destination, with and
    without stalls, and mask bits beyond the mesh."""
    env = MeshGridEnv(dut)
    await env.start(step=env.random.randrange(1 << 16))
    hot = env.random.randrange(env.tiles)
    kinds = {"unicast": 1, "multicast": 3, "broadcast": 3, "hot": 4}
    plan = TrafficPlan(env, neurons=32, longest=6, kinds=kinds, hot=hot, out_of_range=0.05, zero_count=0.05)
    await plan.load()
    env.log.info("hot destination tile %d", hot)
    await run_and_check(env, plan.spikes(6, most=12))
    env.random_stalls(spike=(0, 200), event=(0, 200), phase=(0, 80))
    await run_and_check(env, plan.spikes(8, most=12))
    env.finish()


@cocotb.test()
async def grid_broadcast_storm(dut):
    """Every tile spikes on lists of broadcast records in every step, with
    slow event ports everywhere, so every buffer fills and the markers
    queue behind full links."""
    env = MeshGridEnv(dut)
    await env.start(step=0x7FFE)
    plan = TrafficPlan(env, neurons=24, longest=3, kinds={"broadcast": 6, "multicast": 1})
    await plan.load()
    env.random_stalls(spike=(0, 40), event=(100, 200), phase=(0, 10))
    await run_and_check(env, plan.spikes(6, most=14, quiet=0.0))
    env.finish()


# ============================================================================
# Slow tile
# ============================================================================
class HeldMarkers:
    """Watches the links into a tile for a marker of the step after the
    tile's S, which must then wait in its input behind the hold of
    marker(S). Marker counts and STATUS are read before S, so a barrier
    that completes in between can only hide a case, never invent one."""

    def __init__(self, env, tile):
        self.env = env
        self.tile = tile
        self.running = True
        self.held = []
        x, y = env.xy(tile)
        self.links = []
        for port in mm.LINKS:
            nx, ny = mm.neighbour(x, y, port)
            if 0 <= nx < env.mesh_x and 0 <= ny < env.mesh_y:
                self.links.append((env.tile_of(nx, ny), mm.OPPOSITE[port], port))

    def markers(self, sender, port):
        return int(self.env.dut.link_marker_count[sender][port].value)

    async def run(self):
        env = self.env
        base = {sender: self.markers(sender, port) for sender, port, _ in self.links}
        first_step = await env.read(self.tile, "STEP")
        while self.running:
            counts = {sender: self.markers(sender, port) - base[sender] for sender, port, _ in self.links}
            status = await env.status(self.tile)
            step = await env.read(self.tile, "STEP")
            completed = (step - first_step) & mm.STEP_MASK
            for sender, _, port in self.links:
                seen = regs.status_field(status, regs.STATUS_SEEN_SHIFT) >> port & 1
                if counts[sender] - completed >= 2:
                    env.check(seen, f"tile {self.tile} holds no marker from tile {sender} while marker(S + 1) "
                                    f"has been sent to it")
                    if (sender, step) not in self.held:
                        self.held.append((sender, step))
            await env.cycles(16)


@cocotb.test()
async def grid_slow_tile(dut):
    """A tile whose event port is slow holds its own barrier back, so a
    neighbour finishes the next step first and its marker(S + 1) waits
    behind the hold."""
    env = MeshGridEnv(dut)
    await env.start()
    slow_x, slow_y = (env.mesh_x // 2, env.mesh_y // 2)
    slow = env.tile_of(slow_x, slow_y)
    kinds = {"unicast": 1, "multicast": 1, "broadcast": 1, "hot": 6}
    plan = TrafficPlan(env, neurons=32, longest=4, kinds=kinds, hot=slow)
    await plan.load()
    env.set_tiles([slow], event_stall=235)
    env.set_tiles([tile for tile in range(env.tiles) if tile != slow], phase=2, event_stall=20)
    since = env.mark()
    watch = HeldMarkers(env, slow)
    watcher = cocotb.start_soon(watch.run())
    await run_and_check(env, plan.spikes(8, most=16, quiet=0.0))
    watch.running = False
    await watcher
    env.log.info("marker(S + 1) seen waiting at the slow tile from (tile, step): %s", watch.held[:12])
    env.check(watch.held, "no marker(S + 1) was seen waiting behind the slow tile's hold")

    # Some tile must have ended step S + 1 before the slow tile began it
    env.collect()
    slow_requests = {record.step: record.request for record in env.step_records[slow][since[1][slow]:]}
    ahead = []
    for tile in range(env.tiles):
        if tile == slow:
            continue
        for record in env.step_records[tile][since[1][tile]:]:
            if record.step in slow_requests and record.done < slow_requests[record.step]:
                ahead.append((tile, record.step))
    env.log.info("steps finished ahead of the slow tile: %s", ahead[:12])
    env.check(ahead, "no tile ran a step ahead of the slow tile")
    env.finish()


# ============================================================================
# Barrier length on an idle mesh
# ============================================================================
@cocotb.test()
async def grid_barrier_idle(dut):
    """From the last step_done of S to the last step_req of S + 1 with no
    traffic, against 4 * (MESH_X + MESH_Y) + 16 cycles."""
    env = MeshGridEnv(dut)
    await env.start(step=0x1230)
    env.set_tiles(phase=0, spike_stall=0, event_stall=0)
    since = env.mark()
    results = await env.run_steps([{} for _ in range(10)])
    spans = env.check_barrier_order(since)
    lengths = [request - done for done, request in spans.values()]
    env.check(len(lengths) == 9, f"{len(lengths)} barriers measured, expected 9")
    target = 4 * (env.mesh_x + env.mesh_y) + 16
    worst = max(lengths)
    env.log.info("barrier lengths: %s", lengths)
    figure(env, f"barrier_{env.mesh_x}x{env.mesh_y}:", f"{worst} ({target})")
    env.check(worst <= target, f"barrier took {worst} cycles, target {target}")
    env.check_events(results, since)
    await env.check_counters()
    env.finish()


# ============================================================================
# Throughput and latency across hops
# ============================================================================
async def stream(env, source, destination, spikes, records):
    """One step in which source streams spikes * records unicast flits to
    destination. Returns the arrival cycles at the destination."""
    neurons = {}
    table = {}
    for neuron in range(spikes):
        base = neuron * records
        neurons[neuron] = (base, records)
        for offset in range(records):
            table[base + offset] = (1 << destination, source_axon(source, env.random))
    await env.load_tables(source, neurons, table)
    since = env.mark()
    results = await env.run_steps([{source: list(range(spikes))}])
    env.check_events(results, since)
    env.collect()
    return [event.cycle for event in env.events[destination][since[0][destination]:] if event.source == source]


def rate(cycles):
    return (len(cycles) - 1) / (cycles[-1] - cycles[0]) if len(cycles) > 1 else 0.0


@cocotb.test()
async def grid_hop_throughput(dut):
    """A stream of unicast flits over one hop and over the longest path,
    and the zero-load latency of a local event and of each hop."""
    env = MeshGridEnv(dut)
    await env.start()
    env.set_tiles(phase=0, spike_stall=0, event_stall=0)
    source = env.tile_of(0, 0)
    near = env.tile_of(1, 0) if env.mesh_x > 1 else env.tile_of(0, 1)
    far = env.tile_of(env.mesh_x - 1, env.mesh_y - 1)
    hops = env.mesh_x + env.mesh_y - 2

    one_hop = rate(await stream(env, source, near, 32, 32))
    figure(env, "hop_throughput:", f"{one_hop:.3f} ({HOP_RATE_TARGET})")
    env.check(one_hop >= HOP_RATE_TARGET, f"one hop carries {one_hop:.3f} events per cycle")
    path = rate(await stream(env, source, far, 32, 32))
    figure(env, f"path_throughput_{hops}_hops:", f"{path:.3f} ({HOP_RATE_TARGET})")
    env.check(path >= HOP_RATE_TARGET, f"{hops} hops carry {path:.3f} events per cycle")

    # Zero load: one spike with one record, to the tile itself and far away
    latencies = {}
    for destination in (source, far):
        spike_count = int(env.tile_models[source].spike_count.value)
        arrivals = await stream(env, source, destination, 1, 1)
        spike_cycle = int(env.tile_models[source].spike_log[spike_count].value) >> 32
        env.check(len(arrivals) == 1, f"{len(arrivals)} events at tile {destination}, expected 1")
        latencies[destination] = arrivals[0] - spike_cycle
    local = latencies[source]
    per_hop = (latencies[far] - local) / hops
    figure(env, "local_latency:", f"{local} ({LOCAL_LATENCY_TARGET})")
    figure(env, "hop_latency:", f"{per_hop:.2f} ({HOP_LATENCY_TARGET})")
    env.check(local <= LOCAL_LATENCY_TARGET, f"spike to event on the same tile took {local} cycles")
    env.check(per_hop <= HOP_LATENCY_TARGET, f"{per_hop:.2f} cycles per hop at zero load")
    await env.check_counters()
    env.finish()
