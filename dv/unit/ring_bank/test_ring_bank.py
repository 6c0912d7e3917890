# ============================================================================
# test_ring_bank.py : unit tests of pb_ring_bank
# ============================================================================

import random

import cocotb

from bank_model import NUM_SLOTS, RING_LANES, RING_WORDS, apply_chain
from ring_bank_env import (
    CLEAR_SPACING,
    STAGE,
    ReadRequest,
    RingBankBench,
    coverage_holes,
    export_coverage,
)

# Rates that the tests hold the bank to
HOT_NEURON_RATE = 1.0
READ_BURST_RATE = 0.84


async def make_bench(dut, bank=None):
    seed = random.getrandbits(32)
    dut._log.info("bench seed %d", seed)
    bench = RingBankBench(dut, seed=seed, bank=bank)
    await bench.start()
    await bench.wait_sweep()
    return bench


def walk_traffic(rate, tag_offsets=(0,)):
    """Hook that keeps offering contributions of step N while a phase runs."""

    def hook(bench):
        if bench.model.phase and bench.random.random() < rate:
            bench.push([bench.random_contribution(tag_offsets)])

    return hook


async def random_steps(bench, steps, batch=(20, 120)):
    for _ in range(steps):
        if not bench.current_pushed:
            bench.push([bench.random_contribution((-1,)) for _ in range(bench.random.randint(*batch))])
        bench.push([bench.random_contribution((0,)) for _ in range(bench.random.randint(*batch))])
        await bench.cycles(bench.random.randint(0, 60))
        await bench.step_once()


# ============================================================================
# Sweep and reset
# ============================================================================
@cocotb.test()
async def test_sweep_after_reset(dut):
    bench = await make_bench(dut)
    await bench.check_ring()

    await bench.reset(first_cycle_access=True)
    await bench.wait_sweep()
    await bench.check_ring()
    await bench.step_once()
    await bench.check_ring()
    bench.log.info("sweep lengths %s, charge word latency %s", bench.sweep_lengths, bench.lane_latency)


@cocotb.test()
async def test_sweep_on_command(dut):
    bench = await make_bench(dut)
    bench.read_rate = 0.1
    await random_steps(bench, 2)
    bench.push([bench.random_contribution((0,)) for _ in range(200)])
    bench.push([bench.contribution(bench.neuron(), 127, 0, 16) for _ in range(40)])
    await bench.settle()

    def offer_during_sweep(bench):
        if bench.sweeping and len(bench.queue) < 8:
            bench.inject([bench.random_contribution((0,))])
            if bench.read_active is None and not bench.read_queue:
                bench.read_rate = 1.0

    bench.hooks.append(offer_during_sweep)
    await bench.sweep_command()
    bench.hooks.remove(offer_during_sweep)
    bench.read_rate = 0.0
    await bench.check_ring()
    await bench.step_once()
    await bench.check_ring()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = await make_bench(dut)
    bench.read_rate = 0.2
    for stop_in_walk in (False, True, True):
        bench.hooks.clear()
        bench.push([bench.random_contribution((-1,)) for _ in range(60)])
        bench.push([bench.random_contribution((0,)) for _ in range(300)])
        bench.hooks.append(walk_traffic(0.6))
        if stop_in_walk:
            await bench.drain()
            bench.pulses.add("phase")
            await bench.cycles(bench.random.randint(1, RING_WORDS * CLEAR_SPACING))
        else:
            await bench.cycles(bench.random.randint(5, 60))
        await bench.reset(cycles=bench.random.randint(1, 4), first_cycle_access=True)
        bench.read_rate = 0.2
        await bench.wait_sweep()
        await random_steps(bench, 1)
        await bench.check_ring()

    # reset during the sweep itself
    await bench.reset()
    await bench.cycles(bench.random.randint(2, 100))
    await bench.reset(first_cycle_access=True)
    await bench.wait_sweep()
    await bench.check_ring()


# ============================================================================
# Random operation streams
# ============================================================================
@cocotb.test()
async def test_random_streams(dut):
    bench = await make_bench(dut)
    bench.set_step(bench.random.choice([0xFFF3, 0x7FFE, bench.random.getrandbits(16)]))
    await bench.cycles(1)
    bench.read_rate = 0.05
    bench.hooks.append(walk_traffic(0.5))
    await random_steps(bench, 20)
    bench.hooks.clear()
    await bench.check_ring()
    bench.log.info("%s", dict(bench.stats))


@cocotb.test()
async def test_backpressure(dut):
    bench = await make_bench(dut)
    bench.read_rate = 0.05

    def starve_and_refill(bench):
        if bench.random.random() < 0.02:
            bench.fill_probability = bench.random.choice([0.0, 0.0, 0.2, 1.0])
            bench.fill_rate = bench.random.randint(1, 4)

    bench.hooks += [starve_and_refill, walk_traffic(0.3)]
    await random_steps(bench, 12)
    bench.hooks.clear()
    bench.fill_probability = 1.0
    await bench.check_ring()


@cocotb.test()
async def test_step_write(dut):
    bench = await make_bench(dut)
    for _ in range(6):
        await random_steps(bench, 2)
        await bench.settle()
        bench.set_step(bench.random.getrandbits(16))
        await bench.cycles(1)
    await bench.check_ring()


# ============================================================================
# Forwarding and combining
# ============================================================================
def related(bench, first, relation):
    """A contribution of step N in the same slot as first, on the given relation."""
    word, lane = first.word, first.lane
    if relation == "neuron":
        neuron = first.neuron
    elif relation == "lane":
        neuron = bench.neuron(word, (lane + bench.random.randint(1, RING_LANES - 1)) % RING_LANES)
    else:
        neuron = bench.neuron((word + bench.random.randint(1, RING_WORDS - 1)) % RING_WORDS)
    return bench.contribution(neuron, bench.random_weight(), 0, first.delay)


def forwarding_stream(bench, distance, relation, repeats):
    stream = []
    for _ in range(repeats):
        first = bench.contribution(bench.neuron(), bench.random_weight(), 0, bench.random.randint(1, 16))
        if relation == "neuron" and distance == 1:
            # Four entries of one key combine, so the fifth is the next
            # operation on the same neuron.
            stream += [first] + [related(bench, first, relation) for _ in range(4)]
            continue
        stream.append(first)
        for _ in range(distance - 1):
            delay = bench.random.randint(1, 16)
            while (bench.step + delay) % NUM_SLOTS == first.slot:
                delay = bench.random.randint(1, 16)
            stream.append(bench.contribution(bench.neuron(), bench.random_weight(), 0, delay))
        stream.append(related(bench, first, relation))
    return stream


@cocotb.test()
async def test_forwarding_distances(dut):
    bench = await make_bench(dut)
    slow = {}
    for distance in (1, 2, 3):
        for relation in ("neuron", "lane", "word"):
            start = bench.cycle
            bench.push(forwarding_stream(bench, distance, relation, 96))
            await bench.settle()
            rate, span = bench.retire_rate(start)
            bench.log.info("distance %d %s: %.3f per cycle over %d cycles", distance, relation, rate, span)
            if rate < 1.0:
                slow[(distance, relation)] = round(rate, 3)
            if bench.random.random() < 0.3:
                await bench.step_once()
    await bench.step_once()
    await bench.check_ring()
    assert not slow, f"forwarded streams below one per cycle: {slow}"


@cocotb.test()
async def test_hot_neuron(dut):
    bench = await make_bench(dut)
    results = {}
    for case in ("one_slot", "any_delay", "two_slots", "during_phase"):
        neuron = bench.neuron()
        delay = bench.random.randint(1, 16)
        stream = []
        for index in range(512):
            if case == "any_delay":
                delay = bench.random.randint(1, 16)
            elif case == "two_slots":
                delay = 3 + index % 2
            stream.append(bench.contribution(neuron, bench.random_weight(), 0, delay))
        start = bench.cycle
        if case == "during_phase":
            await bench.drain()
            bench.pulses.add("phase")
            await bench.cycles(CLEAR_SPACING * 8)
            start = bench.cycle
            bench.push(stream)
            await bench.until(lambda: bench.quiet(), 4000, "hot neuron stream")
        else:
            bench.push(stream)
            await bench.settle()
        results[case] = bench.retire_rate(start)
        if case == "during_phase":
            await bench.finish_walk(gap=8)
        else:
            await bench.step_once()
    for case, (rate, span) in results.items():
        bench.log.info("hot neuron %s: %.3f per cycle over %d cycles", case, rate, span)
    await bench.check_ring()
    slow = {case: round(rate, 3) for case, (rate, _) in results.items() if rate < HOT_NEURON_RATE}
    assert not slow, f"hot neuron below {HOT_NEURON_RATE} per cycle: {slow}"


def rail_groups(bench, rail):
    """Groups of four same-key weights whose chain clamps before the group ends."""
    toward, away = (127, -128) if rail == "upper" else (-128, 127)
    groups = [
        [toward, toward, away, away],
        [away, toward, toward, away],
        [toward, toward, toward, away],
        [toward, away, toward, toward],
    ]
    for _ in range(12):
        groups.append([bench.random.choice([toward, away, bench.random.randint(-128, 127)]) for _ in range(4)])
    return groups


@cocotb.test()
async def test_combining_saturation(dut):
    bench = await make_bench(dut)
    for rail in ("upper", "lower"):
        for delay in (1, 16, bench.random.randint(2, 15)):
            neuron = bench.neuron()
            preload = 127 if rail == "upper" else -128
            stream = [bench.contribution(neuron, preload, 0, delay) for _ in range(262)]
            for group in rail_groups(bench, rail):
                stream += [bench.contribution(neuron, weight, 0, delay) for weight in group]
                # a different slot closes the group
                stream.append(bench.contribution(neuron, bench.random_weight(), 0, delay % 15 + 1))
                stream += [bench.contribution(neuron, preload, 0, delay) for _ in range(3)]
            bench.push(stream)
            await bench.settle()
            await bench.step_once()
    await bench.check_ring()


@cocotb.test()
async def test_combining_patterns(dut):
    bench = await make_bench(dut)
    for _ in range(6):
        # Two neurons in one word and two slots give every run and break of
        # keys at the head, including a match that follows a mismatch.
        word = bench.random.randrange(RING_WORDS)
        neurons = [bench.neuron(word, lane) for lane in bench.random.sample(range(RING_LANES), 2)]
        delays = bench.random.sample([1, 2, 15, 16], 2)
        stream = []
        for _ in range(400):
            neuron = bench.random.choice(neurons)
            delay = bench.random.choice(delays)
            stream.append(bench.contribution(neuron, bench.random_weight(), 0, delay))
        bench.push(stream)
        await bench.settle()
        await bench.step_once()
    await bench.check_ring()


@cocotb.test()
async def test_adjacent_epoch_pairs(dut):
    bench = await make_bench(dut)
    for index in range(40):
        neuron = bench.neuron()
        pattern = index % 4
        fillers_old = [bench.random_contribution((-1,)) for _ in range(bench.random.randint(8, 40))]
        fillers_new = [bench.random_contribution((0,)) for _ in range(bench.random.randint(0, 20))]
        if pattern == 0:
            older, newer, count = (1, 16, 1)
        elif pattern == 1:
            older, newer, count = (1, 16, 2)
        elif pattern == 2:
            older = bench.random.randint(2, 16)
            newer, count = (older - 1, bench.random.randint(1, 3))
        else:
            older, newer, count = (1, 16, 3)
        weight = bench.random.choice([127, -128]) if pattern == 3 else None
        pair = [bench.contribution(neuron, weight or bench.random_weight(), -1, older) for _ in range(count)]
        pair += [bench.contribution(neuron, weight or bench.random_weight(), 0, newer) for _ in range(count)]
        bench.push(fillers_old + pair + fillers_new)
        await bench.step_once()
    await bench.check_ring()


# ============================================================================
# Clear walk and wrap stage
# ============================================================================
@cocotb.test()
async def test_back_to_back_steps(dut):
    bench = await make_bench(dut)
    bench.hooks.append(walk_traffic(0.3))
    for _ in range(10):
        await bench.step_once(gap=bench.random.choice([4, 5, 30]), phase_gap=0)
    bench.hooks.clear()
    await bench.check_ring()


@cocotb.test()
async def test_clear_and_stage(dut):
    bench = await make_bench(dut)
    for _ in range(6):
        plan = {}
        for _ in range(60):
            word = bench.random.randrange(RING_WORDS)
            offset = bench.random.randint(-8, 8)
            plan.setdefault((word, offset), []).append(bench.random.randrange(RING_LANES))

        # early delay-16 charge and traffic of step N-1 before the phase
        if not bench.current_pushed:
            bench.push([bench.random_contribution((-1,)) for _ in range(40)])
        for (word, _), lanes in plan.items():
            bench.push([bench.contribution(bench.neuron(word, lane), bench.random_weight(), 0, 16) for lane in lanes])

        def inject_at_clear(bench, plan=plan):
            if not bench.model.phase or not bench.clear_cycles:
                return
            for (word, offset), lanes in plan.items():
                if bench.clear_cycles[word] + offset - 1 == bench.cycle:
                    bench.inject(
                        [bench.contribution(bench.neuron(word, lane), bench.random_weight(), 0, 16) for lane in lanes]
                    )

        # A back-to-back burst of delay-16 charge that spans the Clear of its
        # word, on one neuron, on its neighbours and on the next word.
        burst_word = bench.random.randrange(RING_WORDS - 1)
        burst_neuron = bench.neuron(burst_word)

        def burst_across_clear(bench):
            if bench.model.phase and bench.clear_cycles and bench.clear_cycles[burst_word] - 20 == bench.cycle:
                burst = []
                for index in range(48):
                    if index % 3 == 2:
                        target = bench.neuron(burst_word + index % 2)
                    else:
                        target = burst_neuron
                    burst.append(bench.contribution(target, bench.random_weight(), 0, 16))
                bench.inject(burst)

        def after_walk(bench):
            if bench.model.phase and bench.model.walk_done and bench.random.random() < 0.3:
                bench.inject([bench.contribution(bench.neuron(RING_WORDS - 1), bench.random_weight(), 0, 16)])
                bench.inject([bench.contribution(bench.neuron(), bench.random_weight(), 0, 16)])

        def after_increment(bench):
            if bench.increment_cycle is not None and 0 < bench.cycle - bench.increment_cycle <= 12:
                bench.inject([bench.contribution(bench.neuron(), bench.random_weight(), 0, 16)])

        def read_near_pointer(bench):
            if bench.model.phase and not bench.model.walk_done and not bench.read_queue and bench.random.random() < 0.3:
                word = min(RING_WORDS - 1, max(0, bench.model.clear_pointer + bench.random.randint(-2, 1)))
                bench.read_queue.append(ReadRequest(bench.step % NUM_SLOTS, word, False))

        bench.hooks += [inject_at_clear, burst_across_clear, after_walk, after_increment, read_near_pointer]
        bench.hooks.append(walk_traffic(0.1))
        await bench.step_once(gap=bench.random.randint(4, 40))
        await bench.cycles(20)
        bench.hooks.clear()
        await bench.settle()
        bench.read_rate = 0.2
        await bench.cycles(200)
        bench.read_rate = 0.0
    await bench.check_ring()


# ============================================================================
# Ring reads
# ============================================================================
@cocotb.test()
async def test_ring_reads(dut):
    bench = await make_bench(dut)
    bench.read_rate = 1.0

    def read_last_target(bench):
        last = bench.recent_ops[0] if bench.recent_ops else None
        if last is not None and last[0] != STAGE and len(bench.read_queue) < 2:
            bench.read_queue.append(ReadRequest(last[0], last[1], False))

    bench.hooks += [walk_traffic(1.0), read_last_target]
    await random_steps(bench, 4, batch=(100, 300))

    # a continuous read burst against a saturated head during a phase
    bench.hooks.clear()
    stream = [bench.random_contribution((0,)) for _ in range(1200)]
    await bench.drain()
    bench.pulses.add("phase")
    await bench.cycles(2)
    start = bench.cycle
    bench.push(stream)
    await bench.until(bench.quiet, 4000, "read burst stream")
    rate, span = bench.retire_rate(start)
    operations = bench.stats["operations"]
    bench.log.info("accumulation during a read burst: %.3f per cycle over %d cycles", rate, span)
    await bench.finish_walk(gap=8)
    bench.read_rate = 0.0

    # reads of the slot being cleared against a saturated head
    def read_clearing_slot(bench):
        if bench.model.phase and len(bench.read_queue) < 2:
            bench.read_queue.append(ReadRequest(bench.step % NUM_SLOTS, bench.random.randrange(RING_WORDS), False))

    bench.push([bench.random_contribution((0,)) for _ in range(800)])
    await bench.drain()
    bench.hooks.append(read_clearing_slot)
    await bench.step_once()
    bench.hooks.clear()
    await bench.check_ring()
    bench.log.info("longest grant wait %d cycles, %d operations", bench.max_grant_wait, operations)
    assert rate >= READ_BURST_RATE, f"accumulation during a read burst {rate:.3f} per cycle"


# ============================================================================
# Protocol model counterexamples
# ============================================================================
# Case cycle 0 is the cycle after the call. An entry injected in case cycle c
# enters the bank queue in c and can issue in c + 1, and a pulse added in c is
# driven in c + 1, so the Clear of word 0 issues two cycles after "phase".
async def run_case(bench, schedule, cycles):
    origin = bench.cycle + 1
    if -1 in schedule:
        for action in schedule[-1]:
            action(bench)

    def hook(bench):
        for action in schedule.get(bench.cycle - origin, []):
            action(bench)

    bench.hooks.append(hook)
    await bench.cycles(cycles)
    bench.hooks.remove(hook)
    return origin


def inject(*entries):
    return lambda bench: bench.inject(list(entries))


def start_phase(bench):
    bench.pulses.add("phase")


async def idle_bench(dut):
    bench = await make_bench(dut)
    bench.set_step(bench.random.getrandbits(16))
    await bench.cycles(1)
    return bench


def expect_issue(bench, origin, entry, case_cycle, size, case):
    cycle, popped, _ = bench.popped_at(entry)
    assert (cycle - origin, popped) == (case_cycle, size), (
        f"{case} not reproduced: entry taken in case cycle {cycle - origin} in a group of {popped}"
    )


@cocotb.test()
async def test_protocol_r1(dut):
    """Clear as forwarding writer of the slot word."""
    bench = await idle_bench(dut)
    neuron = bench.neuron(0, 0)
    slot = bench.step % NUM_SLOTS
    first = bench.contribution(neuron, 1, 0, 16)
    second = bench.contribution(neuron, 1, 0, 16)
    origin = await run_case(bench, {0: [inject(first), start_phase], 2: [inject(second)]}, 12)
    expect_issue(bench, origin, first, 1, 1, "R-1")
    expect_issue(bench, origin, second, 3, 1, "R-1")
    await bench.finish_walk()
    assert bench.model.neuron_charge(slot, neuron) == 2
    await bench.check_ring()


@cocotb.test()
async def test_protocol_r2(dut):
    """Clear stage read forwarding."""
    bench = await idle_bench(dut)
    neuron = bench.neuron(0, 0)
    slot = bench.step % NUM_SLOTS
    first = bench.contribution(neuron, 1, 0, 16)
    origin = await run_case(bench, {0: [inject(first), start_phase]}, 12)
    expect_issue(bench, origin, first, 1, 1, "R-2")
    await bench.finish_walk()
    assert bench.model.neuron_charge(slot, neuron) == 1
    await bench.check_ring()


@cocotb.test()
async def test_protocol_r3(dut):
    """N increments as soon as the last Clear has written."""
    bench = await idle_bench(dut)
    neuron = bench.neuron(RING_WORDS - 1, 0)
    slot = bench.step % NUM_SLOTS
    first = bench.contribution(neuron, 1, 0, 16)

    def around_last_clear(bench):
        last = bench.clear_cycles.get(RING_WORDS - 1) if bench.model.phase else None
        if last is None:
            return
        if bench.cycle == last - 2:
            bench.inject([first])
        if bench.cycle == last + 4:
            bench.pulses.add("increment")

    bench.hooks.append(around_last_clear)
    bench.pulses.add("phase")
    await bench.until(lambda: not bench.model.phase and bench.increment_cycle, 1000, "the increment")
    bench.hooks.remove(around_last_clear)
    cycle, _, target = bench.popped_at(first)
    assert target == STAGE, "R-3 not reproduced: the entry did not reach the stage before the last Clear"
    assert bench.increment_cycle == bench.clear_cycles[RING_WORDS - 1] + 5
    assert bench.model.neuron_charge(slot, neuron) == 1
    await bench.check_ring()


@cocotb.test()
async def test_protocol_r4(dut):
    """Epoch in combining."""
    bench = await idle_bench(dut)
    neuron = bench.neuron(0, 0)
    slot = bench.step % NUM_SLOTS
    older = bench.contribution(neuron, 1, -1, 1)
    newer = bench.contribution(neuron, 1, 0, 16)
    origin = await run_case(bench, {0: [inject(older, newer)]}, 12)
    expect_issue(bench, origin, older, 1, 1, "R-4")
    expect_issue(bench, origin, newer, 2, 1, "R-4")
    await bench.step_once()
    assert bench.handed_log[0][2][0] == 1
    assert bench.model.neuron_charge(slot, neuron) == 1
    await bench.check_ring()


@cocotb.test()
async def test_protocol_r5(dut):
    """Third forwarding source."""
    bench = await idle_bench(dut)
    neuron = bench.neuron(0, 0)
    first = bench.contribution(neuron, 1, -1, 1)
    second = bench.contribution(neuron, 1, -1, 1)
    origin = await run_case(bench, {0: [inject(first)], 3: [inject(second)]}, 12)
    expect_issue(bench, origin, first, 1, 1, "R-5")
    expect_issue(bench, origin, second, 4, 1, "R-5")
    assert bench.model.neuron_charge(bench.step % NUM_SLOTS, neuron) == 2
    await bench.step_once()
    assert bench.handed_log[0][2][0] == 2
    await bench.check_ring()


@cocotb.test()
async def test_protocol_r6(dut):
    """An accumulate waits for a Clear issued in the same cycle."""
    bench = await idle_bench(dut)
    neuron = bench.neuron(0, 0)
    slot = bench.step % NUM_SLOTS
    first = bench.contribution(neuron, 1, 0, 16)
    origin = await run_case(bench, {-1: [start_phase], 0: [inject(first)]}, 12)
    assert bench.clear_cycles[0] == origin + 1
    cycle, _, target = bench.popped_at(first)
    assert cycle - origin == 2, f"R-6: the accumulate issued in case cycle {cycle - origin}, expected 2"
    assert target == slot
    await bench.finish_walk()
    assert bench.model.neuron_charge(slot, neuron) == 1
    await bench.check_ring()


@cocotb.test()
async def test_protocol_r7(dut):
    """The first Clear issues while the last write of step N-1 is in the write stage."""
    bench = await idle_bench(dut)
    neuron = bench.neuron(0, 0)
    last = bench.contribution(neuron, 3, -1, 1)
    origin = await run_case(bench, {0: [inject(last)], 3: [start_phase]}, 12)
    expect_issue(bench, origin, last, 1, 1, "R-7")
    assert bench.clear_cycles[0] - origin == 5
    await bench.finish_walk()
    assert bench.handed_log[0][2][0] == 3
    await bench.check_ring()


def charge_history(bench, neuron):
    """Charge handed to the lane for one neuron, by step."""
    word, lane = (neuron // 4) // RING_LANES, (neuron // 4) % RING_LANES
    return {step: lanes[lane] for step, handed_word, lanes in bench.handed_log if handed_word == word}


@cocotb.test()
async def test_protocol_s2(dut):
    """Combining across epochs, seen over sixteen steps."""
    bench = await idle_bench(dut)
    neuron = bench.neuron()
    first_step = bench.step
    entries = [bench.contribution(neuron, 5, -1, 1), bench.contribution(neuron, 7, -1, 1)]
    entries.append(bench.contribution(neuron, 11, 0, 16))
    bench.inject(entries)
    for _ in range(17):
        await bench.step_once()
    history = charge_history(bench, neuron)
    assert history[first_step] == 12
    assert history[(first_step + 16) & 0xFFFF] == 11
    assert all(value == 0 for step, value in history.items() if step not in (first_step, (first_step + 16) & 0xFFFF))
    await bench.check_ring()


@cocotb.test()
async def test_protocol_s3(dut):
    """Delay 16 tagged N-1 goes to its slot, never to the stage."""
    bench = await idle_bench(dut)
    neuron = bench.neuron()
    first_step = bench.step
    entry = bench.contribution(neuron, 9, -1, 16)
    bench.inject([entry])
    await bench.settle()
    assert bench.popped_at(entry)[2] == (first_step - 1) % NUM_SLOTS
    assert bench.model.stage_value(entry.word) == (0, 0, 0, 0)
    for _ in range(16):
        await bench.step_once()
    history = charge_history(bench, neuron)
    assert history[(first_step + 15) & 0xFFFF] == 9
    assert all(value == 0 for step, value in history.items() if step != (first_step + 15) & 0xFFFF)
    await bench.check_ring()


@cocotb.test()
async def test_protocol_s4(dut):
    """The phase starts only after the last entry of step N-1 has been written."""
    bench = await idle_bench(dut)
    neuron = bench.neuron()
    first_step = bench.step
    backlog = [bench.random_contribution((-1,)) for _ in range(60)]
    last = bench.contribution(neuron, 13, -1, 1)
    bench.push(backlog + [last])
    await bench.step_once(phase_gap=0)
    due = [entry.weight for entry in backlog + [last] if entry.neuron == neuron and entry.delay == 1]
    assert charge_history(bench, neuron)[first_step] == apply_chain(0, due)
    await bench.check_ring()


# ============================================================================
# Cover points
# ============================================================================
@cocotb.test()
async def test_cover_points(dut):
    export_coverage()
    holes = coverage_holes()
    assert not holes, f"cover points not hit: {holes}"
