# ============================================================================
# test_plast_errors.py : plasticity engine error cases, directed
# ============================================================================

from types import SimpleNamespace

import cocotb
from cocotb.triggers import RisingEdge

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import Rule
from dv.tb import plast_regs as regs
from dv.tb.plast_checks import (
    SYN_ADDR,
    DoneWatch,
    activity,
    check_port_reset,
    conservation,
    expect_reg,
    expected_outcome,
    hit,
    new_slot,
    old_slots,
    predicted_updates,
    prepare,
    report,
    reset_port,
    tally,
    taps_idle,
    wait_phase,
    wait_until,
)
from dv.tb.plast_env import PlastEnv
from dv.tb.ports import level, now_cycle

RULE = Rule(dx=200, xi=40, dy=190, yi=60, de=3900, ap=90, am=70, lr_shift=5, wmin=-90, wmax=90)
MASK = plm.STEP_MASK
POINTS = ("plast.error_case",)
NO_STEP = SimpleNamespace(taken_cycle=None, done_cycle=None)


async def check_all(env, note, rows=None):
    await env.wait_writer_idle()
    await env.check_counters()
    await env.check_errors()
    await env.check_state(rows)
    env.log.info("%s: checked at cycle %d", note, env.cycle)


def stop_generators(env):
    env.pre.generator = None
    env.post.generator = None


def beats_since(env, marks):
    return env.pre.log[marks[0]:], env.post.log[marks[1]:]


def marks(env):
    return len(env.pre.log), len(env.post.log)


def check_outcomes(env, beats, step, record, note):
    """Every beat against the handshake table, independent of the model."""
    outcomes = []
    bad = 0
    for beat in beats:
        want = expected_outcome(beat.tag, step, record, beat.cycle)
        outcomes.append(want)
        if beat.outcome != want:
            bad += 1
            if bad <= 4:
                env.fail(f"{note}: beat tag {beat.tag:#06x} in cycle {beat.cycle} judged {beat.outcome}, "
                         f"{want} expected (request {record.taken_cycle}, done {record.done_cycle})")
    return tally(outcomes)


async def check_error_counts(env, totals, note):
    await expect_reg(env, "CNT_ERR_LATE", totals[plm.LATE], note)
    await expect_reg(env, "CNT_ERR_OUT_OF_WINDOW", totals[plm.OUT_OF_WINDOW], note)
    recorded = await env.read_reg("CNT_PRE") + await env.read_reg("CNT_POST")
    env.check(recorded == totals[plm.RECORDED], f"{note}: CNT_PRE + CNT_POST {recorded}, "
                                                f"{totals[plm.RECORDED]} recorded")


def add(totals, counts):
    for name, value in counts.items():
        totals[name] += value


# ============================================================================
# Late beats
# ============================================================================
@cocotb.test()
async def late_beats_around_request(dut):
    """Beats of one fixed tag in each cycle on both taps from before the
    request to after step_done has fallen. Each beat is judged by its
    handshake cycle: tag P is recorded up to the request cycle, late after
    it and out of window once N has moved on."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=300, modulator=30)
    totals = tally([])

    for pre_kind, post_kind in (("P", "P"), ("P", "N"), ("N", "P")):
        step = env.model.step
        tags = {"P": (step - 1) & MASK, "N": step}
        pre_tag, post_tag = tags[pre_kind], tags[post_kind]
        start = marks(env)
        env.pre.generator = lambda cycle, n, tag=pre_tag: (rng.choice(pool.axons), tag)
        env.post.generator = lambda cycle, n, tag=post_tag: (rng.choice(pool.neurons), tag)
        await env.wait_cycles(rng.randint(4, 30))
        record = await env.step(drop=rng.randint(0, 6))
        await env.wait_cycles(rng.randint(2, 8))
        stop_generators(env)
        await taps_idle(env)

        note = f"pre tag {pre_kind}, post tag {post_kind}, step {step:#06x}"
        pre_beats, post_beats = beats_since(env, start)
        counts = check_outcomes(env, pre_beats + post_beats, step, record, note)
        add(totals, counts)
        env.check(counts[plm.LATE] > 0, f"{note}: no late beat")
        late_cycles = {beat.cycle for beat in pre_beats if beat.outcome == plm.LATE}
        if any(beat.outcome == plm.LATE and beat.cycle in late_cycles for beat in post_beats):
            hit("plast.error_case", "late_both_taps")
        if any(beat.outcome == plm.LATE for beat in pre_beats):
            hit("plast.error_case", "late_pre")
        if any(beat.outcome == plm.LATE for beat in post_beats):
            hit("plast.error_case", "late_post")
        if any(beat.outcome == plm.LATE and beat.cycle > record.taken_cycle + 2 for beat in pre_beats + post_beats):
            hit("plast.error_case", "late_after_drain")
        if any(beat.cycle == record.taken_cycle and beat.tag == tags["P"] for beat in pre_beats + post_beats):
            hit("plast.error_case", "p_in_request_cycle")
        if any(beat.cycle >= record.done_cycle and beat.tag == tags["P"] for beat in pre_beats + post_beats):
            hit("plast.error_case", "old_p_after_done")

        await env.wait_writer_idle()
        await check_error_counts(env, totals, note)
        await check_all(env, note)

        # The sticky flag clears on a write of one, and only that flag
        await env.clear_errors(regs.ERROR_BITS["LATE"])
        await env.check_errors()
        await env.clear_errors(0)
        await env.check_errors()
    report(env, POINTS)


# ============================================================================
# Out-of-window beats
# ============================================================================
def odd_tags(step):
    return [(step + 1) & MASK, (step + 2) & MASK, (step - 2) & MASK, step ^ 0x8000, (step + 0x7FFF) & MASK,
            (step - 0x100) & MASK]


@cocotb.test()
async def out_of_window_beats(dut):
    """Tags other than N and P while idle, during a step and with ENABLE
    clear, with random bits in the reserved fields of every beat."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=200, modulator=-20)
    await env.write_step(0x7FFF)
    env.pre.reserved_noise = True
    env.post.reserved_noise = True
    hit("plast.error_case", "reserved_bits_ignored")
    totals = tally([])

    # Idle: N and P recorded, the rest out of window
    step = env.model.step
    tags = odd_tags(step) + [step, (step - 1) & MASK]
    start = marks(env)
    env.pre.send([(rng.choice(pool.axons), rng.choice(tags)) for _ in range(60)])
    env.post.send([(rng.choice(pool.neurons), rng.choice(tags)) for _ in range(60)])
    await taps_idle(env)
    pre_beats, post_beats = beats_since(env, start)
    add(totals, check_outcomes(env, pre_beats + post_beats, step, NO_STEP, "idle"))
    await check_error_counts(env, totals, "odd tags while idle")
    hit("plast.error_case", "out_of_window_while_idle")

    # In a step
    start = marks(env)
    env.pre.generator = lambda cycle, n: (rng.choice(pool.axons), rng.choice(odd_tags(n) + [n]))
    env.post.generator = lambda cycle, n: (rng.choice(pool.neurons), rng.choice(odd_tags(n) + [n]))
    record = await env.step()
    stop_generators(env)
    await taps_idle(env)
    pre_beats, post_beats = beats_since(env, start)
    add(totals, check_outcomes(env, pre_beats + post_beats, step, record, "odd tags in a step"))
    await check_all(env, "odd tags in a step")
    await check_error_counts(env, totals, "odd tags in a step")
    for beat in pre_beats + post_beats:
        if beat.outcome == plm.OUT_OF_WINDOW:
            offset = (beat.tag - step) & MASK
            hit("plast.error_case", "out_of_window_ahead" if offset < 0x100 else
                "out_of_window_behind" if offset > 0xFF00 else "out_of_window_far")

    # ENABLE clear: beats ignored, nothing counts
    await env.set_ctrl(enable=False, learn=True)
    before = {name: await env.read_reg(name) for name in ("CNT_PRE", "CNT_POST", "CNT_ERR_LATE",
                                                             "CNT_ERR_OUT_OF_WINDOW")}
    step = env.model.step
    start = marks(env)
    tags = odd_tags(step) + [step, (step - 1) & MASK]
    env.pre.send([(rng.choice(pool.axons), rng.choice(tags)) for _ in range(40)])
    env.post.send([(rng.choice(pool.neurons), rng.choice(tags)) for _ in range(40)])
    await taps_idle(env)
    pre_beats, post_beats = beats_since(env, start)
    env.check(all(beat.outcome == plm.IGNORED for beat in pre_beats + post_beats), "a beat counted with ENABLE clear")
    for name, value in before.items():
        await expect_reg(env, name, value, "beats with ENABLE clear")
    hit("plast.error_case", "ignored_while_disabled")

    # The activity of a normal step afterwards is exact
    await env.set_ctrl(enable=True, learn=True)
    activity(env, pool, kinds=("N", "P"))
    await taps_idle(env)
    await env.run_step()
    activity(env, pool, kinds=("N",))
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "steps after the odd tags")
    report(env, POINTS)


# ============================================================================
# Handshake broken by the controller
# ============================================================================
async def one_cycle_done(env, note):
    """Wait for step_done and check that it is high for one cycle only."""
    dut = env.dut
    await env.barrier.wait_done(1)
    high = 1
    while True:
        await RisingEdge(dut.clk)
        if level(dut.step_done) != 1:
            break
        high += 1
        if high > 8:
            break
    env.check(high == 1, f"{note}: step_done high for {high} cycles after an early drop")
    await env.barrier.wait_done(0, 8)


async def early_drop(env, note, hold=0, phase=None):
    """step_req falls hold cycles after the request cycle, or once STATUS
    shows phase. The drop is early when step_done is still low at the edge
    that first samples step_req low."""
    dut = env.dut
    step = env.model.step
    await RisingEdge(dut.clk)
    record = env.barrier.raise_request()
    await RisingEdge(dut.clk)
    if phase is not None:
        await wait_phase(env, phase)
    else:
        await env.wait_cycles(hold)
    env.barrier.drop_request()
    await RisingEdge(dut.clk)
    if level(dut.step_done) == 1:
        env.fail(f"{note}: step_done was high when step_req first read low, the drop was not early")
        await env.barrier.wait_done(0, 8)
        return record
    env.model.error("STEP_PROTOCOL")
    await one_cycle_done(env, note)
    env.check(env.model.step == (step + 1) & MASK, f"{note}: the step did not complete")
    await expect_reg(env, "CNT_ERR_STEP_PROTOCOL", env.model.counters["CNT_ERR_STEP_PROTOCOL"], note)
    return record


@cocotb.test()
async def step_protocol_early_drop(dut):
    """step_req falls in the drain, the sweep and the trace pass, and in a
    step with ENABLE clear. Each step completes with step_done high for one
    cycle."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=1500, modulator=25)
    for name, hold, phase in (("protocol_drop_in_drain", 0, None), ("protocol_drop_in_sweep", 400, None),
                              ("protocol_drop_in_trace", 0, regs.PHASE_TRACE)):
        activity(env, pool)
        await taps_idle(env)
        await early_drop(env, name, hold, phase)
        hit("plast.error_case", name)
        await check_all(env, name)

    await env.set_ctrl(enable=False, learn=True)
    await early_drop(env, "disabled step, drop after the request cycle", 0)
    hit("plast.error_case", "protocol_drop_disabled")
    await env.set_ctrl(enable=True, learn=True)
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "step after the early drops")
    await env.clear_errors(regs.ERROR_BITS["STEP_PROTOCOL"])
    await env.check_errors()
    report(env, POINTS)


@cocotb.test()
async def step_protocol_waiting_request(dut):
    """step_req falls while its request waits for CLEAR, and while
    back-to-back CTRL writes hold it. No step runs."""
    env = PlastEnv(dut)
    dut = env.dut
    pool = await prepare(env, RULE, count=400, modulator=40)
    ctrl = regs.CTRL_ENABLE | regs.CTRL_LEARN
    watch = DoneWatch(env)
    cocotb.start_soon(watch.run())

    # Waiting for CLEAR
    step = env.model.step
    await env.write_reg("CTRL", ctrl | regs.CTRL_CLEAR)
    env.barrier.raise_request()
    await env.wait_cycles(200)
    status = await env.read_reg("STATUS")
    env.check(status & regs.STATUS_CLEARING and not status & regs.STATUS_STEPPING,
              f"STATUS {status:#x} with a request waiting for CLEAR")
    env.barrier.drop_request()
    env.model.error("STEP_PROTOCOL")
    await env.wait_status(regs.STATUS_CLEARING, False)
    env.clearing = False
    await env.wait_cycles(60)
    env.check(not watch.high, f"step_done high in cycles {watch.high[:4]} for a request never taken")
    await expect_reg(env, "STEP", step, "request dropped while CLEAR ran")
    await env.check_counters()
    await env.check_errors()
    hit("plast.error_case", "protocol_drop_waiting_clear")

    # Held by back-to-back CTRL writes
    async def hold_writes(count):
        for _ in range(count):
            await env.apb.write(regs.CTRL, ctrl)

    writes = cocotb.start_soon(hold_writes(40))
    await env.wait_cycles(6)
    env.barrier.raise_request()
    await env.wait_cycles(30)
    env.barrier.drop_request()
    env.model.error("STEP_PROTOCOL")
    await writes
    await env.wait_cycles(60)
    env.check(not watch.high, f"step_done high in cycles {watch.high[:4]} for a request held by APB")
    await expect_reg(env, "STEP", step, "request dropped while APB held it")
    await env.check_counters()
    await env.check_errors()
    hit("plast.error_case", "protocol_drop_waiting_apb")

    # A normal step afterwards
    watch.running = False
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "step after the dropped requests")
    report(env, POINTS)


async def rise_in_done_cycle(env, length, note):
    """Early drop after the request cycle, then step_req rises again so that
    it is first sampled high in the one cycle of step_done, length cycles
    after the request. Returns the watch."""
    dut = env.dut
    watch = DoneWatch(env)
    cocotb.start_soon(watch.run())
    await RisingEdge(dut.clk)
    record = env.barrier.raise_request()
    await RisingEdge(dut.clk)
    env.barrier.drop_request()
    env.model.error("STEP_PROTOCOL")
    for _ in range(length - 1):
        await RisingEdge(dut.clk)
    dut.step_req.value = 1
    env.barrier.request = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    env.check(record.taken_cycle == record.raised_cycle, f"{note}: request taken in cycle {record.taken_cycle}, "
                                                        f"raised in {record.raised_cycle}")
    placed = record.done_cycle is not None and watch.rise_while_high == [record.done_cycle]
    env.check(placed, f"{note}: step_done high in {watch.high}, step_req rose with it high in "
                      f"{watch.rise_while_high}, the rise was to fall in the done cycle {record.done_cycle}")
    if placed:
        env.model.error("STEP_PROTOCOL")
    watch.running = False
    return record


async def measure_early_drop(env):
    """Request cycle to step_done of a step dropped right after its request."""
    dut = env.dut
    await RisingEdge(dut.clk)
    record = env.barrier.raise_request()
    await RisingEdge(dut.clk)
    env.barrier.drop_request()
    env.model.error("STEP_PROTOCOL")
    await one_cycle_done(env, "early drop to measure")
    return record.done_cycle - record.taken_cycle


async def second_request(env, first, note):
    """The step_req still high after the one-cycle step_done is a request."""
    start = env.cycle
    while len(env.barrier.records) == 0 or env.barrier.current is first or env.barrier.current.done_cycle is None:
        await RisingEdge(env.dut.clk)
        if env.cycle - start > 20000:
            raise AssertionError(f"{note}: no second step after the rise in the done cycle")
    second = env.barrier.current
    env.check(second.taken_cycle == first.done_cycle + 1,
              f"{note}: second request taken in cycle {second.taken_cycle}, step_done fell in {first.done_cycle + 1}")
    env.barrier.drop_request()
    await env.barrier.wait_done(0, 8)


@cocotb.test()
async def step_protocol_rise_while_done(dut):
    """step_req rises in the single cycle of step_done after an early drop.
    The rise is an error and is ignored, and the request still high once
    step_done has fallen runs a second step. Done with ENABLE clear and with
    PLASTIC_COUNT 0, whose step lengths are fixed, so the rise can be placed
    from a measured step."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=0, modulator=0)
    for enable in (False, True):
        note = f"ENABLE {int(enable)}"
        await env.set_ctrl(enable=enable, learn=True)
        length = await measure_early_drop(env)
        env.log.info("%s: early-dropped step takes %d cycles", note, length)
        env.check(length >= 2, f"{note}: step_done {length} cycles after the request")
        await env.wait_cycles(10)
        first = await rise_in_done_cycle(env, length, note)
        await second_request(env, first, note)
        hit("plast.error_case", "protocol_rise_while_done")
        await env.wait_cycles(10)
        await env.check_counters()
        await env.check_errors()
        await expect_reg(env, "STEP", env.model.step, note)
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "step after the rises")
    report(env, POINTS)


# ============================================================================
# AXI4 error responses
# ============================================================================
def check_slots(env, updates, old, unchanged, note):
    """Slots of the updates in unchanged keep their old value, the others
    hold the new slot computed from the old one."""
    bad = 0
    for update in updates:
        seen = env.memory.slot(update.address)
        want = old[update.address] if update.address in unchanged else new_slot(old, update)
        if seen != want:
            bad += 1
            if bad <= 6:
                env.fail(f"{note}: slot {update.address:#010x} (index {update.index}, delta {update.delta}) holds "
                         f"{seen:#010x}, expected {want:#010x}")
    return bad


@cocotb.test()
async def axi_read_error_drops_update(dut):
    """SLVERR and DECERR on chosen reads, then at random. Each such update is
    dropped without a write, the step goes on and the other slots are
    written."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=500, modulator=70)
    env.memory.configure(read_latency=(3, 24), write_latency=(1, 6), stall=0.1)

    # Chosen reads
    activity(env, pool, beats=40)
    await taps_idle(env)
    updates = predicted_updates(env)
    env.check(len(updates) >= 20, f"only {len(updates)} updates in the step")
    chosen = rng.sample(updates, min(8, len(updates)))
    for position, update in enumerate(chosen):
        env.memory.read_errors[update.address] = plm.RESP_SLVERR if position % 2 else plm.RESP_DECERR
    old = old_slots(env, updates)
    await env.run_step()
    check_slots(env, updates, old, {update.address for update in chosen}, "chosen read errors")
    await expect_reg(env, "CNT_ERR_AXI_READ", len(chosen), "chosen read errors")
    await expect_reg(env, "CNT_WRITES", len(updates) - len(chosen), "chosen read errors")
    await check_all(env, "chosen read errors")
    await conservation(env, "chosen read errors")
    hit("plast.error_case", "axi_read_slverr")
    hit("plast.error_case", "axi_read_decerr")
    env.memory.read_errors.clear()

    # Random reads, with writes of the earlier step's slots again
    await env.clear_errors()
    env.memory.read_error_rate = 0.25
    for _ in range(2):
        activity(env, pool, beats=30)
        await taps_idle(env)
        await env.run_step()
    env.memory.read_error_rate = 0.0
    await check_all(env, "random read errors")
    await conservation(env, "random read errors")
    hit("plast.error_case", "axi_read_random")

    activity(env, pool)
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "step after the read errors")
    report(env, POINTS)


@cocotb.test()
async def axi_write_error_counted(dut):
    """SLVERR and DECERR on chosen write responses, then at random. Each is
    counted and flagged, and no other update is disturbed."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=500, modulator=-70)
    env.memory.configure(read_latency=(2, 12), write_latency=(1, 20), stall=0.1)

    activity(env, pool, beats=40)
    await taps_idle(env)
    updates = predicted_updates(env)
    env.check(len(updates) >= 20, f"only {len(updates)} updates in the step")
    chosen = rng.sample(updates, min(8, len(updates)))
    for position, update in enumerate(chosen):
        env.memory.write_errors[update.address] = plm.RESP_SLVERR if position % 2 else plm.RESP_DECERR
    old = old_slots(env, updates)
    await env.run_step()

    # The memory model keeps a slot whose write it answers with an error
    check_slots(env, updates, old, {update.address for update in chosen}, "chosen write errors")
    await expect_reg(env, "CNT_ERR_AXI_WRITE", len(chosen), "chosen write errors")
    await expect_reg(env, "CNT_WRITES", len(updates) - len(chosen), "chosen write errors")
    await check_all(env, "chosen write errors")
    await conservation(env, "chosen write errors")
    hit("plast.error_case", "axi_write_slverr")
    hit("plast.error_case", "axi_write_decerr")
    env.memory.write_errors.clear()

    env.memory.write_error_rate = 0.25
    for _ in range(2):
        activity(env, pool, beats=30)
        await taps_idle(env)
        await env.run_step()
    env.memory.write_error_rate = 0.0
    await check_all(env, "random write errors")
    await conservation(env, "random write errors")
    report(env, POINTS)


# ============================================================================
# Stray responses
# ============================================================================
async def strays_out(env, limit=4000):
    start = env.cycle
    memory = env.memory
    while memory.stray_queue or (memory.r_valid and memory.r_current.stray) or \
            (memory.b_valid and memory.b_current.stray):
        await RisingEdge(env.dut.clk)
        if env.cycle - start > limit:
            raise AssertionError(f"stray beats not taken within {limit} cycles")


@cocotb.test()
async def stray_beats(dut):
    """R and B beats with nothing outstanding, while idle and between the
    transfers of a learning step. Each is discarded and counted."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=400, modulator=55)

    # Idle
    for kind, resp in (("r", plm.RESP_OKAY), ("r", plm.RESP_SLVERR), ("b", plm.RESP_OKAY), ("b", plm.RESP_DECERR),
                       ("r", plm.RESP_OKAY), ("b", plm.RESP_OKAY)):
        env.memory.send_stray(kind, resp)
    await strays_out(env)
    await env.wait_cycles(4)
    await expect_reg(env, "CNT_ERR_STRAY", 6, "stray beats while idle")
    await env.check_counters()
    await env.check_errors()
    hit("plast.error_case", "stray_r_idle")
    hit("plast.error_case", "stray_b_idle")

    # Between the transfers of a step
    env.memory.configure(read_latency=(2, 10), write_latency=(1, 8), stall=0.2)
    activity(env, pool, beats=40)
    await taps_idle(env)
    # R only: the memory model holds a stray B until no write is open, and
    # closes AW and W meanwhile, which deadlocks a write whose AW and W part
    step = cocotb.start_soon(env.run_step(check=False))
    for _ in range(12):
        await env.wait_cycles(env.random.randint(10, 60))
        env.memory.send_stray("r")
    await step
    await strays_out(env)
    await env.wait_cycles(4)
    hit("plast.error_case", "stray_in_traffic")
    await check_all(env, "stray beats in a step")
    await env.clear_errors(regs.ERROR_BITS["STRAY"])
    await env.check_errors()
    report(env, POINTS)


# ============================================================================
# Port reset with updates in flight
# ============================================================================
@cocotb.test()
async def bus_reset_drops_in_flight(dut):
    """axi_rst_n alone, with the memory, in the middle of a learning step.
    The updates that had left the queue are dropped and counted, the step
    completes, and the updates still queued are served afterwards."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=1500, modulator=90)
    env.memory.configure(read_latency=(8, 30), write_latency=(2, 12), stall=0.1)
    activity(env, pool, beats=120)
    await taps_idle(env)
    updates = predicted_updates(env)
    env.check(len(updates) >= 80, f"only {len(updates)} updates in the step")
    old = old_slots(env, updates)
    reads_before = len(env.memory.reads)
    writes_before = len(env.memory.writes)

    step = cocotb.start_soon(env.step())
    await wait_until(env, lambda: len(env.memory.reads) - reads_before >= 30 and env.memory.reads_outstanding >= 4,
                     "30 reads issued and 4 outstanding")
    reset_cycle = now_cycle() + 2
    await reset_port(env, rng.randint(2, 9))
    await step
    await env.wait_writer_idle()

    dropped, served_after = await check_port_reset(env, updates, old, reads_before, reset_cycle, "port reset",
                                                   writes_before=writes_before)
    await conservation(env, "port reset in a step")
    await check_all(env, "port reset in a step")
    hit("plast.error_case", "bus_reset_drop")
    if served_after:
        hit("plast.error_case", "bus_reset_queue_kept")

    # A port reset with nothing in flight drops nothing
    await env.clear_errors()
    await env.reset_port(cycles=4)
    await env.wait_cycles(10)
    await expect_reg(env, "ERROR", 0, "port reset while idle")
    await expect_reg(env, "CNT_ERR_BUS_RESET", dropped, "port reset while idle")
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "step after the port resets")
    report(env, POINTS)


# ============================================================================
# Refused APB accesses
# ============================================================================
EXTRA_UNMAPPED = (0x058, 0x084, 0x0200, 0x8000, 0x13FFC + 4, 0x14004, 0x16000, 0x1A004, 0x1C000, 0x40004, 0x80000,
                  0xA5A58, 0xFFFF0)
MAPPED_EDGES = (0x13FFC, 0x19FFC, 0x3FFF8, 0x3FFFC, 0x10000, 0x18000, 0x20000)
EXACT_REGISTERS = ("ID", "CTRL", "ERROR", "STEP", "MODULATOR", "RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT",
                   "PLASTIC_BASE", "PLASTIC_COUNT", "SYN_ADDR")


async def check_registers(env, note):
    for name in EXACT_REGISTERS:
        value = await env.read_reg(name)
        expected = env.model.read_register(name)
        env.check(value == expected, f"{note}: {name} reads {value:#x}, model {expected:#x}")


@cocotb.test()
async def apb_unmapped(dut):
    env = PlastEnv(dut)
    rng = env.random
    await env.start(rule=RULE, base=0x1234, count=77, syn_addr=SYN_ADDR)
    await env.set_modulator(-5)
    gaps = ((0x080, 0x10000), (0x14000, 0x18000), (0x1A000, 0x20000), (0x40000, 0x100000))
    addresses = list(regs.UNMAPPED) + list(EXTRA_UNMAPPED)
    addresses += [rng.randrange(low, high) & ~3 for low, high in gaps for _ in range(4)]
    for address in addresses:
        low = rng.randrange(4)
        value = await env.read_reg(address | low, error=True)
        env.check(value == 0, f"read of unmapped {address:#07x} returned {value:#x}")
        await env.write_reg(address | low, rng.getrandbits(32) | 1, error=True)
    hit("plast.error_case", "apb_unmapped_read")
    hit("plast.error_case", "apb_unmapped_write")
    await check_registers(env, "after unmapped accesses")
    await env.check_counters()
    await env.check_errors()

    # The last words of each window are mapped
    for address in MAPPED_EDGES:
        await env.read_reg(address)
    await env.check_counters()
    await env.clear_errors(regs.ERROR_BITS["APB"])
    await env.check_errors()
    report(env, POINTS)


async def window_accesses(env, note):
    """Every kind of table window access, each refused."""
    rng = env.random
    k = rng.randrange(env.model.count or 1)
    accesses = [(False, regs.x_address(rng.randrange(plm.NUM_AXONS))),
                (True, regs.x_address(rng.randrange(plm.NUM_AXONS))),
                (False, regs.y_address(rng.randrange(plm.NUM_NEURONS))),
                (True, regs.y_address(rng.randrange(plm.NUM_NEURONS))),
                (False, regs.row_address(k)), (True, regs.row_address(k)),
                (False, regs.elig_address(k)), (True, regs.elig_address(k))]
    for write, address in accesses:
        if write:
            await env.write_reg(address, rng.getrandbits(32), error=True)
        else:
            value = await env.read_reg(address, error=True)
            env.check(value == 0, f"{note}: refused read of {address:#07x} returned {value:#x}")


async def start_step(env):
    """A step run as a task, returned once STATUS shows it."""
    task = cocotb.start_soon(env.step())
    await env.wait_status(regs.STATUS_STEPPING, True, 2000)
    return task


async def still(env, mask, note):
    status = await env.read_reg("STATUS")
    env.check(status & mask, f"{note}: STATUS {status:#x} no longer shows {mask:#x} after the accesses")


@cocotb.test()
async def apb_window_refused(dut):
    """Table window accesses during a step and during CLEAR. The refused
    writes change no trace, row or staging register."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=3000, modulator=20)
    k = env.random.randrange(env.model.count)

    activity(env, pool)
    await taps_idle(env)
    task = await start_step(env)
    await window_accesses(env, "in a step")
    await still(env, regs.STATUS_STEPPING, "window accesses in a step")
    await task
    hit("plast.error_case", "apb_window_in_step")
    await check_all(env, "window accesses in a step")

    # The staging register kept its value: a commit now uses it
    await env.apb.write(regs.elig_address(k), 0x1357)
    env.model.window_write_elig(k, 0x1357)
    await env.check_rows([k])

    ctrl = regs.CTRL_ENABLE | regs.CTRL_LEARN
    await env.write_reg("CTRL", ctrl | regs.CTRL_CLEAR)
    await env.wait_cycles(4)
    await window_accesses(env, "in CLEAR")
    await still(env, regs.STATUS_CLEARING, "window accesses in CLEAR")
    await env.wait_status(regs.STATUS_CLEARING, False)
    env.clearing = False
    hit("plast.error_case", "apb_window_in_clear")
    await check_all(env, "window accesses in CLEAR")
    report(env, POINTS)


def other_value(name, value, rng):
    """A value that differs from value in the register's writable bits."""
    masks = {"STEP": 0xFFFF, "RULE_TRACE": 0xFFFFFFFF, "RULE_ELIG": 0xFFFF0FFF, "RULE_WEIGHT": 0x00FFFF0F,
             "PLASTIC_BASE": 0xFFFF, "PLASTIC_COUNT": 0x7FFF, "SYN_ADDR": 0xFFFFFFFC}
    while True:
        candidate = rng.getrandbits(32) & masks[name]
        if name == "PLASTIC_COUNT":
            candidate = rng.randrange(plm.NUM_PLASTIC + 1)
        if candidate != value:
            return candidate


async def guarded_writes(env, names, note):
    for name in names:
        value = other_value(name, env.model.read_register(name), env.random)
        await env.write_reg(name, value, error=True)
    env.log.info("%s: %d writes refused", note, len(names))


@cocotb.test()
async def apb_guarded_writes_refused(dut):
    """STEP, rule and window writes during a step and during CLEAR, and rule
    and window writes while the writer is busy. MODULATOR and CTRL without
    CLEAR are taken throughout."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=2500, modulator=45)

    # In a step
    activity(env, pool)
    await taps_idle(env)
    task = await start_step(env)
    await guarded_writes(env, regs.GUARDED, "in a step")
    await env.set_modulator(-33)
    await env.set_ctrl(enable=True, learn=False)
    await still(env, regs.STATUS_STEPPING, "guarded writes in a step")
    await task
    hit("plast.error_case", "apb_guarded_in_step")
    hit("plast.error_case", "apb_taken_in_step")
    await check_all(env, "guarded writes in a step")
    await check_registers(env, "guarded writes in a step")
    await env.set_ctrl(enable=True, learn=True)

    # In CLEAR
    await env.write_reg("CTRL", regs.CTRL_ENABLE | regs.CTRL_LEARN | regs.CTRL_CLEAR)
    await env.wait_cycles(4)
    await guarded_writes(env, regs.GUARDED, "in CLEAR")
    await env.set_modulator(61)
    await still(env, regs.STATUS_CLEARING, "guarded writes in CLEAR")
    await env.wait_status(regs.STATUS_CLEARING, False)
    env.clearing = False
    hit("plast.error_case", "apb_guarded_in_clear")
    await check_registers(env, "guarded writes in CLEAR")

    # Writer busy after the step, responses held back
    # Few enough updates for the writer to hold them all with no response
    await env.set_window(count=30)
    await env.load_rows(pool.rows(rng, 30, elig=(8000, 20000)))
    activity(env, pool, beats=30)
    await taps_idle(env)
    env.memory.hold_b = True
    await env.step()
    status = await env.read_reg("STATUS")
    env.check(status & regs.STATUS_WB_BUSY and not status & regs.STATUS_STEPPING,
              f"STATUS {status:#x} after a step with write responses held")
    await guarded_writes(env, regs.GUARDED_BUSY, "writer busy")
    await env.set_modulator(12)
    await env.write_step(env.model.step + 5)
    await env.read_reg(regs.x_address(pool.axons[0]))
    await still(env, regs.STATUS_WB_BUSY, "guarded writes with the writer busy")
    hit("plast.error_case", "apb_guarded_wb_busy")
    hit("plast.error_case", "apb_taken_wb_busy")
    env.memory.hold_b = False
    await check_all(env, "guarded writes with the writer busy")
    await check_registers(env, "guarded writes with the writer busy")

    # Taken once idle
    rule = RULE.replace(lr_shift=6, wmax=70)
    await env.set_rule(rule)
    await env.set_window(count=2500)
    await check_registers(env, "rule written once idle")
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "step after the refused writes")
    report(env, POINTS)


@cocotb.test()
async def apb_clear_refused(dut):
    """CTRL writes with CLEAR set during a step and during CLEAR are refused
    whole, with ENABLE and LEARN kept."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=2500, modulator=-45)
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()

    activity(env, pool)
    await taps_idle(env)
    task = await start_step(env)
    for value in (regs.CTRL_CLEAR, regs.CTRL_CLEAR | regs.CTRL_LEARN, regs.CTRL_CLEAR | regs.CTRL_COUNTER_CLEAR):
        await env.write_reg("CTRL", value, error=True)
    await still(env, regs.STATUS_STEPPING, "CLEAR in a step")
    await task
    hit("plast.error_case", "apb_clear_in_step")
    await check_all(env, "CLEAR refused in a step")
    await check_registers(env, "CLEAR refused in a step")

    await env.write_reg("CTRL", regs.CTRL_ENABLE | regs.CTRL_LEARN | regs.CTRL_CLEAR)
    await env.wait_cycles(4)
    for value in (regs.CTRL_CLEAR, regs.CTRL_CLEAR | regs.CTRL_ENABLE):
        await env.write_reg("CTRL", value, error=True)
    await still(env, regs.STATUS_CLEARING, "CLEAR in CLEAR")
    await env.wait_status(regs.STATUS_CLEARING, False)
    env.clearing = False
    hit("plast.error_case", "apb_clear_in_clear")
    await check_registers(env, "CLEAR refused in CLEAR")
    await check_all(env, "CLEAR refused in CLEAR")
    report(env, POINTS)


@cocotb.test()
async def apb_count_above_max(dut):
    """PLASTIC_COUNT writes of a value above 16,384 are refused, including a
    value whose bits [14:0] alone would be a legal count."""
    env = PlastEnv(dut)
    await env.start(rule=RULE, count=100, syn_addr=SYN_ADDR)
    for value in (plm.NUM_PLASTIC + 1, 0x7FFF, 0x4001, 0x5000, 0xFFFFFFFF, 0x80007FFF):
        await env.write_reg("PLASTIC_COUNT", value, error=True)
        await expect_reg(env, "PLASTIC_COUNT", 100, f"after a write of {value:#x}")
    for value in (plm.NUM_PLASTIC, 0, 1, 100):
        await env.write_reg("PLASTIC_COUNT", value)
        await expect_reg(env, "PLASTIC_COUNT", value, f"after a write of {value:#x}")
    hit("plast.error_case", "apb_count_above_max")

    # Reserved bits set above a legal count
    for value in (0xFFFF8007, 0x00018000 | plm.NUM_PLASTIC):
        await env.write_reg("PLASTIC_COUNT", value, error=True)
        await expect_reg(env, "PLASTIC_COUNT", 100, f"after a write of {value:#x}")
    await env.write_reg("PLASTIC_COUNT", 100)
    await env.check_counters()
    await env.check_errors()
    report(env, POINTS)
