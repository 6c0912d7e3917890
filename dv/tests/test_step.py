# ============================================================================
# test_step.py : top-level timestep and neuron phase tests
# ============================================================================

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotb.utils import get_sim_time

import dv.model.pb_model as pm
from dv.model.pb_model import Profile
from dv.tb.control import SWEEP_CYCLES, SWEEP_SLACK
from dv.tb.coverage import cover_error, cover_traffic
from dv.tb.env import PbEnv, wait_cycles
from dv.tb.measure import figure, phase_rate
from dv.tb.ports import CLOCK_PS, AxiPort, ReadBeat, handshake, level
from dv.tb.stimulus import SynapseSpace, hot_entries, out_of_window_tag, random_entries, striped_entries, tag_offset

ALL = range(pm.NUM_NEURONS)

# D = 0 makes the membrane equal to the slot charge, and T = MAX never fires
# below the upper rail, so the membranes show the charge of each step
TRANSPARENT = Profile(0, pm.MEMBRANE_MAX, 0, 0)


def random_profiles(rng):
    profiles = {}
    for index in range(pm.NUM_PROFILES):
        profiles[index] = Profile(
            decay=rng.randint(3000, 4095),
            threshold=rng.randint(20, 600),
            mode=rng.randint(0, 1),
            refractory=rng.choice((0, 0, 1, 2, 3, 7)),
        )
    profiles[15] = Profile(4095, -100, 1, 1)
    return profiles


def random_states(rng, neurons=ALL):
    return {n: (rng.randint(-500, 500), rng.choice((0, 0, 0, 1, 2)), rng.randrange(16)) for n in neurons}


async def step_with_traffic(env, events_during=(), start_after=(0, 40)):
    """Finish sending, run one handshake and offer events while it runs."""
    await env.wait_events_sent()
    handshake = cocotb.start_soon(env.barrier.step())
    if events_during:
        await wait_cycles(env, env.random.randint(*start_after))
        env.send_events(events_during)
    await handshake


async def start_with_neurons(env, profiles, states=None):
    await env.start(profiles=profiles)
    await env.load_neurons(states if states is not None else random_states(env.random))


# ============================================================================
# Random multi-step runs
# ============================================================================
async def random_run(dut, steps, stall):
    env = PbEnv(dut)
    rng = env.random
    await start_with_neurons(env, random_profiles(rng))
    await env.write_step(rng.choice((0, 0xFFFB, rng.randrange(1 << 16))))
    if stall:
        env.backpressure(events=0.3, spikes=0.4, axi=0.3, apb=0.3)
    env.barrier.set_timing(rise=(0, 40), drop=(0, 12))

    space = SynapseSpace(rng, start=rng.randrange(30000))
    lists = {axon: (space.take(length), random_entries(rng, length, weights=(-60, 127)))
             for axon, length in enumerate(rng.choice((1, 4, 9, 24, 48, 64)) for _ in range(48))}
    await env.load_lists(lists)

    for _ in range(steps):
        step = env.model.step
        before = []
        for _ in range(rng.randint(5, 40)):
            kind = rng.random()
            tag = tag_offset(step, -1) if kind < 0.45 else step if kind < 0.9 else out_of_window_tag(rng, step)
            before.append((rng.randrange(48), tag))
        during = [(rng.randrange(48), rng.choice((step, step, step, out_of_window_tag(rng, step))))
                  for _ in range(rng.randint(0, 30))]
        env.send_events(before)
        await step_with_traffic(env, during, start_after=(0, 600))

    await env.check_all(neurons=ALL, ring_neurons=ALL)
    env.log.info("steps (step, spikes, cycles): %s", env.step_log)
    await env.finish()


@cocotb.test()
async def step_random_run(dut):
    await random_run(dut, steps=10, stall=False)


@cocotb.test()
async def step_random_run_stalled(dut):
    await random_run(dut, steps=8, stall=True)


# ============================================================================
# Delay 16 onto the slot being cleared, and tag N in mid-phase
# ============================================================================
@cocotb.test()
async def step_delay16_wrap(dut):
    env = PbEnv(dut)
    rng = env.random
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})
    await env.write_step(0x7FF3)
    env.backpressure(events=0.2, spikes=0.2, axi=0.2)
    space = SynapseSpace(rng, start=100)

    # All delay 16: random targets, and one hot neuron in every list
    lists = {}
    for axon in range(24):
        entries = random_entries(rng, 64, delays=(16,))
        first = rng.randrange(7)
        entries[first::7] = hot_entries(rng, len(entries[first::7]), 2047, (16,))
        lists[axon] = (space.take(len(entries)), entries)
    lists[30] = (space.take(256), hot_entries(rng, 256, 2047, (16,)))
    lists[31] = (space.take(32), random_entries(rng, 32, delays=(1, 2, 15)))
    await env.load_lists(lists)

    for round_index in range(3):
        step = env.model.step
        env.send_events([(axon, step) for axon in rng.sample(range(24), 8)] + [(30, step)])
        during = [(axon, step) for axon in rng.sample(range(24), 12)] + [(30, step), (31, step)]
        await step_with_traffic(env, during, start_after=(20, 300))
        await env.check_all(neurons=[], ring_neurons=ALL, slots=[step % 16])

    # Sixteen more steps bring the held charge through the neurons
    for _ in range(16):
        await step_with_traffic(env)
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


@cocotb.test()
async def step_tag_n_mid_phase(dut):
    env = PbEnv(dut)
    rng = env.random
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})
    space = SynapseSpace(rng, start=5000)
    lists = {axon: (space.take(48), random_entries(rng, 48, delays=(1, 1, 2, 8, 16))) for axon in range(16)}
    await env.load_lists(lists)
    env.barrier.set_timing(rise=(0, 5), drop=(0, 5))

    for _ in range(6):
        step = env.model.step
        during = [(rng.randrange(16), step) for _ in range(24)]
        await step_with_traffic(env, during, start_after=(0, 500))
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


# ============================================================================
# Events tagged N+1 with delay 16 after step N and during the next drain
# ============================================================================
@cocotb.test()
async def step_next_tag_delay16(dut):
    env = PbEnv(dut)
    rng = env.random
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})
    space = SynapseSpace(rng, start=777)
    targets = range(0, 2048, 5)
    lists = {
        0: (space.take(200), random_entries(rng, 200, delays=(16,), neurons=targets)),
        1: (space.take(200), random_entries(rng, 200, delays=(16,), neurons=targets)),
        2: (space.take(1000), random_entries(rng, 1000, delays=(1, 2), neurons=targets)),
    }
    await env.load_lists(lists)

    for round_index in range(3):
        # Between step_done of N and the request of N+1
        await step_with_traffic(env)
        step = env.model.step
        env.send_events([(0, step)])
        await env.wait_idle()

        # A long tag N-1 list keeps the drain of the next step busy
        env.send_events([(2, step - 1), (2, step - 1)])
        await env.wait_events_sent()
        handshake = cocotb.start_soon(env.barrier.step())
        await RisingEdge(dut.clk)
        env.send_events([(1, step), (0, step)])
        await handshake
        slots = range(16) if round_index == 2 else [step % 16, (step + 1) % 16]
        await env.check_all(neurons=ALL, ring_neurons=ALL, slots=slots)
    await env.finish()


# ============================================================================
# Threshold crossed during refractory time
# ============================================================================
@cocotb.test()
async def step_refractory(dut):
    env = PbEnv(dut)
    rng = env.random
    profiles = {p: TRANSPARENT for p in range(16)}
    for index, period in enumerate((0, 1, 2, 3, 5, 9)):
        profiles[index + 1] = Profile(4095, 1000, index % 2, period)
    states = {n: (0, 0, 0) for n in ALL}
    for neuron in range(64):
        states[neuron] = (rng.randint(0, 1500), rng.randint(0, 4), 1 + neuron % 6)
    await start_with_neurons(env, profiles, states)

    # Neurons 0 to 63 get about 300 per step, delay 1 from tag N-1
    space = SynapseSpace(rng, start=40000)
    entries = [(n, 1, rng.randint(100, 127)) for n in range(64) for _ in range(3)]
    await env.load_lists({0: (space.take(len(entries)), entries)})
    for _ in range(14):
        env.send_events([(0, env.model.step - 1)])
        await step_with_traffic(env)
    await env.check_all(neurons=range(64), ring_neurons=range(64))
    await env.finish()


# ============================================================================
# Membrane saturation
# ============================================================================
@cocotb.test()
async def step_membrane_saturation(dut):
    env = PbEnv(dut)
    rng = env.random
    profiles = {p: TRANSPARENT for p in range(16)}
    profiles[1] = Profile(4095, pm.MEMBRANE_MAX, 0, 0)
    profiles[2] = Profile(4095, pm.MEMBRANE_MAX, 0, 255)
    profiles[3] = Profile(4095, pm.MEMBRANE_MIN, 1, 0)
    profiles[4] = Profile(4095, -8000000, 1, 0)
    states = {n: (0, 0, 0) for n in ALL}

    # Upper rail: firing at T = MAX, and held there by a long refractory time
    for neuron in range(0, 16):
        states[neuron] = (pm.MEMBRANE_MAX - rng.randint(0, 400), 0, 1)
    for neuron in range(16, 32):
        states[neuron] = (pm.MEMBRANE_MAX - rng.randint(0, 400), 200, 2)

    # Lower rail, and u - T past the upper rail in reset mode 1
    for neuron in range(32, 64):
        states[neuron] = (pm.MEMBRANE_MIN + rng.randint(0, 400), 0, 1)
    for neuron in range(64, 96):
        states[neuron] = (rng.randint(-100, 3000), 0, 3 + neuron % 2)
    await start_with_neurons(env, profiles, states)

    space = SynapseSpace(rng, start=50000)
    # 40 entries outweigh the leak of a full membrane, which is about 2,048
    up = [(n, 1, 127) for n in list(range(0, 32)) + list(range(64, 96)) for _ in range(40)]
    down = [(n, 1, -128) for n in range(32, 64) for _ in range(40)]
    rail = [(n, 1, 127) for n in (16, 17) for _ in range(260)]
    await env.load_lists({0: (space.take(len(up)), up), 1: (space.take(len(down)), down), 2: (space.take(520), rail)})
    for _ in range(4):
        env.send_events([(0, env.model.step - 1), (1, env.model.step - 1), (2, env.model.step - 1)])
        await step_with_traffic(env)
    await env.check_all(neurons=range(96), ring_neurons=range(96))
    await env.finish()


# ============================================================================
# Quiet steps and steps with spikes under egress backpressure
# ============================================================================
@cocotb.test()
async def step_quiet_and_busy_egress(dut):
    env = PbEnv(dut)
    rng = env.random
    profiles = {p: TRANSPARENT for p in range(16)}
    profiles[1] = Profile(0, pm.MEMBRANE_MIN, 0, 0)
    profiles[2] = Profile(4095, 50, 0, 1)
    states = {n: (0, 0, 0) for n in ALL}
    await start_with_neurons(env, profiles, states)

    # Quiet step first, then alternate quiet, busy and every-neuron steps
    await step_with_traffic(env)
    env.backpressure(spikes=0.5)
    env.barrier.set_timing(rise=(0, 20), drop=(0, 20))
    space = SynapseSpace(rng, start=60000)
    kick = [(n, 1, 100) for n in rng.sample(range(2048), 300)]
    await env.load_lists({0: (space.take(len(kick)), kick)})
    for pattern in ("quiet", "some", "quiet", "all", "some", "quiet"):
        if pattern == "all":
            await env.load_neurons({n: (0, 0, 1) for n in ALL})
        elif pattern == "some":
            await env.load_neurons({n: (0, 0, 2) for n in ALL})
            env.send_events([(0, env.model.step - 1)])
        else:
            await env.load_neurons({n: (0, 0, 0) for n in ALL})
        await step_with_traffic(env)
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


# ============================================================================
# Long ring read burst during a phase
# ============================================================================
@cocotb.test()
async def step_ring_read_in_phase(dut):
    env = PbEnv(dut)
    rng = env.random
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})
    space = SynapseSpace(rng, start=10)
    step = 0x0400
    await env.write_step(step)

    # Slot N+9 gets its charge before the phase and none during it
    static = random_entries(rng, 256, delays=(9,))
    moving = [random_entries(rng, 200, delays=(1, 2, 3, 4, 5, 6, 7, 8, 10, 11, 12, 13, 14, 15, 16)) for _ in range(8)]
    lists = {100: (space.take(256), static)}
    lists.update({axon: (space.take(200), entries) for axon, entries in enumerate(moving)})
    await env.load_lists(lists)
    env.send_events([(100, step)] * 3)
    await env.wait_idle()
    static_slot = (step + 9) % 16

    await env.enable(False)
    env.send_events([(rng.randrange(8), step) for _ in range(64)])
    await wait_cycles(env, 40)
    await env.enable(True)
    await wait_cycles(env, 200)
    handshake = cocotb.start_soon(env.barrier.step())
    await env.wait_status("PHASE")

    # 256 beats of 8 bytes cover neurons 0 to 1023 of the static slot
    address = pm.RING_BASE + 2 * pm.NUM_NEURONS * static_slot
    cover_traffic("ring_read_in_phase")
    burst_start = env.cycle
    burst = cocotb.start_soon(env.axi_read(address, 2048))
    rate = await phase_rate(env)
    data = await burst
    burst_cycles = env.cycle - burst_start
    await handshake

    for neuron in range(1024):
        value = pm.to_signed(int.from_bytes(data[2 * neuron : 2 * neuron + 2], "little"), 16)
        expected = env.model.ring_value(static_slot, neuron)
        env.check(value == expected, f"ring read in phase, neuron {neuron}: {value}, model {expected}")
    env.log.info("ring burst %d cycles, %.2f contributions per cycle over the phase", burst_cycles, rate.value)

    # One access in eight cycles at each bank bounds the burst
    env.check(burst_cycles <= 8 * 256 + 200, f"ring burst of 256 beats took {burst_cycles} cycles")
    env.check(rate.value >= 2.0, f"accumulation during the phase and the ring burst {rate.value:.2f} per cycle")
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


# ============================================================================
# Ring read latency and ring reads behind a sweep
# ============================================================================
# A one-beat ring read has RVALID high at most this many cycles after its AR
# handshake, with nothing else outstanding, RREADY high and no sweep
RING_READ_BOUND = 17
RING_READ_LIMIT = 400

# Beats of 1, 2, 4 and 8 bytes, most of them full width
READ_SIZES = (0, 1, 2, 3, 3, 3)


def ring_address(slot, neuron):
    return pm.RING_BASE + 2 * (pm.NUM_NEURONS * slot + neuron)


def beat_lanes(address, size):
    """Byte addresses that one beat carries, by the AXI4 narrow-transfer rule."""
    width = 1 << size
    start = address - address % width
    return [byte for byte in range(start, start + width) if byte >= address]


def probe_address(rng, index, slot, groups):
    """A beat at a probe group of four neurons, one in each bank. Narrow
    beats step through the four banks with the read index."""
    size = READ_SIZES[index % len(READ_SIZES)]
    group = rng.choice(groups)
    if size == 3:
        offset = rng.choice((0, 0, 0, 2, 4, 6))
    elif size == 2:
        offset = rng.choice((0, 4))
    else:
        offset = 2 * (index // len(READ_SIZES) % pm.NUM_BANKS)
        if size == 0:
            offset += rng.randint(0, 1)
    return ring_address(slot, group) + offset, size


class RingReader:
    """Ring reads on the raw AXI4 host, timed from the AR handshake."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.port = AxiPort(env.dut, env.axi)
        self.latencies = {}
        self.accepted = Event()
        self.first_time = None

    def own(self):
        self.port.own()
        self.dut.s_axi_rready.value = 1

    def release(self):
        self.port.release()

    async def one_beat(self, address, size, allowed, note, condition=None):
        """One-beat INCR read. Each neuron of the beat must hold one of the
        values allowed(slot, neuron). Returns the cycles from the AR handshake
        to the cycle in which RVALID is high."""
        dut = self.dut
        arid = self.env.random.randrange(16)
        self.port.drive_ar(address, 1, size, arid=arid)
        await handshake(dut, dut.s_axi_arready, self.port.limit)
        dut.s_axi_arvalid.value = 0
        self.accepted.set()
        beats, latency = await self._collect(1, note)
        if not beats:
            return None
        self._check_beat(beats[0], address, size, allowed, note)
        self.env.check(beats[0].last == 1, f"{note}: RLAST low on a one-beat read")
        self.env.check(beats[0].rid == arid, f"{note}: RID {beats[0].rid}, ARID {arid}")
        if condition is not None:
            self.latencies.setdefault(condition, []).append(latency)
            self.env.check(
                latency <= RING_READ_BOUND,
                f"{note}: RVALID {latency} cycles after the AR handshake, bound {RING_READ_BOUND}",
            )
        return latency

    async def burst(self, address, length, size, allowed, note):
        """INCR burst of length beats. Returns the cycles from the AR handshake
        to the last beat and the cycles to the first."""
        dut = self.dut
        self.port.drive_ar(address, length, size)
        await handshake(dut, dut.s_axi_arready, self.port.limit)
        dut.s_axi_arvalid.value = 0
        self.accepted.set()
        beats, first = await self._collect(length, note)
        if len(beats) != length:
            return None, first
        addresses = pm.burst_addresses(address, length, size, pm.BURST_INCR)
        for index, (beat, beat_address) in enumerate(zip(beats, addresses)):
            self._check_beat(beat, beat_address, size, allowed, f"{note}, beat {index}")
            self.env.check(beat.last == (index == length - 1), f"{note}: RLAST {beat.last} on beat {index}")
        return beats[-1].cycle, first

    async def _collect(self, length, note):
        """Beats up to RLAST, with RREADY held high. A beat after the last one,
        or RVALID still high in the next cycle, is an error."""
        dut = self.dut
        beats = []
        first = None
        self.first_time = None
        for cycle in range(1, RING_READ_LIMIT * length + 1):
            await RisingEdge(dut.clk)
            if level(dut.s_axi_rvalid) != 1:
                continue
            if first is None:
                first = cycle
                self.first_time = get_sim_time("ps")
            beat = ReadBeat(
                level(dut.s_axi_rdata),
                level(dut.s_axi_rresp),
                level(dut.s_axi_rlast),
                level(dut.s_axi_rid),
                str(dut.s_axi_rdata.value),
            )
            beat.cycle = cycle
            beats.append(beat)
            if beat.last or len(beats) == length:
                break
        else:
            self.env.fail(f"{note}: {len(beats)} of {length} beats within {RING_READ_LIMIT * length} cycles")
            return beats, first
        self.env.check(len(beats) == length, f"{note}: RLAST on beat {len(beats) - 1} of {length}")
        self.env.check(beats[-1].last == 1, f"{note}: RLAST low on beat {len(beats) - 1} of {length}")
        await RisingEdge(dut.clk)
        self.env.check(level(dut.s_axi_rvalid) == 0, f"{note}: RVALID high after the last beat")
        return beats, first

    def _check_beat(self, beat, address, size, allowed, note):
        env = self.env
        env.check(beat.resp == pm.RESP_OKAY, f"{note}: RRESP {beat.resp}")
        neurons = {}
        for byte_address in beat_lanes(address, size):
            neurons.setdefault((byte_address - pm.RING_BASE) >> 1, []).append(byte_address)
        for index, byte_addresses in neurons.items():
            slot, neuron = divmod(index, pm.NUM_NEURONS)
            seen = [beat.field(8 * (byte % 8), 8) for byte in byte_addresses]
            values = sorted(allowed(slot, neuron))
            expected = [[(value & 0xFFFF) >> 8 * (byte % 2) & 0xFF for byte in byte_addresses] for value in values]
            env.check(seen in expected, f"{note}: slot {slot} neuron {neuron} bytes {seen}, model {values[:8]}")

    async def write_axons(self, first, writes):
        """Four-beat writes of empty lists to axons that no event uses, while
        writes["on"] holds. A write in flight does not count against the read
        bound, which names only other read bursts."""
        env = self.env
        while writes["on"]:
            axons = [first + i for i in range(8)]
            words = [pm.pack_axon(env.random.randrange(pm.NUM_SYNAPSES), 0) for _ in axons]
            beats = [words[i] | words[i + 1] << 32 for i in range(0, 8, 2)]
            result = await self.port.write(pm.AXON_BASE + 4 * first, beats)
            env.check(result.resp == pm.RESP_OKAY, f"axon write at {first} answered {result.resp}")
            for axon, word in zip(axons, words):
                env.model.axon[axon] = word
            writes["count"] += 1
            first = 4000 + (first - 4000 + 8) % 96
            await wait_cycles(env, env.random.randint(0, 3))

    def report(self):
        for condition, latencies in sorted(self.latencies.items()):
            spread = {cycles: latencies.count(cycles) for cycles in sorted(set(latencies))}
            self.env.log.info("ring reads %s: %d, cycles from AR to RVALID %s", condition, len(latencies), spread)
            figure(self.env, f"ring_read_worst_{condition}", max(latencies))


class DueHistory:
    """Every value the model gives the charge of chosen neurons due at
    chosen steps, in dispatch order, from the call of watch() on."""

    def __init__(self, model):
        self.model = model
        self.values = {}
        model.add = self._add

    def watch(self, due, neurons):
        for neuron in neurons:
            self.values[(due & pm.STEP_MASK, neuron)] = {self.model.ring_due(due, neuron)}

    def allowed(self, due, neuron):
        return self.values[(due & pm.STEP_MASK, neuron)]

    def _add(self, contribution):
        type(self.model).add(self.model, contribution)
        key = (contribution.due, contribution.neuron)
        if key in self.values:
            self.values[key].add(self.model.ring_due(*key))

    def close(self):
        del self.model.add


def probe_lists(rng, space, groups, burst_first, burst_slot_offset, tag_delay=1):
    """Charge in every slot of the probe neurons and in one slot of a run of
    128 neurons, from events tagged N-1. Every weight is non-zero, so a
    read of the wrong word or of a cleared one shows."""

    def weight():
        return rng.choice((-1, 1)) * rng.randint(1, 127)

    probes = [(group + lane, delay, weight()) for group in groups for lane in range(4) for delay in range(1, 17)]
    run = [(neuron, burst_slot_offset + tag_delay, weight()) for neuron in range(burst_first, burst_first + 128)]
    return {0: (space.take(len(probes)), probes), 1: (space.take(len(run)), run)}


def probe_groups(rng, burst_first, count=16):
    pool = [4 * k for k in range(pm.NUM_NEURONS // 4) if not burst_first <= 4 * k < burst_first + 128]
    return sorted(rng.sample(pool, count))


@cocotb.test()
async def step_ring_read_latency(dut):
    env = PbEnv(dut)
    rng = env.random
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})
    first_step = rng.randrange(1 << 16)
    await env.write_step(first_step)

    # Probe charge, and traffic of 256-entry lists with random, striped and
    # hot targets. The hot lists hit the four neurons of the first probe
    # group in the slots that are not read.
    burst_first = 4 * rng.randrange(0, 480)
    groups = probe_groups(rng, burst_first)
    space = SynapseSpace(rng, start=2000)
    lists = probe_lists(rng, space, groups, burst_first, burst_slot_offset=12)
    early = (1, 2, 3, 4, 5, 6, 7, 8)
    for axon in range(8):
        for first_axon, delays in ((10, early + (16,)), (20, early), (30, early + (16,))):
            if axon % 3 == 2:
                entries = [(groups[0] + i % 4, rng.choice(delays), rng.randint(-128, 127)) for i in range(256)]
            else:
                make = striped_entries if axon % 3 else random_entries
                entries = make(rng, 256, delays=delays)
            lists[first_axon + axon] = (space.take(256), entries)
    await env.load_lists(lists)
    env.send_events([(0, first_step - 1), (1, first_step - 1)])
    await env.wait_idle()

    reader = RingReader(env)
    model = env.model

    def exact(slot, neuron):
        return {model.ring_value(slot, neuron)}

    reader.own()

    # Idle, every slot
    for index in range(48):
        address, size = probe_address(rng, index, index % pm.NUM_SLOTS, groups)
        await reader.one_beat(address, size, exact, f"idle read {index} at {address:#07x}", "idle")
        await wait_cycles(env, rng.randint(0, 4))

    # Saturated accumulation into slots N+1 to N+8 and held aside for N+16.
    # Slot N and slots N+9 to N+15 do not change, and N+16 must not show.
    # Every fourth read goes to a hot word in a slot being added to, and must
    # return one of the values the slot takes in dispatch order.
    hot = range(groups[0], groups[0] + 4)
    history = DueHistory(model)
    for offset in range(1, 9):
        history.watch(first_step + offset, hot)

    def moved(slot, neuron):
        return history.allowed(first_step + (slot - first_step) % pm.NUM_SLOTS, neuron)

    await env.enable(False)
    env.send_events([(10 + rng.randrange(8), first_step) for _ in range(160)])
    await wait_cycles(env, 40)
    await env.enable(True)
    await wait_cycles(env, 30)
    static = [first_step % 16] + [(first_step + offset) % 16 for offset in range(9, 16)]
    moving = [(first_step + offset) % 16 for offset in range(1, 9)]
    index = 0
    writes = {"on": False, "count": 0}
    writer = None
    while not env.events.idle() and index < 128:
        # Table writes run beside reads 32 to 63 and 96 to 127
        writes["on"] = index // 32 % 2 == 1
        if writes["on"] and writer is None:
            writer = cocotb.start_soon(reader.write_axons(4000, writes))
        elif not writes["on"] and writer is not None:
            await writer
            writer = None
        condition = "accum_writes" if writes["on"] else "accum"
        if index % 4 == 3:
            address, size = probe_address(rng, index, rng.choice(moving), [groups[0]])
            allowed = moved
        else:
            address, size = probe_address(rng, index, rng.choice(static), groups)
            allowed = exact
        note = f"read {index} under accumulation at {address:#07x}"
        await reader.one_beat(address, size, allowed, note, condition)
        cover_traffic("ring_read_in_accumulation")
        index += 1
        await wait_cycles(env, rng.randint(0, 3))
    writes["on"] = False
    if writer is not None:
        await writer
    env.check(index >= 64, f"only {index} reads under accumulation")
    env.log.info("%d axon table writes beside the reads under accumulation", writes["count"])
    await env.wait_idle()
    changed = sum(len(values) > 1 for values in history.values.values())
    env.check(changed == 4 * len(moving), f"only {changed} hot words changed under accumulation")

    # Three phases with accumulation for later slots. Slot N is being cleared,
    # so a read of it returns its charge before the phase or a value of the
    # charge due at N+16, which only the third phase adds to.
    probes = [group + lane for group in groups for lane in range(4)]
    for round_index, first_axon in enumerate((20, 20, 30)):
        step = env.model.step
        cleared_slot = step % 16
        before = env.model.ring[cleared_slot].copy()
        history.watch(step + pm.NUM_SLOTS, probes)

        def either(slot, neuron, before=before, due=step + pm.NUM_SLOTS):
            return {int(before[neuron])} | history.allowed(due, neuron)

        static = [(step + offset) % 16 for offset in range(9, 16)]

        await env.enable(False)
        env.send_events([(first_axon + rng.randrange(8), step) for _ in range(64)])
        await wait_cycles(env, 40)
        await env.enable(True)
        await wait_cycles(env, 200)
        handshake_task = cocotb.start_soon(env.barrier.step())
        await env.wait_status("PHASE")
        phase = {"running": True}

        async def watch_phase():
            mask = env.regs.field("STATUS", "PHASE")
            while (await env.read_reg("STATUS")) & mask:
                pass
            phase["running"] = False

        watcher = cocotb.start_soon(watch_phase())
        cover_traffic("ring_read_in_phase")

        # 32 beats of 8 bytes first, or 24 beats of 2 bytes after 200 cycles
        burst_slot = (first_step + 12) % 16
        if round_index == 0:
            length, size, burst_start = 32, 3, burst_first
        elif round_index == 1:
            length, size, burst_start = 24, 1, burst_first + 2 * rng.randrange(40)
            start = env.cycle
            while phase["running"] and env.cycle - start < 200:
                await wait_cycles(env, 1)
        if round_index < 2:
            env.check(phase["running"], f"phase {round_index} ended before its ring burst")
            note = f"burst of {length} beats of {1 << size} bytes in phase {round_index}"
            total, first = await reader.burst(ring_address(burst_slot, burst_start), length, size, exact, note)
            env.log.info("%s: first beat after %s cycles, last after %s", note, first, total)
            env.check(total is not None and total <= 8 * length + 200, f"{note} took {total} cycles")

        # Every third read goes to slot N, half of those to the hot words
        index = 0
        while phase["running"]:
            if index % 3 == 2:
                read_groups = [groups[0]] if index % 2 else groups
                address, size = probe_address(rng, index, cleared_slot, read_groups)
                candidates = either
            else:
                address, size = probe_address(rng, index, rng.choice(static), groups)
                candidates = exact
            await reader.one_beat(address, size, candidates, f"read {index} in phase {round_index}", "phase")
            index += 1
            await wait_cycles(env, rng.randint(0, 3))
        env.check(index >= 4, f"only {index} one-beat reads in phase {round_index}")
        env.check(not env.events.idle(), f"event source ran dry during phase {round_index}")
        await watcher
        await handshake_task
        await env.wait_idle()

    history.close()
    reader.release()
    reader.report()
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


@cocotb.test()
async def step_ring_read_in_sweep(dut):
    env = PbEnv(dut)
    rng = env.random
    await env.start(profiles={p: TRANSPARENT for p in range(16)})
    burst_first = 4 * rng.randrange(0, 480)
    groups = probe_groups(rng, burst_first)
    space = SynapseSpace(rng, start=9000)
    await env.load_lists(probe_lists(rng, space, groups, burst_first, burst_slot_offset=12))
    reader = RingReader(env)
    def zero(slot, neuron):
        return {0}

    earliest = SWEEP_CYCLES - SWEEP_SLACK[0]

    for round_index in range(2):
        step = env.model.step
        env.send_events([(0, step - 1), (1, step - 1)])
        await env.wait_idle()
        await env.check_ring(slots=range(pm.NUM_SLOTS), neurons=groups[:2])

        # Every word read holds charge when the reset comes
        await env.reset(wait_sweep=False)
        released = get_sim_time("ps")
        reader.own()
        reader.accepted.clear()
        if round_index == 0:
            # Offered from the first cycle after reset
            address = ring_address(rng.randrange(pm.NUM_SLOTS), rng.choice(groups))
            note = f"one-beat read at {address:#07x} in the sweep"
            read = cocotb.start_soon(reader.one_beat(address, 3, zero, note))
        else:
            await wait_cycles(env, rng.randint(10, 40))
            address = ring_address(12, burst_first)
            note = f"burst of 16 beats at {address:#07x} in the sweep"
            read = cocotb.start_soon(reader.burst(address, 16, 3, zero, note))
        await reader.accepted.wait()
        status = await env.read_reg("STATUS")
        await read
        env.check(status & env.regs.field("STATUS", "SWEEP_BUSY"), f"{note}: STATUS {status:#x} after AR, no sweep")

        if reader.first_time is None:
            break

        # Cycles numbered from 1, the first cycle after reset
        answered = (reader.first_time - released + CLOCK_PS // 2) // CLOCK_PS
        env.log.info("%s: first RVALID in cycle %d after reset", note, answered)
        env.check(answered >= earliest, f"{note}: RVALID in cycle {answered} after reset, before the sweep ended")
        cover_traffic("ring_read_in_sweep")
        reader.release()
        await env.enable(True)

    await env.check_ring(neurons=range(pm.NUM_NEURONS))
    await env.finish()


# ============================================================================
# Handshake misuse, STEP writes and late events by the drain rule
# ============================================================================
@cocotb.test()
async def step_protocol_and_step_writes(dut):
    env = PbEnv(dut)
    rng = env.random
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})
    space = SynapseSpace(rng, start=33000)
    lists = {axon: (space.take(16), random_entries(rng, 16, delays=(1, 2))) for axon in range(4)}
    await env.load_lists(lists)

    # STEP write while idle moves the window
    await env.write_step(0x2000)
    env.send_events([(0, 0x1FFF), (1, 0x2000), (2, 0x2001)])
    await step_with_traffic(env)

    # STEP write while a step is in progress is ignored
    await env.wait_events_sent()
    env.barrier.set_timing(drop=(20, 20))
    handshake = cocotb.start_soon(env.barrier.step())
    while not int(dut.step_done.value):
        await RisingEdge(dut.clk)
    await env.write_step(0x5555, stepping=True)
    await handshake
    env.barrier.set_timing()
    await env.check_reg("STEP")
    await env.check_reg("ERROR")

    # Tag N-1 after the drain has completed is late
    step = env.model.step
    handshake = cocotb.start_soon(env.barrier.step())
    await env.wait_status("PHASE")
    env.mark_drain_done()
    env.send_events([(3, step - 1)])
    await env.wait_events_sent()
    await handshake
    await env.check_reg("CNT_LATE")

    # Early drop, then early drop with a rise while step_done is high
    await env.barrier.step_early_drop(hold_cycles=10)
    await env.check_reg("ERROR")
    await env.barrier.step_rise_while_done(hold_cycles=10)
    await step_with_traffic(env)
    assert env.steps_completed == env.barrier.requests, (
        f"{env.steps_completed} steps completed for {env.barrier.requests} requests"
    )

    # Profile written during a phase commits after it
    handshake = cocotb.start_soon(env.barrier.step())
    await env.wait_status("PHASE")
    await env.write_profile(0, Profile(4095, 5, 0, 0), in_phase=True)
    status = await env.read_reg("STATUS")
    env.check(status & env.regs.field("STATUS", "PROFILE_PENDING"), f"STATUS {status:#x} during a pending commit")
    await handshake
    await step_with_traffic(env)
    await env.check_profiles()
    await env.check_all(neurons=ALL, ring_neurons=range(64))

    # Unmapped register
    value = await env.read_offset(0x03C, error=True)
    env.check(value == 0, f"unmapped read returned {value:#x}")
    await env.write_offset(0xFFC, 1, error=True)
    cover_error("apb_unmapped")
    await env.finish()


# ============================================================================
# Events on both sides of a STEP write
# ============================================================================
@cocotb.test()
async def step_write_boundary(dut):
    env = PbEnv(dut)
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})
    await env.load_lists({0: (60, [(5, 1, 3)]), 1: (70, [(6, 2, -2)])})
    old_step = 0x0300
    new_step = old_step + 5
    await env.write_step(old_step)

    # Beats alternate between the two tags, one a cycle, through the write.
    # Each tag is out of the other window, so every outcome shows which N
    # classified it. With traffic in flight the write is refused, and every
    # beat stays with the old N.
    env.send_events([(index % 2, new_step if index % 2 else old_step) for index in range(24)])
    await wait_cycles(env, 6)
    await env.write_step(new_step, in_flight=True)
    access = env.last_write_cycle
    await env.wait_events_sent()
    await env.check_all(neurons=[], ring_neurons=range(8))
    env.check(env.model.step == old_step, "model took a STEP write with traffic in flight")

    # The monitor stamps a beat with the cycle count at the edge after it
    stamps = {cycle - access - 1 for cycle, _, _, _ in env.accepted}
    env.check({1, 2} <= stamps, f"no beat in cycle 1 or 2 after the STEP write, beats in {sorted(stamps)}")
    await env.finish()


# ============================================================================
# Counterexamples of the step protocol model
# ============================================================================
@cocotb.test()
async def step_case_s1_ahead_then_late(dut):
    env = PbEnv(dut)
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})
    await env.load_lists({0: (40, [(9, 1, 5)]), 1: (50, [(9, 2, 7), (13, 1, -3)])})
    await env.write_step(16)
    env.send_events([(0, 16), (1, 15)])
    await env.check_all(neurons=[], ring_neurons=range(16))
    env.check(env.model.counters["late"] == 1, "model does not see event B as late")
    await step_with_traffic(env)
    await env.check_all(neurons=range(16), ring_neurons=range(16))
    await env.finish()


@cocotb.test()
async def step_case_s2_epoch_pair(dut):
    env = PbEnv(dut)
    profiles = {p: TRANSPARENT for p in range(16)}
    profiles[1] = Profile(0, 80, 0, 0)
    states = {n: (0, 0, 0) for n in ALL}
    states[21] = (0, 0, 1)
    await start_with_neurons(env, profiles, states)
    await env.load_lists({0: (300, [(21, 1, 40), (21, 1, 41)]), 1: (310, [(21, 16, 95)])})

    # Neuron 21 fires at step 0 on 81 and at step 16 on 95, never between
    env.send_events([(0, 0xFFFF), (1, 0)])
    for _ in range(17):
        await step_with_traffic(env)
    await env.check_all(neurons=range(32), ring_neurons=range(32))
    await env.finish()


@cocotb.test()
async def step_case_s3_delay16_tag_n_minus_1(dut):
    env = PbEnv(dut)
    profiles = {p: TRANSPARENT for p in range(16)}
    profiles[2] = Profile(0, 60, 0, 0)
    states = {n: (0, 0, 0) for n in ALL}
    states[6] = (0, 0, 2)
    await start_with_neurons(env, profiles, states)
    await env.load_lists({3: (1234, [(6, 16, 60)])})

    # Due at step 15 only, so neuron 6 fires there and nowhere else
    env.send_events([(3, 0xFFFF)])
    await env.check_all(neurons=[], ring_neurons=range(8))
    for _ in range(17):
        await step_with_traffic(env)
    fired = [step for step, spikes, _ in env.step_log if spikes]
    env.check(fired == [15], f"spikes in steps {fired}, the model expects step 15 only")
    await env.check_all(neurons=range(8), ring_neurons=range(8))
    await env.finish()


@cocotb.test()
async def step_case_s4_drain_waits(dut):
    env = PbEnv(dut)
    rng = env.random
    profiles = {p: TRANSPARENT for p in range(16)}
    profiles[3] = Profile(0, 1, 0, 0)
    states = {n: (0, 0, 0) for n in ALL}
    for neuron in (1, 2045):
        states[neuron] = (0, 0, 3)
    await start_with_neurons(env, profiles, states)

    # A backlog into bank 1 holds the tag N-1 entries in its queue
    backlog = [(1 + 4 * rng.randrange(512), 3, 1) for _ in range(512)]
    await env.load_lists({0: (5000, backlog), 1: (6000, [(1, 1, 1), (2045, 1, 1)])})
    env.send_events([(0, 0xFFFF)] * 4 + [(1, 0xFFFF)])
    await step_with_traffic(env)
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


# ============================================================================
# Counterexamples of the ring bank model, swept over the Clear of word 0
# ============================================================================
@cocotb.test()
async def step_case_ring_clear_alignment(dut):
    env = PbEnv(dut)
    await start_with_neurons(env, {p: TRANSPARENT for p in range(16)}, {n: (0, 0, 0) for n in ALL})

    # Neuron 0 is lane 0 of word 0 and neuron 4 lane 1, both in bank 0
    await env.load_lists({
        0: (100, [(0, 16, 1)]),
        1: (110, [(0, 16, 1), (4, 16, -2)]),
        2: (120, [(0, 1, 1)]),
        3: (130, [(4, 16, 1), (0, 16, 1), (0, 16, 1)]),
    })
    for offset in range(0, 48, 3):
        step = env.model.step
        env.send_events([(2, step - 1)])
        await env.wait_events_sent()
        handshake = cocotb.start_soon(env.barrier.step())
        await wait_cycles(env, offset)
        env.send_events([(0, step), (1, step), (3, step), (0, step)][: 1 + offset % 4])
        await handshake
        await env.check_all(neurons=[], ring_neurons=range(8))
    for _ in range(16):
        await step_with_traffic(env)
    await env.check_all(neurons=range(8), ring_neurons=range(8))
    await env.finish()


# ============================================================================
# STEP writes over charge held aside for N+16
# ============================================================================
# Written step minus N, none a multiple of 16
HELD_STEP_OFFSETS = (1, 7, 15, 17, 22, 31, 33, 40)


@cocotb.test()
async def step_write_held_charge(dut):
    env = PbEnv(dut)
    rng = env.random

    # Profile 1 fires on any positive charge, so spikes show the held charge too
    profiles = {p: TRANSPARENT for p in range(16)}
    profiles[1] = Profile(0, 1, 0, 0)
    await start_with_neurons(env, profiles, {n: (0, 0, rng.randint(0, 1)) for n in ALL})
    space = SynapseSpace(rng, start=20000)
    await env.load_lists({3: (space.take(64), random_entries(rng, 64, delays=(16,)))})
    error_mask = env.regs.field("ERROR", "STEP_WRITE")

    for offset in HELD_STEP_OFFSETS:
        step = env.model.step
        env.send_events([(3, step), (3, step)])
        await env.wait_idle()

        written = tag_offset(step, offset)
        env.check(await env.write_step(written), f"event accepted beside the STEP write of {written:#06x}")
        value = await env.read_reg("STEP")
        error = await env.read_reg("ERROR")
        env.check(
            value == written and not error & error_mask,
            f"STEP write of {written:#06x} at N {step:#06x} refused: STEP {value:#x}, ERROR {error:#x}",
        )

        for _ in range(2):
            await step_with_traffic(env)
            await env.check_all(neurons=ALL, ring_neurons=ALL)

    # Sixteen more steps bring the moved charge through the neurons
    for _ in range(16):
        await step_with_traffic(env)
        await env.check_all(neurons=ALL, ring_neurons=ALL)
    fired = [step for step, spikes, _ in env.step_log if spikes]
    env.log.info("steps with spikes: %s", [f"{step:#06x}" for step in fired])
    await env.finish()
