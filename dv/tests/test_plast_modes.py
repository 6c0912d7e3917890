# ============================================================================
# test_plast_modes.py : ENABLE, LEARN, CLEAR, STEP and modulator changes
# ============================================================================

import cocotb

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import Rule
from dv.tb import plast_regs as regs
from dv.tb.plast_checks import (
    Pool,
    activity,
    conservation,
    expect_reg,
    hit,
    predicted_updates,
    prepare,
    report,
    taps_idle,
    wait_until,
)
from dv.tb.plast_env import PlastEnv

RULE = Rule(dx=210, xi=50, dy=200, yi=70, de=4000, ap=120, am=100, lr_shift=6, wmin=-100, wmax=100)
MASK = plm.STEP_MASK
POINTS = ("plast.mode",)


async def check_all(env, note, rows=None, full_traces=False):
    await env.wait_writer_idle()
    await env.check_counters()
    await env.check_errors()
    await env.check_state(rows, full_traces=full_traces)
    env.log.info("%s: checked at cycle %d", note, env.cycle)


def split_pool(pool):
    half_axons, half_neurons = len(pool.axons) // 2, len(pool.neurons) // 2
    stale = Pool.__new__(Pool)
    stale.axons, stale.neurons = pool.axons[:half_axons], pool.neurons[:half_neurons]
    fresh = Pool.__new__(Pool)
    fresh.axons, fresh.neurons = pool.axons[half_axons:], pool.neurons[half_neurons:]
    return stale, fresh


def tagged(env, pool, tag, beats=30):
    rng = env.random
    env.pre.send([(rng.choice(pool.axons), tag) for _ in range(beats)])
    env.post.send([(rng.choice(pool.neurons), tag) for _ in range(beats)])


def random_tags(env, pool):
    """A beat in every cycle on each tap, tags N, P and N+1 at random."""
    rng = env.random
    env.pre.generator = lambda cycle, n: (rng.choice(pool.axons), (n + rng.choice((-1, 0, 1))) & MASK)
    env.post.generator = lambda cycle, n: (rng.choice(pool.neurons), (n + rng.choice((-1, 0, 1))) & MASK)


def stop_generators(env):
    env.pre.generator = None
    env.post.generator = None


# ============================================================================
# ENABLE
# ============================================================================
@cocotb.test()
async def enable_stale_flags(dut):
    """Flags set in step 10, ENABLE cleared, step 11 answered at once,
    ENABLE set, beats of step 12 on other units, step 13 checked bit for bit.
    The flags of step 10 must not reach step 13, although they share its
    bank."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=1200, modulator=60)
    stale, fresh = split_pool(pool)
    await env.write_step(10)

    # Step 10, with beats tagged 10 before and during it
    tagged(env, stale, 10)
    await taps_idle(env)
    tagged(env, stale, 10)
    await env.run_step()
    await taps_idle(env)
    await check_all(env, "step 10")

    # ENABLE clear: step 11 answered at once, beats arriving all the while
    await env.set_ctrl(enable=False, learn=True)
    random_tags(env, stale)
    record = await env.step()
    await env.wait_cycles(20)
    stop_generators(env)
    await taps_idle(env)
    env.check(not record.enabled and record.cycles is not None and record.cycles <= 4,
              f"step 11 with ENABLE clear took {record.cycles} cycles")
    hit("plast.mode", "disabled_step_at_once")
    hit("plast.mode", "beats_while_disabled")
    await expect_reg(env, "STEP", 12, "after step 11")

    # ENABLE set, beats of step 12 on the other half of the pool
    await env.set_ctrl(enable=True, learn=True)
    tagged(env, fresh, 12)
    await taps_idle(env)
    await env.run_step()
    tagged(env, fresh, 12, beats=10)
    await taps_idle(env)
    result_12 = env.results[-1]
    env.check(not result_12.pre and not result_12.post, "step 12 saw activity of step 11, which was disabled")

    # Step 13 learns from step 12 alone
    await env.run_step()
    result = env.results[-1]
    env.check(result.step == 13, f"checked step is {result.step}, 13 expected")
    env.check(set(result.pre) <= set(fresh.axons) and set(result.post) <= set(fresh.neurons),
              "the model's step 13 saw units of step 10")
    await check_all(env, "step 13", full_traces=True)
    hit("plast.mode", "enable_stale_flags")

    # ENABLE cleared while a step runs: the step completes as started
    activity(env, pool)
    await taps_idle(env)
    task = cocotb.start_soon(env.step())
    await env.wait_status(regs.STATUS_STEPPING, True, 2000)
    await env.set_ctrl(enable=False, learn=True)
    record = await task
    env.check(record.enabled, "step sampled with ENABLE set ran as disabled")
    hit("plast.mode", "enable_cleared_in_step")
    await env.set_ctrl(enable=True, learn=True)
    await check_all(env, "ENABLE cleared in a step")
    report(env, POINTS)


# ============================================================================
# STEP writes
# ============================================================================
@cocotb.test()
async def step_write_clears_both_banks(dut):
    """Flags set in both banks, then a STEP write, with beats in each cycle
    across the write. Beats up to its access phase leave no flag, and the
    steps after it are checked bit for bit."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=1000, modulator=-50)
    await env.write_step(0x0FFF)
    stale, fresh = split_pool(pool)

    # Both banks
    step = env.model.step
    tagged(env, stale, step)
    tagged(env, stale, (step - 1) & MASK)
    await taps_idle(env)

    # The write, with beats on both taps around it
    new_step = 0xBEEF
    rng = env.random
    env.pre.generator = lambda cycle, n: (rng.choice(fresh.axons), (n - rng.randint(0, 1)) & MASK)
    env.post.generator = lambda cycle, n: (rng.choice(fresh.neurons), (n - rng.randint(0, 1)) & MASK)
    await env.wait_cycles(12)
    await env.write_step(new_step)
    access = env.apb.last.end_cycle
    await env.wait_cycles(12)
    stop_generators(env)
    await taps_idle(env)
    if any(beat.cycle == access for beat in env.pre.log + env.post.log):
        hit("plast.mode", "step_write_beat_in_access")
    await expect_reg(env, "STEP", new_step, "after the STEP write")
    await env.check_counters()

    # Steps new_step and new_step + 1
    await env.run_step()
    first = env.results[-1]
    env.check(not (set(first.pre) & set(stale.axons)), "the model kept flags across the STEP write")
    activity(env, fresh)
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "two steps after the STEP write", full_traces=True)
    hit("plast.mode", "step_write_both_banks")
    report(env, POINTS)


# ============================================================================
# LEARN
# ============================================================================
@cocotb.test()
async def learn_cleared_and_set(dut):
    """LEARN clear for three steps with activity: the traces and eligibility
    evolve and no transfer is made on the port. Set again, the weights move
    as the model says. Cleared during a step, that step still writes."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=700, modulator=70)
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()

    await env.set_ctrl(enable=True, learn=False)
    reads = len(env.memory.reads)
    writes = len(env.memory.writes)
    for index in range(3):
        activity(env, pool, beats=30)
        await taps_idle(env)
        await env.run_step()
        result = env.results[-1]
        env.check((result.elig_after != result.elig_before).any(), f"LEARN clear, step {index}: no row changed")
        env.check(not result.updates, f"LEARN clear, step {index}: the model queued updates")
        await check_all(env, f"LEARN clear, step {index}")
    env.check(len(env.memory.reads) == reads and len(env.memory.writes) == writes,
              f"{len(env.memory.reads) - reads} reads and {len(env.memory.writes) - writes} writes with LEARN clear")
    await expect_reg(env, "CNT_UPDATES", env.model.counters["CNT_UPDATES"], "LEARN clear")
    hit("plast.mode", "learn_off_traffic")

    await env.set_ctrl(enable=True, learn=True)
    activity(env, pool)
    await taps_idle(env)
    updates = predicted_updates(env)
    await env.run_step()
    env.check(len(env.memory.writes) - writes == len(updates) and updates,
              f"LEARN set again: {len(env.memory.writes) - writes} writes, {len(updates)} updates")
    await check_all(env, "LEARN set again")
    hit("plast.mode", "learn_on_again")

    # Cleared in a step, which keeps LEARN as sampled
    activity(env, pool)
    await taps_idle(env)
    updates = predicted_updates(env)
    writes = len(env.memory.writes)
    task = cocotb.start_soon(env.step())
    await env.wait_status(regs.STATUS_STEPPING, True, 2000)
    await env.set_ctrl(enable=True, learn=False)
    await task
    await env.wait_writer_idle()
    env.check(len(env.memory.writes) - writes == len(updates),
              f"LEARN cleared in a step: {len(env.memory.writes) - writes} writes, {len(updates)} updates")
    await check_all(env, "LEARN cleared in a step")
    await conservation(env, "LEARN changes")
    report(env, POINTS)


# ============================================================================
# CLEAR
# ============================================================================
@cocotb.test()
async def clear_between_and_during_steps(dut):
    """CLEAR between steps with flags in both banks, a request that waits
    for CLEAR, beats in each cycle across the CLEAR write, and CLEAR refused
    during a step."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=900, modulator=40)
    for _ in range(2):
        activity(env, pool)
        await taps_idle(env)
        await env.run_step()

    # Between steps, with both banks holding flags
    step = env.model.step
    tagged(env, pool, step)
    tagged(env, pool, (step - 1) & MASK)
    await taps_idle(env)
    await env.clear()
    await check_all(env, "after CLEAR", full_traces=True)
    await env.run_step()
    env.check(not env.results[-1].pre and not env.results[-1].post, "the model kept flags across CLEAR")
    await check_all(env, "step after CLEAR")
    hit("plast.mode", "clear_between_steps")

    # Reload, and a request that waits for CLEAR
    await env.load_rows(pool.rows(rng, env.model.count))
    await env.load_x({axon: rng.randrange(256) for axon in pool.axons})
    activity(env, pool)
    await taps_idle(env)
    ctrl = regs.CTRL_ENABLE | regs.CTRL_LEARN
    await env.write_reg("CTRL", ctrl | regs.CTRL_CLEAR)
    record = env.barrier.raise_request()
    await env.wait_cycles(40)
    status = await env.read_reg("STATUS")
    env.check(status & regs.STATUS_CLEARING and not status & regs.STATUS_STEPPING
              and regs.phase(status) == regs.PHASE_CLEAR, f"STATUS {status:#x} with a request waiting for CLEAR")
    env.check(record.taken_cycle is None, "request taken during CLEAR")
    await env.wait_status(regs.STATUS_CLEARING, False)
    env.clearing = False
    await env.barrier.wait_done(1)
    env.barrier.drop_request()
    await env.barrier.wait_done(0, 8)
    hit("plast.mode", "clear_holds_request")
    await check_all(env, "request after CLEAR")

    # Beats across the CLEAR write, recorded from the next cycle
    await env.load_rows(pool.rows(rng, env.model.count))
    random_tags(env, pool)
    await env.wait_cycles(10)
    await env.write_reg("CTRL", ctrl | regs.CTRL_CLEAR)
    access = env.apb.last.end_cycle
    await env.wait_cycles(200)
    stop_generators(env)
    await taps_idle(env)
    await env.wait_status(regs.STATUS_CLEARING, False)
    env.clearing = False
    if any(beat.cycle == access for beat in env.pre.log + env.post.log):
        hit("plast.mode", "clear_beat_in_access")
    await env.check_counters()
    await env.run_step()
    env.check(env.results[-1].pre or env.results[-1].post, "no activity after CLEAR reached the model's step")
    await check_all(env, "beats across CLEAR", full_traces=True)

    # Refused during a step
    await env.load_rows(pool.rows(rng, env.model.count))
    activity(env, pool)
    await taps_idle(env)
    task = cocotb.start_soon(env.step())
    await env.wait_status(regs.STATUS_STEPPING, True, 2000)
    await env.write_reg("CTRL", regs.CTRL_CLEAR, error=True)
    await task
    await expect_reg(env, "CTRL", ctrl, "CLEAR refused in a step")
    await check_all(env, "CLEAR refused in a step")
    hit("plast.mode", "clear_refused_in_step")
    report(env, POINTS)


# ============================================================================
# Modulator
# ============================================================================
MODULATORS = (60, -45, 127, -128, 0, 1, -1, 90, -90, 33)


@cocotb.test()
async def modulator_sign_changes(dut):
    """M changes sign from step to step, with its extremes, and is written
    near and during the request. Each step uses M as sampled at its
    request."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE.replace(lr_shift=8), count=600, modulator=0)
    for modulator in MODULATORS:
        await env.set_modulator(modulator)
        activity(env, pool, beats=20)
        await taps_idle(env)
        await env.run_step()
        env.check(env.results[-1].modulator == modulator, f"model step ran with M {env.results[-1].modulator}")
        await check_all(env, f"M {modulator}")
    hit("plast.mode", "modulator_sign_change")
    hit("plast.mode", "modulator_extremes")

    # Written a few cycles either side of the request
    for offset in (-3, -2, -1, 0, 1, 2, 3):
        new = rng.choice((-1, 1)) * rng.randint(20, 127)
        activity(env, pool, beats=12)
        await taps_idle(env)

        async def write_later(delay, value):
            await env.wait_cycles(delay)
            await env.set_modulator(value)

        if offset < 0:
            await env.set_modulator(new)
            await env.wait_cycles(-offset)
            task = None
        else:
            task = cocotb.start_soon(write_later(offset, new))
        await env.run_step()
        if task is not None:
            await task
        await check_all(env, f"M {new} written {offset} cycles from the request")

    # Written during a step: the next step takes it
    activity(env, pool)
    await taps_idle(env)
    task = cocotb.start_soon(env.step())
    await env.wait_status(regs.STATUS_STEPPING, True, 2000)
    before = env.barrier.current.modulator
    await env.set_modulator(-before if before else 77)
    await task
    env.check(env.results[-1].modulator == before, "the model's step took M written during it")
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()
    await check_all(env, "M written during a step")
    hit("plast.mode", "modulator_written_in_step")
    report(env, POINTS)


# ============================================================================
# Writes outstanding across steps
# ============================================================================
@cocotb.test()
async def writes_outstanding_at_done(dut):
    """Write responses are held back, so step_done rises with writes
    outstanding. The next step runs, and its first read waits until the last
    write response of the step before."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=24, modulator=90)
    await env.load_rows(pool.rows(rng, 24, elig=(6000, 20000)))
    env.memory.configure(read_latency=(2, 6), write_latency=(1, 3))

    for round_index in range(3):
        activity(env, pool, beats=30)
        await taps_idle(env)
        updates = predicted_updates(env)
        env.check(len(updates) >= 8, f"round {round_index}: only {len(updates)} updates")

        # Step N with its write responses held
        env.memory.hold_b = True
        await env.step()
        await wait_until(env, lambda: len(env.memory.b_queue) >= min(len(updates), 16), "writes awaiting B")
        status = await env.read_reg("STATUS")
        env.check(status & regs.STATUS_WB_BUSY and not status & regs.STATUS_STEPPING,
                  f"round {round_index}: STATUS {status:#x} after step_done with writes outstanding")
        hit("plast.mode", "step_done_writes_outstanding")

        # Step N + 1 runs while they wait, and reads nothing
        activity(env, pool, beats=30)
        await taps_idle(env)
        next_updates = predicted_updates(env)
        reads = len(env.memory.reads)
        task = cocotb.start_soon(env.step())
        await wait_until(env, lambda: env.barrier.current.taken_cycle is not None, "request of step N + 1")
        await env.wait_cycles(rng.randint(100, 1500))
        env.check(len(env.memory.reads) == reads,
                  f"round {round_index}: {len(env.memory.reads) - reads} reads of step N + 1 with step N's writes "
                  f"awaiting their response")

        # Release: the last B of step N comes before the first AR of N + 1
        env.memory.hold_b = False
        await task
        await env.wait_writer_idle()
        first_ar = min((read.ar_cycle for read in env.memory.reads[reads:]), default=None)
        env.check(first_ar is not None or not next_updates, f"round {round_index}: step N + 1 read nothing")
        if first_ar is not None:
            open_writes = [write for write in env.memory.writes
                           if write.aw_cycle < first_ar and (write.b_cycle is None or write.b_cycle >= first_ar)]
            env.check(not open_writes, f"round {round_index}: first read of step N + 1 in cycle {first_ar} with "
                                       f"{len(open_writes)} writes awaiting their response")
            last_b = max(write.b_cycle for write in env.memory.writes if write.aw_cycle < first_ar)
            env.log.info("round %d: last B of step N in cycle %d, first AR of step N + 1 in %d", round_index,
                         last_b, first_ar)
            hit("plast.mode", "first_read_after_last_b")
        await check_all(env, f"round {round_index}")
    await conservation(env, "writes outstanding at step_done")
    report(env, POINTS)
