# ============================================================================
# control.py : testbench for registers, reset and error handling
# ============================================================================

import copy
from dataclasses import dataclass

from cocotb.triggers import RisingEdge

import dv.model.pb_model as pm
from dv.model.pb_model import Profile
from dv.tb.control_cover import cover_check
from dv.tb.env import PbEnv
from dv.tb.ports import ApbPort, AxiPort, level, now_cycle

ALL = range(pm.NUM_NEURONS)
QUIET = Profile(0, pm.MEMBRANE_MAX, 0, 0)
ALWAYS = Profile(0, pm.MEMBRANE_MIN, 0, 0)

RESET_VALUES = {
    "ID": pm.ID_VALUE,
    "CTRL": 0,
    "STATUS": pm.STATUS_SWEEP_BUSY,
    "ERROR": 0,
    "STEP": 0,
    "PHASE_CYCLES": 0,
    "CNT_ACCEPTED": 0,
    "CNT_LATE": 0,
    "CNT_OUT_OF_WINDOW": 0,
    "CNT_RETIRED": 0,
    "CNT_SPIKES": 0,
    "CNT_STEPS": 0,
    "CNT_LIST_ERRORS": 0,
}
COUNTERS = tuple(name for name in RESET_VALUES if name.startswith("CNT_"))
READ_ONLY = ("ID", "STATUS", "PHASE_CYCLES") + COUNTERS

# The ring sweep takes 128 cycles. The window allows for the cycles the
# sequencer and STATUS need to show its start and end.
SWEEP_CYCLES = 128
SWEEP_SLACK = (4, 16)

# The specification gives no latency for a flag or status bit that a write
# causes. A few cycles are allowed, and the STEP register has its own check.
STATUS_LATENCY = 6


def membrane_for(target, decay):
    """A membrane whose leak with this decay gives exactly target."""
    guess = target * 4096 // max(decay, 1)
    for membrane in range(guess - 8, guess + 8):
        if (membrane * decay + 2048) >> 12 == target:
            return membrane
    raise ValueError(f"no membrane leaks to {target} with decay {decay}")


@dataclass
class StatusSample:
    cycle: int
    value: int
    step_req: int
    step_done: int

    def has(self, mask):
        return bool(self.value & mask)


class ControlEnv(PbEnv):
    """PbEnv with a cycle-exact APB host, a raw AXI4 host and steps whose
    outcome may be one of several that the specification allows."""

    def __init__(self, dut, seed=None):
        super().__init__(dut, seed)
        self.apb = ApbPort(dut, self.fail)
        self.apb.observers.append(self._no_wait_states)
        self.raw_axi = AxiPort(dut, self.axi)
        self.profile_hi = set(self.regs.profile_hi_offsets)
        self.candidates = None
        self.choices = []

    # ========================================================================
    # APB timing
    # ========================================================================
    def _no_wait_states(self, access):
        if access.waits == 0:
            cover_check("no_wait_states")
        elif not (access.write and (access.address & 0xFFC) in self.profile_hi):
            self.fail(f"APB access at {access.address:#05x} took {access.waits} wait states")

    def backpressure(self, events=0.0, spikes=0.0, axi=0.0, apb=0.0):
        super().backpressure(events, spikes, axi, apb)

        # A driver keeps the pause level it had when its generator was removed
        if not events:
            self.events.pause = False
        if not spikes:
            self.spikes.pause = False
        if not axi:
            for channel in self.raw_axi.channels():
                channel.pause = False

    def mask(self, register, field):
        return self.regs.field(register, field)

    async def status(self):
        return await self.read_reg("STATUS")

    # ========================================================================
    # Steps with several allowed outcomes
    # ========================================================================
    def allow(self, candidates):
        """The next step must match one of these models in full."""
        self.candidates = dict(candidates)

    def _step_complete(self):
        if self.candidates:
            observed = list(self.spikes_this_step)
            matches = []
            for name, model in self.candidates.items():
                trial = copy.deepcopy(model)
                fired = trial.run_step()
                if [(neuron, model.step) for neuron in fired] == observed:
                    matches.append(name)
            names = list(self.candidates)
            self.model = self.candidates[matches[0] if matches else names[0]]
            self.choices.append(matches[0] if matches else None)
            if not matches:
                self.fail(f"spikes of step {self.model.step} match none of the allowed outcomes {names}")
            self.candidates = None
        super()._step_complete()

    # ========================================================================
    # Handshake by hand
    # ========================================================================
    def raise_request(self):
        self.dut.step_req.value = 1
        self.step_requested()
        self.barrier.requests += 1
        return now_cycle()

    def drop_request(self):
        self.dut.step_req.value = 0
        return now_cycle()

    async def wait_done(self, value=1, limit=40000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if level(self.dut.step_done) == value:
                return now_cycle()
        raise AssertionError(f"step_done not {value} within {limit} cycles")

    async def finish_request(self):
        """Wait for step_done, drop step_req and see step_done fall."""
        await self.wait_done(1)
        self.drop_request()
        await self.wait_done(0, 4)
        self.step_released()

    # ========================================================================
    # Register checks
    # ========================================================================
    async def check_model_registers(self):
        """Every register whose value the model knows, and every profile."""
        for name in ("ID", "CTRL", "ERROR", "STEP") + COUNTERS:
            await self.check_reg(name)
        await self.check_profiles()

    async def check_reset_state(self, status=True):
        """Registers after a reset, before any event has been processed.
        STATUS is read first and must hold its reset value, so call it while
        the sweep runs, or with status=False after it. PHASE_CYCLES and
        CNT_RETIRED must be zero. The rest must be as the model has them,
        which is the reset value plus the events accepted and the writes
        made since the reset."""
        if status:
            value = await self.status()
            self.check(value == RESET_VALUES["STATUS"], f"STATUS reads {value:#x} after reset")
        for name, value in RESET_VALUES.items():
            if name == "STATUS":
                continue
            if name not in ("PHASE_CYCLES", "CNT_RETIRED"):
                value = self.expected_reg(name)
            seen = await self.read_reg(name)
            self.check(seen == value, f"{name} reads {seen:#x} after reset, expected {value:#x}")
        await self.check_profiles()

    async def sweep_length(self, start_cycle, forbid=0, limit=400):
        """Poll STATUS from the start of a sweep (reset release or an accepted
        ring clear) until SWEEP_BUSY clears, and check its length. No sample
        taken while the sweep runs may show a bit of forbid."""
        busy = self.mask("STATUS", "SWEEP_BUSY")
        first_busy = last_busy = None
        while True:
            access = await self.apb.access(False, self.regs.offset("STATUS"))
            if (access.data or 0) & busy and access.data & forbid:
                self.fail(f"STATUS reads {access.data:#x} during the sweep")
            if (access.data or 0) & busy:
                first_busy = access.end_cycle if first_busy is None else first_busy
                last_busy = access.end_cycle
            elif last_busy is not None or access.end_cycle - start_cycle > STATUS_LATENCY:
                break
            if access.end_cycle - start_cycle > limit:
                self.fail(f"SWEEP_BUSY still set {limit} cycles after the sweep started")
                return None
        if last_busy is None:
            self.fail("SWEEP_BUSY never seen set after the sweep started")
            return None
        cover_check("STATUS.SWEEP_BUSY")
        length = last_busy - start_cycle
        self.log.info("SWEEP_BUSY seen from cycle %d to %d of the sweep", first_busy - start_cycle, length)
        low, high = SWEEP_CYCLES - SWEEP_SLACK[0], SWEEP_CYCLES + SWEEP_SLACK[1]
        self.check(low <= length <= high, f"ring sweep busy for {length} cycles, expected {SWEEP_CYCLES}")
        return length

    async def read_settled(self, name, expected, note):
        """Read a register until it shows the expected value, for at most
        STATUS_LATENCY cycles after the write that caused it."""
        start = now_cycle()
        while True:
            access = await self.apb.access(False, self.regs.offset(name))
            if access.data == expected:
                return access.data
            if access.end_cycle - start > STATUS_LATENCY:
                self.fail(f"{note}: {name} reads {access.data:#x}, expected {expected:#x}")
                return access.data

    # ========================================================================
    # STATUS sampling
    # ========================================================================
    async def sample_status(self, samples, stop):
        """Read STATUS back to back into samples until stop() is true."""
        offset = self.regs.offset("STATUS")
        while not stop():
            access = await self.apb.access(False, offset)
            samples.append(
                StatusSample(
                    access.end_cycle, access.data or 0, level(self.dut.step_req), level(self.dut.step_done)
                )
            )

    # ========================================================================
    # Tables after a reset
    # ========================================================================
    async def read_slots(self, region, first, count):
        """Slots read with raw INCR bursts, None where a bit is unknown."""
        base, slot_bytes = TABLES[region]
        base = self.regs.table_bases[base]
        start = (base + slot_bytes * first) & ~7
        end = base + slot_bytes * (first + count)
        data = {}
        owned = self.raw_axi.owned
        self.raw_axi.own()
        try:
            address = start
            while address < end:
                length = min(256, (end - address + 7) // 8, (0x1000 - (address & 0xFFF)) // 8)
                beats = await self.raw_axi.read(address, length)
                self.check(len(beats) == length, f"read of {length} beats at {address:#07x} gave {len(beats)}")
                for index, beat in enumerate(beats):
                    self.check(beat.resp == pm.RESP_OKAY, f"read at {address + 8 * index:#07x} answered {beat.resp}")
                    data[address + 8 * index] = beat
                address += 8 * length
        finally:
            if not owned:
                self.raw_axi.release()

        slots = []
        for index in range(first, first + count):
            address = base + slot_bytes * index
            beat = data.get(address & ~7)
            slots.append(beat.field(8 * (address & 7), 8 * slot_bytes) if beat else None)
        return slots

    async def load_slots(self, region, words):
        """Write {index: word} into a table region and into the model."""
        base, slot_bytes = TABLES[region]
        await self._write_runs(self.regs.table_bases[base], slot_bytes, words)
        for index, word in words.items():
            store_slot(self.model, region, index, word)

    async def check_slots_kept(self, region, indices):
        """Slots that no write touched keep the model's value exactly."""
        for first, count in index_runs(indices):
            slots = await self.read_slots(region, first, count)
            for index, value in zip(range(first, first + count), slots):
                expected = slot_value(self.model, region, index)
                self.check(value == expected, f"{region} {index} reads {value} after reset, written {expected:#x}")

    async def settle_slots(self, region, indices, before, after, accepted=None):
        """Slots hit by a reset in mid-write. Each holds its old value or, if
        its beat was accepted, its new one. Slots that hold neither must lie
        in one memory word per memory. The values read are adopted by the
        model, because every one of them is allowed."""
        accepted = set(indices) if accepted is None else set(accepted)
        odd = {}
        counts = {"old": 0, "new": 0}
        for first, count in index_runs(indices):
            slots = await self.read_slots(region, first, count)
            for index, value in zip(range(first, first + count), slots):
                if value == before(index):
                    counts["old"] += 1
                    continue
                if index in accepted and value == after(index):
                    counts["new"] += 1
                    continue
                memory, word = memory_word(region, index)
                odd.setdefault(memory, set()).add(word)
                if value is None:
                    self.fail(f"{region} {index} holds unknown bits after reset")
                    continue
                self.check(value >> ENTRY_BITS[region] == 0, f"{region} {index} reads {value:#x}, reserved bits set")
                self.log.info("%s %d holds %#x, neither old nor new", region, index, value)
            for index, value in zip(range(first, first + count), slots):
                if value is not None:
                    store_slot(self.model, region, index, value)
        for memory, words in odd.items():
            self.check(len(words) <= 1, f"{region} memory {memory}: {len(words)} words changed by the reset")
        self.log.info("%s after reset: %s, words with other values %s", region, counts, odd)
        return counts


TABLES = {"axon": ("AXON", 4), "synapse": ("SYN", 4), "neuron": ("NEURON", 8), "ring": ("RING", 2)}
ENTRY_BITS = {"axon": 28, "synapse": 24, "neuron": 36, "ring": 16}


def index_runs(indices):
    """(first, count) of each run of consecutive indices."""
    ordered = sorted(set(indices))
    runs = []
    for index in ordered:
        if runs and runs[-1][0] + runs[-1][1] == index:
            runs[-1][1] += 1
        else:
            runs.append([index, 1])
    return [tuple(run) for run in runs]


def slot_value(model, region, index):
    if region == "axon":
        return int(model.axon[index])
    if region == "synapse":
        return int(model.synapse[index])
    if region == "neuron":
        return model.neuron_word(index)
    return model.ring_value(index // pm.NUM_NEURONS, index % pm.NUM_NEURONS) & 0xFFFF


def store_slot(model, region, index, value):
    if region == "axon":
        model.axon[index] = value & (1 << 28) - 1
    elif region == "synapse":
        model.synapse[index] = value & (1 << 24) - 1
    elif region == "neuron":
        model.set_neuron(index, *pm.unpack_neuron(value & (1 << 36) - 1))


def memory_word(region, index):
    """(memory, word) of a slot: the axon pair, the synapse row, or the
    neuron pair in the memory of lane n mod 4."""
    if region == "axon":
        return "axon", index // 2
    if region == "synapse":
        return "synapse", index // 4
    return f"lane {index % pm.NUM_BANKS}", index // pm.NUM_BANKS // 2
