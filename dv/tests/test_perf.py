# ============================================================================
# test_perf.py : accumulation and neuron phase figures
# ============================================================================

import cocotb

import dv.model.pb_model as pm
from dv.model.pb_model import Profile
from dv.tb.env import PbEnv, wait_cycles
from dv.tb.measure import figure, phase_rate, retired_rate
from dv.tb.stimulus import SynapseSpace, hot_entries, random_entries, striped_entries

ALL = range(pm.NUM_NEURONS)
QUIET = Profile(0, pm.MEMBRANE_MAX, 0, 0)

# Targets of the specification, contributions per cycle and cycles
TARGET_RANDOM = 3.2
TARGET_STRIPED = 3.9
TARGET_HOT = 1.0
TARGET_PHASE_CYCLES = 560
TARGET_PHASE_ACCUM = 2.0


async def start(dut, neurons=False):
    env = PbEnv(dut)
    await env.start(profiles={p: QUIET for p in range(16)}, enable=False)
    if neurons:
        await env.load_neurons({n: (0, 0, 0) for n in ALL})
    return env


def fan_out_lists(env, count, make):
    space = SynapseSpace(env.random, start=env.random.randrange(1000))
    lists = {}
    for axon in range(count):
        entries = make(env.random.randint(64, 256))
        lists[axon] = (space.take(len(entries)), entries)
    return lists


async def saturated_rate(env, lists, events):
    """Queue the events while disabled, enable, and measure to the last one."""
    await env.load_lists(lists)
    step = env.model.step
    total = sum(len(lists[axon][1]) for axon in events)
    base = await env.read_reg("CNT_RETIRED")
    env.send_events([(axon, step) for axon in events])
    await wait_cycles(env, 40)
    initial = (env.cycle, 0)
    await env.enable()
    return await retired_rate(env, total, base, initial=initial)


# ============================================================================
# Accumulation with the ingress saturated
# ============================================================================
@cocotb.test()
async def perf_random_targets(dut):
    env = await start(dut)
    lists = fan_out_lists(env, 16, lambda length: random_entries(env.random, length))
    events = [env.random.randrange(16) for _ in range(60)]
    rate = await saturated_rate(env, lists, events)
    figure(env, "accum_random_per_cycle", rate.value)
    env.check(rate.value >= TARGET_RANDOM, f"random targets {rate.value:.3f} per cycle, target {TARGET_RANDOM}")
    await env.check_all(neurons=[], ring_neurons=ALL)
    await env.finish()


@cocotb.test()
async def perf_striped_targets(dut):
    env = await start(dut)
    lists = fan_out_lists(env, 16, lambda length: striped_entries(env.random, length))
    events = [env.random.randrange(16) for _ in range(60)]
    rate = await saturated_rate(env, lists, events)
    figure(env, "accum_striped_per_cycle", rate.value)
    env.check(rate.value >= TARGET_STRIPED, f"striped targets {rate.value:.3f} per cycle, target {TARGET_STRIPED}")
    await env.check_all(neurons=[], ring_neurons=ALL)
    await env.finish()


@cocotb.test()
async def perf_hot_neuron(dut):
    env = await start(dut)
    rng = env.random
    space = SynapseSpace(rng, start=123)
    lists = {
        0: (space.take(256), hot_entries(rng, 256, 1234, delays=(5,), weights=(-3, 3))),
        1: (space.take(256), hot_entries(rng, 256, 1234, delays=range(1, 17), weights=(-3, 3))),
    }
    rate_one_slot = await saturated_rate(env, {0: lists[0]}, [0] * 16)
    figure(env, "accum_hot_neuron_per_cycle", rate_one_slot.value)
    env.check(rate_one_slot.value >= TARGET_HOT, f"hot neuron {rate_one_slot.value:.3f} per cycle, target {TARGET_HOT}")

    await env.wait_idle()
    await env.enable(False)
    rate_slots = await saturated_rate(env, {1: lists[1]}, [1] * 16)
    figure(env, "accum_hot_neuron_any_slot_per_cycle", rate_slots.value)
    env.check(rate_slots.value >= TARGET_HOT, f"hot neuron, any slot {rate_slots.value:.3f} per cycle")
    await env.check_all(neurons=[], ring_neurons=range(1232, 1236))
    await env.finish()


# ============================================================================
# Neuron phase
# ============================================================================
async def phase_under_traffic(env, lists, events, label):
    """Saturate the ingress, run one step, and measure over its phase."""
    await env.load_lists(lists)
    step = env.model.step
    env.send_events([(axon, step) for axon in events])
    await wait_cycles(env, 40)
    await env.enable()
    await wait_cycles(env, 150)
    handshake = cocotb.start_soon(env.barrier.step())
    await env.wait_status("PHASE")
    rate = await phase_rate(env)
    await handshake
    env.check(rate.ingress_busy, f"{label}: ingress ran dry before the phase ended, figure not valid")
    cycles = await env.read_reg("PHASE_CYCLES")
    return rate, cycles


@cocotb.test()
async def perf_phase_cycles_quiet(dut):
    env = await start(dut, neurons=True)
    await env.enable()
    await env.barrier.step()
    cycles = await env.read_reg("PHASE_CYCLES")
    figure(env, "phase_cycles_quiet", cycles)
    env.check(0 < cycles <= TARGET_PHASE_CYCLES, f"PHASE_CYCLES {cycles}, target at most {TARGET_PHASE_CYCLES}")
    await env.finish()


@cocotb.test()
async def perf_phase_random_targets(dut):
    env = await start(dut, neurons=True)
    lists = fan_out_lists(env, 16, lambda length: random_entries(env.random, length))
    events = [env.random.randrange(16) for _ in range(64)]
    rate, cycles = await phase_under_traffic(env, lists, events, "random targets")
    figure(env, "phase_accum_random_per_cycle", rate.value)
    figure(env, "phase_cycles_under_traffic", cycles)
    env.check(rate.value >= TARGET_PHASE_ACCUM, f"accumulation over the phase {rate.value:.3f} per cycle")
    env.check(0 < cycles <= TARGET_PHASE_CYCLES, f"PHASE_CYCLES {cycles} under traffic")
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


@cocotb.test()
async def perf_phase_delay16(dut):
    env = await start(dut, neurons=True)
    rng = env.random

    def delay16_list(length):
        entries = random_entries(rng, length, delays=(16,))
        for index in range(rng.randrange(8), length, 8):
            entries[index] = (2047, 16, rng.randint(-128, 127))
        return entries

    lists = fan_out_lists(env, 16, delay16_list)
    lists[16] = (SynapseSpace(rng, start=30000).take(256), hot_entries(rng, 256, 2047, delays=(16,)))
    events = [rng.choice(range(17)) for _ in range(64)]
    rate, cycles = await phase_under_traffic(env, lists, events, "delay 16")
    figure(env, "phase_accum_delay16_per_cycle", rate.value)
    env.check(rate.value >= TARGET_PHASE_ACCUM, f"delay-16 accumulation over the phase {rate.value:.3f} per cycle")
    env.check(0 < cycles <= TARGET_PHASE_CYCLES, f"PHASE_CYCLES {cycles} under delay-16 traffic")
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


@cocotb.test()
async def perf_phase_hot_neuron(dut):
    env = await start(dut, neurons=True)
    rng = env.random
    space = SynapseSpace(rng, start=700)

    # 64-entry lists keep the ingress queue full well past the phase
    one_slot = {
        0: (space.take(64), hot_entries(rng, 64, 1029, delays=(16,), weights=(-2, 2))),
        1: (space.take(64), hot_entries(rng, 64, 1029, delays=(1,), weights=(-2, 2))),
    }
    any_slot = {2: (space.take(64), hot_entries(rng, 64, 1029, delays=range(1, 17), weights=(-2, 2)))}
    alternating = {3: (space.take(64), [(1029, 16 if i % 2 else 1, rng.randint(-2, 2)) for i in range(64)])}

    # Enough events beyond the 32 queued to last until the phase has ended
    for lists, name, count in ((one_slot, "one_slot", 96), (any_slot, "any_slot", 56), (alternating, "alternating", 56)):
        if name != "one_slot":
            await env.wait_idle()
            await env.enable(False)
        events = [list(lists)[index % len(lists)] for index in range(count)]
        rate, _ = await phase_under_traffic(env, lists, events, f"hot neuron, {name}")
        figure(env, f"phase_hot_neuron_{name}_per_cycle", rate.value)

        # Alternating slots cannot combine, so each Clear conflict costs a
        # cycle below the bound of one. Its figure is reported, not judged.
        if name != "alternating":
            env.check(rate.value >= TARGET_HOT, f"hot neuron, {name}, over the phase {rate.value:.3f} per cycle")
    await env.check_all(neurons=ALL, ring_neurons=range(1024, 1036))
    await env.finish()
