# ============================================================================
# test_regs.py : APB registers, counters and profile commits
# ============================================================================

import copy

import cocotb

import dv.model.pb_model as pm
from dv.model.pb_model import Profile
from dv.tb.control import (
    ALL,
    ALWAYS,
    COUNTERS,
    QUIET,
    READ_ONLY,
    ControlEnv,
    membrane_for,
)
from dv.tb.control_cover import cover_check, report
from dv.tb.coverage import cover_traffic
from dv.tb.env import wait_cycles
from dv.tb.ports import now_cycle
from dv.tb.stimulus import SynapseSpace, hot_entries, random_entries, striped_entries


# Reads of STEP wait this long after a write, except in test_step_write,
# which reads STEP in the transfer right after the write.
STEP_SETTLE = 2


async def start(env, profiles=None, neurons=True):
    chosen = {index: QUIET for index in range(pm.NUM_PROFILES)}
    chosen.update(profiles or {})
    await env.start(profiles=chosen)
    if neurons:
        await env.load_neurons({neuron: (0, 0, 0) for neuron in ALL})


def spec_ctrl(env, value):
    """CTRL bits of a header value in the specification's positions."""
    spec = 0
    for name, bit in (("ENABLE", pm.CTRL_ENABLE), ("RING_CLEAR", pm.CTRL_RING_CLEAR),
                      ("COUNTER_CLEAR", pm.CTRL_COUNTER_CLEAR)):
        if value & env.mask("CTRL", name):
            spec |= bit
    return spec


def spec_error(env, value):
    spec = 0
    for index, name in enumerate(("LATE", "OUT_OF_WINDOW", "LIST_ERROR", "RING_CLEAR", "STEP_WRITE", "STEP_PROTOCOL")):
        if value & env.mask("ERROR", name):
            spec |= 1 << index
    return spec


def header_error(env, spec):
    value = 0
    for index, name in enumerate(("LATE", "OUT_OF_WINDOW", "LIST_ERROR", "RING_CLEAR", "STEP_WRITE", "STEP_PROTOCOL")):
        if spec >> index & 1:
            value |= env.mask("ERROR", name)
    return value


async def check_error_register(env, note):
    value = await env.read_reg("ERROR")
    expected = header_error(env, env.model.errors)
    env.check(value == expected, f"{note}: ERROR reads {value:#x}, model {expected:#x}")
    return value


# ============================================================================
# Reset values and address decode
# ============================================================================
@cocotb.test()
async def test_reset_values(dut):
    env = ControlEnv(dut)
    await env.reset(wait_sweep=False)
    release = now_cycle()
    await env.check_reset_state()
    for name in ("ID", "CTRL", "STATUS", "ERROR", "STEP", "PHASE_CYCLES", "CNT", "PROFILE"):
        cover_check(f"{name}.reset")
    await env.sweep_length(release)
    status = await env.status()
    env.check(status == env.mask("STATUS", "IDLE"), f"STATUS reads {status:#x} after the sweep")

    # Address bits [1:0] are ignored
    for name in ("ID", "STEP", "CNT_STEPS", "ERROR"):
        base = env.regs.offset(name)
        expected = await env.apb.read(base)
        for low in (1, 2, 3):
            seen = await env.apb.read(base | low)
            env.check(seen == expected, f"{name} at {base | low:#05x} reads {seen:#x}, at {base:#05x} {expected:#x}")
    await env.apb.write(env.regs.offset("STEP") | 3, 0x0BEE)
    env.model.write_step(0x0BEE)
    await wait_cycles(env, STEP_SETTLE)
    await env.check_reg("STEP")
    await env.apb.write(env.regs.profile_hi_offsets[2] | 1, 0x0155)
    env.model.write_profile_hi(2, 0x0155)
    await env.check_profiles()
    cover_check("address_low_bits_ignored")

    # Change every writable register and the counters, then reset again
    rng = env.random
    await env.load_lists({9: (100, [(5, 1, 3), (6, 2, 4)])})
    for index in range(pm.NUM_PROFILES):
        await env.write_profile(index, Profile(rng.randrange(4096), rng.randint(-5000, 5000), 1, rng.randrange(256)))
    await env.write_step(0x0777)
    await env.enable()
    env.send_events([(9, 0x0777), (9, 0x0776), (9, 0x0779)])
    await env.wait_idle()
    await env.write_ctrl(True, ring_clear=True, ring_clear_allowed=False)
    await env.check_model_registers()
    await env.reset(wait_sweep=False)
    await env.check_reset_state()
    await env.wait_status("SWEEP_BUSY", False)
    await env.finish()


# ============================================================================
# Access types
# ============================================================================
@cocotb.test()
async def test_access_types(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, neurons=False)

    # Read-only registers ignore writes, without an error
    await env.load_lists({3: (40, [(9, 1, 5)])})
    env.send_events([(3, 0), (3, 0xFFFF), (3, 7)])
    await env.wait_idle()
    for name in READ_ONLY:
        before = await env.read_reg(name)
        for value in (0xFFFFFFFF, 0, rng.getrandbits(32)):
            await env.write_reg(name, value)
            seen = await env.read_reg(name)
            env.check(seen == before, f"{name} changed from {before:#x} to {seen:#x} by a write of {value:#x}")
        group = "CNT" if name.startswith("CNT_") else name
        cover_check(f"{group}.write_ignored")
    await env.check_model_registers()

    # CTRL reads back ENABLE alone
    enable = env.mask("CTRL", "ENABLE")
    for value in (0xFFFFFFF8 | enable, 0, enable, 0xFFFFFFF8, enable | env.mask("CTRL", "COUNTER_CLEAR")):
        await env.write_reg("CTRL", value)
        env.model.write_ctrl(spec_ctrl(env, value))
        await env.check_reg("CTRL")
    cover_check("CTRL.ENABLE.rw")
    cover_check("CTRL.w1_reads_zero")
    await env.write_ctrl(False, ring_clear=True)
    await env.sweep_length(env.apb.last.end_cycle)
    await env.check_reg("CTRL")
    await env.enable()

    # STEP holds 16 bits
    for value in (0xFFFFFFFF, 0xABCD1234, 0x00010000, 0x0000FFFE):
        await env.write_reg("STEP", value)
        env.model.write_step(value & pm.STEP_MASK)
        await wait_cycles(env, STEP_SETTLE)
        await env.check_reg("STEP")
    cover_check("STEP.rw_idle")

    # Ones written to ERROR clear flags and never set one
    for _ in range(2):
        await env.write_reg("ERROR", 0xFFFFFFFF)
        env.model.write_error(0x3F)
        await check_error_register(env, "after a write of all ones")

    # PROFILE_LO holds 32 bits and PROFILE_HI 13
    for index in rng.sample(range(pm.NUM_PROFILES), 6):
        low, high = rng.getrandbits(32), 0xFFFFE000 | rng.getrandbits(13)
        await env.apb.write(env.regs.profile_lo_offsets[index], low)
        env.model.write_profile_lo(index, low)
        await env.apb.write(env.regs.profile_hi_offsets[index], high)
        env.model.write_profile_hi(index, high)
    await env.apb.write(env.regs.profile_lo_offsets[1], 0xFFFFFFFF)
    env.model.write_profile_lo(1, 0xFFFFFFFF)
    await env.apb.write(env.regs.profile_hi_offsets[1], 0xFFFFFFFF)
    env.model.write_profile_hi(1, 0xFFFFFFFF)
    await env.check_profiles()
    cover_check("PROFILE_LO.rw")
    cover_check("PROFILE_HI.rw")
    cover_check("reserved_bits_zero")

    # A low write alone leaves the committed profile, and the staging
    # register is shared by all profiles
    await env.apb.write(env.regs.profile_lo_offsets[4], 0x13572468)
    env.model.write_profile_lo(4, 0x13572468)
    await env.check_profiles()
    cover_check("PROFILE.lo_alone_keeps")
    await env.apb.write(env.regs.profile_hi_offsets[11], 0x0ACE)
    env.model.write_profile_hi(11, 0x0ACE)
    await env.check_profiles()
    cover_check("PROFILE.staging_shared")
    await env.finish()


# ============================================================================
# ERROR flags
# ============================================================================
@cocotb.test()
async def test_error_w1c(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    space = SynapseSpace(rng, start=300)
    good = random_entries(rng, 6, delays=(1, 2))
    bad = [entry + (False,) for entry in random_entries(rng, 5, delays=(3,))]
    await env.load_lists({1: (space.take(6), good), 2: (space.take(5), bad)})
    step = 0x0040
    await env.write_step(step)

    # One cause at a time, in ERROR bit order
    causes = [
        ("LATE", [(1, step), (1, step - 1)]),
        ("OUT_OF_WINDOW", [(1, step + 2)]),
        ("LIST_ERROR", [(2, step)]),
    ]
    for name, events in causes:
        env.send_events(events)
        await env.wait_idle()
        await check_error_register(env, f"after the cause of {name}")
    await env.write_ctrl(True, ring_clear=True, ring_clear_allowed=False)
    await env.read_settled("ERROR", header_error(env, env.model.errors), "after a refused ring clear")
    cover_check("CTRL.RING_CLEAR.refused")

    # STEP write while step_done is high, then an early drop of step_req
    env.barrier.set_timing(drop=(20, 20))
    handshake = cocotb.start_soon(env.barrier.step())
    await env.wait_done(1)
    await env.write_step(0x1111, stepping=True)
    await handshake
    env.barrier.set_timing()
    await check_error_register(env, "after a STEP write while stepping")
    await env.barrier.step_early_drop(hold_cycles=30)
    value = await check_error_register(env, "after an early drop of step_req")
    for name in ("LATE", "OUT_OF_WINDOW", "LIST_ERROR", "RING_CLEAR", "STEP_WRITE", "STEP_PROTOCOL"):
        if value & env.mask("ERROR", name):
            cover_check(f"ERROR.{name}")

    # Zero and reserved bits clear nothing
    for value in (0, 0xFFFFFFC0 & ~header_error(env, 0x3F)):
        await env.write_reg("ERROR", value)
        await check_error_register(env, f"after a write of {value:#x}")
    cover_check("ERROR.w1c_zero_keeps")

    # Each flag alone, in random order
    for index in rng.sample(range(6), 6):
        await env.write_reg("ERROR", header_error(env, 1 << index))
        env.model.write_error(1 << index)
        await check_error_register(env, f"after clearing bit {index}")
    cover_check("ERROR.w1c_single")

    # A flag sets again on its next cause
    env.send_events([(1, step + 7)])
    await env.wait_idle()
    await check_error_register(env, "after a second out-of-window event")
    await env.check_model_registers()
    await env.finish()


# ============================================================================
# Unmapped APB addresses
# ============================================================================
@cocotb.test()
async def test_apb_unmapped(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, neurons=False)

    # Give every writable register and the counters a value that an
    # aliased write would disturb
    for index in range(pm.NUM_PROFILES):
        await env.write_profile(index, Profile(rng.randrange(4096), rng.randint(-9999, 9999), 1, rng.randrange(256)))
    await env.write_step(0x3456)
    await env.load_lists({0: (10, [(1, 1, 1), (2, 2, 2)])})
    env.send_events([(0, 0x3456), (0, 0x3455), (0, 0x3459)])
    await env.wait_idle()

    mapped = {env.regs.offset(name) for name in env.regs.offsets}
    mapped |= set(env.regs.profile_lo_offsets) | set(env.regs.profile_hi_offsets)
    unmapped = [address for address in range(0, 0x1000, 4) if address not in mapped]
    rng.shuffle(unmapped)
    for start_index in range(0, len(unmapped), 96):
        for address in unmapped[start_index : start_index + 96]:
            address |= rng.randrange(4)
            seen = await env.apb.read(address, error_expected=True)
            env.check(seen == 0, f"unmapped read at {address:#05x} returned {seen:#x}")
            await env.apb.write(address, rng.choice((0xFFFFFFFF, rng.getrandbits(32))), error_expected=True)
        await env.check_model_registers()
    await env.finish()


# ============================================================================
# Counters
# ============================================================================
async def retired_samples(env, total, base):
    """Read CNT_RETIRED back to back until it reaches base + total. Returns
    the largest count added between two reads and the cycles between them."""
    offset = env.regs.offset("CNT_RETIRED")
    previous = None
    largest = (0, 1)
    start = now_cycle()
    while True:
        access = await env.apb.access(False, offset)
        count = (access.data - base) & 0xFFFFFFFF
        if previous is not None:
            step = (count - previous[1], access.end_cycle - previous[0])
            if step[0] * largest[1] > largest[0] * step[1]:
                largest = step
        previous = (access.end_cycle, count)
        if count >= total:
            return largest
        if access.end_cycle - start > 200000:
            raise AssertionError(f"CNT_RETIRED at {count} of {total} after 200000 cycles")


@cocotb.test()
async def test_counters(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, profiles={1: ALWAYS})
    space = SynapseSpace(rng, start=2000)
    hot_quad = [(12 + i % 4, 2, rng.randint(-20, 20)) for i in range(256)]
    lists = {
        0: (space.take(256), striped_entries(rng, 256, weights=(-30, 30))),
        1: (space.take(256), striped_entries(rng, 256, weights=(-30, 30))),
        2: (space.take(256), hot_entries(rng, 256, 9, (2,), (-20, 20))),
        3: (space.take(256), hot_quad),
        4: (space.take(0), []),
        5: (space.take(8), [entry + (False,) for entry in random_entries(rng, 8)]),
        6: (space.take(5), random_entries(rng, 5)),
    }
    await env.load_lists(lists)
    step = env.model.step

    # Four banks retiring at once, from a queue filled while disabled
    await env.enable(False)
    queued = [(rng.choice((0, 1, 3)), step) for _ in range(40)] + [(2, step)] * 2
    env.send_events(queued)
    await wait_cycles(env, 80)
    base = await env.read_reg("CNT_RETIRED")
    total = sum(len(lists[axon][1]) for axon, _ in queued)
    await env.enable()
    count, cycles = await retired_samples(env, total, base)
    env.log.info("CNT_RETIRED rose by %d in %d cycles at most", count, cycles)
    if count > cycles:
        cover_check("CNT_RETIRED.several_per_cycle")
    if count > 3 * cycles:
        cover_check("CNT_RETIRED.four_per_cycle")
    await env.check_all(neurons=[], ring_neurons=range(0, 2048, 7))

    # One event a cycle, every outcome back to back
    events = []
    for _ in range(150):
        kind = rng.random()
        if kind < 0.3:
            events.append((4, step))
        elif kind < 0.5:
            events.append((6, step - 1))
        elif kind < 0.75:
            events.append((6, step + rng.choice((2, 3, -2, 0x4000))))
        else:
            events.append((6, step))
    env.send_events(events)
    await env.wait_idle()
    await env.check_model_registers()

    # Spikes and steps, with the egress held off half of the time
    firing = rng.sample(range(pm.NUM_NEURONS), 700)
    await env.load_neurons({neuron: (0, 0, 1) for neuron in firing})
    env.backpressure(spikes=0.5)
    for _ in range(2):
        await env.barrier.step()
    await env.barrier.step_early_drop(hold_cycles=25)
    env.backpressure()

    # List errors, one per list even with both kinds in it
    env.send_events([(5, env.model.step), (6, env.model.step), (5, env.model.step), (5, env.model.step)])
    await env.wait_idle()
    await env.check_model_registers()
    for name in COUNTERS:
        if env.model.counters[name[4:].lower()]:
            cover_check(f"{name}.counts")
    await env.finish()


@cocotb.test()
async def test_counter_clear(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, profiles={1: ALWAYS})
    await env.load_lists({0: (500, random_entries(rng, 12)), 1: (600, [(3, 1, 1, False)])})
    await env.load_neurons({neuron: (0, 0, 1) for neuron in range(0, 2048, 3)})
    step = env.model.step
    env.send_events([(0, step), (1, step), (0, step + 9), (0, step - 1)])
    await env.barrier.step()
    step = env.model.step
    env.send_events([(0, step), (0, step - 1)])
    await env.wait_idle()
    phase_cycles = await env.read_reg("PHASE_CYCLES")
    await env.check_model_registers()

    # COUNTER_CLEAR with ENABLE kept clears the counters alone
    await env.write_ctrl(True, counter_clear=True)
    await env.check_model_registers()
    seen = await env.read_reg("PHASE_CYCLES")
    env.check(seen == phase_cycles, f"PHASE_CYCLES changed from {phase_cycles} to {seen} by COUNTER_CLEAR")

    # Counting goes on from zero
    env.send_events([(0, step), (1, step), (0, step + 3)])
    await env.barrier.step()
    await env.check_model_registers()

    # COUNTER_CLEAR with ENABLE clear
    await env.write_ctrl(False, counter_clear=True)
    await env.check_model_registers()
    cover_check("CTRL.COUNTER_CLEAR")
    await env.finish()


# ============================================================================
# STEP writes
# ============================================================================
@cocotb.test()
async def test_step_write(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, profiles={1: ALWAYS})
    await env.load_neurons({neuron: (0, 0, 1) for neuron in rng.sample(range(pm.NUM_NEURONS), 40)})
    await env.load_lists({0: (900, random_entries(rng, 10, delays=(1, 2, 16)))})

    # While idle the window moves, and a read in the next transfer returns
    # the written value
    await env.write_step(0x1234)
    await env.check_reg("STEP")
    await env.apb.write(env.regs.offset("STEP"), 0x2345)
    written = env.apb.last.end_cycle
    seen = await env.apb.read(env.regs.offset("STEP"))
    env.check(env.apb.last.setup_cycle == written + 1, "STEP read did not follow the write at once")
    env.check(seen == 0x2345, f"STEP reads {seen:#x} right after a write of 0x2345")
    await env.write_step(0x1234)
    env.send_events([(0, 0x1233), (0, 0x1234), (0, 0x1235), (0, 0x1232)])
    await env.barrier.step()
    await env.check_model_registers()

    # A request that waits for ENABLE is no step in progress
    await env.enable(False)
    env.raise_request()
    await wait_cycles(env, 10)
    status = await env.status()
    env.check(not status & env.mask("STATUS", "STEPPING"), f"STATUS {status:#x} shows a step while ENABLE is clear")
    await env.write_step(0xFFFF)
    await env.check_reg("STEP")
    await check_error_register(env, "after a STEP write with a request waiting")
    cover_check("STEP.rw_request_waiting")
    await env.enable()
    await env.finish_request()
    await env.check_model_registers()

    # Refused during a phase
    handshake = cocotb.start_soon(env.barrier.step())
    await env.wait_status("PHASE")
    await env.write_step(0x0ABC, stepping=True)
    await handshake
    await env.check_model_registers()
    cover_check("STEP.refused")
    await env.check_all(neurons=ALL, ring_neurons=range(64))
    await env.finish()


# ============================================================================
# PHASE_CYCLES and STATUS over a step
# ============================================================================
def runs(samples, mask):
    """Index ranges of consecutive samples with the mask set."""
    found = []
    start = None
    for index, sample in enumerate(samples):
        if sample.has(mask) and start is None:
            start = index
        elif not sample.has(mask) and start is not None:
            found.append((start, index - 1))
            start = None
    if start is not None:
        found.append((start, len(samples) - 1))
    return found


async def sampled_step(env, drop_delay=0, limit=60000):
    """One handshake with STATUS read back to back around it. Returns the
    samples and the cycles of the step_req and step_done edges."""
    samples = []
    edges = {}
    finished = []
    sampler = cocotb.start_soon(env.sample_status(samples, lambda: bool(finished)))
    await wait_cycles(env, 6)
    edges["req_rise"] = env.raise_request()
    edges["done_rise"] = await env.wait_done(1, limit)
    await wait_cycles(env, drop_delay)
    edges["req_fall"] = env.drop_request()
    edges["done_fall"] = await env.wait_done(0, 4)
    env.step_released()
    await wait_cycles(env, 12)
    finished.append(True)
    await sampler
    return samples, edges


def phase_bracket(samples, phase):
    """Shortest and longest phase that the samples allow, in cycles."""
    found = runs(samples, phase)
    if len(found) != 1:
        return None
    first, last = found[0]
    if first == 0 or last == len(samples) - 1:
        return None
    shortest = samples[last].cycle - samples[first].cycle + 1
    longest = samples[last + 1].cycle - samples[first - 1].cycle - 1
    return shortest, longest


@cocotb.test()
async def test_phase_cycles(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, profiles={1: ALWAYS})
    phase = env.mask("STATUS", "PHASE")
    space = SynapseSpace(rng, start=7000)
    lists = {axon: (space.take(200), random_entries(rng, 200, delays=range(2, 17))) for axon in range(6)}
    await env.load_lists(lists)
    await env.load_neurons({neuron: (0, 0, 1) for neuron in rng.sample(range(pm.NUM_NEURONS), 500)})

    for round_index, name in enumerate(("quiet", "egress held", "traffic")):
        if name == "egress held":
            env.backpressure(spikes=0.7)
        if name == "traffic":
            env.backpressure()
            env.send_events([(rng.randrange(6), env.model.step) for _ in range(30)])
        samples, _ = await sampled_step(env)
        value = await env.read_reg("PHASE_CYCLES")
        bracket = phase_bracket(samples, phase)
        if bracket is None:
            env.fail(f"{name} step: STATUS.PHASE not seen as one run inside the samples")
            continue
        # One cycle either way for the register stage behind STATUS
        env.log.info("%s step: PHASE_CYCLES %d, STATUS.PHASE allows %d to %d", name, value, *bracket)
        env.check(
            bracket[0] - 1 <= value <= bracket[1] + 1,
            f"{name} step: PHASE_CYCLES {value} outside {bracket[0]} to {bracket[1]} seen on STATUS.PHASE",
        )
        cover_check("PHASE_CYCLES.bracketed")

        # Read only, and held until the next phase
        await env.write_reg("PHASE_CYCLES", 0)
        seen = await env.read_reg("PHASE_CYCLES")
        env.check(seen == value, f"PHASE_CYCLES changed from {value} to {seen} between phases")
    await env.check_all(neurons=ALL, ring_neurons=range(0, 2048, 5))
    await env.finish()


@cocotb.test()
async def test_status_over_step(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, profiles={1: ALWAYS})
    mask = {name: env.mask("STATUS", name) for name in ("IDLE", "SWEEP_BUSY", "STEPPING", "PHASE", "PROFILE_PENDING")}
    await env.load_neurons({neuron: (0, 0, 1) for neuron in rng.sample(range(pm.NUM_NEURONS), 300)})
    space = SynapseSpace(rng, start=12000)
    long_list = random_entries(rng, 3000, delays=(1,))
    await env.load_lists({0: (space.take(3000), long_list)})

    # Queued events with ENABLE clear are in flight
    step = env.model.step
    await env.enable(False)
    env.send_events([(0, step - 1)])
    await env.wait_events_sent()
    for _ in range(3):
        status = await env.status()
        env.check(not status & mask["IDLE"], f"STATUS {status:#x} idle with an event queued")
        env.check(not status & mask["STEPPING"], f"STATUS {status:#x} stepping with no request")

    # The drain keeps busy on the long list, the egress is held off
    await env.enable()
    env.backpressure(spikes=0.6)
    samples, edges = await sampled_step(env, drop_delay=30)
    env.backpressure()
    env.log.info("step edges %s, %d STATUS samples", edges, len(samples))

    for sample in samples:
        value = sample.value
        env.check(not value & mask["SWEEP_BUSY"], f"cycle {sample.cycle}: STATUS {value:#x} shows a sweep")
        env.check(not value & mask["PROFILE_PENDING"], f"cycle {sample.cycle}: STATUS {value:#x} shows a commit")
        if value & mask["PHASE"]:
            env.check(value & mask["STEPPING"], f"cycle {sample.cycle}: STATUS {value:#x} in a phase, not stepping")
        if value & mask["STEPPING"]:
            env.check(not value & mask["IDLE"], f"cycle {sample.cycle}: STATUS {value:#x} idle while stepping")
        for name in ("IDLE", "STEPPING", "PHASE"):
            if value & mask[name]:
                cover_check(f"STATUS.{name}")

    # STEPPING from the request to the fall of step_done, PHASE inside it
    stepping = runs(samples, mask["STEPPING"])
    phases = runs(samples, mask["PHASE"])
    env.check(len(stepping) == 1, f"STATUS.STEPPING seen in {len(stepping)} runs")
    env.check(len(phases) == 1, f"STATUS.PHASE seen in {len(phases)} runs")
    if len(stepping) == 1 and len(phases) == 1:
        first, last = stepping[0]
        env.check(stepping[0][0] < phases[0][0], "no drain seen on STATUS before the phase")
        env.check(phases[0][1] < last, "no egress seen on STATUS after the phase")
        env.check(samples[first].cycle <= edges["req_rise"] + 6, "STATUS.STEPPING late after the request")
        env.check(samples[last].cycle >= edges["done_fall"] - 2, "STATUS.STEPPING cleared before step_done fell")
        env.check(samples[last + 1].cycle <= edges["done_fall"] + 4, "STATUS.STEPPING still set after step_done fell")
    for sample in samples:
        if edges["done_rise"] + 1 < sample.cycle < edges["done_fall"]:
            env.check(sample.has(mask["STEPPING"]), f"cycle {sample.cycle}: not stepping while step_done is high")
    env.check(samples[-1].has(mask["IDLE"]), f"STATUS {samples[-1].value:#x} not idle after the step")

    # Accepted ring clear and a ring read behind it
    await env.enable(False)
    await env.write_ctrl(False, ring_clear=True)
    cleared = env.apb.last.end_cycle
    cover_check("CTRL.RING_CLEAR.accepted")
    read = cocotb.start_soon(env.axi_read(env.regs.table_bases["RING"] + 2 * 2048 * (step % 16), 512))
    await env.sweep_length(cleared)
    data = await read
    env.check(not any(data), "ring read during a sweep returned charge")
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


# ============================================================================
# Profile commits
# ============================================================================
PROFILE = 5
OLD = Profile(4095, 0x0FFFFF, 0, 0)
NEW = Profile(4095, 0x100000, 0, 0)

# Each target fires under a different set of the four thresholds that the
# two halves can make, which are the old and new ones, 0 (new low half
# alone) and 0x1FFFFF (new high half alone).
TARGETS = (0x0FFFFE, 0x0FFFFF, 0x100000, 0x1FFFFF, 1000)
PROBES = {target_index * 7 + 3 + 409 * spread: target for target_index, target in enumerate(TARGETS)
          for spread in range(5)}


async def load_probes(env, profile=PROFILE):
    states = {neuron: (membrane_for(target, 4095), 0, profile) for neuron, target in PROBES.items()}
    await env.load_neurons(states)


async def check_probes(env):
    for neuron in sorted(PROBES):
        await env.check_neurons([neuron])


async def commit_round(env, mode, lead=0):
    """One step with a threshold change from OLD to NEW written around it.

    mode is raced (low half before the request, and the high write started
    lead cycles before the request, or -lead cycles after it), in_phase (both
    halves in the phase), high_in_phase (low half before the request) or
    in_drain (both halves while the drain runs)."""
    low, high = NEW.pack() & 0xFFFFFFFF, NEW.pack() >> 32
    await env.write_profile(PROFILE, OLD)
    await load_probes(env)
    if mode in ("raced", "high_in_phase"):
        await env.apb.write(env.regs.profile_lo_offsets[PROFILE], low)
        env.model.write_profile_lo(PROFILE, low)
    if mode == "in_drain":
        env.send_events([(0, env.model.step - 1)])
        await env.wait_events_sent()

    # Old values for the whole phase with the commit after it, or new values
    # for the whole phase
    old = copy.deepcopy(env.model)
    old.write_profile_lo(PROFILE, low)
    old.write_profile_hi(PROFILE, high, in_phase=True)
    new = copy.deepcopy(env.model)
    new.write_profile_lo(PROFILE, low)
    new.write_profile_hi(PROFILE, high)
    allowed = {"raced": {"old": old, "new": new}, "in_drain": {"new": new}}.get(mode, {"old": old})
    env.allow(allowed)

    high_offset = env.regs.profile_hi_offsets[PROFILE]
    if mode == "raced":
        if lead < 0:
            env.raise_request()
            await wait_cycles(env, -lead)
        write = cocotb.start_soon(env.apb.write(high_offset, high))
        if lead >= 0:
            await wait_cycles(env, lead)
            env.raise_request()
        await write
    elif mode == "in_drain":
        env.raise_request()
        await wait_cycles(env, 8)
        status = await env.status()
        env.check(status & env.mask("STATUS", "STEPPING") and not status & env.mask("STATUS", "PHASE"),
                  f"STATUS {status:#x} shows no drain")
    else:
        env.raise_request()
        await env.wait_status("PHASE")
    if mode in ("in_phase", "in_drain"):
        await env.apb.write(env.regs.profile_lo_offsets[PROFILE], low)
    if mode != "raced":
        await env.apb.write(high_offset, high)
    status = await env.status()
    pending = bool(status & env.mask("STATUS", "PROFILE_PENDING"))
    await env.finish_request()

    # The pending flag tells which side of the phase start the commit fell
    choice = env.choices[-1]
    expected = "old" if pending else "new"
    env.check(choice == expected, f"{mode} {lead}: phase ran with {choice} values, PROFILE_PENDING was {int(pending)}")
    if pending:
        cover_check("STATUS.PROFILE_PENDING")
        cover_traffic("profile_commit_pending")
    status = await env.status()
    env.check(not status & env.mask("STATUS", "PROFILE_PENDING"), f"STATUS {status:#x} still pending after the step")
    await env.check_profiles()
    await check_probes(env)
    return choice


@cocotb.test()
async def test_profile_commit_atomic(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    space = SynapseSpace(rng, start=30000)
    others = [neuron for neuron in range(1024, 2048) if neuron not in PROBES]
    await env.load_lists({0: (space.take(2500), random_entries(rng, 2500, delays=(1,), neurons=others))})

    # The request rises from a few cycles before the high write starts to
    # well after it, so the phase starts before or after the commit
    seen = {}
    for lead in range(-10, 3):
        choice = await commit_round(env, "raced", lead)
        seen.setdefault(choice, []).append(lead)
    env.log.info("raced commits by outcome and lead of the high write: %s", seen)
    if len(seen) == 2:
        cover_check("PROFILE.commit_raced")

    # Halves written inside the phase commit after it
    for mode in ("high_in_phase", "in_phase"):
        await commit_round(env, mode)
    cover_check("PROFILE.commit_in_phase")

    # Written during the drain, the commit comes before the phase
    await commit_round(env, "in_drain")
    cover_check("PROFILE.commit_before_phase")

    # The next phase runs with the new values
    await load_probes(env)
    await env.barrier.step()
    await check_probes(env)
    await env.finish()


@cocotb.test()
async def test_profile_second_commit_held(dut):
    env = ControlEnv(dut)
    await start(env)
    first, second = 6, 7
    await env.write_profile(first, OLD)
    await env.write_profile(second, OLD)
    await load_probes(env, first)
    await env.load_neurons({neuron + 1: (membrane_for(target, 4095), 0, second) for neuron, target in PROBES.items()})
    values = {first: Profile(4095, 0x100000, 1, 3).pack(), second: Profile(2000, 0x0FFFF0, 0, 9).pack()}

    # Hold the egress so that step_done cannot rise before the commits
    env.spikes.pause = True
    env.raise_request()
    await env.wait_status("PHASE")
    await env.apb.write(env.regs.profile_lo_offsets[first], values[first] & 0xFFFFFFFF)
    env.model.write_profile_lo(first, values[first] & 0xFFFFFFFF)
    await env.apb.write(env.regs.profile_hi_offsets[first], values[first] >> 32)
    env.model.write_profile_hi(first, values[first] >> 32, in_phase=True)
    status = await env.status()
    env.check(status & env.mask("STATUS", "PROFILE_PENDING"), f"STATUS {status:#x} shows no pending commit")

    # The second high write waits for the first commit, which waits for the
    # end of the phase
    await env.apb.write(env.regs.profile_lo_offsets[second], values[second] & 0xFFFFFFFF)
    env.model.write_profile_lo(second, values[second] & 0xFFFFFFFF)
    await env.apb.write(env.regs.profile_hi_offsets[second], values[second] >> 32)
    held = env.apb.last
    env.model.write_profile_hi(second, values[second] >> 32, in_phase=True)
    env.check(held.waits > 0, "second PROFILE_HI write completed at once while a commit was pending")
    env.check(not int(dut.step_done.value), "step_done rose before the held PROFILE_HI write completed")
    status = await env.status()
    env.check(not status & env.mask("STATUS", "PHASE"), f"STATUS {status:#x}: held write completed inside the phase")
    env.check(not status & env.mask("STATUS", "PROFILE_PENDING"), f"STATUS {status:#x} still pending")
    env.log.info("second PROFILE_HI write held for %d cycles", held.waits)
    cover_check("PROFILE.second_commit_held")

    env.spikes.pause = False
    await env.finish_request()
    await env.check_profiles()
    await env.check_all(neurons=ALL, ring_neurons=[])
    await env.finish()


# ============================================================================
# Coverage
# ============================================================================
@cocotb.test()
async def test_coverage_report(dut):
    missing = report(dut._log, "regs")
    assert not missing, f"{len(missing)} bins never hit: {', '.join(missing)}"
