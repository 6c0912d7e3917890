# ============================================================================
# pb_model.py : transaction-level reference model of pb_core
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

# ============================================================================
# Sizes and formats
# ============================================================================
NUM_NEURONS = 2048
NUM_AXONS = 4096
NUM_SYNAPSES = 65536
NUM_SLOTS = 16
NUM_PROFILES = 16
NUM_BANKS = 4

STEP_MASK = 0xFFFF
CHARGE_MIN, CHARGE_MAX = -(1 << 15), (1 << 15) - 1
MEMBRANE_MIN, MEMBRANE_MAX = -(1 << 23), (1 << 23) - 1

ID_VALUE = 0x50420100

# Register offsets of the specification
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_ERROR = 0x00C
REG_STEP = 0x010
REG_PHASE_CYCLES = 0x014
REG_CNT_ACCEPTED = 0x020
REG_CNT_LATE = 0x024
REG_CNT_OUT_OF_WINDOW = 0x028
REG_CNT_RETIRED = 0x02C
REG_CNT_SPIKES = 0x030
REG_CNT_STEPS = 0x034
REG_CNT_LIST_ERRORS = 0x038
REG_PROFILE_BASE = 0x100

CTRL_ENABLE = 1 << 0
CTRL_RING_CLEAR = 1 << 1
CTRL_COUNTER_CLEAR = 1 << 2

STATUS_IDLE = 1 << 0
STATUS_SWEEP_BUSY = 1 << 1
STATUS_STEPPING = 1 << 2
STATUS_PHASE = 1 << 3
STATUS_PROFILE_PENDING = 1 << 4

ERROR_LATE = 1 << 0
ERROR_OUT_OF_WINDOW = 1 << 1
ERROR_LIST_ERROR = 1 << 2
ERROR_RING_CLEAR = 1 << 3
ERROR_STEP_WRITE = 1 << 4
ERROR_STEP_PROTOCOL = 1 << 5

COUNTER_NAMES = (
    "accepted",
    "late",
    "out_of_window",
    "retired",
    "spikes",
    "steps",
    "list_errors",
)
COUNTER_OFFSETS = {
    "accepted": REG_CNT_ACCEPTED,
    "late": REG_CNT_LATE,
    "out_of_window": REG_CNT_OUT_OF_WINDOW,
    "retired": REG_CNT_RETIRED,
    "spikes": REG_CNT_SPIKES,
    "steps": REG_CNT_STEPS,
    "list_errors": REG_CNT_LIST_ERRORS,
}

# Table port regions
AXON_BASE, AXON_END = 0x00000, 0x04000
NEURON_BASE, NEURON_END = 0x10000, 0x14000
RING_BASE, RING_END = 0x20000, 0x30000
SYN_BASE, SYN_END = 0x40000, 0x80000

RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3
BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2

# Event outcomes
ACCEPTED = "accepted"
LATE = "late"
OUT_OF_WINDOW = "out_of_window"


# ============================================================================
# Field packing
# ============================================================================
def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, low, high):
    return low if value < low else high if value > high else value


def sat16(value):
    return sat(value, CHARGE_MIN, CHARGE_MAX)


def sat24(value):
    return sat(value, MEMBRANE_MIN, MEMBRANE_MAX)


def event_beat(axon, tag):
    return ((tag & STEP_MASK) << 16) | (axon & 0xFFF)


def spike_beat(neuron, step):
    return ((step & STEP_MASK) << 16) | (neuron & 0x7FF)


def unpack_spike_beat(beat):
    return beat & 0x7FF, (beat >> 16) & STEP_MASK, (beat >> 11) & 0x1F


def pack_axon(base, length):
    return ((length & 0xFFF) << 16) | (base & 0xFFFF)


def unpack_axon(word):
    return word & 0xFFFF, (word >> 16) & 0xFFF


def pack_synapse(neuron, delay, weight, eol):
    assert 1 <= delay <= 16 and -128 <= weight <= 127
    return ((int(eol) & 1) << 23) | ((weight & 0xFF) << 15) | ((delay - 1) << 11) | (neuron & 0x7FF)


def unpack_synapse(word):
    neuron = word & 0x7FF
    delay = ((word >> 11) & 0xF) + 1
    weight = to_signed(word >> 15, 8)
    eol = (word >> 23) & 1
    return neuron, delay, weight, eol


def pack_neuron(membrane, refractory, profile):
    return ((profile & 0xF) << 32) | ((refractory & 0xFF) << 24) | (membrane & 0xFFFFFF)


def unpack_neuron(word):
    return to_signed(word, 24), (word >> 24) & 0xFF, (word >> 32) & 0xF


@dataclass
class Profile:
    decay: int = 0
    threshold: int = 0
    mode: int = 0
    refractory: int = 0

    def pack(self):
        return (
            (self.refractory & 0xFF) << 37
            | (self.mode & 1) << 36
            | (self.threshold & 0xFFFFFF) << 12
            | (self.decay & 0xFFF)
        )

    @classmethod
    def unpack(cls, word):
        return cls(
            decay=word & 0xFFF,
            threshold=to_signed(word >> 12, 24),
            mode=(word >> 36) & 1,
            refractory=(word >> 37) & 0xFF,
        )


# ============================================================================
# Neuron equation
# ============================================================================
def neuron_update(membrane, refractory, charge, profile):
    """One step of one neuron. Returns (membrane, refractory, spike)."""
    leaked = (membrane * profile.decay + 2048) >> 12
    integrated = sat24(leaked + charge)
    if refractory == 0 and integrated >= profile.threshold:
        if profile.mode:
            membrane = sat24(integrated - profile.threshold)
        else:
            membrane = 0
        return membrane, profile.refractory, True
    return integrated, max(refractory - 1, 0), False


def neuron_update_vector(membrane, refractory, charge, decay, threshold, mode, period):
    """The same equation over arrays, in int64."""
    membrane = membrane.astype(np.int64)
    leaked = (membrane * decay.astype(np.int64) + 2048) >> 12
    integrated = np.clip(leaked + charge, MEMBRANE_MIN, MEMBRANE_MAX)
    spike = (refractory == 0) & (integrated >= threshold)
    fired = np.where(mode == 1, np.clip(integrated - threshold, MEMBRANE_MIN, MEMBRANE_MAX), 0)
    new_membrane = np.where(spike, fired, integrated)
    new_refractory = np.where(spike, period, np.maximum(refractory.astype(np.int64) - 1, 0))
    return new_membrane, new_refractory, spike


# ============================================================================
# Block model
# ============================================================================
@dataclass
class Contribution:
    neuron: int
    weight: int
    delay: int
    tag: int
    due: int

    @property
    def slot(self):
        return (self.tag + self.delay) % NUM_SLOTS


@dataclass
class EventResult:
    outcome: str
    contributions: list = field(default_factory=list)
    list_error: bool = False


class PbModel:
    def __init__(self):
        self.axon = np.zeros(NUM_AXONS, dtype=np.uint32)
        self.synapse = np.zeros(NUM_SYNAPSES, dtype=np.uint32)
        self.membrane = np.zeros(NUM_NEURONS, dtype=np.int64)
        self.refractory = np.zeros(NUM_NEURONS, dtype=np.int64)
        self.profile_index = np.zeros(NUM_NEURONS, dtype=np.int64)
        self.reset()

    # ------------------------------------------------------------------------
    # Reset keeps the tables and neuron states
    # ------------------------------------------------------------------------
    def reset(self):
        self.step = 0
        self.tag_n_seen = False
        self.enable = False
        self.profiles = [Profile() for _ in range(NUM_PROFILES)]
        self.profile_staging = 0
        self.pending_commits = []
        self.counters = dict.fromkeys(COUNTER_NAMES, 0)
        self.errors = 0
        self.ring = np.zeros((NUM_SLOTS, NUM_NEURONS), dtype=np.int64)
        self.held = np.zeros(NUM_NEURONS, dtype=np.int64)
        self.spikes = []
        self.saturations = {}
        self.last_step = {}

    # ------------------------------------------------------------------------
    # Tables
    # ------------------------------------------------------------------------
    def set_axon(self, axon, base, length):
        self.axon[axon] = pack_axon(base, length)

    def set_synapse(self, index, neuron, delay, weight, eol):
        self.synapse[index % NUM_SYNAPSES] = pack_synapse(neuron, delay, weight, eol)

    def set_list(self, axon, base, entries):
        """Write a list of (neuron, delay, weight) with a correct end-of-list bit."""
        self.set_axon(axon, base, len(entries))
        for i, (neuron, delay, weight) in enumerate(entries):
            self.set_synapse(base + i, neuron, delay, weight, i == len(entries) - 1)

    def set_neuron(self, neuron, membrane, refractory, profile):
        self.membrane[neuron] = membrane
        self.refractory[neuron] = refractory
        self.profile_index[neuron] = profile

    def neuron_word(self, neuron):
        return pack_neuron(int(self.membrane[neuron]), int(self.refractory[neuron]), int(self.profile_index[neuron]))

    # ------------------------------------------------------------------------
    # Events
    # ------------------------------------------------------------------------
    def counter_add(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & 0xFFFFFFFF

    def classify(self, tag, drain_done=False):
        """Outcome of an event accepted now. drain_done tells whether the drain
        of step N has completed, which the caller knows from the handshake."""
        tag &= STEP_MASK
        if tag == self.step:
            return ACCEPTED
        if tag == (self.step - 1) & STEP_MASK:
            return LATE if (drain_done or self.tag_n_seen) else ACCEPTED
        return OUT_OF_WINDOW

    def expand(self, axon, tag):
        base, length = unpack_axon(int(self.axon[axon]))
        contributions = []
        list_error = False
        for i in range(length):
            neuron, delay, weight, eol = unpack_synapse(int(self.synapse[(base + i) % NUM_SYNAPSES]))
            if eol != (i == length - 1):
                list_error = True
            contributions.append(Contribution(neuron, weight, delay, tag, (tag + delay) & STEP_MASK))
        return contributions, list_error

    def event(self, axon, tag, drain_done=False):
        """Accept one event beat, in acceptance order."""
        tag &= STEP_MASK
        outcome = self.classify(tag, drain_done)
        if outcome == LATE:
            self.counter_add("late")
            self.errors |= ERROR_LATE
            return EventResult(outcome)
        if outcome == OUT_OF_WINDOW:
            self.counter_add("out_of_window")
            self.errors |= ERROR_OUT_OF_WINDOW
            return EventResult(outcome)

        if tag == self.step:
            self.tag_n_seen = True
        self.counter_add("accepted")
        contributions, list_error = self.expand(axon, tag)
        if list_error:
            self.counter_add("list_errors")
            self.errors |= ERROR_LIST_ERROR
        for contribution in contributions:
            self.add(contribution)
        return EventResult(outcome, contributions, list_error)

    def add(self, contribution):
        """One saturating addition, due N to N+16."""
        offset = (contribution.due - self.step) & STEP_MASK
        assert 0 <= offset <= NUM_SLOTS, "contribution outside the window"
        neuron = contribution.neuron
        if offset == NUM_SLOTS:
            total = int(self.held[neuron]) + contribution.weight
            self.held[neuron] = sat16(total)
        else:
            slot = contribution.due % NUM_SLOTS
            total = int(self.ring[slot, neuron]) + contribution.weight
            self.ring[slot, neuron] = sat16(total)
        if total > CHARGE_MAX:
            self.saturations["charge_saturates_high"] = True
        elif total < CHARGE_MIN:
            self.saturations["charge_saturates_low"] = True
        self.counter_add("retired")

    # ------------------------------------------------------------------------
    # Step
    # ------------------------------------------------------------------------
    def run_step(self):
        """Neuron phase of step N. Returns the spiking neurons in ascending order."""
        slot = self.step % NUM_SLOTS
        charge = self.ring[slot].copy()
        decay = np.array([p.decay for p in self.profiles], dtype=np.int64)[self.profile_index]
        threshold = np.array([p.threshold for p in self.profiles], dtype=np.int64)[self.profile_index]
        mode = np.array([p.mode for p in self.profiles], dtype=np.int64)[self.profile_index]
        period = np.array([p.refractory for p in self.profiles], dtype=np.int64)[self.profile_index]

        membrane, refractory, spike = neuron_update_vector(
            self.membrane, self.refractory, charge, decay, threshold, mode, period
        )

        # Corner cases of this step, for the cover points
        raw = ((self.membrane * decay + 2048) >> 12) + charge
        above = np.clip(raw, MEMBRANE_MIN, MEMBRANE_MAX) >= threshold
        self.last_step = {
            "refractory_crossings": int(np.count_nonzero((self.refractory > 0) & above)),
            "membrane_saturates_high": int(np.count_nonzero(raw > MEMBRANE_MAX)),
            "membrane_saturates_low": int(np.count_nonzero(raw < MEMBRANE_MIN)),
        }
        self.membrane = membrane
        self.refractory = refractory

        # Charge due at N+16 moves into the cleared slot
        self.ring[slot] = self.held
        self.held = np.zeros(NUM_NEURONS, dtype=np.int64)

        fired = [int(n) for n in np.nonzero(spike)[0]]
        step = self.step
        self.spikes.append((step, fired))
        self.counter_add("spikes", len(fired))
        self.counter_add("steps")
        self.set_step_value((self.step + 1) & STEP_MASK)

        for profile_index, value in self.pending_commits:
            self.profiles[profile_index] = Profile.unpack(value)
        self.pending_commits = []
        return fired

    def set_step_value(self, value):
        self.step = value & STEP_MASK
        self.tag_n_seen = False

    def spike_beats(self, step, fired):
        return [spike_beat(neuron, step) for neuron in fired]

    # ------------------------------------------------------------------------
    # Views
    # ------------------------------------------------------------------------
    def ring_value(self, slot, neuron):
        return int(self.ring[slot, neuron])

    def ring_due(self, due_step, neuron):
        """Charge due at a step of the window N to N+16."""
        offset = (due_step - self.step) & STEP_MASK
        if offset == NUM_SLOTS:
            return int(self.held[neuron])
        assert offset < NUM_SLOTS
        return int(self.ring[due_step % NUM_SLOTS, neuron])

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------
    def write_ctrl(self, value, ring_clear_allowed=None):
        """CTRL write. ring_clear_allowed tells whether a step is in progress
        or traffic is in flight, which only the caller knows."""
        self.enable = bool(value & CTRL_ENABLE)
        if value & CTRL_COUNTER_CLEAR:
            self.counters = dict.fromkeys(COUNTER_NAMES, 0)
        if value & CTRL_RING_CLEAR:
            if ring_clear_allowed is None:
                ring_clear_allowed = True
            if ring_clear_allowed and not self.enable:
                self.ring[:] = 0
                self.held[:] = 0
            else:
                self.errors |= ERROR_RING_CLEAR

    def write_error(self, value):
        self.errors &= ~value & 0x3F

    def write_step(self, value, stepping=False, in_flight=False):
        """STEP write. in_flight tells whether an event or contribution is in
        flight, counting an event accepted in the cycle after the access
        phase, which only the caller knows."""
        if stepping or in_flight:
            self.errors |= ERROR_STEP_WRITE
        else:
            self.set_step_value(value)

    def step_protocol_error(self):
        self.errors |= ERROR_STEP_PROTOCOL

    def write_profile_lo(self, index, value):
        self.profile_staging = value & 0xFFFFFFFF

    def write_profile_hi(self, index, value, in_phase=False):
        """Commit now, or after the running phase when in_phase is set."""
        word = ((value & 0x1FFF) << 32) | self.profile_staging
        if in_phase:
            self.pending_commits.append((index, word))
        else:
            self.profiles[index] = Profile.unpack(word)

    def set_profile(self, index, profile):
        self.profiles[index] = profile

    def register_mapped(self, offset):
        offset &= 0xFFC
        if offset <= REG_PHASE_CYCLES:
            return True
        if REG_CNT_ACCEPTED <= offset <= REG_CNT_LIST_ERRORS:
            return True
        return REG_PROFILE_BASE <= offset < REG_PROFILE_BASE + 8 * NUM_PROFILES

    def apb_error(self, offset, setup_seen=True):
        """PSLVERR of an APB access. An access phase whose setup phase the
        block did not see, because it fell in reset or because the access
        was waiting when reset arrived, answers an error and has no effect."""
        return not setup_seen or not self.register_mapped(offset)

    def read_register(self, offset, setup_seen=True):
        """Expected read value, or None where it depends on timing."""
        offset &= 0xFFC
        if self.apb_error(offset, setup_seen):
            return 0
        if offset == REG_ID:
            return ID_VALUE
        if offset == REG_CTRL:
            return int(self.enable)
        if offset == REG_ERROR:
            return self.errors
        if offset == REG_STEP:
            return self.step
        if offset in (REG_STATUS, REG_PHASE_CYCLES):
            return None
        for name, counter_offset in COUNTER_OFFSETS.items():
            if offset == counter_offset:
                return self.counters[name]
        index = (offset - REG_PROFILE_BASE) // 8
        word = self.profiles[index].pack()
        if offset & 4:
            return word >> 32
        return word & 0xFFFFFFFF

    def status_idle(self):
        return STATUS_IDLE

    # ------------------------------------------------------------------------
    # Table port
    # ------------------------------------------------------------------------
    @staticmethod
    def region(address):
        if AXON_BASE <= address < AXON_END:
            return "axon"
        if NEURON_BASE <= address < NEURON_END:
            return "neuron"
        if RING_BASE <= address < RING_END:
            return "ring"
        if SYN_BASE <= address < SYN_END:
            return "synapse"
        return None

    def _slot(self, address):
        """(region, index, slot bytes, entry mask) of a byte address."""
        region = self.region(address)
        if region == "axon":
            return region, (address - AXON_BASE) >> 2, 4, (1 << 28) - 1
        if region == "neuron":
            return region, (address - NEURON_BASE) >> 3, 8, (1 << 36) - 1
        if region == "ring":
            return region, (address - RING_BASE) >> 1, 2, 0xFFFF
        if region == "synapse":
            return region, (address - SYN_BASE) >> 2, 4, (1 << 24) - 1
        return None, None, None, None

    def _slot_value(self, region, index):
        if region == "axon":
            return int(self.axon[index])
        if region == "neuron":
            return self.neuron_word(index)
        if region == "ring":
            return int(self.ring[index // NUM_NEURONS, index % NUM_NEURONS]) & 0xFFFF
        return int(self.synapse[index])

    def _slot_store(self, region, index, value):
        if region == "axon":
            self.axon[index] = value
        elif region == "neuron":
            membrane, refractory, profile = unpack_neuron(value)
            self.set_neuron(index, membrane, refractory, profile)
        elif region == "synapse":
            self.synapse[index] = value

    def table_read_byte(self, address):
        region, index, size, _ = self._slot(address)
        if region is None:
            return None
        value = self._slot_value(region, index)
        return (value >> (8 * (address % size))) & 0xFF

    def table_read_beat(self, address, lanes):
        """Read the byte addresses of one beat. Returns (resp, {address: byte})."""
        region = self.region(address)
        if region is None:
            return RESP_DECERR, dict.fromkeys(lanes, 0)
        return RESP_OKAY, {a: self.table_read_byte(a) for a in lanes}

    def table_write_beat(self, address, data):
        """Write {address: byte} of one beat. Returns its response."""
        region = self.region(address)
        if region is None:
            return RESP_DECERR
        if region == "ring":
            return RESP_SLVERR
        for byte_address, byte in data.items():
            region, index, size, mask = self._slot(byte_address)
            shift = 8 * (byte_address % size)
            value = self._slot_value(region, index)
            value = (value & ~(0xFF << shift)) | ((byte & 0xFF) << shift)
            self._slot_store(region, index, value & mask)
        return RESP_OKAY


def burst_addresses(address, length, size, burst):
    """Beat start addresses of an AXI4 burst, or None if malformed."""
    if burst == 3 or size > 3:
        return None
    nbytes = 1 << size
    if burst == BURST_WRAP:
        if length not in (2, 4, 8, 16) or address % nbytes:
            return None
        span = nbytes * length
        low = address - address % span
        return [low + (address - low + i * nbytes) % span for i in range(length)]
    if burst == BURST_FIXED:
        return [address] * length
    aligned = address - address % nbytes
    return [address] + [aligned + i * nbytes for i in range(1, length)]
