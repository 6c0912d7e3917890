# ============================================================================
# test_mesh_modes.py : RUN, STOP, TILE_EN and FLUSH in a running mesh
# ============================================================================

import copy

import cocotb

import dv.model.pb_mesh_model as mm
import dv.tb.mesh_regs as regs
from dv.tb.mesh_grid_env import TILE_DONE, TILE_PHASE, TILE_SEND, MeshGridEnv, TrafficPlan

BROADCAST_HEAVY = {"unicast": 1, "multicast": 2, "broadcast": 3}


async def check_run(env, results, since, links):
    env.check_events(results, since)
    env.check_barrier_order(since)
    env.check_spikes_sent(since)
    env.check_link_flits(links, results)
    env.check_contract_clean()
    await env.check_counters()


async def checked_run(env, spikes):
    since = env.mark()
    links = env.link_events()
    results = await env.run_steps(spikes)
    await check_run(env, results, since, links)


async def restart_at_random_step(env):
    step = env.random.randrange(1 << 16)
    await env.write_step(step)
    await env.load_tile_step(step)
    await env.clear_counters()


async def started(env, plan_kinds=None, neurons=32):
    env_plan = TrafficPlan(env, neurons=neurons, longest=4, kinds=plan_kinds)
    await env_plan.load()
    return env_plan


# ============================================================================
# RUN
# ============================================================================
@cocotb.test()
async def modes_run_pause(dut):
    """RUN cleared in every router during a step and again while a barrier
    is in flight. The steps under way finish, nothing starts while RUN is
    clear, and once RUN is set again the run matches the model."""
    env = MeshGridEnv(dut)
    await env.start(step=0x0100)
    plan = await started(env)
    env.random_stalls(spike=(20, 160), event=(20, 160), phase=(5, 60))
    since = env.mark()
    links = env.link_events()
    run = await env.begin_steps(plan.spikes(10, most=12, quiet=0.0))

    await env.cycles(env.random.randint(100, 400))
    await env.wait_tile_state({TILE_PHASE, TILE_SEND})
    await env.set_ctrl(run=False)
    await env.wait_quiet()
    await env.check_held(note="RUN clear during a step")
    await env.set_ctrl(run=True)

    await env.wait_tile_state({TILE_DONE})
    await env.set_ctrl(run=False)
    await env.wait_quiet()
    await env.check_held(note="RUN clear during a barrier")
    await env.set_ctrl(run=True)

    results = await env.end_steps(run)
    await check_run(env, results, since, links)
    env.finish()


# ============================================================================
# STOP
# ============================================================================
@cocotb.test()
async def modes_stop_hold(dut):
    """The mesh stops in front of STOP.STEP with RUN set, holds there, and
    moves on when STOP is written further."""
    env = MeshGridEnv(dut)
    await env.start(step=0xFFFD)
    plan = await started(env)
    env.random_stalls()
    since = env.mark()
    links = env.link_events()
    results = []
    for steps in (3, 1, 5):
        results += await env.run_steps(plan.spikes(steps))
        held = await env.check_held(note=f"STOP at {env.model.step:#x}")
        env.check(all(step == env.model.step for step in held),
                  f"router steps {[hex(step) for step in held]}, STOP at {env.model.step:#x}")
        for tile in range(env.tiles):
            status = await env.status(tile)
            env.check(status & regs.STATUS_ARMED, f"tile {tile}: STATUS {status:#x} not armed at the stop")
    await check_run(env, results, since, links)
    env.finish()


# ============================================================================
# TILE_EN
# ============================================================================
@cocotb.test()
async def modes_tile_disable(dut):
    """TILE_EN cleared at one tile while the mesh is idle: its router steps
    without a handshake and sinks its events. Set again with the tile's step
    written, the tile takes part once more."""
    env = MeshGridEnv(dut)
    await env.start()
    plan = await started(env, BROADCAST_HEAVY)
    env.random_stalls()
    tile = env.random.randrange(env.tiles)
    others = [other for other in range(env.tiles) if other != tile]
    since = env.mark()
    links = env.link_events()

    results = await env.run_steps(plan.spikes(3))
    await env.set_ctrl(run=False)
    await env.set_ctrl([tile], tile_en=False)
    steps_before = env.steps_done(tile)
    env.collect()
    events_before = len(env.events[tile])
    results += await env.run_steps(plan.spikes(4, tiles=others))
    env.collect()
    env.check(env.steps_done(tile) == steps_before, f"tile {tile} ran steps with TILE_EN clear")
    env.check(len(env.events[tile]) == events_before, f"tile {tile} took events with TILE_EN clear")
    env.check(sum(result.sunk[tile] for result in results) > 0, "no event was sunk")
    status = await env.status(tile)
    env.check(not status & regs.STATUS_STEP_TILE_EN, f"tile {tile}: STATUS {status:#x} shows TILE_EN sampled set")

    await env.set_ctrl(run=False)
    await env.set_ctrl([tile], tile_en=True)
    await env.load_tile_step(env.model.step, [tile])
    results += await env.run_steps(plan.spikes(3))
    await check_run(env, results, since, links)
    env.finish()


@cocotb.test()
async def modes_unused_tile(dut):
    """A tile that never takes part holds its event tready low while
    broadcast records reach it. The mesh keeps running and the tile's events
    are sunk and counted."""
    env = MeshGridEnv(dut)
    unused = env.tile_of(env.mesh_x - 1, 0)
    others = [tile for tile in range(env.tiles) if tile != unused]
    await env.start(tile_en=False)
    await env.set_ctrl(others, tile_en=True)
    env.set_tiles([unused], event_block=True)
    plan = await started(env, BROADCAST_HEAVY)
    env.random_stalls(others)
    since = env.mark()
    links = env.link_events()
    results = await env.run_steps(plan.spikes(8, tiles=others))
    sunk = sum(result.sunk[unused] for result in results)
    env.log.info("%d events sunk at tile %d", sunk, unused)
    env.check(sunk > 0, "no event was sunk")
    env.check(env.steps_done(unused) == 0, "the unused tile saw step_req")
    await check_run(env, results, since, links)
    env.finish()


@cocotb.test()
async def modes_tile_en_refused(dut):
    """CTRL writes that change TILE_EN while RUN or BUSY is set are refused
    whole, and so is a STEP write during a step. The step completes and
    every event is delivered."""
    env = MeshGridEnv(dut)
    await env.start()
    plan = await started(env)
    env.random_stalls()
    tile = env.random.randrange(env.tiles)
    env.set_tiles([tile], spike_stall=250)
    since = env.mark()
    links = env.link_events()
    spikes = plan.spikes(4, quiet=0.0)
    spikes[0][tile] = list(range(0, plan.neurons, 4))
    run = await env.begin_steps(spikes)

    # RUN set
    await env.wait_tile_state({TILE_SEND}, tiles=[tile])
    ctrl = env.ctrl[tile]
    await env.write(tile, "CTRL", ctrl ^ regs.CTRL_TILE_EN, error=True)
    await env.write(tile, "CTRL", (ctrl ^ regs.CTRL_TILE_EN) & ~regs.CTRL_RUN, error=True)
    await env.write(tile, "STEP", 0x4321, error=True)
    await env.write(tile, "CTRL", ctrl)
    env.check(await env.read(tile, "CTRL") == ctrl, f"tile {tile}: CTRL changed by a refused write")

    # RUN clear, BUSY set
    await env.set_ctrl([tile], run=False)
    status = await env.status(tile)
    env.check(status & regs.STATUS_BUSY, f"tile {tile}: STATUS {status:#x} not busy in mid-step")
    await env.write(tile, "CTRL", env.ctrl[tile] ^ regs.CTRL_TILE_EN, error=True)
    await env.write(tile, "STEP", 0x4321, error=True)
    env.check(env.tile_state(tile) == TILE_SEND, f"tile {tile}: step ended before the writes")
    await env.set_ctrl([tile], run=True)
    env.set_tiles([tile], spike_stall=0)
    results = await env.end_steps(run)

    # From idle, one write may change TILE_EN and set RUN
    await env.set_ctrl(run=False)
    await env.write_ctrl(tile, ctrl & ~regs.CTRL_TILE_EN & ~regs.CTRL_RUN)
    await env.write_ctrl(tile, ctrl | regs.CTRL_TILE_EN | regs.CTRL_RUN)
    env.check(await env.read(tile, "CTRL") == env.ctrl[tile], f"tile {tile}: CTRL not written")
    results += await env.run_steps(plan.spikes(2))
    await check_run(env, results, since, links)
    env.finish()


# ============================================================================
# FLUSH and recovery
# ============================================================================
@cocotb.test()
async def modes_flush_recovery(dut):
    """The recovery procedure with traffic in flight. What was delivered
    before the flush is a part of the model's events in the model's order,
    nothing but the beat already waiting at the event port reaches a tile
    under FLUSH, and the mesh then runs as the model says from the new
    step."""
    env = MeshGridEnv(dut)
    await env.start()
    plan = await started(env, BROADCAST_HEAVY)
    env.random_stalls(spike=(0, 60), event=(120, 230), phase=(0, 20))
    since = env.mark()
    expected_model = copy.deepcopy(env.model)
    spikes = plan.spikes(12, most=16, quiet=0.0)
    await env.begin_steps(spikes)
    expected = [expected_model.run_step(step_spikes) for step_spikes in spikes]

    await env.cycles(env.random.randint(600, 1500))
    await env.set_ctrl(run=False)
    await env.wait_status(regs.STATUS_BUSY, False)
    await env.wait_for(lambda: all(env.tile_state(tile) == 0 for tile in range(env.tiles)), 20000, "tiles idle")
    flushed = []
    for tile in range(env.tiles):
        await env.set_ctrl([tile], flush=True)
        flushed.append(env.cycle)
    await env.wait_status(regs.STATUS_EMPTY, True)
    env.collect()
    for tile in range(env.tiles):
        late = [event for event in env.events[tile][since[0][tile]:] if event.cycle > flushed[tile] + 2]
        env.check(len(late) <= 1, f"tile {tile}: {len(late)} events after FLUSH, first in cycle "
                                  f"{late[0].cycle if late else 0}, FLUSH set in cycle {flushed[tile]}")
    env.check_events_partial(expected, since)
    await env.set_ctrl(flush=False)
    await restart_at_random_step(env)

    await checked_run(env, plan.spikes(5))
    env.finish()


@cocotb.test()
async def modes_step_mismatch(dut):
    """One router written to another step than the rest. Markers of the
    wrong step are dropped with ERROR.BARRIER_STEP, the barrier of the mesh
    stops after the step under way, and the recovery procedure brings the
    mesh back to a run that matches the model."""
    env = MeshGridEnv(dut)
    await env.start(step=0x0040)
    plan = await started(env)
    env.random_stalls()
    results = await env.run_steps(plan.spikes(2))

    odd = env.random.randrange(env.tiles)
    others = [tile for tile in range(env.tiles) if tile != odd]
    await env.set_ctrl(run=False)
    await env.write(odd, "STEP", env.model.step + 5)
    env.log.info("tile %d written to step %#x, the others at %#x", odd, env.model.step + 5, env.model.step)
    env.set_tiles([odd], check=False)
    since = env.mark()
    expected_model = copy.deepcopy(env.model)
    spikes = plan.spikes(3, tiles=others, quiet=0.0)
    run = await env.begin_steps(spikes)
    expected = [expected_model.run_step(step_spikes) for step_spikes in spikes]
    await env.wait_quiet(600)

    stuck = [tile for tile in others if env.steps_done(tile) - run.marks[tile] > 1]
    env.check(not stuck, f"tiles {stuck} passed the barrier of a step whose markers were dropped")
    error = await env.read(odd, "ERROR")
    env.check(error & regs.ERROR_BITS["BARRIER_STEP"], f"tile {odd}: ERROR {error:#x} without BARRIER_STEP")

    await env.recover(env.random.randrange(1 << 16))
    await env.clear_counters()
    env.set_tiles([odd], check=True)
    env.check_events_partial(expected, since)
    await checked_run(env, plan.spikes(3))
    env.finish()


# ============================================================================
# Barrier with one router held
# ============================================================================
def local_sent(status):
    return regs.status_field(status, regs.STATUS_SENT_SHIFT) >> mm.LOCAL & 1


@cocotb.test()
async def modes_barrier_once_with_run_held(dut):
    """No spikes. Every tile ends step S, and the corner router then keeps
    RUN clear from the completion of its barrier of S while the others go
    on into S + 1. No other router completes S + 1 without the corner's
    marker: CNT_BARRIERS rises by exactly one, the local output has not
    sent and STEP stays at S + 1. With RUN set again at the corner the mesh
    completes S + 1 once."""
    env = MeshGridEnv(dut)
    first = 0x0300
    await env.start(step=first)
    env.random_stalls(spike=(0, 0), event=(0, 60), phase=(0, 40))
    corner = env.tile_of(0, 0)
    others = [tile for tile in range(env.tiles) if tile != corner]
    beside = [env.tile_of(1, 0), env.tile_of(0, 1)]
    since = env.mark()
    links = env.link_events()
    marks = [env.steps_done(tile) for tile in range(env.tiles)]

    # The corner stops in front of S + 1, the others in front of S + 2
    await env.write_stop(first + 1, tiles=[corner])
    await env.write_stop(first + 2, tiles=others)
    await env.set_ctrl(run=True)
    await env.wait_for(lambda: env.steps_done(corner) > marks[corner], 4000, "step S at the corner tile")
    start = env.cycle
    while await env.read(corner, "STEP") != first + 1:
        if env.cycle - start > 4000:
            await env.diagnose()
            raise AssertionError("the corner router did not complete the barrier of S")
    await env.set_ctrl([corner], run=False)

    # The others run S + 1 and must stop in its barrier
    await env.wait_for(lambda: all(env.steps_done(tile) - marks[tile] >= 2 for tile in others), 6000,
                       "step S + 1 at every other tile")
    for note, hold in (("at the hold", 400), ("later in the hold", 1200)):
        await env.cycles(hold)
        for tile in range(env.tiles):
            step = await env.read(tile, "STEP")
            barriers = await env.read(tile, "CNT_BARRIERS")
            status = await env.status(tile)
            env.check(step == first + 1, f"{note}: tile {tile} STEP {step:#x}, expected {first + 1:#x}")
            env.check(barriers == 1, f"{note}: tile {tile} CNT_BARRIERS {barriers}, expected 1")
            if tile in beside:
                env.check(not local_sent(status), f"{note}: tile {tile} STATUS {status:#x} shows the local "
                                                  f"output sent")
                env.check(not status & (regs.STATUS_ARMED | regs.STATUS_BUSY),
                          f"{note}: tile {tile} STATUS {status:#x}, expected step S + 1 started and ended")
        env.check(env.steps_done(corner) - marks[corner] == 1, f"{note}: the corner tile left step S")

    # RUN again at the corner, the mesh stops in front of S + 2
    await env.write_stop(first + 2, tiles=[corner])
    await env.set_ctrl([corner], run=True)
    await env.wait_stopped(first + 2, marks, 2)
    results = [env.model.run_step({}), env.model.run_step({})]
    env.collect()
    for tile in range(env.tiles):
        ran = [record.step for record in env.step_records[tile][since[1][tile]:]]
        env.check(ran == [first, first + 1], f"tile {tile}: steps {[hex(step) for step in ran]}")
    await check_run(env, results, since, links)
    env.finish()


# ============================================================================
# Recovery order
# ============================================================================
async def wait_steps_ended(env, limit=20000):
    """RUN clear everywhere: every handshake idle, STATUS.STEP_DONE low and
    every tile model idle."""
    await env.wait_for(lambda: all(env.tile_idle(tile) for tile in range(env.tiles)), limit, "tiles idle")
    await env.wait_status(regs.STATUS_BUSY | regs.STATUS_STEP_DONE, False, limit=limit)


@cocotb.test()
async def modes_recovery_order(dut):
    """Recovery from a run stopped while its marker wave is in flight.
    FLUSH is cleared in every router once EMPTY is set in all of them, and
    only then is STEP written and RUN set. The barrier then completes in
    every router and the run matches the model."""
    env = MeshGridEnv(dut)
    await env.start(step=0x7FFE)
    plan = await started(env, BROADCAST_HEAVY)
    env.random_stalls(spike=(0, 60), event=(60, 200), phase=(0, 30))
    since = env.mark()
    expected_model = copy.deepcopy(env.model)
    spikes = plan.spikes(10, most=14, quiet=0.0)
    await env.begin_steps(spikes)
    expected = [expected_model.run_step(step_spikes) for step_spikes in spikes]

    # Stop with a barrier in flight
    await env.cycles(env.random.randint(200, 600))
    await env.wait_tile_state({TILE_DONE})
    await env.set_ctrl(run=False)
    await wait_steps_ended(env)
    await env.set_ctrl(flush=True)
    await env.wait_status(regs.STATUS_EMPTY, True)
    env.check_events_partial(expected, since)

    # Every FLUSH clear before the first STEP write
    await env.set_ctrl(flush=False)
    for tile in range(env.tiles):
        ctrl = await env.read(tile, "CTRL")
        env.check(ctrl == regs.CTRL_TILE_EN, f"tile {tile}: CTRL {ctrl:#x} before the STEP writes")
    await restart_at_random_step(env)

    since = env.mark()
    links = env.link_events()
    steps = 6
    results = await env.run_steps(plan.spikes(steps))
    for tile in range(env.tiles):
        barriers = await env.read(tile, "CNT_BARRIERS")
        env.check(barriers == steps, f"tile {tile}: CNT_BARRIERS {barriers} after {steps} steps")
    await check_run(env, results, since, links)
    env.finish()


@cocotb.test()
async def modes_run_into_flush(dut):
    """RUN set again while one router still has FLUSH set, against the
    recovery order. The markers that reach the flushed router are dropped,
    so no router completes the barrier, and the mesh holds until the
    recovery procedure is run in the right order."""
    env = MeshGridEnv(dut)
    first = 0x0020
    await env.start(step=first)
    plan = await started(env)
    env.random_stalls(spike=(0, 0), event=(0, 60), phase=(0, 30))
    flushed = env.tile_of(1, 0)
    others = [tile for tile in range(env.tiles) if tile != flushed]
    links = len(env.model.routers[flushed].live_links)

    # Recovery with the flushed router left behind
    await env.set_ctrl(flush=True)
    await env.wait_status(regs.STATUS_EMPTY, True)
    await env.set_ctrl(others, flush=False)
    await env.write_step(first)
    await env.load_tile_step(first)
    marks = [env.steps_done(tile) for tile in range(env.tiles)]
    await env.write_stop(first + 1)
    await env.set_ctrl(others, run=True)
    await env.wait_for(lambda: all(env.steps_done(tile) > marks[tile] for tile in others), 6000,
                       "step S at every other tile")
    await env.cycles(400)
    dropped = await env.read(flushed, "CNT_DROPPED")
    env.check(dropped == links, f"tile {flushed}: CNT_DROPPED {dropped} under FLUSH, {links} markers expected")

    # FLUSH cleared late and RUN set, the barrier stays stopped
    await env.set_ctrl([flushed], flush=False)
    await env.set_ctrl([flushed], run=True)
    await env.wait_for(lambda: env.steps_done(flushed) > marks[flushed], 6000, "step S at the late tile")
    await env.cycles(800)
    for tile in range(env.tiles):
        step = await env.read(tile, "STEP")
        barriers = await env.read(tile, "CNT_BARRIERS")
        env.check(step == first and barriers == 0,
                  f"tile {tile}: STEP {step:#x} CNT_BARRIERS {barriers} with markers lost in a flush")

    # Recovery in the right order, then a run from the model
    await env.set_ctrl(run=False)
    await wait_steps_ended(env)
    await env.recover(first + 0x10)
    await env.clear_counters()
    await checked_run(env, plan.spikes(4))
    env.finish()


# ============================================================================
# A beat left waiting at a tile
# ============================================================================
def few_events(env, source, target, neurons):
    """A neuron of source that sends target two or three events, else the
    first that sends it any."""
    fallback = None
    for neuron in range(neurons):
        probe = copy.deepcopy(env.model)
        count = len(probe.run_step({source: [neuron]}).order.get((source, target), []))
        if 2 <= count <= 3:
            return [neuron]
        if count and fallback is None:
            fallback = [neuron]
    if fallback is None:
        raise AssertionError(f"no neuron of tile {source} reaches tile {target}")
    return fallback


async def hold_beat(env, plan, target, later_steps=0, few=False):
    """Step S with the target's tready held low and one other tile spiking,
    then later_steps steps of every tile but the target. Returns the run,
    its spikes and the model's result of S once the mesh stands with the
    target's first event of S waiting."""
    others = [tile for tile in range(env.tiles) if tile != target]
    source = env.random.choice(others)
    neurons = few_events(env, source, target, plan.neurons) if few else list(range(plan.neurons))
    spikes = [{source: neurons}] + plan.spikes(later_steps, tiles=others)
    env.set_tile_ready(target, False)
    run = await env.begin_steps(spikes)
    first = env.model.run_step(spikes[0])
    env.check(first.held == {target}, f"model holds tiles {sorted(first.held)}, tile {target} expected")
    env.log.info("tile %d: %d events from tile %d in step %#x, first %s kept waiting", target,
                 len(first.order.get((source, target), [])), source, first.step, first.waiting.get(target))

    # The target stays at S and no router passes S + 1
    await env.wait_status(regs.STATUS_EVT_WAITING, True, tiles=[target])
    await env.wait_quiet(600)
    steps = await env.read_all("STEP")
    env.check(steps[target] == run.start_step, f"tile {target}: STEP {steps[target]:#x} with its beat waiting")
    ahead = [tile for tile in others if (steps[tile] - run.start_step) & mm.STEP_MASK > 1]
    env.check(not ahead, f"tiles {ahead} passed step {run.start_step + 1:#x} while tile {target} holds step S")
    await check_beat(env, target, first.waiting.get(target), empty=False, note="tready low, TILE_EN set")
    return run, spikes, first


async def check_beat(env, target, event, empty, note):
    """The target's waiting beat on its port and in STATUS."""
    valid, data = env.event_port(target)
    expected = mm.event_beat(*event) if event else None
    env.check(valid and data == expected, f"{note}: tile {target} event port tvalid {valid} tdata {data:#010x}, "
                                          f"model beat {expected}")
    status = await env.status(target)
    env.check(status & regs.STATUS_EVT_WAITING, f"{note}: tile {target} STATUS {status:#x} without EVT_WAITING")
    env.check(bool(status & regs.STATUS_EMPTY) == empty,
              f"{note}: tile {target} STATUS {status:#x}, EMPTY {int(empty)} expected")


async def release_beat(env, target, note):
    """Raise the target's tready and check what it takes against the model."""
    env.collect()
    before = len(env.events[target])
    taken = env.set_tile_ready(target, True)
    await env.wait_for(lambda: env.collect() or len(env.events[target]) >= before + len(taken), 4000,
                       f"{note}: beat taken at tile {target}", poll=8)
    await env.cycles(64)
    env.collect()
    beats = [mm.event_beat(event.axon, event.tag) for event in env.events[target][before:]]
    expected = [mm.event_beat(*event) for event in taken]
    env.check(beats == expected, f"{note}: tile {target} took {[hex(beat) for beat in beats]}, model "
                                 f"{[hex(beat) for beat in expected]}")
    status = await env.status(target)
    env.check(not status & regs.STATUS_EVT_WAITING, f"{note}: tile {target} STATUS {status:#x} still waiting")


async def disable_held_tile(env, target):
    """RUN clear, then TILE_EN clear at the target once its handshake is
    idle, then RUN set again."""
    await env.set_ctrl(run=False)
    await env.wait_status(regs.STATUS_BUSY, False, tiles=[target])
    await env.set_ctrl([target], tile_en=False)
    await env.set_ctrl(run=True)


@cocotb.test()
async def modes_tile_disable_beat_waiting(dut):
    """A tile holds tready low with a beat waiting and the barrier of S
    stopped behind it. TILE_EN is cleared at that tile: the events behind
    the beat are sunk, the mesh runs on for four steps, and the beat stays
    offered unchanged. The tile then takes it, and once enabled again takes
    part in a run that matches the model."""
    env = MeshGridEnv(dut)
    await env.start(step=0x0200)
    plan = await started(env, BROADCAST_HEAVY)
    target = env.tile_of(1, 1)
    others = [tile for tile in range(env.tiles) if tile != target]
    env.random_stalls(others)
    since = env.mark()
    links = env.link_events()
    run, spikes, first = await hold_beat(env, plan, target, later_steps=4)

    await disable_held_tile(env, target)
    await env.wait_stopped(run.end_step, run.marks, len(spikes))
    results = [first] + [env.model.run_step(step_spikes) for step_spikes in spikes[1:]]
    await check_beat(env, target, first.waiting[target], empty=True, note="TILE_EN clear, run stopped")
    sunk = env.model.routers[target].read_counter("CNT_EVENTS_SUNK")
    env.log.info("tile %d: %d events sunk around the waiting beat", target, sunk)
    env.check(sunk > 0, f"tile {target}: no event sunk")
    env.check_events(results, since, tiles=others)
    env.check_barrier_order(since)
    env.check_spikes_sent(since)
    env.check_link_flits(links, results)
    env.check_contract_clean()
    await env.check_counters()

    await release_beat(env, target, "TILE_EN clear")
    await env.check_counters()

    # Enabled again, from the router's step
    await env.set_ctrl(run=False)
    await env.set_ctrl([target], tile_en=True)
    await env.load_tile_step(env.model.step, [target])
    await checked_run(env, plan.spikes(3))
    env.finish()


@cocotb.test()
async def modes_flush_beat_waiting(dut):
    """FLUSH set in every router while a tile holds tready low with a beat
    waiting. The beat stays offered and that router does not show EMPTY
    until the tile takes it. The recovery then completes and the mesh runs
    as the model says."""
    env = MeshGridEnv(dut)
    await env.start(step=0x1FF0)
    plan = await started(env, BROADCAST_HEAVY)
    target = env.tile_of(env.mesh_x - 1, env.mesh_y - 1)
    others = [tile for tile in range(env.tiles) if tile != target]
    env.random_stalls(others)
    since = env.mark()
    run, spikes, first = await hold_beat(env, plan, target, few=True)

    # Recovery up to EMPTY, which the waiting beat holds back at the target
    await env.set_ctrl(run=False)
    await wait_steps_ended(env)
    await env.set_ctrl(flush=True)
    await env.wait_status(regs.STATUS_EMPTY, True, tiles=others)
    await env.cycles(300)
    await check_beat(env, target, first.waiting[target], empty=False, note="FLUSH set")
    env.check_events([first], since, tiles=others)

    await release_beat(env, target, "FLUSH set")
    await env.wait_status(regs.STATUS_EMPTY, True, tiles=[target], limit=2000)
    for name in ("CNT_EVENTS_EJECTED", "CNT_EVENTS_SUNK"):
        value = await env.read(target, name)
        expected = env.model.routers[target].read_counter(name)
        env.check(value == expected, f"tile {target}: {name} reads {value} after the flush, model {expected}")

    await env.set_ctrl(flush=False)
    await restart_at_random_step(env)
    await checked_run(env, plan.spikes(4))
    env.finish()


@cocotb.test()
async def modes_blocked_tile_disabled(dut):
    """A tile whose tready never rises again, with a beat waiting and
    TILE_EN cleared. The mesh runs ten barriers without it, its events
    are sunk and counted, and the beat stays offered until its router is
    reset. The mesh is then recovered and runs as the model says."""
    env = MeshGridEnv(dut)
    await env.start(step=0xFFFB)
    plan = await started(env, BROADCAST_HEAVY)
    target = env.tile_of(0, env.mesh_y // 2)
    others = [tile for tile in range(env.tiles) if tile != target]
    env.random_stalls(others)
    since = env.mark()
    links = env.link_events()
    run, spikes, first = await hold_beat(env, plan, target, later_steps=3, few=True)
    waiting = first.waiting[target]

    await disable_held_tile(env, target)
    await env.wait_stopped(run.end_step, run.marks, len(spikes))
    results = [first] + [env.model.run_step(step_spikes) for step_spikes in spikes[1:]]
    await check_beat(env, target, waiting, empty=True, note="TILE_EN clear")
    for batch in range(2):
        results += await env.run_steps(plan.spikes(3, tiles=others))
        await check_beat(env, target, waiting, empty=True, note=f"TILE_EN clear, run {batch + 1}")
    sunk = env.model.routers[target].read_counter("CNT_EVENTS_SUNK")
    env.log.info("tile %d: %d events sunk over %d steps", target, sunk, len(results))
    env.check(sunk > 0, f"tile {target}: no event sunk")
    env.collect()
    env.check(len(env.events[target]) == since[0][target], f"tile {target} took an event with tready low")
    env.check_events(results, since, tiles=others)
    env.check_barrier_order(since)
    env.check_spikes_sent(since)
    env.check_link_flits(links, results)
    env.check_contract_clean()
    await env.check_counters()

    # Only the router's reset ends the offer
    await env.reset_router(target)
    await env.cycles(4)
    valid, _ = env.event_port(target)
    status = await env.status(target)
    env.check(not valid and not status & regs.STATUS_EVT_WAITING,
              f"tile {target}: tvalid {valid} STATUS {status:#x} after its router's reset")

    await env.recover(env.random.randrange(1 << 16))
    await env.clear_counters()
    await checked_run(env, plan.spikes(3, tiles=others))
    env.finish()
