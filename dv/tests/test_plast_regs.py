# ============================================================================
# test_plast_regs.py : plasticity engine registers, windows and counters
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import Rule
from dv.tb import plast_regs as regs
from dv.tb.plast_checks import (
    PORT_RESET_SLACK,
    SYN_ADDR,
    activity,
    conservation,
    expect_reg,
    hit,
    prepare,
    report,
    reset_port,
    taps_idle,
    wait_until,
)
from dv.tb.plast_env import PlastEnv
from dv.tb.ports import level, now_cycle
from dv.tb.regs import ROOT, RegisterHeader

RULE = Rule(dx=190, xi=35, dy=170, yi=45, de=3800, ap=80, am=60, lr_shift=5, wmin=-80, wmax=80)
POINTS = ("plast.register",)
HEADER = ROOT / "include" / "pb_plast_regs.h"

# Reset values and writable bits, as the datasheet gives them
RESET = {
    "ID":            0x50500100,
    "CTRL":          0x0,
    "STATUS":        0x1,
    "ERROR":         0x0,
    "STEP":          0x0,
    "STEP_CYCLES":   0x0,
    "MODULATOR":     0x0,
    "RULE_TRACE":    0x0,
    "RULE_ELIG":     0x0,
    "RULE_WEIGHT":   0x007F8000,
    "PLASTIC_BASE":  0x0,
    "PLASTIC_COUNT": 0x0,
    "SYN_ADDR":      0x0,
}
COUNTER_OFFSETS = {"CNT_PRE": 0x40, "CNT_POST": 0x44, "CNT_UPDATES": 0x48, "CNT_WRITES": 0x4C, "CNT_STEPS": 0x50}
COUNTER_OFFSETS.update({f"CNT_ERR_{name}": 0x60 + 4 * bit for bit, name in enumerate(plm.ERRORS)})
RESET.update(dict.fromkeys(COUNTER_OFFSETS, 0))

WRITABLE = {
    "STEP":         0x0000FFFF,
    "MODULATOR":    0x000000FF,
    "RULE_TRACE":   0xFFFFFFFF,
    "RULE_ELIG":    0xFFFF0FFF,
    "RULE_WEIGHT":  0x00FFFF0F,
    "PLASTIC_BASE": 0x0000FFFF,
    "SYN_ADDR":     0xFFFFFFFC,
}
READ_ONLY = ("ID", "STATUS", "STEP_CYCLES", *COUNTER_OFFSETS)


async def read_all(env, note, expected):
    bad = 0
    for name, value in expected.items():
        seen = await env.read_reg(name)
        if seen != value:
            bad += 1
            env.fail(f"{note}: {name} reads {seen:#x}, expected {value:#x}")
    return bad


def walking(rng):
    return [0xFFFFFFFF, 0] + [rng.getrandbits(32) for _ in range(6)] + [1 << bit for bit in range(32)]


# ============================================================================
# Reset values
# ============================================================================
@cocotb.test()
async def regs_reset_values(dut):
    """Every register after reset from a random start, again after an
    engine reset of a busy block, and kept across a port reset. Tables are
    kept across the engine reset and the staging register is cleared."""
    env = PlastEnv(dut)
    rng = env.random
    env.check(dict(regs.RESET_VALUES) == RESET, "reset values of the register map differ from the datasheet")
    env.check(all(regs.REGISTERS[name] == offset for name, offset in COUNTER_OFFSETS.items()),
              "counter offsets of the register map differ from the datasheet")
    await env.reset()
    await env.wait_cycles(4)
    await read_all(env, "after reset", RESET)
    hit("plast.register", "reset_values")

    # Busy block, then rst_n alone
    pool = await prepare(env, RULE, count=300, modulator=44)
    activity(env, pool)
    await taps_idle(env)
    await env.run_step()
    await env.read_reg(0x01C, error=True)
    await env.write_step(0x4321)
    written = {name: await env.read_reg(name) for name in RESET}
    env.check(sum(value != RESET[name] for name, value in written.items()) >= 10,
              f"too few registers moved from reset before the engine reset: {written}")
    x_values = await env.dump_x(pool.axons[:8])
    rows = await env.dump_rows(range(8))
    await env.apb.write(regs.row_address(5), regs.pack_row(0xABC, 0x5A5))
    await env.reset_engine()
    await env.wait_cycles(4)
    await read_all(env, "after the engine reset", RESET)
    seen = await env.dump_x(pool.axons[:8])
    env.check(seen == x_values, f"pre traces changed across the engine reset: {x_values} to {seen}")
    seen = await env.dump_rows(range(8))
    env.check(seen == rows, f"rows changed across the engine reset: {rows} to {seen}")
    await env.apb.write(regs.elig_address(9), 0x0707)
    seen = await env.dump_rows([9])
    env.check(seen[9] == (0, 0, 0x0707), f"commit after the engine reset gave {seen[9]}, staging not cleared")
    hit("plast.register", "staging_after_reset")

    # Port reset alone keeps the registers
    await env.set_rule(RULE)
    await env.set_window(0x2222, 123, SYN_ADDR)
    await env.set_modulator(-9)
    before = {name: await env.read_reg(name) for name in RESET if name != "STATUS"}
    await env.reset_port()
    await env.wait_cycles(4)
    await read_all(env, "after a port reset", before)
    report(env, POINTS)


# ============================================================================
# Register fields
# ============================================================================
@cocotb.test()
async def regs_fields(dut):
    """RW fields with reserved bits, RO registers, W1 bits of CTRL, W1C
    bits of ERROR and the ignored address bits [1:0]."""
    env = PlastEnv(dut)
    rng = env.random
    await env.start(rule=RULE, count=50, syn_addr=SYN_ADDR, enable=False, learn=False)

    # RW registers
    for name, mask in WRITABLE.items():
        for value in walking(rng):
            await env.write_reg(name, value)
            await expect_reg(env, name, value & mask, f"{name} after writing {value:#x}")
    for value in [0, 1, plm.NUM_PLASTIC, plm.NUM_PLASTIC - 1] + [rng.randrange(plm.NUM_PLASTIC) for _ in range(8)]:
        await env.write_reg("PLASTIC_COUNT", value)
        await expect_reg(env, "PLASTIC_COUNT", value, f"PLASTIC_COUNT after writing {value:#x}")
    hit("plast.register", "rw_fields")
    hit("plast.register", "reserved_bits")

    # CTRL: ENABLE and LEARN kept, COUNTER_CLEAR reads zero
    for value in rng.sample(range(16), 16) * 2:
        value &= ~regs.CTRL_CLEAR
        await env.write_reg("CTRL", value | rng.getrandbits(32) & ~0xF)
        await expect_reg(env, "CTRL", value & 0x3, f"CTRL after writing {value:#x}")
    await env.write_reg("CTRL", regs.CTRL_CLEAR | regs.CTRL_LEARN)
    await expect_reg(env, "CTRL", regs.CTRL_LEARN, "CTRL during CLEAR")
    await env.wait_status(regs.STATUS_CLEARING, False)
    env.clearing = False
    hit("plast.register", "w1_reads_zero")

    # Read-only registers ignore writes without an error
    for name in READ_ONLY:
        before = await env.read_reg(name)
        await env.write_reg(name, 0xFFFFFFFF)
        await env.write_reg(name, 0)
        await expect_reg(env, name, before, f"{name} after writes")
    hit("plast.register", "read_only_ignored")

    # ERROR: one flag each from an APB error, an out-of-window beat and a stray R
    await env.set_ctrl(enable=True, learn=False)
    await env.read_reg(0x02C, error=True)
    env.pre.send([(3, env.model.step ^ 0x8000)])
    await taps_idle(env)
    env.memory.send_stray("r")
    await wait_until(env, lambda: not env.memory.stray_queue and not env.memory.r_valid, "stray R taken")
    await env.wait_cycles(8)
    flags = regs.ERROR_BITS["APB"] | regs.ERROR_BITS["OUT_OF_WINDOW"] | regs.ERROR_BITS["STRAY"]
    await expect_reg(env, "ERROR", flags, "three errors")
    await env.write_reg("ERROR", 0)
    await expect_reg(env, "ERROR", flags, "after writing 0")
    await env.write_reg("ERROR", 0xFFFFFF00 | regs.ERROR_BITS["LATE"])
    await expect_reg(env, "ERROR", flags, "after writing reserved bits and a clear flag")
    hit("plast.register", "w1c_zero_keeps")
    await env.write_reg("ERROR", regs.ERROR_BITS["STRAY"])
    await expect_reg(env, "ERROR", flags & ~regs.ERROR_BITS["STRAY"], "after clearing STRAY")
    await env.write_reg("ERROR", 0xFF)
    await expect_reg(env, "ERROR", 0, "after clearing every flag")
    hit("plast.register", "w1c_error")
    await env.check_counters()

    # Address bits [1:0]
    for low in range(1, 4):
        await env.write_reg(regs.STEP + low, 0x1110 + low)
        for other in range(4):
            value = await env.read_reg(regs.STEP + other)
            env.check(value == 0x1110 + low, f"STEP written at +{low} reads {value:#x} at +{other}")
    await env.apb.write(regs.x_address(77) + 3, 0x5A)
    value = await env.apb.read(regs.x_address(77) + 1)
    env.check(value == 0x5A, f"X[77] through unaligned addresses reads {value:#x}")
    env.model.set_x(77, 0x5A)
    hit("plast.register", "address_low_bits")
    await env.check_counters()
    await env.check_errors()
    report(env, POINTS)


# ============================================================================
# Table windows
# ============================================================================
@cocotb.test()
async def regs_table_windows(dut):
    """Every trace of both windows, a sample of plastic rows through the
    shared staging register, and the wait states of each kind of access."""
    env = PlastEnv(dut)
    rng = env.random
    await env.start(rule=RULE, count=0, syn_addr=SYN_ADDR)
    waits = {}

    def note_waits(kind):
        waits[kind] = max(waits.get(kind, 0), env.apb.last.waits)

    # Traces, with junk above bit 7
    for name, count, address in (("X", plm.NUM_AXONS, regs.x_address), ("Y", plm.NUM_NEURONS, regs.y_address)):
        written = {}
        for unit in range(count):
            value = rng.getrandbits(32)
            written[unit] = value & 0xFF
            await env.apb.write(address(unit), value)
            note_waits(f"{name} write")
        bad = 0
        for unit in rng.sample(range(count), count):
            value = await env.apb.read(address(unit))
            note_waits(f"{name} read")
            if value != written[unit]:
                bad += 1
                if bad <= 6:
                    env.fail(f"{name}[{unit}] reads {value:#x}, written {written[unit]:#x}")
        env.check(bad == 0, f"{bad} entries of {name} differ")
        hit("plast.register", "x_window" if name == "X" else "y_window")

    # Rows: ROW at any k stages, ELIG at k commits
    ks = sorted(set(rng.sample(range(plm.NUM_PLASTIC), 1500)) | {0, 1, plm.NUM_PLASTIC - 1})
    rows = {}
    for k in ks:
        axon, neuron, elig = rng.randrange(plm.NUM_AXONS), rng.randrange(plm.NUM_NEURONS), rng.getrandbits(16)
        await env.apb.write(regs.row_address(rng.randrange(plm.NUM_PLASTIC)),
                            regs.pack_row(axon, neuron) | rng.getrandbits(32) & 0xFF800000)
        note_waits("ROW write")
        await env.apb.write(regs.elig_address(k), elig | rng.getrandbits(16) << 16)
        note_waits("ELIG write")
        rows[k] = (axon, neuron, elig)
    bad = 0
    for k in rng.sample(ks, len(ks)):
        row = await env.apb.read(regs.row_address(k))
        note_waits("ROW read")
        elig = await env.apb.read(regs.elig_address(k))
        note_waits("ELIG read")
        axon, neuron, want = rows[k]
        if row != regs.pack_row(axon, neuron) or elig != want:
            bad += 1
            if bad <= 6:
                env.fail(f"row {k} reads ROW {row:#x} ELIG {elig:#x}, written a {axon} n {neuron} e {want:#x}")
    env.check(bad == 0, f"{bad} rows differ")
    hit("plast.register", "row_staging")
    hit("plast.register", "row_commit")

    # A ROW write alone changes no row, and staging outlives commits
    k = rng.choice(ks)
    await env.apb.write(regs.row_address(k), regs.pack_row(0x0F0, 0x70F))
    row = await env.apb.read(regs.row_address(k))
    env.check(row == regs.pack_row(*rows[k][:2]), f"row {k} reads {row:#x} after a ROW write alone")
    hit("plast.register", "row_write_alone")
    for other in rng.sample(ks, 3):
        await env.apb.write(regs.elig_address(other), 0x8001)
        row = await env.apb.read(regs.row_address(other))
        elig = await env.apb.read(regs.elig_address(other))
        env.check(row == regs.pack_row(0x0F0, 0x70F) and elig == 0x8001,
                  f"row {other} reads ROW {row:#x} ELIG {elig:#x} after a commit from the kept staging")

    # Wait states
    for name in ("CTRL", "STATUS", "CNT_PRE", "RULE_ELIG"):
        await env.read_reg(name)
        note_waits("register read")
    await env.write_reg("MODULATOR", 5)
    note_waits("register write")
    env.log.info("longest wait by access: %s", waits)
    for kind, longest in waits.items():
        limit = 0 if kind.startswith("register") else 16
        env.check(longest <= limit, f"{kind}: {longest} wait states, at most {limit} allowed")
    hit("plast.register", "window_wait_states")
    report(env, POINTS)


# ============================================================================
# Counters and errors after a known run
# ============================================================================
@cocotb.test()
async def regs_counters_after_run(dut):
    """Every counter and error flag after a run with recorded, late and
    out-of-window beats, read and write errors, stray beats, refused
    accesses, a broken handshake and a port reset, then COUNTER_CLEAR."""
    env = PlastEnv(dut)
    rng = env.random
    pool = await prepare(env, RULE, count=800, modulator=75)
    memory = env.memory
    memory.configure(read_latency=(4, 20), write_latency=(1, 10), stall=0.1)

    # Beats on both taps in each cycle of two steps
    step = env.model.step
    env.pre.generator = lambda cycle, n: (rng.choice(pool.axons), (n + rng.choice((-1, 0, 0, 1))) & 0xFFFF)
    env.post.generator = lambda cycle, n: (rng.choice(pool.neurons), (n + rng.choice((-1, 0, 0, 2))) & 0xFFFF)
    memory.read_error_rate = 0.05
    memory.write_error_rate = 0.05
    await env.run_step(check=False)
    await env.run_step(check=False)
    env.pre.generator = env.post.generator = None
    await taps_idle(env)
    memory.read_error_rate = memory.write_error_rate = 0.0
    env.check(env.model.step == (step + 2) & 0xFFFF, "two steps expected")

    # Stray beats, refused accesses, an early drop and a port reset
    memory.send_stray("r")
    memory.send_stray("b")
    await wait_until(env, lambda: not memory.stray_queue and not memory.r_valid and not memory.b_valid,
                     "stray beats taken")
    await env.read_reg(0x0005C, error=True)
    await env.write_reg(0x14000, 1, error=True)
    await RisingEdge(dut.clk)
    env.barrier.raise_request()
    await RisingEdge(dut.clk)
    env.barrier.drop_request()
    await RisingEdge(dut.clk)
    env.check(level(dut.step_done) == 0, "step_done high when the early drop was sampled")
    env.model.error("STEP_PROTOCOL")
    await env.barrier.wait_done(1)
    await env.barrier.wait_done(0, 8)
    activity(env, pool, beats=60)
    await taps_idle(env)
    counted_before = env.model.counters["CNT_ERR_BUS_RESET"]
    step_task = cocotb.start_soon(env.step())
    await wait_until(env, lambda: memory.reads_outstanding >= 4, "reads outstanding")
    await reset_port(env, 3)
    await step_task
    await env.wait_writer_idle()
    dropped = await env.read_reg("CNT_ERR_BUS_RESET") - counted_before
    extra = dropped - (env.model.counters["CNT_ERR_BUS_RESET"] - counted_before)
    if 0 < extra <= PORT_RESET_SLACK + 1:
        env.model.count_event("CNT_ERR_BUS_RESET", extra)

    await env.check_counters()
    await env.check_errors()
    await conservation(env, "known run")
    for name in plm.COUNTERS:
        env.check(env.model.counters[name] > 0, f"{name} did not count in the run")
    env.check(env.model.errors == 0xFF, f"ERROR {env.model.errors:#x}, every flag expected")
    hit("plast.register", "counters_after_run")

    # COUNTER_CLEAR zeroes the counters and keeps the flags
    await env.counter_clear()
    await env.check_counters()
    await env.check_errors()
    await expect_reg(env, "CTRL", regs.CTRL_ENABLE | regs.CTRL_LEARN, "after COUNTER_CLEAR")
    hit("plast.register", "counter_clear")
    report(env, POINTS)


# ============================================================================
# STATUS and STEP_CYCLES
# ============================================================================
async def status_at_offset(env, offset):
    """Raises a request and reads STATUS with its setup phase offset cycles
    after the request cycle, then completes the step. Returns STATUS."""
    dut = env.dut
    await RisingEdge(dut.clk)
    request_cycle = now_cycle() + 1
    record = env.barrier.raise_request()
    await env.wait_cycles(offset)
    access = await env.apb.access(False, regs.STATUS)
    env.check(access.setup_cycle == request_cycle + offset and record.taken_cycle == request_cycle,
              f"STATUS read set up in cycle {access.setup_cycle}, request taken in {record.taken_cycle}, "
              f"{request_cycle} meant")
    await env.barrier.wait_done(1)
    env.barrier.drop_request()
    await env.barrier.wait_done(0, 8)
    return access.data, record


def check_phase_sequence(env, statuses, allowed, note):
    """Phases by offset never go back, each is allowed, and STEPPING goes
    with each phase but idle."""
    order = [regs.phase(status) for status in statuses]
    env.check(all(phase in allowed for phase in order), f"{note}: phases {order} by offset")
    env.check(order == sorted(order), f"{note}: phases {order} by offset go back")
    for status in statuses:
        stepping = bool(status & regs.STATUS_STEPPING)
        env.check(stepping == (regs.phase(status) != regs.PHASE_IDLE),
                  f"{note}: STATUS {status:#x}, STEPPING and PHASE disagree")
    return order


async def check_step_cycles(env, record, note):
    value = await env.read_reg("STEP_CYCLES")
    env.check(value == record.cycles, f"{note}: STEP_CYCLES {value}, step_done {record.cycles} cycles after the "
                                      f"request")


@cocotb.test()
async def regs_status(dut):
    """STATUS through reset, the phases of enabled and disabled steps,
    CLEAR and a busy writer, and STEP_CYCLES after each kind of step."""
    env = PlastEnv(dut)
    rng = env.random
    await env.reset()
    await expect_reg(env, "STATUS", regs.STATUS_IDLE, "after reset")
    hit("plast.register", "status_idle")
    pool = await prepare(env, RULE, count=3000, modulator=0)

    # Drain, from a read at each offset of the request cycle
    statuses = []
    for offset in range(5):
        status, record = await status_at_offset(env, offset)
        statuses.append(status)
        await check_step_cycles(env, record, f"enabled step, read at offset {offset}")
    order = check_phase_sequence(env, statuses, (regs.PHASE_IDLE, regs.PHASE_DRAIN, regs.PHASE_SWEEP),
                                 "enabled step")
    env.check(regs.PHASE_DRAIN in order, f"no read showed the drain: phases {order} by offset")
    if regs.PHASE_DRAIN in order:
        hit("plast.register", "status_phase_drain")

    # Disabled steps show the drain phase until step_done
    await env.set_ctrl(enable=False, learn=True)
    statuses = []
    for offset in range(4):
        status, record = await status_at_offset(env, offset)
        statuses.append(status)
        await check_step_cycles(env, record, f"disabled step, read at offset {offset}")
    order = check_phase_sequence(env, statuses, (regs.PHASE_IDLE, regs.PHASE_DRAIN, regs.PHASE_DONE),
                                 "disabled step")
    env.check(regs.PHASE_DRAIN in order, f"disabled step: no read showed phase 1, phases {order} by offset")
    await env.set_ctrl(enable=True, learn=True)

    # Sweep, trace pass and done, polled through a step held at done
    activity(env, pool)
    await taps_idle(env)
    seen = []
    task = cocotb.start_soon(env.step(drop=300))
    while not task.done():
        status = await env.read_reg("STATUS")
        seen.append(status)
        env.check(not status & regs.STATUS_IDLE or not status & regs.STATUS_STEPPING,
                  f"STATUS {status:#x}: IDLE with STEPPING")
    record = await task
    phases = [regs.phase(status) for status in seen]
    for phase, point in ((regs.PHASE_SWEEP, "status_phase_sweep"), (regs.PHASE_TRACE, "status_phase_trace"),
                         (regs.PHASE_DONE, "status_phase_done")):
        env.check(phase in phases, f"phase {phase} never read in a step, phases {sorted(set(phases))}")
        if phase in phases:
            hit("plast.register", point)
    ordered = [phase for index, phase in enumerate(phases) if index == 0 or phase != phases[index - 1]]
    canonical = (regs.PHASE_IDLE, regs.PHASE_DRAIN, regs.PHASE_SWEEP, regs.PHASE_TRACE, regs.PHASE_DONE,
                 regs.PHASE_IDLE)
    positions = [canonical.index(phase, 1) if phase else len(canonical) - 1 for phase in ordered[1:]]
    env.check(positions == sorted(positions), f"phases in the order read: {ordered}")
    env.check(all(status & regs.STATUS_STEPPING for status, phase in zip(seen, phases) if phase),
              "STEPPING clear in a phase")
    hit("plast.register", "status_stepping")
    await check_step_cycles(env, record, "step held at done")
    await expect_reg(env, "STATUS", regs.STATUS_IDLE, "after the step")

    # CLEAR
    await env.write_reg("CTRL", regs.CTRL_ENABLE | regs.CTRL_LEARN | regs.CTRL_CLEAR)
    status = await env.read_reg("STATUS")
    env.check(status == regs.STATUS_CLEARING | regs.PHASE_CLEAR << regs.STATUS_PHASE_SHIFT,
              f"STATUS {status:#x} during CLEAR")
    await env.wait_status(regs.STATUS_CLEARING, False)
    env.clearing = False
    await expect_reg(env, "STATUS", regs.STATUS_IDLE, "after CLEAR")
    hit("plast.register", "status_clearing")
    hit("plast.register", "status_phase_clear")

    # Writer busy: write responses held after the step
    await env.set_window(count=30)
    await env.load_rows(pool.rows(rng, 30, elig=(8000, 20000)))
    await env.set_modulator(100)
    activity(env, pool)
    await taps_idle(env)
    env.memory.hold_b = True
    record = await env.step()
    await check_step_cycles(env, record, "learning step")
    status = await env.read_reg("STATUS")
    env.check(status == regs.STATUS_WB_BUSY, f"STATUS {status:#x} with write responses held")
    hit("plast.register", "status_wb_busy")
    env.memory.hold_b = False
    await env.wait_writer_idle()
    await expect_reg(env, "STATUS", regs.STATUS_IDLE, "writer drained")
    hit("plast.register", "step_cycles")
    await env.check_counters()
    await env.check_state()
    report(env, POINTS)


# ============================================================================
# Register header
# ============================================================================
HEADER_FIELDS = {
    "CTRL": {"ENABLE": regs.CTRL_ENABLE, "LEARN": regs.CTRL_LEARN, "CLEAR": regs.CTRL_CLEAR,
             "COUNTER_CLEAR": regs.CTRL_COUNTER_CLEAR},
    "STATUS": {"IDLE": regs.STATUS_IDLE, "STEPPING": regs.STATUS_STEPPING, "CLEARING": regs.STATUS_CLEARING,
               "WB_BUSY": regs.STATUS_WB_BUSY, "PHASE": regs.STATUS_PHASE},
    "ERROR": dict(regs.ERROR_BITS),
    "STEP": {"N": regs.STEP_MASK},
    "MODULATOR": {"M": regs.MODULATOR_MASK},
    "RULE_TRACE": {"DX": Rule(dx=0xFF).pack()[0], "XI": Rule(xi=0xFF).pack()[0], "DY": Rule(dy=0xFF).pack()[0],
                   "YI": Rule(yi=0xFF).pack()[0]},
    "RULE_ELIG": {"DE": Rule(de=0xFFF).pack()[1], "AP": Rule(ap=0xFF).pack()[1], "AM": Rule(am=0xFF).pack()[1]},
    "RULE_WEIGHT": {"LR_SHIFT": Rule(lr_shift=0xF, wmin=0, wmax=0).pack()[2],
                    "WMIN": Rule(wmin=-1, wmax=0).pack()[2], "WMAX": Rule(wmin=0, wmax=-1).pack()[2]},
    "PLASTIC_BASE": {"": regs.PLASTIC_BASE_MASK},
    "PLASTIC_COUNT": {"": regs.PLASTIC_COUNT_MASK},
}
HEADER_WORDS = {
    "PB_PLAST_SYN_ADDR_MASK": regs.SYN_ADDR_MASK,
    "PB_PLAST_TRACE_MASK": regs.TRACE_MASK,
    "PB_PLAST_ROW_AXON_MASK": regs.ROW_AXON,
    "PB_PLAST_ROW_NEURON_MASK": regs.ROW_NEURON,
    "PB_PLAST_ELIG_MASK": regs.ELIG_MASK,
    "PB_PLAST_SLOT_WEIGHT_MASK": plm.WEIGHT_MASK,
    "PB_PLAST_PRE_AXON_MASK": plm.pre_beat(0xFFF, 0),
    "PB_PLAST_PRE_TAG_MASK": plm.pre_beat(0, 0xFFFF),
    "PB_PLAST_POST_NEURON_MASK": plm.post_beat(0x7FF, 0),
    "PB_PLAST_POST_STEP_MASK": plm.post_beat(0, 0xFFFF),
    "PB_PLAST_NUM_AXONS": plm.NUM_AXONS,
    "PB_PLAST_NUM_NEURONS": plm.NUM_NEURONS,
    "PB_PLAST_NUM_ROWS": plm.NUM_PLASTIC,
    "PB_PLAST_NUM_SYNAPSES": plm.NUM_SYNAPSES,
    "PB_PLAST_MAX_COUNT": regs.PLASTIC_COUNT_MAX,
    "PB_PLAST_NUM_ERRORS": len(plm.ERRORS),
    "PB_PLAST_ID_VALUE": regs.RESET_VALUES["ID"],
    "PB_PLAST_STATUS_RESET": regs.RESET_VALUES["STATUS"],
    "PB_PLAST_RULE_WEIGHT_RESET": regs.RESET_VALUES["RULE_WEIGHT"],
    "PB_PLAST_WIN_X_BASE": regs.X_BASE,
    "PB_PLAST_WIN_Y_BASE": regs.Y_BASE,
    "PB_PLAST_WIN_PTAB_BASE": regs.PTAB_BASE,
}


@cocotb.test()
async def regs_header(dut):
    """Every offset, field, window and constant of the register header
    against the testbench's register map, and the block's reset values of
    ID, STATUS and RULE_WEIGHT against the header."""
    env = PlastEnv(dut)
    header = RegisterHeader(HEADER)
    values = header.values

    def expect(name, want):
        if name not in values:
            env.fail(f"{HEADER.name} has no {name}")
        elif values[name] != want:
            env.fail(f"{HEADER.name}: {name} is {values[name]:#x}, the register map has {want:#x}")

    # Offsets, both ways
    for name, offset in regs.REGISTERS.items():
        expect(f"PB_PLAST_REG_{name}", offset)
    extra = [name for name in values if name.startswith("PB_PLAST_REG_") and name[13:] not in regs.REGISTERS
             and name not in ("PB_PLAST_REG_CNT_ERR_BASE", "PB_PLAST_REG_CNT_ERR_STRIDE")]
    env.check(not extra, f"offsets in the header that the register map lacks: {extra}")
    for bit, name in enumerate(plm.ERRORS):
        env.check(header.call("PB_PLAST_REG_CNT_ERR", bit) == regs.ERROR_COUNTERS[f"CNT_ERR_{name}"],
                  f"PB_PLAST_REG_CNT_ERR({bit}) differs from CNT_ERR_{name}")

    # Fields: mask and shift of each
    for register, fields in HEADER_FIELDS.items():
        for field, mask in fields.items():
            stem = f"PB_PLAST_{register}_{field}" if field else f"PB_PLAST_{register}"
            expect(f"{stem}_MASK", mask)
            shift = (mask & -mask).bit_length() - 1
            if f"{stem}_SHIFT" in values or register not in ("PLASTIC_BASE", "PLASTIC_COUNT"):
                expect(f"{stem}_SHIFT", shift)
    for phase in ("IDLE", "DRAIN", "SWEEP", "TRACE", "DONE", "CLEAR"):
        expect(f"PB_PLAST_PHASE_{phase}", getattr(regs, f"PHASE_{phase}"))
    expect("PB_PLAST_ERROR_ALL_MASK", regs.ERROR_ALL)
    for name, value in HEADER_WORDS.items():
        expect(name, value)

    # Windows, at both ends and in between
    for unit in (0, 1, 1000, plm.NUM_AXONS - 1):
        env.check(header.call("PB_PLAST_WIN_X_ADDR", unit) == regs.x_address(unit), f"X address of {unit}")
    for unit in (0, 1, 1000, plm.NUM_NEURONS - 1):
        env.check(header.call("PB_PLAST_WIN_Y_ADDR", unit) == regs.y_address(unit), f"Y address of {unit}")
    for k in (0, 1, 5000, plm.NUM_PLASTIC - 1):
        env.check(header.call("PB_PLAST_WIN_PTAB_ROW", k) == regs.row_address(k), f"ROW address of row {k}")
        env.check(header.call("PB_PLAST_WIN_PTAB_ELIG", k) == regs.elig_address(k), f"ELIG address of row {k}")
    for base, k in ((0, 0), (65530, 10), (100, 16383)):
        env.check(header.call("PB_PLAST_SLOT_INDEX", base, k) == (base + k) % plm.NUM_SYNAPSES,
                  f"slot index of row {k} from base {base}")
    env.check(header.call("PB_PLAST_SLOT_ADDR", SYN_ADDR, 5) == plm.slot_address(SYN_ADDR, 5), "slot address")

    # The block itself
    await env.reset()
    await env.wait_cycles(4)
    for name in ("ID", "STATUS", "RULE_WEIGHT"):
        define = {"ID": "PB_PLAST_ID_VALUE", "STATUS": "PB_PLAST_STATUS_RESET",
                  "RULE_WEIGHT": "PB_PLAST_RULE_WEIGHT_RESET"}[name]
        await expect_reg(env, name, values.get(define, -1), f"{name} against {define}")
    hit("plast.register", "header")
    report(env, POINTS)
