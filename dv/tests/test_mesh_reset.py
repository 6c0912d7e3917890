# ============================================================================
# test_mesh_reset.py : router resets in a running mesh and recovery
# ============================================================================

import copy
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import dv.model.pb_mesh_model as mm
import dv.tb.mesh_regs as regs
from dv.tb.mesh_grid_env import APB_ADDR_W, TILE_PHASE, MeshGridEnv, TrafficPlan, source_axon

FLIT_MASK = (1 << mm.FLIT_WIDTH) - 1

# Outcomes of a neighbour reset in the marker wave
LOST_AT_OUTPUT = "marker(S) lost from the output towards the north"
LOST_AT_INPUT = "marker(S) lost from the north input"

# Outputs of a router that are low in reset and in the first cycle after it
QUIET_OUTPUTS = ("spk_tready", "evt_tvalid", "step_req", "link_tx_valid", "link_rx_credit", "link_live_out",
                 "apb_pready")


def router_outputs(env, tile):
    dut = env.dut
    values = {}
    for name in ("spk_tready", "evt_tvalid", "step_req", "apb_pready"):
        values[name] = int(getattr(dut, name).value) >> tile & 1
    for name in ("link_tx_valid", "link_rx_credit", "link_live_out"):
        values[name] = int(getattr(dut, name)[tile].value)
    return values


def neighbours(env, tile):
    """(neighbour tile, its port facing tile) for every link of tile."""
    x, y = env.xy(tile)
    result = []
    for port in mm.LINKS:
        nx, ny = mm.neighbour(x, y, port)
        if 0 <= nx < env.mesh_x and 0 <= ny < env.mesh_y:
            result.append((env.tile_of(nx, ny), mm.OPPOSITE[port]))
    return result


async def watch_reset(env, tile, release_edges=1):
    """Sample the router's outputs at every edge from the assertion of its
    reset to the first edge after the release, and the neighbours' valids
    towards it from the third edge after the assertion until they can have
    seen it live again. Runs until release_edges edges after the release."""
    dut = env.dut
    edges = 0
    after_release = None
    while after_release is None or after_release < 2 + release_edges:
        await RisingEdge(dut.clk)
        edges += 1
        in_reset = not int(dut.router_rst_n.value) >> tile & 1
        if not in_reset:
            after_release = 0 if after_release is None else after_release + 1
        if in_reset or after_release == 0:
            for name, value in router_outputs(env, tile).items():
                env.check(value == 0, f"tile {tile}: {name} is {value:#x} "
                                      f"{'in reset' if in_reset else 'in the first cycle after reset'}")
        if edges >= 3 and (after_release is None or after_release <= 1):
            for other, port in neighbours(env, tile):
                valid = int(dut.link_tx_valid[other].value) >> port & 1
                env.check(not valid, f"tile {other} sends towards tile {tile} while it is not live")


async def recover_all(env, step, reset_tiles=()):
    """The recovery procedure in every router and tile, then every counter
    and error flag cleared, TILE_EN set again where reset cleared it and
    the contract checks back on."""
    await env.recover(step)
    await env.set_ctrl(tile_en=True)
    await env.clear_counters()
    env.set_tiles(reset_tiles, check=True)


async def traffic_plan(env, kinds=None):
    plan = TrafficPlan(env, neurons=32, longest=4, kinds=kinds or {"unicast": 2, "multicast": 3, "broadcast": 2})
    await plan.load()
    return plan


async def check_run(env, results, since, links):
    env.check_events(results, since)
    env.check_barrier_order(since)
    env.check_spikes_sent(since)
    env.check_link_flits(links, results)
    env.check_contract_clean()
    await env.check_counters()


async def clean_run(env, plan, steps=5):
    since = env.mark()
    links = env.link_events()
    results = await env.run_steps(plan.spikes(steps))
    await check_run(env, results, since, links)


async def reset_in_traffic(env, plan, tiles, router_only=True):
    """Start a run, reset the routers of tiles (the tile models too unless
    router_only) in its middle and recover the mesh to a random step. What
    was delivered up to the end of the recovery must be a part of the
    model's events, in the model's order."""
    since = env.mark()
    expected_model = copy.deepcopy(env.model)
    spikes = plan.spikes(12, most=14, quiet=0.0)
    await env.begin_steps(spikes)
    expected = [expected_model.run_step(step_spikes) for step_spikes in spikes]

    # The tile of a reset router sees step_req fall, which its contract check
    # would report
    env.set_tiles(tiles, check=False)
    await env.cycles(env.random.randint(300, 900))
    watchers = [cocotb.start_soon(watch_reset(env, tile)) for tile in tiles]
    cycles = env.random.choice((mm.MIN_RESET_CYCLES, mm.MIN_RESET_CYCLES + 1, 9))
    await env.reset_routers(tiles, cycles, tiles_too=not router_only)
    for watcher in watchers:
        await watcher

    # Reset routers stand at S = 0, armed, with CTRL clear
    for tile in tiles:
        ctrl = await env.read(tile, "CTRL")
        step = await env.read(tile, "STEP")
        status = await env.status(tile)
        env.check(ctrl == 0 and step == 0 and status & regs.STATUS_ARMED,
                  f"tile {tile}: CTRL {ctrl:#x} STEP {step:#x} STATUS {status:#x} after reset")

    await recover_all(env, env.random.randrange(1 << 16), tiles)
    env.check_events_partial(expected, since)


# ============================================================================
# Random start state
# ============================================================================
def status_after_reset(env, tile):
    """STATUS once every neighbour is live again."""
    x, y = env.xy(tile)
    edges = mm.edge_ports(x, y, env.mesh_x, env.mesh_y)
    live = [port for port in mm.LINKS if port not in edges]
    return regs.status_reset(edges) | regs.port_bits(live) << regs.STATUS_LIVE_SHIFT


async def staggered_reset(env):
    """Assert every reset together and release each router and its tile in
    its own cycle, 4 to 12 cycles later."""
    dut = env.dut
    await FallingEdge(dut.clk)
    await Timer(0.3, unit="ns")
    dut.router_rst_n.value = 0
    dut.tile_rst_n.value = 0
    for tile in range(env.tiles):
        env.model.routers[tile].reset()
        env.ctrl[tile] = 0
        env.spike_tails[tile] = 0
    env.forget_logs()
    env._write_settings()
    releases = {tile: env.random.randint(mm.MIN_RESET_CYCLES, 12) for tile in range(env.tiles)}
    held = 0
    mask = 0
    while len(releases):
        await FallingEdge(dut.clk)
        held += 1
        for tile in [tile for tile, cycles in releases.items() if cycles < held]:
            mask |= 1 << tile
            del releases[tile]
        dut.router_rst_n.value = mask
        dut.tile_rst_n.value = mask
    await RisingEdge(dut.clk)
    dut.link_check.value = 1


@cocotb.test()
async def reset_random_start(dut):
    """From the random start state, every router is reset with its own
    release cycle, reads its reset values, and runs as the model says."""
    env = MeshGridEnv(dut)
    await staggered_reset(env)
    await env.cycles(2)
    for tile in range(env.tiles):
        x, y = env.xy(tile)
        expected = {name: value for name, value in regs.RESET_VALUES.items()}
        expected["STATUS"] = status_after_reset(env, tile)
        expected["CONFIG"] = regs.config_value(x, y, env.mesh_x, env.mesh_y)
        for name, value in expected.items():
            read = await env.read(tile, name)
            env.check(read == value, f"tile {tile}: {name} reads {read:#x} after reset, expected {value:#x}")
    await env.set_ctrl(tile_en=True)
    plan = await traffic_plan(env)
    env.random_stalls()
    await clean_run(env, plan, steps=6)
    env.finish()


# ============================================================================
# Whole mesh
# ============================================================================
@cocotb.test()
async def reset_whole_mesh(dut):
    """Every router reset together in mid-traffic while the tiles run on,
    then recovery. The tables keep their contents."""
    env = MeshGridEnv(dut)
    await env.start(step=0x8000)
    plan = await traffic_plan(env)
    env.random_stalls()
    await reset_in_traffic(env, plan, list(range(env.tiles)))
    await clean_run(env, plan)
    env.finish()


@cocotb.test()
async def reset_mesh_and_tiles(dut):
    """Every router and tile model reset in mid-traffic, with reset released
    at each router in its own cycle. No recovery is needed beyond TILE_EN."""
    env = MeshGridEnv(dut)
    await env.start()
    plan = await traffic_plan(env)
    env.random_stalls()
    spikes = plan.spikes(12, quiet=0.0)
    await env.begin_steps(spikes)
    await env.cycles(env.random.randint(300, 900))
    await staggered_reset(env)
    await env.set_ctrl(tile_en=True)
    await clean_run(env, plan)
    env.finish()


# ============================================================================
# Accesses in the first cycle after reset
# ============================================================================
def record_table(env, tile, records):
    """One neuron whose records go one to each neighbour, records times."""
    table = {}
    for index in range(records):
        for offset, (other, _) in enumerate(neighbours(env, tile)):
            table[index * 4 + offset] = (1 << other, source_axon(tile, env.random))
    return {0: (0, len(table))}, table


@cocotb.test()
async def reset_first_cycle(dut):
    """In the first cycle after a reset of the centre router: an APB access
    whose setup phase fell in reset, a spike beat and a flit on every link.
    The access ends in the second cycle with PSLVERR and no effect, the beat
    waits for its ready and is dropped by the step check, and each flit is
    either taken with its credit returned or dropped with none. Each link
    output then sends exactly its 8 credits.

    The links carry no credit pulse in that cycle, because a neighbour may
    return credits only for flits it has received."""
    env = MeshGridEnv(dut)
    dut = env.dut
    await env.start()
    tile = env.tile_of(env.mesh_x // 2, env.mesh_y // 2)
    links = neighbours(env, tile)
    env.check(len(links) == 4, f"tile {tile} has {len(links)} links, the test needs 4")
    neurons, records = record_table(env, tile, 12)
    await env.load_tables(tile, neurons, records)
    await env.load_tile_step(0)

    # The neighbours stay wired to its outputs, its inputs come from the test
    dut.link_force_live_in.value = 0xF
    dut.link_force_rx_valid.value = 0
    dut.link_force_tx_credit.value = 0
    dut.link_force_rx_flit.value = mm.event_flit(0x5A5, 0, 1 << tile).pack()
    dut.link_force.value = 1 << tile
    env.set_tiles([tile], check=False)
    await env.cycles(4)

    # Reset with a spike beat waiting and an APB setup phase in its last cycle
    await FallingEdge(dut.clk)
    await Timer(0.3, unit="ns")
    dut.router_rst_n.value = env.all_mask & ~(1 << tile)
    env.model.routers[tile].reset()
    env.ctrl[tile] = 0
    dut.spike_force_tdata.value = mm.spike_beat(5, 0)
    dut.spike_force_tvalid.value = 1
    dut.spike_force.value = 1 << tile
    await env.cycles(mm.MIN_RESET_CYCLES - 1)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 1
    dut.s_apb_paddr.value = tile << APB_ADDR_W | regs.CTRL
    dut.s_apb_pwdata.value = regs.CTRL_RUN | regs.CTRL_TILE_EN
    await FallingEdge(dut.clk)
    dut.router_rst_n.value = env.all_mask
    dut.s_apb_penable.value = 1
    dut.link_force_rx_valid.value = 0xF

    # First edge after the release
    credits = [0] * 4
    await RisingEdge(dut.clk)
    for name, value in router_outputs(env, tile).items():
        env.check(value == 0, f"{name} is {value:#x} in the first cycle after reset")
    dut.link_force_rx_valid.value = 0

    # Second edge: the access ends
    await RisingEdge(dut.clk)
    ready, data, error = int(dut.s_apb_pready.value), int(dut.s_apb_prdata.value), int(dut.s_apb_pslverr.value)
    env.check(ready == 1 and error == 1 and data == 0,
              f"access phase in the first cycle after reset: PREADY {ready} PSLVERR {error} PRDATA {data:#x}")
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0

    # The beat waits for its ready, the credits come back within a few cycles
    taken = False
    for _ in range(24):
        for port in range(4):
            credits[port] += int(dut.link_rx_credit[tile].value) >> port & 1
        if not taken and int(dut.spk_tready.value) >> tile & 1:
            taken = True
            await FallingEdge(dut.clk)
            dut.spike_force_tvalid.value = 0
        await RisingEdge(dut.clk)
    dut.spike_force.value = 0
    env.check(taken, "the spike beat offered in the first cycle was never taken")
    env.model.routers[tile].spike(5, 0, open_window=False)

    ctrl = await env.read(tile, "CTRL")
    env.check(ctrl == 0, f"CTRL {ctrl:#x} after a write whose access phase was in the first cycle")
    sunk = await env.read(tile, "CNT_EVENTS_SUNK")
    env.log.info("first-cycle flits: credits per port %s, events sunk %d", credits, sunk)
    env.check(all(count <= 1 for count in credits), f"credits per port {credits} for one flit each")
    env.check(sum(credits) == sunk, f"{sum(credits)} credits returned for {sunk} flits taken")
    await env.check_counters([tile], skip=("CNT_EVENTS_SUNK",))

    # With no credit coming back, each link output sends exactly 8 flits
    before = [int(dut.link_event_count[tile][port].value) for port in range(4)]
    await env.set_ctrl([tile], run=True, tile_en=True)
    env.queue_spikes(tile, 0, [0])
    await env.wait_for(lambda: env.steps_done(tile) >= 1, 4000, "the step of the reset router")
    await env.cycles(100)
    sent = [int(dut.link_event_count[tile][port].value) - before[port] for port in range(4)]
    env.check(sent == [mm.LINK_DEPTH] * 4, f"flits sent per link without credit: {sent}, expected 8 each")

    # Reset it again with its inputs wired, and recover the mesh
    dut.link_force.value = 0
    await env.reset_router(tile)
    await recover_all(env, env.random.randrange(1 << 16), [tile])
    plan = await traffic_plan(env)
    await clean_run(env, plan)
    env.finish()


# ============================================================================
# One router reset in mid-traffic
# ============================================================================
async def reset_one(dut, place):
    env = MeshGridEnv(dut)
    await env.start()
    x, y = {"corner": (0, 0), "edge": (env.mesh_x // 2, 0), "centre": (env.mesh_x // 2, env.mesh_y // 2)}[place]
    tile = env.tile_of(x, y)
    plan = await traffic_plan(env)
    env.random_stalls(spike=(0, 80), event=(40, 180), phase=(0, 30))
    env.log.info("reset of the router at (%d, %d), tile %d", x, y, tile)
    await reset_in_traffic(env, plan, [tile])
    await clean_run(env, plan)
    env.finish()


@cocotb.test()
async def reset_corner(dut):
    """The corner router reset in mid-traffic, then recovery."""
    await reset_one(dut, "corner")


@cocotb.test()
async def reset_edge(dut):
    """An edge router reset in mid-traffic, then recovery."""
    await reset_one(dut, "edge")


@cocotb.test()
async def reset_centre(dut):
    """The centre router reset in mid-traffic, then recovery."""
    await reset_one(dut, "centre")


# ============================================================================
# Reset in the middle of a tile's step
# ============================================================================
async def watch_handshake(env, tile, log):
    """Record every cycle in which step_done is high at tile, and fail any
    step_req that rises at a tile while its step_done is still high."""
    dut = env.dut
    request = int(dut.step_req.value)
    while True:
        await RisingEdge(dut.clk)
        now_request = int(dut.step_req.value)
        done = int(dut.step_done.value)
        risen = now_request & ~request
        for other in range(env.tiles):
            if risen >> other & 1:
                env.check(not done >> other & 1, f"tile {other}: step_req rose in cycle {env.cycle} with "
                                                 f"step_done high")
        if done >> tile & 1:
            log.append(env.cycle)
        request = now_request


@cocotb.test()
async def reset_in_tile_step_recovery(dut):
    """A router reset after step_req of its tile has risen and before the
    tile raises step_done. The tile ends that step on its own and holds
    step_done high for one cycle. The recovery waits for it, with BUSY and
    STEP_DONE clear in every router, and its STEP writes are taken. The
    next step_req rises with step_done low and the run matches the model."""
    env = MeshGridEnv(dut)
    await env.start(step=0x1200)
    plan = await traffic_plan(env)
    env.random_stalls(spike=(0, 60), event=(0, 120), phase=(0, 30))
    tile = env.tile_of(env.mesh_x // 2, env.mesh_y // 2)
    env.set_tiles([tile], phase=255)
    await clean_run(env, plan, steps=2)

    # Quiet at the reset tile, so its step ends with no spike to offer
    since = env.mark()
    expected_model = copy.deepcopy(env.model)
    spikes = plan.spikes(20, most=10, quiet=0.0)
    for step_spikes in spikes:
        step_spikes[tile] = []
    await env.begin_steps(spikes)
    expected = [expected_model.run_step(step_spikes) for step_spikes in spikes]
    done_cycles = []
    watcher = cocotb.start_soon(watch_handshake(env, tile, done_cycles))

    # A phase long enough that the reset lands inside it
    handle = env.tile_models[tile]
    start = env.cycle
    while not (env.tile_state(tile) == TILE_PHASE and int(handle.phase_left.value) >= 16):
        if env.cycle - start > 20000:
            raise AssertionError(f"tile {tile}: no step phase of 16 cycles or more")
        await RisingEdge(dut.clk)

    # Steps that ended while the phase was sought are not the one under reset
    done_cycles.clear()
    step_in_reset = int(handle.tile_step.value)
    steps_before = env.steps_done(tile)
    env.set_tiles([tile], check=False)
    await env.reset_router(tile)
    env.log.info("router %d reset in step %#x of its tile, released in cycle %d", tile, step_in_reset, env.cycle)
    env.check(not done_cycles, f"tile {tile}: step_done high in cycles {done_cycles} before the reset ended")

    # 1 and 2: RUN clear, every step ended
    await env.set_ctrl(run=False)
    await env.wait_for(lambda: env.steps_done(tile) > steps_before, 4000, "the step of the reset router's tile")
    await env.wait_for(lambda: all(env.tile_idle(other) for other in range(env.tiles)), 20000, "tiles idle")
    await env.wait_status(regs.STATUS_BUSY | regs.STATUS_STEP_DONE, False)
    env.collect()
    record = env.step_records[tile][-1]
    env.check(record.step == step_in_reset and record.early_drop,
              f"tile {tile}: last step {record.step:#x} early drop {record.early_drop}, expected step "
              f"{step_in_reset:#x} ended after step_req fell")
    env.check(len(done_cycles) == 1, f"tile {tile}: step_done high in cycles {done_cycles}, expected one cycle")

    # The late step_done meets an idle handshake at the reset router
    error = await env.read(tile, "ERROR")
    count = await env.read(tile, "CNT_ERR_STEP_PROTOCOL")
    env.check(error & regs.ERROR_BITS["STEP_PROTOCOL"] and count == 1,
              f"tile {tile}: ERROR {error:#x} CNT_ERR_STEP_PROTOCOL {count} after the late step_done")

    # 3 to 6: flush, then the STEP writes, which must be taken
    await env.set_ctrl(flush=True)
    await env.wait_status(regs.STATUS_EMPTY, True)
    await env.set_ctrl(flush=False)
    step = env.random.randrange(1 << 16)
    await env.write_step(step)
    for other in range(env.tiles):
        value = await env.read(other, "STEP")
        env.check(value == step, f"tile {other}: STEP {value:#x} after writing {step:#x}")
    await env.load_tile_step(step)
    await env.set_ctrl(tile_en=True)
    await env.clear_counters()
    env.set_tiles([tile], check=True, phase=30)
    env.check_events_partial(expected, since)

    # 7: RUN set by the run that follows
    await clean_run(env, plan, steps=6)
    watcher.kill()
    env.finish()


# ============================================================================
# Neighbour reset in the marker wave
# ============================================================================
async def watch_links(env, links, log):
    """Append (cycle, (tile, port), flit) for every flit sent on links."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        valid = int(dut.link_tx_valid.value)
        sent = [(tile, port) for tile, port in links if valid >> (tile * len(mm.LINKS) + port) & 1]
        if sent:
            flits = int(dut.link_tx_flit.value)
            for tile, port in sent:
                word = flits >> ((tile * len(mm.LINKS) + port) * mm.FLIT_WIDTH) & FLIT_MASK
                log.append((env.cycle, (tile, port), mm.Flit.unpack(word)))


async def step_done_rise(env, tile):
    """Cycle in which step_done of tile is next seen high."""
    while True:
        await RisingEdge(env.dut.clk)
        if int(env.dut.step_done.value) >> tile & 1:
            return env.cycle


def marker_cycle(log, link, step):
    return next((cycle for cycle, where, flit in log if where == link and flit.marker and flit.step == step), None)


def event_ahead_of_marker(log, link, step):
    """Whether an event of step + 1 left on link before marker(step)."""
    for _, where, flit in log:
        if where == link and flit.step == step and flit.marker:
            return False
        if where == link and flit.step == (step + 1) & mm.STEP_MASK and not flit.marker:
            return True
    return False


def check_events_clear_of(env, result, since, lost_tile):
    """Every event of result whose X-first path keeps clear of lost_tile
    arrived, exactly as often as the model says."""
    env.collect()
    for (source, destination), events in result.order.items():
        if lost_tile in {tile for tile, _ in mm.path(source, destination, env.mesh_x)}:
            continue
        arrived = Counter((event.axon, event.tag) for event in env.events[destination][since[0][destination]:]
                          if event.tag == result.step and event.source == source)
        env.check(arrived == Counter(events), f"step {result.step:#x}: {sum(arrived.values())} events from tile "
                                              f"{source} at tile {destination}, model {len(events)}")


async def marker_wave_traffic(env, centre, north):
    """Tables and two steps of spikes around the centre router.

    In the first step the north tile floods the centre tile, so marker(S)
    waits in the centre's north input behind events, while the centre's
    own tile sends to itself for longer. In the second the north tile's row
    neighbours send south through the north tile and the centre, and the
    centre sends north. Two pairs of tiles clear of the north tile trade
    events in the first step."""
    x, y = env.xy(centre)
    tile = env.tile_of
    west, east = tile(x - 1, y + 1), tile(x + 1, y + 1)
    south = tile(x, y - 1)
    lanes = {
        centre: [centre] * 24 + [north] * 6,
        north: [centre] * 16,
        west: [south] * 6,
        east: [south] * 6,
        tile(x - 1, y - 1): [tile(x + 1, y - 1)] * 4,
        tile(x + 1, y): [tile(x - 1, y)] * 4,
    }
    for source, destinations in lanes.items():
        neurons = {neuron: (neuron, 1) for neuron in range(len(destinations))}
        records = {neuron: (1 << destination, source_axon(source, env.random))
                   for neuron, destination in enumerate(destinations)}
        await env.load_tables(source, neurons, records)
    first = {source: list(range(4)) for source in (tile(x - 1, y - 1), tile(x + 1, y))}
    first.update({centre: list(range(24)), north: list(range(16))})
    second = {centre: list(range(24, 30)), west: list(range(6)), east: list(range(6))}
    return [first, second]


@cocotb.test()
async def reset_north_in_marker_wave(dut):
    """The north neighbour of the centre router reset for 4 cycles, swept
    one cycle at a time across the marker wave of step S. Marker(S) is lost
    either from the centre's output register towards the north, and the
    barrier completes with events of S + 1 leaving north later, or from its
    north input, and the barrier stops while events of S + 1 from beyond
    the north tile pass through to the south. Both must occur. After each
    reset no event is duplicated, every event clear of the north tile
    arrives, and the recovery runs steps that match the model."""
    env = MeshGridEnv(dut)
    x, y = env.mesh_x // 2, env.mesh_y // 2
    centre, north = env.tile_of(x, y), env.tile_of(x, y + 1)
    step = env.random.randrange(0x100, 0xFF00)
    up, down = (centre, mm.NORTH), (centre, mm.SOUTH)
    arrival = (north, mm.SOUTH)
    log = []
    watcher = cocotb.start_soon(watch_links(env, (up, down, arrival), log))

    # A clean run gives the cycles of the marker wave after step_done
    await env.start(step=step)
    spikes = await marker_wave_traffic(env, centre, north)
    since = env.mark()
    before = env.link_events()
    rise = cocotb.start_soon(step_done_rise(env, centre))
    run = await env.begin_steps(spikes)
    done = await rise
    results = await env.end_steps(run)
    await check_run(env, results, since, before)
    arrived, left = marker_cycle(log, arrival, step), marker_cycle(log, up, step)
    if arrived is None or left is None:
        raise AssertionError(f"marker({step:#x}) not seen on both sides of the north link in a clean run")
    env.log.info("clean run: step_done of %#x at tile %d in cycle %d, marker(%#x) from the north in cycle %d, "
                 "to the north in cycle %d", step, centre, done, step, arrived, left)

    # Every offset starts from a mesh reset, so that the marker wave runs in
    # the same cycles as in the clean run
    cases = Counter()
    for offset in range(arrived - done - 4, left - done + 4):
        await env.start(step=step)
        log.clear()
        since = env.mark()
        expected_model = copy.deepcopy(env.model)
        rise = cocotb.start_soon(step_done_rise(env, centre))
        await env.begin_steps(spikes)
        expected = [expected_model.run_step(step_spikes) for step_spikes in spikes]
        env.set_tiles([north], check=False)
        await rise
        await env.cycles(offset)
        await env.reset_router(north, mm.MIN_RESET_CYCLES)
        await env.wait_quiet()

        # Which marker was lost, and what the specification says follows
        centre_step = await env.read(centre, "STEP")
        seen = regs.status_field(await env.status(centre), regs.STATUS_SEEN_SHIFT)
        sunk = await env.read(north, "CNT_EVENTS_SUNK")
        outcome = "no event ahead of marker(S)"
        if event_ahead_of_marker(log, up, step):
            outcome = LOST_AT_OUTPUT
            expected_sunk = len(expected[1].order.get((centre, north), []))
            env.check(centre_step == (step + 1) & mm.STEP_MASK,
                      f"offset {offset}: marker({step:#x}) lost towards the north, centre STEP {centre_step:#x}")
            env.check(sunk == expected_sunk, f"offset {offset}: {sunk} events sunk at the north tile after its "
                                             f"reset, model {expected_sunk}")
        elif marker_cycle(log, arrival, step) is not None and event_ahead_of_marker(log, down, step):
            outcome = LOST_AT_INPUT
            env.check(centre_step == step and not seen & 1 << mm.NORTH,
                      f"offset {offset}: marker({step:#x}) lost from the north input, centre STEP {centre_step:#x} "
                      f"SEEN {seen:#04x}")
        cases[outcome] += 1
        env.log.info("offset %d: %s, centre STEP %#x SEEN %#04x, %d events sunk at the north tile",
                     offset, outcome, centre_step, seen, sunk)

        await recover_all(env, env.random.randrange(1 << 16), [north])
        env.check_events_partial(expected, since)
        check_events_clear_of(env, expected[0], since, north)
        since = env.mark()
        before = env.link_events()
        results = await env.run_steps(spikes)
        await check_run(env, results, since, before)

    for outcome, count in sorted(cases.items()):
        env.log.info("%s at %d offsets", outcome, count)
    for outcome in (LOST_AT_OUTPUT, LOST_AT_INPUT):
        env.check(cases[outcome], f"{outcome} at no offset of the sweep")
    watcher.cancel()
    env.finish()
