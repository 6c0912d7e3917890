# ============================================================================
# ring_bank_env.py : drivers, monitors and scoreboard of the bank bench
# ============================================================================

import collections
import os
import random

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb_coverage.coverage import CoverPoint, coverage_db

from bank_model import (
    CHARGE_MAX,
    CHARGE_MIN,
    CLEAR_SPACING,
    CONTRIB_W,
    NUM_BANKS,
    NUM_SLOTS,
    RING_LANES,
    RING_WORDS,
    STAGE,
    Contribution,
    ModelError,
    RingBankModel,
    apply_chain,
    neuron_of,
    pack_head,
    ring_address,
    saturate,
    unpack_word,
)

# ============================================================================
# Limits
# ============================================================================
CLOCK_NS = 2.5
QUEUE_DEPTH = 32
GRANT_LIMIT = 8
SWEEP_CYCLES = 128
SWEEP_SLACK = 2

# The bench's own bounds, not the specification's. A contribution must
# retire, and a Clear must hand its word to the lane, within these.
RETIRE_LIMIT = 16
LANE_LIMIT = 32
RACE_WINDOW = 16


class BenchError(AssertionError):
    pass


# ============================================================================
# Cover points
# ============================================================================
FORWARD_BINS = [(distance, relation) for distance in (1, 2, 3) for relation in ("neuron", "lane", "word")]
# An accumulate to the Clear's macros never issues in a Clear cycle, so a
# pop at offset 0 from the Clear of its word cannot occur.
WRAP_BINS = (
    ["before_phase", "early"]
    + [f"race{offset:+d}" for offset in (-3, -2, -1, 1, 2, 3)]
    + ["late", "after_walk", "after_increment", "held_by_clear"]
)
RAIL_BINS = ["upper", "lower", "upper_in_group", "lower_in_group"]
READ_BINS = ["idle", "accumulating", "phase", "sweep"]
HEAD_BINS = ["starved", "refilled", "partial", "full", "held"]
EVENT_BINS = ["sweep_after_reset", "sweep_command", "reset_mid_traffic", "first_cycle_access", "adjacent_pair"]


@CoverPoint("ring_bank.pop_size", bins=[1, 2, 3, 4])
def cover_pop_size(size):
    pass


@CoverPoint("ring_bank.forward", bins=FORWARD_BINS)
def cover_forward(distance_relation):
    pass


@CoverPoint("ring_bank.wrap", bins=WRAP_BINS)
def cover_wrap(case):
    pass


@CoverPoint("ring_bank.rail", bins=RAIL_BINS)
def cover_rail(case):
    pass


@CoverPoint("ring_bank.read_during", bins=READ_BINS)
def cover_read(case):
    pass


@CoverPoint("ring_bank.grant_wait", bins=["immediate", "deferred"])
def cover_grant_wait(case):
    pass


@CoverPoint("ring_bank.head", bins=HEAD_BINS)
def cover_head(case):
    pass


@CoverPoint("ring_bank.event", bins=EVENT_BINS)
def cover_event(case):
    pass


def coverage_holes():
    holes = []
    for name, item in coverage_db.items():
        if not name.startswith("ring_bank.") or name.count(".") != 1:
            continue
        holes += [f"{name}:{bin_name}" for bin_name, hits in item.detailed_coverage.items() if hits == 0]
    return holes


def export_coverage():
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = os.path.dirname(os.path.abspath(results)) if results else os.getcwd()
    coverage_db.export_to_yaml(os.path.join(folder, "ring_bank_coverage.yml"))


# ============================================================================
# Bench
# ============================================================================
class ReadRequest:
    def __init__(self, slot, word, exact):
        self.slot = slot
        self.word = word
        self.exact = exact
        self.first_cycle = None
        self.limit_start = None
        self.head_cycle = None
        self.busy_seen = False


class RingBankBench:
    def __init__(self, dut, seed, bank=None):
        self.dut = dut
        self.random = random.Random(seed)
        self.bank = self.random.randrange(NUM_BANKS) if bank is None else bank
        self.model = RingBankModel(bank=self.bank, race_window=RACE_WINDOW)
        self.log = dut._log
        self.cycle = 0
        self.clock_started = False
        self.in_reset = True
        self.hooks = []
        self.step = 0
        self.lane_latency = None
        self.stats = collections.Counter()
        self.max_grant_wait = 0
        self.retire_latencies = collections.Counter()
        self._clear_state()

    def _clear_state(self):
        self.source = collections.deque()
        self.queue = collections.deque()
        self.fill_rate = 4
        self.fill_probability = 1.0
        self.pulses = set()
        self.next_step = None
        self.clear_schedule = collections.deque()
        self.clear_cycles = {}
        self.lane_expected = collections.deque()
        self.walk_words = 0
        self.increment_cycle = None
        self.read_queue = collections.deque()
        self.read_active = None
        self.reads_held = collections.deque()
        self.reads_granted = collections.deque()
        self.read_rate = 0.0
        self.current_pushed = False
        self.pushed = [0, 0]
        self.popped = [0, 0]
        self.retired = [0, 0]
        self.popped_history = collections.deque(maxlen=RETIRE_LIMIT + 1)
        self.pop_cycles = [collections.deque(), collections.deque()]
        self.recent_ops = collections.deque(maxlen=3)
        self.sweeping = False
        self.sweep_origin = None
        self.sweep_begin = None
        self.sweep_lengths = []
        self.retire_log = []
        self.pop_log = collections.deque(maxlen=4096)
        self.handed_log = []
        self.head_was_empty = False
        self.held_by_clear = None
        self.accumulate_blocked = False
        self.clear_now = False

    # ========================================================================
    # Signal access
    # ========================================================================
    def _read(self, handle, name):
        value = handle.value
        if not value.is_resolvable:
            self.fail(f"{name} is {value}")
        return int(value)

    def _retire(self, epoch):
        handle = self.dut.bank_seq_retire
        try:
            return self._read(handle[epoch], f"bank_seq_retire[{epoch}]")
        except (IndexError, TypeError, AttributeError):
            packed = self._read(handle, "bank_seq_retire")
            width = len(handle) // 2
            return (packed >> (width * epoch)) & ((1 << width) - 1)

    def fail(self, message):
        raise BenchError(f"cycle {self.cycle}: {message}")

    # ========================================================================
    # Start and reset
    # ========================================================================
    async def start(self, reset_cycles=4):
        if not hasattr(self.dut, "u_pb_ring_bank_chk"):
            self.fail("the bound checker pb_ring_bank_chk is not compiled in")
        if not self.clock_started:
            self.clock = Clock(self.dut.clk, CLOCK_NS, unit="ns")
            self.clock.start()
            self.clock_started = True
        self._drive_idle()
        self.dut.rst_n.value = 0
        await self.reset(reset_cycles, asynchronous=False)

    def _drive_idle(self):
        self.dut.router_bank_valid.value = 0
        self.dut.router_bank_head.value = self.random.getrandbits(RING_LANES * CONTRIB_W)
        self.dut.seq_bank_step.value = self.step % NUM_SLOTS
        self.dut.seq_bank_phase_start.value = 0
        self.dut.seq_bank_step_inc.value = 0
        self.dut.seq_bank_sweep_start.value = 0
        self.dut.tport_ring_req.value = 0
        self.dut.tport_ring_addr.value = self.random.getrandbits(11)

    async def reset(self, cycles=4, asynchronous=True, first_cycle_access=False):
        """Assert rst_n (mid-cycle when asynchronous), hold it, release it after an edge."""
        if asynchronous:
            await RisingEdge(self.dut.clk)
            await Timer(CLOCK_NS / 4, unit="ns")
        if not self.in_reset and (not self.quiet() or self.model.phase):
            cover_event("reset_mid_traffic")
        self.dut.rst_n.value = 0
        self.in_reset = True
        self._drive_idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            await ReadOnly()
            self._check_quiet()

        # The router and sequencer are reset with the bank.
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.step = 0
        self._clear_state()
        self.model.reset(self.cycle, step=0)
        self.model.sweep(self.cycle)
        self.sweeping = True
        self.sweep_origin = ("reset", self.cycle)
        if first_cycle_access:
            self.inject([self.random_contribution() for _ in range(RING_LANES)])
            slot, word = self.random.randrange(NUM_SLOTS), self.random.randrange(RING_WORDS)
            self.read_queue.append(ReadRequest(slot, word, True))
            cover_event("first_cycle_access")
        self._drive()
        await ReadOnly()
        self._sample()
        self._prepare()
        cover_event("sweep_after_reset")

    def _check_quiet(self):
        dut = self.dut
        for name in ("bank_router_pop", "ring_tport_gnt", "ring_tport_rvalid", "bank_lane_charge_valid"):
            if self._read(getattr(dut, name), name) != 0:
                self.fail(f"{name} active during reset")
        for epoch in (0, 1):
            if self._retire(epoch):
                self.fail("retirement during reset")

    # ========================================================================
    # Cycle loop
    # ========================================================================
    async def cycles(self, count):
        for _ in range(count):
            await self._cycle()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self._cycle()
        if not condition():
            self.fail(f"{what} not reached within {limit} cycles")

    async def _cycle(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self._drive()
        await ReadOnly()
        self._sample()
        self._prepare()

    def _drive(self):
        dut = self.dut
        count = min(RING_LANES, len(self.queue))
        entries = [self.queue[index].pack() for index in range(count)]
        entries += [self.random.getrandbits(CONTRIB_W) for _ in range(RING_LANES - count)]
        dut.router_bank_valid.value = (1 << count) - 1
        dut.router_bank_head.value = pack_head(entries)
        self.head_count = count

        if "increment" in self.pulses:
            self.step = (self.step + 1) & 0xFFFF
            self.current_pushed = False
        elif self.next_step is not None:
            self.step = self.next_step
            self.current_pushed = False
        dut.seq_bank_step.value = self.step % NUM_SLOTS
        dut.seq_bank_phase_start.value = int("phase" in self.pulses)
        dut.seq_bank_step_inc.value = int("increment" in self.pulses)
        dut.seq_bank_sweep_start.value = int("sweep" in self.pulses)

        if self.read_active is None and self.read_queue:
            self.read_active = self.read_queue.popleft()
            self.read_active.first_cycle = self.cycle
            self.read_active.limit_start = self.cycle
        if self.read_active is not None:
            dut.tport_ring_req.value = 1
            dut.tport_ring_addr.value = ring_address(self.read_active.slot, self.read_active.word)
        else:
            dut.tport_ring_req.value = 0
            dut.tport_ring_addr.value = self.random.getrandbits(11)

    # ========================================================================
    # Monitors
    # ========================================================================
    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        pop = self._read(dut.bank_router_pop, "bank_router_pop")
        retire = [self._retire(0), self._retire(1)]
        busy = self._read(dut.bank_seq_sweep_busy, "bank_seq_sweep_busy")
        lane_valid = self._read(dut.bank_lane_charge_valid, "bank_lane_charge_valid")
        grant = self._read(dut.ring_tport_gnt, "ring_tport_gnt")
        issue = self._read(dut.read_issue, "read_issue")
        read_valid = self._read(dut.ring_tport_rvalid, "ring_tport_rvalid")

        # sequencer pulses of this cycle
        if "increment" in self.pulses:
            self.model.step_increment(cycle)
            self.increment_cycle = cycle
        elif self.next_step is not None:
            self.model.set_step(self.step, cycle)
        if "phase" in self.pulses:
            self.model.phase_start(cycle)
            self.walk_words = 0
            self.clear_cycles = {}
            for word in range(RING_WORDS):
                self.clear_schedule.append(cycle + 1 + CLEAR_SPACING * word)
                self.clear_cycles[word] = cycle + 1 + CLEAR_SPACING * word
        if "sweep" in self.pulses:
            self.model.sweep(cycle)
            self.sweeping = True
            self.sweep_origin = ("command", cycle)
            cover_event("sweep_command")
        self.pulses = set()
        self.next_step = None

        self._check_sweep(busy)
        self.clear_now = bool(self.clear_schedule) and self.clear_schedule[0] == cycle
        if self.clear_now:
            self.clear_schedule.popleft()
            word, handed = self.model.clear(cycle)
            self.lane_expected.append((cycle, word, handed))
            self.handed_log.append((self.step, word, handed))

        self._check_pop(pop)
        self._check_retire(retire)
        self._check_lane(lane_valid)
        self._check_issue(issue, busy, pop)
        self._check_grant(grant, busy)
        self._check_read_data(read_valid)
        for hook in list(self.hooks):
            hook(self)

    def _check_sweep(self, busy):
        cycle = self.cycle
        if self.sweeping:
            if self.sweep_begin is None:
                if busy:
                    self.sweep_begin = cycle
                elif cycle - self.sweep_origin[1] >= SWEEP_SLACK:
                    self.fail(f"no sweep after the {self.sweep_origin[0]}")
            elif not busy:
                length = cycle - self.sweep_begin
                self.sweep_lengths.append(length)
                if not SWEEP_CYCLES <= length <= SWEEP_CYCLES + SWEEP_SLACK:
                    self.fail(f"sweep busy for {length} cycles")
                self.sweeping = False
                self.sweep_begin = None
        elif busy:
            self.fail("sweep busy without a sweep start")

    def _check_pop(self, pop):
        if pop > self.head_count:
            self.fail(f"pop of {pop} with {self.head_count} valid entries")
        if pop and self.sweeping:
            self.fail("pop during the sweep")

        if self.head_count == 0:
            if self.source:
                cover_head("starved")
            self.head_was_empty = True
        else:
            if self.head_was_empty and self.head_count == RING_LANES:
                cover_head("refilled")
            self.head_was_empty = False
            cover_head("full" if self.head_count == RING_LANES else "partial")
            if pop == 0 and not self.sweeping:
                cover_head("held")
        for index in range(self.head_count - 1):
            first, second = self.queue[index], self.queue[index + 1]
            if first.neuron == second.neuron and first.slot == second.slot and first.epoch != second.epoch:
                cover_event("adjacent_pair")

        # An accumulate to the stage or slot N mod 16 waits in a Clear cycle.
        head = self.queue[0] if self.head_count else None
        wrapping = head is not None and head.delay16 and head.epoch == self.model.step & 1
        if pop and self.clear_now and wrapping:
            self.fail(f"delay-16 entry for word {head.word} taken in the cycle of a Clear issue")
        if pop and self.held_by_clear is head:
            cover_wrap("held_by_clear")
        self.held_by_clear = head if pop == 0 and self.clear_now and wrapping else None
        self.accumulate_blocked = self.clear_now and wrapping

        if pop == 0:
            self.recent_ops.appendleft(None)
            self.popped_history.append(tuple(self.popped))
            return

        group = [self.queue.popleft() for _ in range(pop)]
        cover_pop_size(pop)
        combined = pop > 1 and len({entry.key for entry in group}) == 1
        start = self._charge(group[0])
        targets = []
        for entry in group:
            before = self._charge(entry)
            target = self._accumulate(entry)
            after = self._charge(entry, target)
            if before + entry.weight != after:
                cover_rail("upper" if after == CHARGE_MAX else "lower")
            targets.append(target)
            self.pop_log.append((self.cycle, pop, entry, target))
            self.pop_cycles[entry.epoch].append(self.cycle)
            self.popped[entry.epoch] += 1
            self.stats["contributions"] += 1
        self.stats["operations"] += 1
        if combined:
            self._cover_group_rail(start, [entry.weight for entry in group])

        head = group[0]
        macro = targets[0]
        for distance, earlier in enumerate(self.recent_ops, start=1):
            if earlier is None:
                continue
            if earlier[0] == macro and earlier[1] == head.word:
                cover_forward((distance, "neuron" if earlier[2] == head.lane else "lane"))
            elif earlier[0] == macro:
                cover_forward((distance, "word"))
        self.recent_ops.appendleft((macro, head.word, head.lane))
        self.popped_history.append(tuple(self.popped))

    def _accumulate(self, entry):
        try:
            target = self.model.accumulate(entry, self.cycle)
        except ModelError as error:
            self.fail(f"stimulus outside the specification: {error}")
        if entry.delay16 and entry.epoch == self.model.step & 1:
            self._cover_wrap(entry, target)
        return target

    def _cover_wrap(self, entry, target):
        if not self.model.phase:
            recent = self.increment_cycle is not None and self.cycle - self.increment_cycle <= 16
            cover_wrap("after_increment" if recent else "before_phase")
            return
        offset = self.cycle - self.clear_cycles[entry.word]
        if self.model.walk_done:
            cover_wrap("after_walk")
        elif offset < -3:
            cover_wrap("early")
        elif offset > 3:
            cover_wrap("late")
        else:
            cover_wrap(f"race{offset:+d}")

    def _charge(self, entry, target=None):
        target = self.model.destination(entry) if target is None else target
        if target == STAGE:
            return self.model.stage_value(entry.word)[entry.lane]
        return self.model.word_value(target, entry.word)[entry.lane]

    def _cover_group_rail(self, start, weights):
        charge = start
        rails = set()
        for weight in weights[:-1]:
            if charge + weight != saturate(charge + weight):
                rails.add("upper" if charge + weight > CHARGE_MAX else "lower")
            charge = saturate(charge + weight)
        if apply_chain(start, weights) != saturate(start + sum(weights)):
            for rail in rails:
                cover_rail(f"{rail}_in_group")

    def _check_retire(self, retire):
        for epoch in (0, 1):
            if retire[epoch] > RING_LANES:
                self.fail(f"retire count {retire[epoch]}")
            self.retired[epoch] += retire[epoch]
            if self.retired[epoch] > self.popped[epoch]:
                self.fail(f"epoch {epoch}: {self.retired[epoch]} retired of {self.popped[epoch]} taken")
            for _ in range(retire[epoch]):
                latency = self.cycle - self.pop_cycles[epoch].popleft()
                self.retire_latencies[latency] += 1
        if any(retire):
            self.retire_log.append((self.cycle, sum(retire)))
        if len(self.popped_history) > RETIRE_LIMIT:
            deadline = self.popped_history[0]
            for epoch in (0, 1):
                if self.retired[epoch] < deadline[epoch]:
                    self.fail(f"epoch {epoch}: contribution not retired within {RETIRE_LIMIT} cycles")

    def _check_lane(self, lane_valid):
        cycle = self.cycle
        if self.lane_expected and cycle - self.lane_expected[0][0] > LANE_LIMIT:
            self.fail(f"no charge word for the Clear of word {self.lane_expected[0][1]}")
        if not lane_valid:
            return
        if not self.lane_expected:
            self.fail("charge word without a Clear")
        issued, word, expected = self.lane_expected.popleft()
        latency = cycle - issued
        if self.lane_latency is None:
            self.lane_latency = latency
        elif latency != self.lane_latency:
            self.fail(f"charge word {word} after {latency} cycles, earlier words after {self.lane_latency}")
        value = self.dut.bank_lane_charge.value
        if not value.is_resolvable:
            self.fail(f"charge word {word} is {value}")
        observed = unpack_word(int(value))
        if observed != expected:
            self.fail(f"step {self.step}: charge word {word} is {observed}, expected {expected}")
        self.walk_words += 1
        self.stats["charge_words"] += 1

    def _check_grant(self, grant, busy):
        # The port grant takes a request into the bank's two-entry read
        # register, which frees a place within GRANT_LIMIT cycles.
        cycle = self.cycle
        request = self.read_active
        if grant and request is None:
            self.fail("grant without a request")
        if request is None:
            return
        if busy or self.sweeping:
            request.limit_start = cycle + 1
        if not grant:
            if cycle - request.limit_start + 1 >= GRANT_LIMIT + 1:
                self.fail(f"ring read held {cycle - request.first_cycle + 1} cycles without a grant")
            return
        request.limit_start = cycle + 1
        request.head_cycle = cycle + 1
        request.busy_seen = False
        self.reads_held.append(request)
        self.read_active = None

    def _check_issue(self, issue, busy, pop):
        cycle = self.cycle
        if issue and not self.reads_held:
            self.fail("ring read issued without a granted request")
        if not self.reads_held:
            return
        request = self.reads_held[0]
        # A read that meets a sweep waits for its end, then the limit applies.
        if busy or self.sweeping:
            request.busy_seen = True
            request.limit_start = cycle + 1
        if not issue:
            if cycle - request.limit_start + 1 >= GRANT_LIMIT:
                self.fail(f"ring read held {cycle - request.first_cycle + 1} cycles without an issue")
            return
        if self.sweeping:
            self.fail("ring read issued during the sweep")

        # Reads rank below accumulates, so a read takes an issue cycle from
        # a waiting accumulate only when its guarantee runs out.
        held = cycle - request.head_cycle + 1
        if self.head_count and not self.accumulate_blocked and held < GRANT_LIMIT - 1:
            self.fail(f"ring read issued over a waiting accumulate in cycle {held} at the head")
        wait = cycle - request.limit_start
        if not request.busy_seen:
            cover_grant_wait("immediate" if wait == 0 else "deferred")
            self.max_grant_wait = max(self.max_grant_wait, wait)
        if request.busy_seen:
            cover_read("sweep")
        elif self.model.phase and not self.model.walk_done:
            cover_read("phase")
        elif pop or any(self.popped[epoch] != self.retired[epoch] for epoch in (0, 1)):
            cover_read("accumulating")
        else:
            cover_read("idle")
        self.reads_granted.append(self.reads_held.popleft())
        if self.reads_held:
            self.reads_held[0].limit_start = cycle + 1
            self.reads_held[0].head_cycle = cycle + 1

    def _check_read_data(self, read_valid):
        if not read_valid:
            return
        if not self.reads_granted:
            self.fail("read data without a granted read")
        request = self.reads_granted.popleft()
        value = self.dut.ring_tport_rdata.value
        if not value.is_resolvable:
            self.fail(f"read data of slot {request.slot} word {request.word} is {value}")
        observed = unpack_word(int(value))
        if request.exact:
            allowed = {self.model.word_value(request.slot, request.word)}
        else:
            allowed = self.model.read_candidates(
                request.slot, request.word, request.first_cycle - RETIRE_LIMIT, self.cycle
            )
        if observed not in allowed:
            shown = sorted(allowed)[:4]
            self.fail(f"read of slot {request.slot} word {request.word} returned {observed}, expected one of {shown}")
        self.stats["reads"] += 1

    # ========================================================================
    # Next cycle
    # ========================================================================
    def _prepare(self):
        moved = 0
        limit = self.fill_rate if self.random.random() < self.fill_probability else 0
        while self.source and moved < limit and len(self.queue) < QUEUE_DEPTH:
            entry = self.source.popleft()
            self.queue.append(entry)
            self.pushed[entry.epoch] += 1
            moved += 1
        if self.read_rate and self.random.random() < self.read_rate and len(self.read_queue) < 2:
            self.read_queue.append(
                ReadRequest(self.random.randrange(NUM_SLOTS), self.random.randrange(RING_WORDS), False)
            )

    # ========================================================================
    # Stimulus
    # ========================================================================
    def neuron(self, word=None, lane=None):
        word = self.random.randrange(RING_WORDS) if word is None else word
        lane = self.random.randrange(RING_LANES) if lane is None else lane
        return neuron_of(self.bank, word, lane)

    def contribution(self, neuron, weight, tag_offset, delay):
        """tag_offset is -1 for tag N-1 and 0 for tag N."""
        return Contribution.make(neuron, weight, (self.step + tag_offset) & 0xFFFF, delay)

    def random_weight(self):
        return self.random.choice([127, -128, self.random.randint(-128, 127), self.random.randint(-8, 8)])

    def random_contribution(self, tag_offsets=(0,), neuron=None):
        return self.contribution(
            self.neuron() if neuron is None else neuron,
            self.random_weight(),
            self.random.choice(tag_offsets),
            self.random.choice([1, 2, 8, 15, 16, 16, self.random.randint(1, 16)]),
        )

    def push(self, entries):
        for entry in entries:
            self._note_order(entry)
            self.source.append(entry)

    def _note_order(self, entry):
        current = entry.epoch == self.step & 1
        if current:
            self.current_pushed = True
        elif self.current_pushed:
            self.fail("stimulus puts step N-1 behind step N")

    def inject(self, entries):
        """Offer entries in the next cycle unless older stimulus or a full queue holds them back."""
        for entry in entries:
            if self.source or len(self.queue) >= QUEUE_DEPTH:
                self.push([entry])
                continue
            self._note_order(entry)
            self.queue.append(entry)
            self.pushed[entry.epoch] += 1

    def pending(self, epoch):
        waiting = sum(entry.epoch == epoch for entry in self.source) + sum(entry.epoch == epoch for entry in self.queue)
        return waiting + self.popped[epoch] - self.retired[epoch]

    def quiet(self):
        return not self.source and not self.queue and self.popped == self.retired

    def reads_done(self):
        return self.read_active is None and not self.read_queue and not self.reads_held and not self.reads_granted

    # ========================================================================
    # Sequencer stub
    # ========================================================================
    async def wait_sweep(self):
        await self.until(lambda: not self.sweeping, SWEEP_CYCLES + 16, "end of the sweep")

    async def drain(self, limit=4000):
        epoch = (self.step - 1) & 1
        await self.until(lambda: self.pending(epoch) == 0, limit, f"drain of epoch {epoch}")

    async def step_once(self, gap=None, phase_gap=None, limit=4000):
        """Drain, run the Clear walk of slot N mod 16, then increment N."""
        await self.drain(limit)
        await self.cycles(self.random.choice([0, 0, 1, 2]) if phase_gap is None else phase_gap)
        self.pulses.add("phase")
        await self._cycle()
        await self.finish_walk(gap)

    async def finish_walk(self, gap=None):
        walk_cycles = RING_WORDS * CLEAR_SPACING + LANE_LIMIT + 8
        await self.until(lambda: self.walk_words == RING_WORDS, walk_cycles, "end of the Clear walk")
        gap = self.random.randint(4, 24) if gap is None else gap
        await self.cycles(gap)
        self.pulses.add("increment")
        await self._cycle()
        self.stats["steps"] += 1

    def popped_at(self, entry):
        for cycle, size, popped, target in self.pop_log:
            if popped is entry:
                return cycle, size, target
        self.fail(f"entry {entry} never taken")

    async def sweep_command(self):
        await self.until(self.quiet, 4000, "empty datapath before the sweep")
        self.pulses.add("sweep")
        await self._cycle()
        await self.wait_sweep()

    def set_step(self, value):
        self.next_step = value & 0xFFFF

    async def settle(self, limit=8000):
        await self.until(lambda: self.quiet() and self.reads_done(), limit, "empty datapath")

    # ========================================================================
    # Whole-ring check
    # ========================================================================
    async def check_ring(self):
        await self.settle()
        if self.retired != self.pushed:
            self.fail(f"retired {self.retired} of {self.pushed} contributions per epoch")
        saved = self.read_rate
        self.read_rate = 0.0
        for slot in range(NUM_SLOTS):
            for word in range(RING_WORDS):
                self.read_queue.append(ReadRequest(slot, word, True))
        await self.until(self.reads_done, NUM_SLOTS * RING_WORDS * (GRANT_LIMIT + 2), "ring dump")
        self.read_rate = saved
        self.log.info(
            "ring matches the model, retire latencies %s, longest grant wait %d",
            dict(sorted(self.retire_latencies.items())),
            self.max_grant_wait,
        )

    # ========================================================================
    # Measurement
    # ========================================================================
    def retire_rate(self, first_cycle):
        """Contributions retired per cycle from the first to the last retirement after first_cycle."""
        entries = [(cycle, count) for cycle, count in self.retire_log if cycle > first_cycle]
        if not entries:
            self.fail("nothing retired in the measured window")
        span = entries[-1][0] - entries[0][0] + 1
        return sum(count for _, count in entries) / span, span
