# ============================================================================
# test_plast_reset.py : engine, port and whole resets in mid-step
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import Rule
from dv.tb import plast_regs as regs
from dv.tb.plast_checks import (
    SYN_ADDR,
    DoneWatch,
    Pool,
    activity,
    apb_drive_setup,
    apb_finish,
    check_cut_slots,
    check_port_reset,
    conservation,
    expect_reg,
    hit,
    loosen_queue_head,
    old_slots,
    predicted_updates,
    report,
    reset_port,
    taps_idle,
    wait_until,
)
from dv.tb.plast_env import PlastEnv
from dv.tb.plast_memory import ReadRecord, WriteRecord
from dv.tb.ports import level, now_cycle

RULE = Rule(dx=220, xi=45, dy=200, yi=55, de=4050, ap=110, am=95, lr_shift=4, wmin=-110, wmax=110)
POINTS = ("plast.reset",)


class Setup:
    """Registers and tables of a test, kept to restore them after an
    engine reset."""

    def __init__(self, env, count, modulator, base=None):
        rng = env.random
        self.count = count
        self.modulator = modulator
        self.base = rng.randrange(plm.NUM_SYNAPSES) if base is None else base
        self.pool = Pool(rng)
        self.rows = self.pool.rows(rng, count, elig=(-12000, 12000))
        self.x = {axon: rng.randrange(256) for axon in self.pool.axons}
        self.y = {neuron: rng.randrange(256) for neuron in self.pool.neurons}

    async def load(self, env, reset=True):
        if reset:
            await env.start(rule=RULE, base=self.base, count=self.count, syn_addr=SYN_ADDR, clear=True)
        else:
            await env.set_rule(RULE)
            await env.set_window(self.base, self.count, SYN_ADDR)
            await env.clear()
            await env.set_ctrl(enable=True, learn=True)
        await env.load_rows(self.rows)
        await env.load_x(self.x)
        await env.load_y(self.y)
        await env.set_modulator(self.modulator)

    async def recover(self, env):
        """After an engine reset: the port finishes its stale transfers,
        then software sets the block up again and runs CLEAR."""
        await env.wait_writer_idle()
        await self.load(env, reset=False)


async def check_all(env, note, rows=None):
    await env.wait_writer_idle()
    await env.check_counters()
    await env.check_errors()
    await env.check_state(rows)
    env.log.info("%s: checked at cycle %d", note, env.cycle)


async def learning_steps(env, setup, steps=2, note="after recovery"):
    for _ in range(steps):
        activity(env, setup.pool, beats=30)
        await taps_idle(env)
        await env.run_step()
    await check_all(env, note)
    await conservation(env, note)


async def port_keeps_running(env, cycles):
    """During an engine reset the port's RREADY and BREADY stay high."""
    dut = env.dut
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        if level(dut.axi_rst_n) != 1:
            return
        env.check(level(dut.m_axi_rready) == 1 and level(dut.m_axi_bready) == 1,
                  f"RREADY {level(dut.m_axi_rready)} BREADY {level(dut.m_axi_bready)} with axi_rst_n high")


def written_since(env, writes_before):
    """Slots written whole (both AW and W in) since writes_before."""
    return {write.address for write in env.memory.writes[writes_before:] if write.committed}


async def cut_by_engine_reset(env, setup, ready, note, cycles=None, after_reset=None):
    """A learning step whose engine is reset once ready() holds. Checks the
    slots of its updates and recovers. Returns the reset cycle."""
    rng = env.random
    activity(env, setup.pool, beats=120)
    await taps_idle(env)
    updates = predicted_updates(env)
    env.check(len(updates) >= 60, f"{note}: only {len(updates)} updates")
    old = old_slots(env, updates)
    reads_before, writes_before = len(env.memory.reads), len(env.memory.writes)
    env.barrier.raise_request()
    await wait_until(env, ready, note)
    reset_cycle = now_cycle() + 2
    keeper = cocotb.start_soon(port_keeps_running(env, 40))
    await env.reset_engine(cycles=cycles or rng.randint(2, 6))
    if after_reset is not None:
        await after_reset()
    await env.wait_writer_idle()
    keeper.cancel()

    # Every transfer that started is finished, and the stale beats are not errors
    reads = env.memory.reads[reads_before:]
    writes = env.memory.writes[writes_before:]
    env.check(all(read.r_cycle is not None for read in reads), f"{note}: a read never got its R taken")
    env.check(all(write.b_cycle is not None for write in writes), f"{note}: a write never got its B taken")
    if any(read.r_cycle >= reset_cycle for read in reads):
        hit("plast.reset", "engine_stale_r")
    if any(write.b_cycle >= reset_cycle for write in writes):
        hit("plast.reset", "engine_stale_b")
    await expect_reg(env, "CNT_ERR_STRAY", 0, f"{note}, stale beats")
    await expect_reg(env, "ERROR", 0, f"{note}, stale beats")
    check_cut_slots(env, updates, old, written_since(env, writes_before), note)
    env.check_memory()
    await setup.recover(env)
    return reset_cycle


# ============================================================================
# Engine reset alone
# ============================================================================
@cocotb.test()
async def engine_reset_reads_outstanding(dut):
    """rst_n alone with reads outstanding and ARVALID waiting for ARREADY.
    The port finishes the transfers it started, discards their responses
    and then serves the engine again."""
    env = PlastEnv(dut)
    setup = Setup(env, count=1500, modulator=90)
    await setup.load(env)
    env.memory.configure(read_latency=(20, 40), write_latency=(2, 10), stall={"ar": 0.4})
    memory = env.memory

    for round_index in range(3):
        start_reads = len(memory.reads)
        held = []

        def ready():
            waiting = level(dut.m_axi_arvalid) == 1 and not memory.ar_ready
            if waiting:
                held.append(now_cycle())
            return memory.reads_outstanding >= 8 and len(memory.reads) - start_reads >= 20 and waiting

        await cut_by_engine_reset(env, setup, ready, f"engine reset, round {round_index}")
        hit("plast.reset", "engine_reads_outstanding")
        hit("plast.reset", "engine_arvalid_held")
        await learning_steps(env, setup, note=f"recovery, round {round_index}")
    report(env, POINTS)


@cocotb.test()
async def engine_reset_write_half_done(dut):
    """rst_n alone with writes whose AW was taken and W not, then with
    writes whose W was taken and AW not. Each is finished whole with the
    data it was built with, and later writes land in their own slots."""
    env = PlastEnv(dut)
    setup = Setup(env, count=1200, modulator=-90)
    await setup.load(env)
    memory = env.memory

    for channel, other, point in (("w", "aw", "engine_aw_before_w"), ("aw", "w", "engine_w_before_aw")):
        memory.configure(read_latency=(2, 6), write_latency=(1, 4), stall={channel: 1.0, other: 0.0})
        queue = memory.aw_queue if channel == "w" else memory.w_queue

        async def release_channel(channel=channel, other=other):
            await env.wait_cycles(30)
            valid = level(dut.m_axi_wvalid if channel == "w" else dut.m_axi_awvalid)
            env.check(valid == 1, f"{channel.upper()}VALID fell while its write was half done across the reset")
            memory.configure(stall={channel: 0.0, other: 0.0})

        await cut_by_engine_reset(env, setup, lambda: len(queue) >= 2, f"engine reset, {point}",
                                  after_reset=release_channel)
        hit("plast.reset", point)
        memory.configure(stall=0.0)
        await learning_steps(env, setup, note=f"recovery after {point}")

    # Random stalls on all channels
    memory.configure(read_latency=(4, 20), write_latency=(1, 10), stall=0.3)
    await cut_by_engine_reset(env, setup, lambda: memory.writes_outstanding >= 3 and memory.reads_outstanding >= 3,
                              "engine reset under stalls")
    await learning_steps(env, setup, note="recovery under stalls")
    report(env, POINTS)


# ============================================================================
# Port reset alone
# ============================================================================
async def cut_by_port_reset(env, setup, cycles, note):
    activity(env, setup.pool, beats=120)
    await taps_idle(env)
    updates = predicted_updates(env)
    env.check(len(updates) >= 60, f"{note}: only {len(updates)} updates")
    old = old_slots(env, updates)
    reads_before = len(env.memory.reads)
    writes_before = len(env.memory.writes)
    counted_before = env.model.counters["CNT_ERR_BUS_RESET"]
    watch = DoneWatch(env)
    cocotb.start_soon(watch.run())
    step = cocotb.start_soon(env.step())
    memory = env.memory
    await wait_until(env, lambda: len(memory.reads) - reads_before >= 20 and memory.reads_outstanding >= 4, note)
    reset_cycle = now_cycle() + 2
    await reset_port(env, cycles)
    release = env.port_release_cycle
    await step
    watch.running = False
    done = [cycle for cycle in watch.high if cycle >= reset_cycle]
    env.check(done and done[0] > reset_cycle, f"{note}: step_done {done[:1]}, port reset from cycle {reset_cycle}")
    await env.wait_writer_idle()
    await check_port_reset(env, updates, old, reads_before, reset_cycle, note, counted_before, writes_before)
    return release, done[0] if done else None


@cocotb.test()
async def port_reset_mid_step(dut):
    """axi_rst_n alone, with the memory, in mid-step: short, and long enough
    for the update queue to fill and hold the sweep. The updates in flight
    are counted as dropped, the step completes and the rest are served."""
    env = PlastEnv(dut)
    setup = Setup(env, count=1500, modulator=100)
    await setup.load(env)
    env.memory.configure(read_latency=(6, 24), write_latency=(1, 8), stall=0.1)

    await cut_by_port_reset(env, setup, 3, "short port reset")
    hit("plast.reset", "port_mid_step")
    await check_all(env, "short port reset")
    await conservation(env, "short port reset")

    release, done = await cut_by_port_reset(env, setup, 600, "long port reset")
    env.check(done is not None and done > release, f"step_done in cycle {done} with the port in reset until {release}")
    hit("plast.reset", "port_queue_full")
    await check_all(env, "long port reset")
    await conservation(env, "long port reset")
    await learning_steps(env, setup, note="after the port resets")
    report(env, POINTS)


# ============================================================================
# Both resets
# ============================================================================
@cocotb.test()
async def whole_reset_mid_step(dut):
    """Both resets together in mid-step with reads and writes outstanding.
    Nothing stale comes back, and after recovery the run is exact."""
    env = PlastEnv(dut)
    setup = Setup(env, count=1500, modulator=85)
    await setup.load(env)
    env.memory.configure(read_latency=(10, 30), write_latency=(2, 10), stall=0.2)
    memory = env.memory
    for round_index in range(2):
        activity(env, setup.pool, beats=120)
        await taps_idle(env)
        updates = predicted_updates(env)
        old = old_slots(env, updates)
        writes_before = len(memory.writes)
        env.barrier.raise_request()
        await wait_until(env, lambda: memory.reads_outstanding >= 4 and memory.writes_outstanding >= 2,
                         "reads and writes outstanding")
        await env.reset(cycles=env.random.randint(2, 8))
        await env.wait_cycles(40)
        env.check(not memory.reads_outstanding and not memory.writes_outstanding,
                  "the memory has transfers outstanding after both resets")
        check_cut_slots(env, updates, old, set(), f"whole reset, round {round_index}")
        env.check(all(address in written_since(env, writes_before) or memory.slot(address) == old[address]
                      for address in old), "a slot changed without a whole write")
        hit("plast.reset", "both_mid_step")
        for name in ("CNT_ERR_STRAY", "CNT_ERR_BUS_RESET", "ERROR", "STEP"):
            await expect_reg(env, name, 0, f"whole reset, round {round_index}")
        await setup.recover(env)
        await learning_steps(env, setup, note=f"recovery, round {round_index}")
    report(env, POINTS)


# ============================================================================
# Resets under random traffic
# ============================================================================
RESET_KINDS = ("engine", "port", "both")


@cocotb.test()
async def reset_random_traffic(dut):
    """Resets of each kind at random points of random learning traffic, with
    random latencies, stalls and error responses. After each, the memory is
    checked against the model, the block is recovered, and two more steps
    are checked bit for bit."""
    env = PlastEnv(dut)
    rng = env.random
    setup = Setup(env, count=1000, modulator=80)
    await setup.load(env)
    hit("plast.reset", "random_start")
    memory = env.memory

    for round_index in range(9):
        kind = RESET_KINDS[round_index % 3]
        memory.configure(read_latency=(rng.randint(1, 10), rng.randint(10, 40)),
                         write_latency=(1, rng.randint(1, 20)), stall=rng.choice((0.0, 0.1, 0.3)))
        # No error responses with a port reset, whose drops are counted from
        # the updates that were neither finished nor served
        errors_on = kind != "port" and rng.random() < 0.5
        memory.read_error_rate = memory.write_error_rate = 0.05 if errors_on else 0.0
        await env.set_modulator(rng.choice((-1, 1)) * rng.randint(30, 127))
        activity(env, setup.pool, beats=rng.randint(40, 160))
        await taps_idle(env)
        updates = predicted_updates(env)
        old = old_slots(env, updates)
        writes_before = len(memory.writes)
        reads_before = len(memory.reads)
        counted_before = env.model.counters["CNT_ERR_BUS_RESET"]
        if kind == "port":
            step = cocotb.start_soon(env.step())
        else:
            env.barrier.raise_request()
        delay = rng.randint(10, 2500)
        await env.wait_cycles(delay)
        reset_cycle = now_cycle() + 2
        note = f"round {round_index}: {kind} reset {delay} cycles into the step"
        env.log.info(note)

        if kind == "engine":
            await env.reset_engine(cycles=rng.randint(2, 8))
        elif kind == "port":
            await reset_port(env, rng.randint(2, 40))
        else:
            await env.reset(cycles=rng.randint(2, 8))
        if kind == "port":
            await step
        await env.wait_writer_idle()
        memory.read_error_rate = memory.write_error_rate = 0.0
        errors = {read.address for read in memory.reads[reads_before:] if read.resp in plm.ERROR_RESPONSES}
        errors |= {write.address for write in memory.writes[writes_before:] if write.resp in plm.ERROR_RESPONSES}
        if kind == "port":
            await check_port_reset(env, updates, old, reads_before, reset_cycle, note, counted_before, writes_before)
        else:
            cut = [update for update in updates if update.address not in errors]
            check_cut_slots(env, cut, old, set(), note)
        env.check_memory()
        if kind == "port":
            await env.check_counters()
            await env.check_errors()
        else:
            await setup.recover(env)
        await env.clear_errors()
        await learning_steps(env, setup, steps=2, note=note)
        hit("plast.reset", "random_traffic")
    report(env, POINTS)


# ============================================================================
# Accesses in the first cycle after reset
# ============================================================================
def offer_beats(env, setup):
    """One beat on each tap, offered from now on."""
    rng = env.random
    env.pre.send([(rng.choice(setup.pool.axons), 0)])
    env.post.send([(rng.choice(setup.pool.neurons), 0)])
    return len(env.pre.log), len(env.post.log)


def check_beats_waited(env, marks, release, note):
    """Beats offered through reset are taken in the second cycle after it."""
    for tap, mark in ((env.pre, marks[0]), (env.post, marks[1])):
        taken = tap.log[mark:]
        env.check(len(taken) == 1 and taken[0].cycle == release + 1,
                  f"{note}: {tap.kind} beat taken in cycles {[beat.cycle for beat in taken]}, reset ended in "
                  f"{release}")


def stray_at_release(env, kinds):
    """Puts stray R and B beats on the port from the first cycle after a
    port reset. Called between the last edge in reset and the next."""
    # Through the memory's own pin driver, so that it lowers the valids again
    # once the beats are taken
    memory = env.memory
    if "r" in kinds:
        memory.r_current = ReadRecord(None, None, now_cycle() + 1, plm.RESP_OKAY, 0x0123456789ABCDEF, stray=True)
        memory.r_valid = 1
        memory._set("rdata", memory.r_current.data)
        memory._set("rresp", plm.RESP_OKAY)
        memory._set("rlast", 1)
        memory._set("rvalid", 1)
    if "b" in kinds:
        memory.b_current = WriteRecord(None, None, None, 0, 0, plm.RESP_OKAY, False, now_cycle() + 1, stray=True)
        memory.b_valid = 1
        memory._set("bresp", plm.RESP_OKAY)
        memory._set("bvalid", 1)


async def first_cycle_step(env, note, enabled):
    """The request raised through reset is taken in the first cycle."""
    record = env.barrier.current
    await env.barrier.wait_done(1)
    env.check(record.taken_cycle == env.release_cycle,
              f"{note}: request taken in cycle {record.taken_cycle}, reset ended in {env.release_cycle}")
    env.check(record.enabled == enabled, f"{note}: step sampled ENABLE {record.enabled}")
    env.barrier.drop_request()
    await env.barrier.wait_done(0, 8)


ENGINE_FIRST_CYCLE = (
    ("write CTRL, setup phase in reset", True, True, False),
    ("read STEP, setup phase in reset, step_req", True, False, True),
    ("write CTRL, setup phase in the first cycle", False, True, False),
)


@cocotb.test()
async def first_cycle_after_engine_reset(dut):
    """In the first cycle after rst_n alone: an APB access phase whose setup
    fell in reset, or a setup phase, a beat on each tap, step_req, and the
    stale responses of reads that were outstanding. step_req is raised only
    with a read, which holds no request."""
    env = PlastEnv(dut)
    setup = Setup(env, count=800, modulator=70)
    await setup.load(env)
    env.memory.configure(read_latency=(4, 8), write_latency=(1, 4))
    memory = env.memory
    value = regs.CTRL_ENABLE | regs.CTRL_LEARN

    for note, setup_in_reset, write, request in ENGINE_FIRST_CYCLE:
        activity(env, setup.pool, beats=100)
        await taps_idle(env)
        reads_before = len(memory.reads)
        env.barrier.raise_request()
        await wait_until(env, lambda: memory.reads_outstanding >= 6, "reads outstanding")
        keeper = cocotb.start_soon(port_keeps_running(env, 20))
        address, data = (regs.CTRL, value) if write else (regs.STEP, 0)

        # Reset, with the offers made while it is low
        await RisingEdge(dut.clk)
        env.assert_engine_reset()
        await env.wait_cycles(3)
        if setup_in_reset:
            await apb_drive_setup(dut, write, address, data)
        marks = offer_beats(env, setup)
        if request:
            env.barrier.raise_request()
        await RisingEdge(dut.clk)
        env.release_engine_reset()
        if setup_in_reset:
            waits, error, read = await apb_finish(dut)
            env.check(waits == 1 and error == 1 and read == 0,
                      f"{note}: {waits} wait states, PSLVERR {error}, PRDATA {read}")
            env.model.error("APB")
            hit("plast.reset", "first_cycle_apb_setup_in_reset")
        else:
            await apb_drive_setup(dut, write, address, data)
            await RisingEdge(dut.clk)
            waits, error, _ = await apb_finish(dut)
            env.check(waits == 0 and error == 0, f"{note}: {waits} wait states, PSLVERR {error}")
            env.effects.append((now_cycle() + 1, lambda: env.model.write_register("CTRL", value)))
            hit("plast.reset", "first_cycle_apb_setup")
        release = env.release_cycle
        if request:
            await first_cycle_step(env, note, enabled=False)
            hit("plast.reset", "first_cycle_step_req")
        await env.wait_cycles(4)
        check_beats_waited(env, marks, release, note)
        hit("plast.reset", "first_cycle_beats")
        if any(read.r_cycle == release for read in memory.reads[reads_before:]):
            hit("plast.reset", "first_cycle_axi")
        await expect_reg(env, "CTRL", value if write and not setup_in_reset else 0, note)
        await expect_reg(env, "STEP", int(request), note)
        keeper.cancel()
        await env.wait_writer_idle()
        await env.check_counters()
        await env.check_errors()
        await setup.recover(env)
        await learning_steps(env, setup, note=f"after the reset, {note}")
    report(env, POINTS)


@cocotb.test()
async def first_cycle_after_port_reset(dut):
    """In the first cycle after axi_rst_n alone: stray R and B beats, which
    wait for RREADY and BREADY and are counted, an APB access, a beat on
    each tap and step_req, which the engine takes as usual."""
    env = PlastEnv(dut)
    setup = Setup(env, count=800, modulator=70)
    await setup.load(env)
    env.memory.configure(read_latency=(4, 8), write_latency=(1, 4))
    memory = env.memory
    activity(env, setup.pool, beats=60)
    await taps_idle(env)
    updates = predicted_updates(env)
    old = old_slots(env, updates)
    reads_before = len(memory.reads)
    writes_before = len(memory.writes)
    step = cocotb.start_soon(env.step())
    await wait_until(env, lambda: memory.reads_outstanding >= 4, "reads outstanding")
    reset_cycle = now_cycle() + 2
    counted_before = env.model.counters["CNT_ERR_BUS_RESET"]

    await RisingEdge(dut.clk)
    env.assert_port_reset()
    await env.wait_cycles(4)
    loosen_queue_head(env)
    env.release_port_reset()
    await FallingEdge(dut.clk)
    stray_at_release(env, ("r", "b"))
    await RisingEdge(dut.clk)
    release = now_cycle()
    env.check(level(dut.m_axi_rvalid) == 1, "stray R not offered in the first cycle")
    await wait_until(env, lambda: not (memory.r_valid and memory.r_current.stray)
                     and not (memory.b_valid and memory.b_current.stray), "stray beats taken")
    strays = [cycle for _, cycle in memory.strays if cycle >= release]
    env.check(strays == [release + 1, release + 1], f"stray beats taken in cycles {strays}, port reset ended in "
                                                    f"{release}")
    hit("plast.reset", "first_cycle_axi")
    await step
    await env.wait_writer_idle()
    await check_port_reset(env, updates, old, reads_before, reset_cycle, "first cycle after the port reset",
                           counted_before, writes_before)

    # APB, taps and step_req in the first cycle after a second port reset.
    # The beats are queued before the last edge in reset, so that the tap
    # driver offers them from the first cycle on.
    await RisingEdge(dut.clk)
    env.assert_port_reset()
    await env.wait_cycles(3)
    await FallingEdge(dut.clk)
    marks = offer_beats(env, setup)
    await RisingEdge(dut.clk)
    env.release_port_reset()
    access = cocotb.start_soon(env.apb.access(False, regs.STATUS))
    env.barrier.raise_request()
    await RisingEdge(dut.clk)
    release = now_cycle()
    result = await access
    env.check(result.error == 0 and result.waits == 0, f"STATUS read in the first cycle after the port reset: "
                                                       f"PSLVERR {result.error}, {result.waits} wait states")
    for tap, mark in ((env.pre, marks[0]), (env.post, marks[1])):
        taken = tap.log[mark:]
        cycles = [beat.cycle for beat in taken]
        env.check(cycles[:1] == [release], f"{tap.kind} beat taken in cycles {cycles}, port reset ended in {release}")
    await env.barrier.wait_done(1)
    env.check(env.barrier.current.taken_cycle == release, f"request taken in cycle {env.barrier.current.taken_cycle}")
    env.barrier.drop_request()
    await env.barrier.wait_done(0, 8)
    await check_all(env, "first cycle after the port reset")
    await learning_steps(env, setup, note="after the port resets")
    report(env, POINTS)


@cocotb.test()
async def first_cycle_after_whole_reset(dut):
    """Both resets released together, with an APB setup phase in reset, a
    beat on each tap, step_req and a stray R beat all offered in the first
    cycle."""
    env = PlastEnv(dut)
    setup = Setup(env, count=600, modulator=50)
    await setup.load(env)
    activity(env, setup.pool, beats=60)
    await taps_idle(env)
    env.barrier.raise_request()
    await wait_until(env, lambda: env.memory.reads_outstanding >= 2, "reads outstanding")

    await RisingEdge(dut.clk)
    env.assert_engine_reset()
    env.assert_port_reset()
    await env.wait_cycles(4)
    await apb_drive_setup(dut, False, regs.STEP)
    marks = offer_beats(env, setup)
    env.barrier.raise_request()
    await RisingEdge(dut.clk)
    env.release_engine_reset()
    env.release_port_reset()
    await FallingEdge(dut.clk)
    stray_at_release(env, ("r",))
    waits, error, data = await apb_finish(dut)
    env.model.error("APB")
    env.check(waits == 1 and error == 1 and data == 0, f"access across both resets: {waits} wait states, PSLVERR "
                                                       f"{error}, PRDATA {data}")
    release = env.release_cycle
    await first_cycle_step(env, "both resets", enabled=False)
    await env.wait_cycles(4)
    check_beats_waited(env, marks, release, "both resets")
    strays = [cycle for _, cycle in env.memory.strays if cycle >= release]
    env.check(strays == [release + 1], f"stray R taken in cycles {strays}, resets ended in {release}")
    await env.check_counters()
    await env.check_errors()
    await setup.recover(env)
    await learning_steps(env, setup, note="after both resets")
    report(env, POINTS)
