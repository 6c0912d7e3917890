# ============================================================================
# test_mesh_router.py : one-router tests of the mesh spike router
# ============================================================================

import random

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge

import dv.model.pb_mesh_model as mm
from dv.model.pb_mesh_model import EAST, LINKS, LOCAL, NORTH, PORT_NAMES, SOUTH, SUBTREE, WEST
from dv.tb import mesh_regs as regs
from dv.tb.mesh_router_env import MeshRouterEnv, cover_report, level

CENTRE = (3, 4)
CORNERS = ((0, 0), (7, 0), (0, 7), (7, 7))
EDGES = ((4, 0), (7, 3), (2, 7), (0, 5))
POSITIONS = CORNERS + EDGES + (CENTRE,)
COLUMN = (1, 4)
ROW = (4, 1)


# ============================================================================
# Stimulus
# ============================================================================
def source_axon(rng, source):
    """A random axon whose top bits name the input it enters by.

    The event port shows only the axon and the step, so copies from two
    inputs must differ there to be told apart."""
    return source << 9 | rng.randrange(1 << 9)


def tiles_of(mask):
    return [bit for bit in range(mm.MESH_TILES) if mask >> bit & 1]


def pick_mask(rng, region, most=4):
    """A random non-empty part of a region, or 0 for an empty region."""
    tiles = tiles_of(region)
    if not tiles:
        return 0
    chosen = rng.sample(tiles, rng.randint(1, min(most, len(tiles))))
    return sum(1 << tile for tile in chosen)


def link_mask(rng, model, source, outputs=None):
    """A mask that a neighbour may send on input source."""
    outputs = [port for port in (outputs or SUBTREE[source]) if model.regions[port]]
    mask = 0
    for port in rng.sample(outputs, rng.randint(1, len(outputs))):
        mask |= pick_mask(rng, model.regions[port])
    return mask


def record_mask(rng, model, in_range):
    kind = rng.random()
    if kind < 0.05:
        return 0
    if kind < 0.1:
        return rng.getrandbits(64)
    if kind < 0.15:
        return in_range
    ports = rng.sample(mm.PORTS, rng.randint(1, 3))
    return sum(pick_mask(rng, model.regions[port]) for port in ports)


def random_tables(rng, model, neurons, max_count=8):
    """Neuron entries over scattered record lists, some of them wrapping."""
    in_range = mm.mesh_mask(model.mesh_x, model.mesh_y)
    entries = {}
    records = {}
    for neuron in neurons:
        count = rng.choice((0, 1, 1, 2, 3, rng.randint(1, max_count)))
        base = rng.choice((rng.randrange(mm.NUM_RECORDS), mm.NUM_RECORDS - 1 - rng.randrange(4)))
        entries[neuron] = (base, count)
        for offset in range(count):
            index = (base + offset) % mm.NUM_RECORDS
            if index not in records:
                records[index] = (record_mask(rng, model, in_range), source_axon(rng, LOCAL))
    return entries, records


def link_events(rng, env, link, step, count):
    return [mm.event_flit(source_axon(rng, link.port), step, link_mask(rng, env.model, link.port))
            for _ in range(count)]


async def start(dut, position=CENTRE, mesh=(8, 8), step=0):
    env = MeshRouterEnv(dut, *position, *mesh)
    await env.start(step=step)
    return env


async def finish(env):
    await env.drain()
    await env.check_counters()
    env.finish()


# ============================================================================
# Reset values and straps
# ============================================================================
@cocotb.test()
async def mesh_reset_values(dut):
    env = MeshRouterEnv(dut, *CENTRE)
    for x, y in POSITIONS:
        env.place(x, y)
        await env.reset()
        await env.wait_cycles(4)
        edges = env.model.edges
        live = regs.port_bits(set(LINKS) - edges) << regs.STATUS_LIVE_SHIFT
        expected = regs.status_reset(edges) | live
        status = await env.read_reg("STATUS")
        env.check(status == expected, f"({x}, {y}): STATUS reads {status:#x}, expected {expected:#x}")
        config = await env.read_reg("CONFIG")
        expected = regs.config_value(x, y, 8, 8)
        env.check(config == expected, f"({x}, {y}): CONFIG reads {config:#x}, expected {expected:#x}")
        for name, value in regs.RESET_VALUES.items():
            if name != "STATUS":
                read = await env.read_reg(name)
                env.check(read == value, f"({x}, {y}): {name} reads {read:#x} after reset, expected {value:#x}")

    # unmapped addresses answer PSLVERR, read zero and ignore writes
    for address in regs.UNMAPPED:
        value = await regs.read(env.apb, address, error=True)
        env.check(value == 0, f"unmapped {address:#07x} reads {value:#x}")
        await regs.write(env.apb, address, 0xFFFFFFFF, error=True)
    await env.check_counters()
    env.finish()


# ============================================================================
# Unicast and link paths
# ============================================================================
@cocotb.test()
async def mesh_unicast_each_output(dut):
    env = await start(dut, step=0x1234)
    rng = env.random
    records = {}
    neurons = {}
    for index, port in enumerate(mm.PORTS):
        for k in range(4):
            records[100 + 4 * index + k] = (pick_mask(rng, env.model.regions[port], most=1), rng.randrange(4096))
        neurons[index] = (100 + 4 * index, 4)
    await env.load_tables(neurons, records)
    env.plan(env.model.step, [0, 1, 2, 3, 4, 4, 2, 0])
    await env.run_steps(1)
    await finish(env)


@cocotb.test()
async def mesh_link_to_each_output(dut):
    env = await start(dut)
    rng = env.random
    for link in env.live_links:
        for output in SUBTREE[link.port]:
            for _ in range(3):
                mask = pick_mask(rng, env.model.regions[output])
                link.send(mm.event_flit(source_axon(rng, link.port), 0, mask))
        for _ in range(4):
            link.send(mm.event_flit(source_axon(rng, link.port), 0, link_mask(rng, env.model, link.port)))
    await finish(env)


@cocotb.test()
async def mesh_multicast_five(dut):
    env = await start(dut, step=7)
    rng = env.random
    everywhere = mm.MASK_ALL
    five = sum(pick_mask(rng, env.model.regions[port], most=2) for port in mm.PORTS)
    await env.load_tables({5: (40, 3), 6: (43, 1)},
                          {40: (everywhere, 0x111), 41: (five, 0x222), 42: (everywhere, 0x333), 43: (five, 0x444)})
    env.plan(7, [5, 6, 5, 6, 6])

    # neighbours multicast to their whole subtree
    def events(link, step):
        subtree = sum(env.model.regions[port] for port in SUBTREE[link.port])
        return [mm.event_flit(0x500 + link.port, step, subtree) for _ in range(4)]

    await env.run_steps(1, events)
    await finish(env)


# ============================================================================
# Contention and round robin
# ============================================================================
@cocotb.test()
async def mesh_contention(dut):
    env = await start(dut, step=0x40)
    rng = env.random
    grants = {}

    # Every source streams unicast flits to one output at a time, so every
    # head that waits requests that output alone.
    for output in mm.PORTS:
        sources = [link for link in env.live_links if output in SUBTREE[link.port]]
        region = env.model.regions[output]
        step = env.model.step
        await env.load_tables({0: (200, 200)},
                              {200 + k: (pick_mask(rng, region, most=1), 0xE00 | k) for k in range(200)})
        env.plan(step, [0])
        events = {link.port: [mm.event_flit(link.port << 8 | k, step, pick_mask(rng, region, most=1))
                              for k in range(60)] for link in sources}
        start_cycle = env.cycle
        await env.run_steps(1, lambda link, number: events.get(link.port, []))
        grants[output] = [entry for entry in env.scoreboard.grants[output] if entry[0] >= start_cycle]
        env.scoreboard.grants[output] = []

    # Between two grants to one input, every other input that waited the
    # whole time is granted once.
    checked = 0
    for output, sequence in grants.items():
        last = {}
        for position, (cycle, source, backlog) in enumerate(sequence):
            if source in last:
                between = sequence[last[source] + 1:position]
                for other in backlog:
                    if other in (source, LOCAL) or other not in sequence[last[source]][2]:
                        continue
                    if not all(other in entry[2] for entry in between):
                        continue
                    checked += 1
                    if not any(entry[1] == other for entry in between):
                        env.fail(f"output {PORT_NAMES[output]}: input {PORT_NAMES[source]} granted twice "
                                 f"by cycle {cycle} while input {PORT_NAMES[other]} waited")
            last[source] = position
    env.log.info("round robin checked on %d pairs of grants", checked)
    env.check(checked > 500, f"round robin checked on only {checked} pairs of grants")
    await finish(env)


# ============================================================================
# Every position of an 8 by 8 mesh
# ============================================================================
async def random_position(env, x, y, steps=2):
    rng = env.random
    env.place(x, y)
    await env.reset()
    await env.wait_cycles(2)
    await env.write_step(rng.randrange(1 << 16))
    await env.write_ctrl(tile_en=True)
    for link in env.links:
        link.noise = link.edge
    entries, records = random_tables(rng, env.model, range(16))
    await env.load_tables(entries, records)
    for k in range(steps):
        env.plan((env.model.step + k) & mm.STEP_MASK, [rng.randrange(16) for _ in range(rng.randint(2, 10))])
    await env.run_steps(steps, lambda link, step: link_events(rng, env, link, step, rng.randint(0, 6)))
    await env.check_counters()
    for link in env.links:
        if link.edge:
            env.check(not link.received, f"({x}, {y}): {len(link.received)} flits on the edge output {link.name}")
        link.noise = False


@cocotb.test()
async def mesh_positions(dut):
    env = MeshRouterEnv(dut, *CENTRE)
    env.set_stalls(events=0.2, link_hold=0.2, link_gaps=0.1)
    for x, y in POSITIONS:
        await random_position(env, x, y)
    env.finish()


# ============================================================================
# Barrier at one router
# ============================================================================
@cocotb.test()
async def mesh_barrier_hold(dut):
    env = await start(dut, step=0xFFFF)
    rng = env.random
    step = env.model.step
    after = (step + 1) & mm.STEP_MASK
    region = env.model.regions
    await env.load_tables({1: (10, 2)}, {10: (pick_mask(rng, region[EAST] | region[NORTH]), 1),
                                         11: (pick_mask(rng, region[LOCAL] | region[SOUTH]), 2)})
    env.plan(step, [1, 1])
    env.plan(after, [1])

    # The north neighbour is late with marker(S), so the router can send
    # marker(S) on the north, east and west outputs but must hold the inputs
    # that have moved on.
    north, east, south, west = (env.links[port] for port in LINKS)
    north.send(*link_events(rng, env, north, step, 3), ("wait", 400), mm.marker_flit(step),
               ("after_marker", step), *link_events(rng, env, north, after, 2), mm.marker_flit(after))
    for link in (east, west, south):
        link.send(*link_events(rng, env, link, step, 3), mm.marker_flit(step), ("after_marker", step),
                  *link_events(rng, env, link, after, 4), mm.marker_flit(after))

    await env.write_reg("STOP", regs.STOP_ENABLE | ((step + 2) & mm.STEP_MASK))
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_cycles(250)
    status = await env.read_reg("STATUS")
    seen = regs.status_field(status, regs.STATUS_SEEN_SHIFT)
    sent = regs.status_field(status, regs.STATUS_SENT_SHIFT)
    env.check(seen == regs.port_bits((EAST, SOUTH, WEST, LOCAL)), f"SEEN reads {seen:#04x} while north is late")
    env.check(sent == regs.port_bits((NORTH, EAST, WEST)), f"SENT reads {sent:#04x} while north is late")
    env.check(env.model.step == step, "step moved on before the late marker")
    for link in (east, west):
        env.check(link.next_marker == after, f"no marker(S) on output {link.name} while north is late")

    # The east and west neighbours have moved on, and their flits of step
    # S + 1 and marker(S + 1) wait behind the hold
    for link in (east, west):
        moved_on = [flit for _, flit in link.sent if flit.step == after]
        env.check(len(moved_on) == 5, f"{link.name} sent {len(moved_on)} flits of step S + 1 before the hold ended")
        held = sum(1 for output in mm.PORTS for copy in env.scoreboard.expected[(link.port, output)]
                   if copy.flit.step == after)
        env.check(held > 0, f"no flit of step S + 1 from {link.name} waits behind the hold")

    await env.run_to_step((step + 2) & mm.STEP_MASK)
    await finish(env)


@cocotb.test()
async def mesh_barrier_marker_full_output(dut):
    env = await start(dut, step=0x10)
    rng = env.random
    step = env.model.step

    # The east receiver frees nothing until the router wants to send
    # marker(S) east. Eight flits east use up the credit, so the marker
    # finds the output full.
    east = env.links[EAST]
    east.frozen = True
    await env.load_tables({0: (0, mm.LINK_DEPTH)},
                          {k: (pick_mask(rng, env.model.regions[EAST], 1), k) for k in range(mm.LINK_DEPTH)})
    env.plan(step, [0])
    for link in env.live_links:
        link.send_steps({step: []})
    await env.write_reg("STOP", regs.STOP_ENABLE | (step + 1))
    await env.write_ctrl(run=True, tile_en=True)
    wanted = regs.port_bits((WEST, LOCAL))
    for _ in range(400):
        seen = regs.status_field(await env.read_reg("STATUS"), regs.STATUS_SEEN_SHIFT)
        if seen & wanted == wanted:
            break
    env.check(seen & wanted == wanted, f"SEEN reads {seen:#04x}, west and local never saw marker(S)")
    env.check(east.next_marker == step, "marker(S) sent east without credit")
    await env.wait_cycles(20)
    east.frozen = False
    await env.run_to_step(step + 1)
    await env.write_ctrl(run=False, tile_en=True)
    await finish(env)


# ============================================================================
# Record list wrapping at the table end
# ============================================================================
@cocotb.test()
async def mesh_record_wrap(dut):
    env = await start(dut, step=3)
    rng = env.random
    records = {}
    for index in (4093, 4094, 4095, 0, 1, 2):
        records[index] = (record_mask(rng, env.model, mm.MASK_ALL) or 1 << 35, rng.randrange(4096))
    await env.load_tables({7: (4094, 4), 8: (4095, 2), 9: (4093, 6)}, records)
    env.plan(3, [7, 8, 9, 7])
    await env.run_steps(1)
    await finish(env)


# ============================================================================
# Random tables and spikes over many steps
# ============================================================================
async def random_run(dut, steps, stalled, position=CENTRE, mesh=(8, 8)):
    env = MeshRouterEnv(dut, *position, *mesh)
    rng = env.random
    await env.start(step=rng.choice((0xFFFA, rng.randrange(1 << 16))))
    entries, records = random_tables(rng, env.model, range(48), max_count=12)
    await env.load_tables(entries, records)
    for neuron in rng.sample(sorted(entries), 8):
        value = await regs.read_neuron(env.apb, neuron)
        env.check(value == entries[neuron], f"NEURON[{neuron}] reads {value}, written {entries[neuron]}")
    for index in rng.sample(sorted(records), 8):
        value = await regs.read_record(env.apb, index)
        env.check(value == records[index], f"RECORD[{index}] reads {value}, written {records[index]}")
    if stalled:
        env.set_stalls(spikes=0.2, events=0.3, link_hold=0.25, link_gaps=0.2)
        env.done_delay = (0, 40)
    for k in range(steps):
        beats = [rng.randrange(48) for _ in range(rng.randint(0, 24))]
        env.plan((env.model.step + k) & mm.STEP_MASK, beats)
    await env.run_steps(steps, lambda link, step: link_events(rng, env, link, step, rng.randint(0, 12)))
    await finish(env)


async def table_traffic(env, entries, records, stop):
    """APB reads of the tables in use and writes of entries nobody uses."""
    rng = random.Random(env.random.random())
    used = sorted(records)
    while not stop.is_set():
        kind = rng.random()
        if kind < 0.3:
            neuron = rng.choice(sorted(entries))
            value = await regs.read_neuron(env.apb, neuron)
            env.check(value == entries[neuron], f"NEURON[{neuron}] reads {value} in traffic, written {entries[neuron]}")
        elif kind < 0.6:
            index = rng.choice(used)
            value = await regs.read_record(env.apb, index)
            env.check(value == records[index], f"RECORD[{index}] reads {value} in traffic, written {records[index]}")
        elif kind < 0.8:
            await env.write_neuron(rng.randrange(1024, mm.NUM_NEURONS), rng.randrange(4096), rng.randrange(256))
        else:
            index = rng.randrange(mm.NUM_RECORDS)
            if index not in records:
                await env.write_record(index, rng.getrandbits(64), rng.randrange(4096))


@cocotb.test()
async def mesh_table_access_in_traffic(dut):
    env = MeshRouterEnv(dut, *CENTRE)
    rng = env.random
    await env.start(step=rng.randrange(1 << 16))
    entries, records = random_tables(rng, env.model, range(32), max_count=16)
    await env.load_tables(entries, records)
    env.set_stalls(events=0.1, link_hold=0.1)
    for k in range(8):
        env.plan((env.model.step + k) & mm.STEP_MASK, [rng.randrange(32) for _ in range(rng.randint(10, 30))])
    stop = Event()
    traffic = cocotb.start_soon(table_traffic(env, entries, records, stop))
    await env.run_steps(8, lambda link, step: link_events(rng, env, link, step, rng.randint(0, 8)))
    stop.set()
    await traffic
    await finish(env)


@cocotb.test()
async def mesh_random_steps(dut):
    await random_run(dut, steps=40, stalled=False)


@cocotb.test()
async def mesh_random_steps_stalled(dut):
    await random_run(dut, steps=30, stalled=True)


@cocotb.test()
async def mesh_random_steps_corner(dut):
    await random_run(dut, steps=20, stalled=True, position=(7, 0))


# ============================================================================
# Error cases
# ============================================================================
@cocotb.test()
async def mesh_errors(dut):
    env = await start(dut, step=0x20)
    rng = env.random
    model = env.model
    west, north = env.links[WEST], env.links[NORTH]

    # Flits from links: bits outside the subtree, and nothing inside it
    west.send(mm.event_flit(1, 0x20, model.regions[EAST] | model.regions[WEST]))
    north.send(mm.event_flit(2, 0x20, model.regions[NORTH] | model.regions[LOCAL]))
    west.send(mm.event_flit(3, 0x20, pick_mask(rng, model.regions[WEST])))
    north.send(mm.event_flit(4, 0x20, 0))
    await env.drain()

    # Marker of another step, taken by an input that is not holding
    west.send(mm.marker_flit(0x25))
    model.error("BARRIER_STEP")
    model.count("CNT_DROPPED")
    await env.drain()

    # Spikes: zero count, empty record, wrong step, and outside a handshake
    await env.load_tables({1: (50, 0), 2: (60, 2)}, {60: (0, 5), 61: (pick_mask(rng, model.regions[SOUTH]), 6)})
    env.send_spikes([(2, 0x20), (1, 0x20)])
    env.plan(0x20, [1, 2, (2, 0x21), (2, 0x1F)])
    await env.run_steps(1)
    await env.check_counters()

    # W1C clears each flag alone
    flags = model.error_flags
    for bit in range(len(regs.ERRORS)):
        await env.write_reg("ERROR", 1 << bit)
        model.clear_errors(1 << bit)
        value = await env.read_reg("ERROR")
        env.check(value == model.error_flags, f"ERROR reads {value:#x} after clearing bit {bit} of {flags:#x}")

    # A counter clears on a write of any value
    for name in ("CNT_SPIKES", "CNT_ERR_SPIKE_STEP", "CNT_DROPPED"):
        await env.write_reg(name, rng.getrandbits(32))
        model.clear_counter(name)
    await finish(env)


@cocotb.test()
async def mesh_tile_disabled_sinks(dut):
    env = await start(dut)
    rng = env.random
    await env.write_ctrl(tile_en=False)
    for link in env.live_links:
        for _ in range(6):
            link.send(mm.event_flit(source_axon(rng, link.port), 0, link_mask(rng, env.model, link.port, (LOCAL,))))
    await env.drain()
    await finish(env)


@cocotb.test()
async def mesh_tile_disabled_steps(dut):
    env = await start(dut, step=0x7FFE)
    rng = env.random
    await env.write_ctrl(tile_en=False)
    entries, records = random_tables(rng, env.model, range(8))
    await env.load_tables(entries, records)

    # With TILE_EN clear the steps run without a handshake, every spike
    # breaks the step check and the events for the tile are sunk
    env.send_spikes([(rng.randrange(8), env.model.step) for _ in range(5)])
    await env.run_steps(6, lambda link, step: link_events(rng, env, link, step, rng.randint(0, 8)))
    env.check(env.steps_started == 0, "step_req rose with TILE_EN clear")
    await finish(env)


@cocotb.test()
async def mesh_spike_window_edges(dut):
    env = await start(dut, step=0x300)
    rng = env.random
    entries, records = random_tables(rng, env.model, range(8))
    for neuron in range(8):
        entries[neuron] = (entries[neuron][0], max(1, entries[neuron][1]))
    records = {index: (mask or env.model.regions[LOCAL], axon) for index, (mask, axon) in records.items()}
    for neuron, (base, count) in entries.items():
        for offset in range(count):
            records.setdefault((base + offset) % mm.NUM_RECORDS, (env.model.regions[LOCAL], offset))
    await env.load_tables(entries, records)
    env.tile_active = False

    # Spikes before the step starts, while it is open, as step_done rises
    # and after it, each taken or dropped by the window of its own cycle
    for round_index in range(4):
        step = env.model.step
        for link in env.live_links:
            link.send_steps({step: link_events(rng, env, link, step, 3)})
        env.send_spikes([(rng.randrange(8), step) for _ in range(3)])
        await env.wait_cycles(8)
        await env.write_reg("STOP", regs.STOP_ENABLE | ((step + 1) & mm.STEP_MASK))
        await env.write_ctrl(run=True, tile_en=True)
        while not env.step_req:
            await RisingEdge(dut.clk)
        env.send_spikes([(rng.randrange(8), step) for _ in range(60)])
        await env.wait_cycles(rng.randint(5, 40))
        env.step_done = 1
        env.step_done_count += 1
        while env.step_req:
            await RisingEdge(dut.clk)
        await env.wait_cycles(rng.randint(0, 4))
        env.step_done = 0
        await env.spikes.wait()
        await env.run_to_step((step + 1) & mm.STEP_MASK)
        await env.write_ctrl(run=False, tile_en=True)
        await env.drain()

    taken = sum(1 for _, _, _, open_window in env.spike_log if open_window)
    env.log.info("%d of %d spikes taken in an open window", taken, len(env.spike_log))
    env.check(0 < taken < len(env.spike_log), "the window edges were never met")
    await finish(env)


# ============================================================================
# Neighbour not live
# ============================================================================
@cocotb.test()
async def mesh_neighbour_not_live(dut):
    env = MeshRouterEnv(dut, *CENTRE)
    rng = env.random
    east = env.links[EAST]
    east.enabled = False
    await env.reset()
    await env.wait_cycles(2)
    await env.write_ctrl(tile_en=True)
    env.links[WEST].send(*[mm.event_flit(k, 0, pick_mask(rng, env.model.regions[EAST])) for k in range(12)])
    await env.wait_cycles(200)
    status = await env.read_reg("STATUS")
    live = regs.status_field(status, regs.STATUS_LIVE_SHIFT, 4)
    env.check(live == regs.port_bits((NORTH, SOUTH, WEST)), f"STATUS.LIVE reads {live:#x} with east not live")
    waiting = len(env.links[WEST].sent)
    env.check(not east.received, f"{len(east.received)} flits sent to a neighbour that is not live")
    env.check(waiting >= mm.LINK_DEPTH, f"only {waiting} flits taken from the west")
    env.check(env.scoreboard.pending(EAST) == waiting,
              f"{env.scoreboard.pending(EAST)} flits wait for east, {waiting} expected")

    east.enabled = True
    await finish(env)


@cocotb.test()
async def mesh_neighbour_reset(dut):
    env = await start(dut)
    rng = env.random
    env.set_stalls(events=0.1, link_hold=0.1)
    for link in env.live_links:
        link.send(*link_events(rng, env, link, 0, 300))

    # A neighbour in reset drops its live level: what it had sent and the
    # flit granted towards it may be lost, and everything else still arrives
    # in order once it is live again
    for port, cycles in ((EAST, 6), (NORTH, mm.MIN_RESET_CYCLES), (WEST, 9), (SOUTH, 5)):
        await env.wait_cycles(rng.randint(60, 150))
        link = env.links[port]
        link.enabled = False
        await env.wait_cycles(cycles)
        link.enabled = True
    await env.drain()
    env.log.info("%d copies lost to neighbour resets", env.scoreboard.lost)

    # The counters follow what was sent, and nothing counts as dropped
    for port in LINKS:
        name = mm.LINK_COUNTER[port]
        value = await env.read_reg(name)
        env.check(value == env.links[port].flits_received, f"{name} reads {value}, "
                  f"{env.links[port].flits_received} flits seen on the link")
    value = await env.read_reg("CNT_EVENTS_EJECTED")
    env.check(value == len(env.event_log), f"CNT_EVENTS_EJECTED reads {value}, {len(env.event_log)} events seen")
    for name in ("ERROR", "CNT_DROPPED"):
        value = await env.read_reg(name)
        env.check(value == 0, f"{name} reads {value:#x} after neighbour resets")
    env.finish()


# ============================================================================
# First cycle after reset on every port
# ============================================================================
@cocotb.test()
async def mesh_first_cycle_after_reset(dut):
    env = MeshRouterEnv(dut, *CENTRE)
    rng = env.random
    await env.reset()
    await env.write_ctrl(tile_en=True)
    spike = mm.spike_beat(3, 0)

    # The neighbours keep running through the reset, so their live levels
    # stay high, and they send as soon as they see the router live
    for link in env.links:
        link.live_in_reset = True
        link.send(*[mm.event_flit(link.port << 8 | k, 0, link_mask(rng, env.model, link.port)) for k in range(10)])

    # In the first cycle: a spike, the event ready, a step_done rise, and the
    # access phase of an APB read whose setup phase fell in reset
    def first_cycle():
        dut.s_axis_spk_tvalid.value = 1
        dut.s_axis_spk_tdata.value = spike
        dut.m_axis_evt_tready.value = 1
        dut.step_done.value = 1
        env.step_done = 1
        dut.s_apb_penable.value = 1

    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = regs.CONFIG
    await env.reset(first_cycle=first_cycle)

    await RisingEdge(dut.clk)
    env.check(level(dut.s_apb_pready) == 0, f"PREADY is {dut.s_apb_pready.value} in the first cycle after reset")
    await RisingEdge(dut.clk)
    ready, error, data = level(dut.s_apb_pready), level(dut.s_apb_pslverr), level(dut.s_apb_prdata)
    env.check(ready == 1 and error == 1 and data == 0,
              f"access phase in the first cycle: PREADY {ready}, PSLVERR {error}, PRDATA {data}, expected 1, 1, 0")
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    env.step_done = 0

    # The spike waits for its ready and is then dropped outside a step
    for _ in range(20):
        if level(dut.s_axis_spk_tready):
            break
        await RisingEdge(dut.clk)
    dut.s_axis_spk_tvalid.value = 0
    env.check(env.spike_log and env.spike_log[0][0] > env.release_cycle, f"spikes taken: {env.spike_log}")
    env.model.error("STEP_PROTOCOL")
    await env.drain()
    first = min(cycle for link in env.links for cycle, _ in link.sent)
    env.check(first == env.release_cycle + 3, f"first flit from a neighbour in cycle {first - env.release_cycle}")
    await env.check_counters()

    # An APB setup phase in the first cycle after reset is seen
    await env.reset()
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = regs.CONFIG
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await RisingEdge(dut.clk)
    ready, error, data = level(dut.s_apb_pready), level(dut.s_apb_pslverr), level(dut.s_apb_prdata)
    expected = regs.config_value(*CENTRE, 8, 8)
    env.check(ready == 1 and error == 0 and data == expected,
              f"setup in the first cycle: PREADY {ready}, PSLVERR {error}, PRDATA {data}, expected 1, 0, {expected:#x}")
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    for link in env.links:
        link.live_in_reset = False
    await env.wait_cycles(4)
    await finish(env)


# ============================================================================
# Stray credits while a neighbour is seen not live
# ============================================================================
async def fill_frozen_east(env, rng, when, low_cycles=0):
    """Flits for the east output against an east receiver that returns no
    credit, so the router may send only the LINK_DEPTH of its own counter.
    With low_cycles, the east level is low while the flits arrive and rises
    after that many cycles."""
    east, west = env.links[EAST], env.links[WEST]
    before = len(east.received)
    west.send(*[mm.event_flit(source_axon(rng, WEST), env.model.step, pick_mask(rng, env.model.regions[EAST]))
                for _ in range(2 * mm.LINK_DEPTH + 4)])
    if low_cycles:
        await env.wait_cycles(low_cycles)
        east.enabled = True
    await env.wait_cycles(200)

    sent = len(east.received) - before
    env.log.info("%s: stray credits in cycles %s, %d flits on output east", when, east.stray_cycles, sent)
    env.check(east.stray_cycles, f"{when}: no stray credit driven")
    env.check(sent <= mm.LINK_DEPTH, f"{when}: {sent} flits on output east without a credit returned")
    env.check(sent >= mm.LINK_DEPTH, f"{when}: only {sent} flits on output east with a full credit counter")
    east.stray_credit = None
    east.frozen = False
    await env.drain()


@cocotb.test()
async def mesh_stray_credit_not_live(dut):
    env = MeshRouterEnv(dut, *CENTRE)
    rng = env.random
    east = env.links[EAST]

    # Credit pulses in the first cycle after reset, with the east level high
    # through the reset or rising in the second cycle
    for live_in_reset, mode in ((True, "rise"), (False, "low")):
        east.live_in_reset = live_in_reset
        east.stray_credit = mode
        east.stray_cycles = []
        east.frozen = True
        await env.reset()
        when = f"reset with the east level {'high' if live_in_reset else 'low'}"
        env.check(env.release_cycle in east.stray_cycles, f"{when}: no stray credit in the first cycle after reset")
        await fill_frozen_east(env, rng, when)
        east.live_in_reset = False

    # Credit pulses while the east level is low, in every cycle or only in
    # the cycle it rises again, with flits waiting for east
    for mode in ("low", "rise", "low", "rise"):
        low_cycles = rng.randint(2, 30)
        east.stray_credit = mode
        east.stray_cycles = []
        east.frozen = True
        east.enabled = False
        await fill_frozen_east(env, rng, f"east low for {low_cycles} cycles, {mode}", low_cycles)
        if mode == "rise":
            env.check(len(east.stray_cycles) == 1, f"stray credits in cycles {east.stray_cycles}, one expected")
    await finish(env)


# ============================================================================
# Noise on every input of the edge ports
# ============================================================================
@cocotb.test()
async def mesh_edge_port_noise(dut):
    """Random levels on the valid, flit, credit and live inputs of the edge
    ports at each corner, while traffic and steps run. The edge ports must
    change nothing the model predicts."""
    env = MeshRouterEnv(dut, *CENTRE)
    env.set_stalls(events=0.2, link_hold=0.2, link_gaps=0.1)
    for link in env.links:
        link.credit_noise = True
    for x, y in CORNERS:
        await random_position(env, x, y, steps=6)
        edges = env.model.edges
        status = await env.read_reg("STATUS")
        seen = regs.status_field(status, regs.STATUS_SEEN_SHIFT)
        sent = regs.status_field(status, regs.STATUS_SENT_SHIFT)
        env.check(seen == 0 and sent == regs.port_bits(edges),
                  f"({x}, {y}): SEEN reads {seen:#04x}, SENT {sent:#04x} between steps, expected 0, "
                  f"{regs.port_bits(edges):#04x}")
    env.finish()


# ============================================================================
# 1 by 4 and 4 by 1 meshes
# ============================================================================
async def line_positions(dut, mesh):
    env = MeshRouterEnv(dut, 0, 0, *mesh)
    env.set_stalls(events=0.2, link_hold=0.2, link_gaps=0.1)
    for tile in range(mesh[0] * mesh[1]):
        x, y = mm.tile_xy(tile, mesh[0])
        await random_position(env, x, y, steps=3)
        config = await env.read_reg("CONFIG")
        expected = regs.config_value(x, y, *mesh)
        env.check(config == expected, f"({x}, {y}): CONFIG reads {config:#x}, expected {expected:#x}")
    env.finish()


@cocotb.test()
async def line_positions_column(dut):
    await line_positions(dut, COLUMN)


@cocotb.test()
async def line_random_steps_column(dut):
    await random_run(dut, steps=20, stalled=True, position=(0, 1), mesh=COLUMN)


@cocotb.test()
async def line_positions_row(dut):
    await line_positions(dut, ROW)


@cocotb.test()
async def line_random_steps_row(dut):
    await random_run(dut, steps=20, stalled=True, position=(2, 0), mesh=ROW)


# ============================================================================
# Cover points
# ============================================================================
@cocotb.test()
async def mesh_cover_report(dut):
    missing = cover_report(dut._log)
    assert not missing, f"{len(missing)} bins never hit: {', '.join(missing)}"
