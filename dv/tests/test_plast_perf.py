# ============================================================================
# test_plast_perf.py : plasticity engine performance figures
# ============================================================================

import cocotb

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import Rule
from dv.tb.plast_env import PlastEnv, cover_report

# Targets of the specification, in beats or rows or updates per cycle and in cycles
TARGET_TAP = 1.0
TARGET_SWEEP = 0.95
TARGET_TRACE_PASS_CYCLES = 1600
TARGET_STEP_FULL_CYCLES = 19000
TARGET_STEP_2048_CYCLES = 3900
TARGET_UPDATES = 0.9
TARGET_UPDATES_CYCLES = 20000

TAP_CYCLES = 1000
READ_LATENCY = 16


def figure(env, name, value, target, passed):
    text = f"{value:.3f}" if isinstance(value, float) else str(value)
    line = f"figure: {name}: {text} (target {target})"
    print(line, flush=True)
    env.log.info(line)
    env.check(passed, f"{name} is {text}, target {target}")


async def start(dut, count=0):
    env = PlastEnv(dut)
    env.memory.configure(read_latency=READ_LATENCY, write_latency=1, stall=0.0)
    await env.start(rule=Rule(), count=count, syn_addr=0x40000, enable=True, learn=True)
    await env.set_modulator(0)
    return env


async def step_cycles(env):
    """One step; STEP_CYCLES read back and compared with the request and
    done cycles seen at the ports."""
    record = await env.step()
    value = await env.read_reg("STEP_CYCLES")
    env.check(value == record.cycles, f"STEP_CYCLES reads {value}, ports show {record.cycles}")
    return record.cycles


# ============================================================================
# Taps
# ============================================================================
@cocotb.test()
async def perf_taps(dut):
    """Both taps offered a beat in every cycle from reset on: none is taken in
    the first cycle after reset and one is taken in each of the next 1,000."""
    env = PlastEnv(dut)
    for tap, limit in ((env.pre, plm.NUM_AXONS), (env.post, plm.NUM_NEURONS)):
        tap.send([(index % limit, index) for index in range(TAP_CYCLES + 200)])
    await env.reset()
    await env.wait_cycles(TAP_CYCLES + 10)
    first = env.release_cycle + 1
    for tap in (env.pre, env.post):
        cycles = [beat.cycle for beat in tap.log]
        env.check(env.release_cycle not in cycles, f"{tap.kind} beat taken in the first cycle after reset")
        taken = sum(first <= cycle < first + TAP_CYCLES for cycle in cycles)
        rate = taken / TAP_CYCLES
        figure(env, f"{tap.kind}_tap_beats_per_cycle", rate, f">= {TARGET_TAP}", rate >= TARGET_TAP)
    env.finish()


# ============================================================================
# Sweep and trace pass
# ============================================================================
@cocotb.test()
async def perf_sweep_and_trace_pass(dut):
    """STEP_CYCLES with PLASTIC_COUNT 0, 2,048 and 16,384 and M zero, from the
    random start state, which the figures do not depend on."""
    env = await start(dut)
    empty = await step_cycles(env)
    figure(env, "trace_pass_cycles", empty, f"<= {TARGET_TRACE_PASS_CYCLES}", empty <= TARGET_TRACE_PASS_CYCLES)

    await env.set_window(count=2048)
    partial = await step_cycles(env)
    figure(env, "step_2048_rows_cycles", partial, f"<= {TARGET_STEP_2048_CYCLES}",
           partial <= TARGET_STEP_2048_CYCLES)

    await env.set_window(count=plm.NUM_PLASTIC)
    full = await step_cycles(env)
    figure(env, "step_16384_rows_cycles", full, f"<= {TARGET_STEP_FULL_CYCLES}", full <= TARGET_STEP_FULL_CYCLES)
    rate = plm.NUM_PLASTIC / (full - empty) if full > empty else 0.0
    figure(env, "sweep_rows_per_cycle", rate, f">= {TARGET_SWEEP}", rate >= TARGET_SWEEP)
    env.check(not env.memory.reads, "reads with M zero")
    env.finish()


# ============================================================================
# Weight updates
# ============================================================================
@cocotb.test()
async def perf_updates(dut):
    """Every one of the 16,384 rows updates: every axon fires at the first
    step with XI 255, which puts every pre trace at 255, and every neuron
    fires at the second, where DE 0, AP 255 and AM 0 give e' = 4064 in every
    row whatever its contents, and M 1 gives d = 255. The memory answers each
    read 16 cycles after its AR handshake and takes a beat in every cycle on
    every channel. Every write is checked against the model."""
    env = await start(dut, count=plm.NUM_PLASTIC)
    await env.set_rule(Rule(dx=0, xi=255, dy=0, yi=0, de=0, ap=255, am=0, lr_shift=0))
    env.pre.send_kind([(axon, "P") for axon in range(plm.NUM_AXONS)])
    await env.pre.wait_idle()
    await env.step()
    env.post.send_kind([(neuron, "P") for neuron in range(plm.NUM_NEURONS)])
    await env.post.wait_idle()
    await env.set_modulator(1)
    await env.step()
    await env.wait_writer_idle()

    updates = env.results[-1].updates
    env.check(len(updates) == plm.NUM_PLASTIC and all(update.delta == 255 for update in updates),
              f"stimulus: {len(updates)} updates")
    first_ar = env.monitor.ar_cycles[0]
    last_b = env.monitor.b_cycles[-1]
    cycles = last_b - first_ar + 1
    figure(env, "updates_16384_cycles", cycles, f"<= {TARGET_UPDATES_CYCLES}", cycles <= TARGET_UPDATES_CYCLES)
    rate = len(env.monitor.b_cycles) / cycles
    figure(env, "updates_per_cycle", rate, f">= {TARGET_UPDATES}", rate >= TARGET_UPDATES)
    env.log.info("largest number of reads outstanding %d, writes %d", env.monitor.max_reads, env.monitor.max_writes)
    env.check_memory()
    await env.check_counters(["CNT_UPDATES", "CNT_WRITES", "CNT_STEPS"])
    env.finish()


# ============================================================================
# Cover points
# ============================================================================
PERF_BINS = (
    "plast.corner.count_zero",
    "plast.corner.count_full",
    "plast.step.enabled_step",
    "plast.step.step_with_updates",
    "plast.axi.reads_16_outstanding",
)


@cocotb.test()
async def perf_cover_report(dut):
    missing = [name for name in cover_report(dut._log) if name in PERF_BINS]
    assert not missing, f"{len(missing)} bins never hit: {', '.join(missing)}"
