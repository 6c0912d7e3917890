# ============================================================================
# pb_plast_model.py : transaction-level reference model of pb_plast
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

# ============================================================================
# Sizes and formats
# ============================================================================
NUM_AXONS = 4096
NUM_NEURONS = 2048
NUM_PLASTIC = 16384
NUM_SYNAPSES = 65536

STEP_MASK = 0xFFFF
INDEX_MASK = NUM_SYNAPSES - 1
ADDRESS_MASK = 0xFFFFFFFF
COUNTER_MASK = 0xFFFFFFFF

TRACE_MAX = 255
ELIG_MIN, ELIG_MAX = -(1 << 15), (1 << 15) - 1
DELTA_LIMIT = 255
WEIGHT_LSB = 15
WEIGHT_MASK = 0xFF << WEIGHT_LSB

ID_VALUE = 0x50500100

RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR = 0, 1, 2, 3
ERROR_RESPONSES = (RESP_SLVERR, RESP_DECERR)

# Beat outcomes
RECORDED = "recorded"
LATE = "late"
OUT_OF_WINDOW = "out_of_window"
IGNORED = "ignored"

# ERROR bits, in register order
ERRORS = ("LATE", "OUT_OF_WINDOW", "STEP_PROTOCOL", "AXI_READ", "AXI_WRITE", "STRAY", "BUS_RESET", "APB")
ERROR_BITS = {name: 1 << bit for bit, name in enumerate(ERRORS)}

COUNTERS = ("CNT_PRE", "CNT_POST", "CNT_UPDATES", "CNT_WRITES", "CNT_STEPS") + tuple(
    f"CNT_ERR_{name}" for name in ERRORS
)


# ============================================================================
# Field helpers
# ============================================================================
def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def pre_beat(axon, tag):
    return (tag & STEP_MASK) << 16 | (axon & (NUM_AXONS - 1))


def post_beat(neuron, step):
    return (step & STEP_MASK) << 16 | (neuron & (NUM_NEURONS - 1))


def unpack_pre_beat(word):
    """(axon, tag) of a pre beat; bits [15:12] are ignored."""
    return word & (NUM_AXONS - 1), (word >> 16) & STEP_MASK


def unpack_post_beat(word):
    """(neuron, step) of a post beat; bits [15:11] are ignored."""
    return word & (NUM_NEURONS - 1), (word >> 16) & STEP_MASK


def weight_of(slot):
    return to_signed(slot >> WEIGHT_LSB, 8)


def with_weight(slot, weight):
    return (slot & ~WEIGHT_MASK & 0xFFFFFFFF) | (weight & 0xFF) << WEIGHT_LSB


def round_shift(value, shift):
    """value / 2^shift, halves rounded toward +infinity."""
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def slot_address(syn_addr, index):
    return ((syn_addr & ~3) + 4 * (index & INDEX_MASK)) & ADDRESS_MASK


# ============================================================================
# Rule registers
# ============================================================================
@dataclass
class Rule:
    dx: int = 0
    xi: int = 0
    dy: int = 0
    yi: int = 0
    de: int = 0
    ap: int = 0
    am: int = 0
    lr_shift: int = 0
    wmin: int = -128
    wmax: int = 127

    @classmethod
    def reset(cls):
        return cls()

    def pack(self):
        """(RULE_TRACE, RULE_ELIG, RULE_WEIGHT) words."""
        trace = (self.dx & 0xFF) | (self.xi & 0xFF) << 8 | (self.dy & 0xFF) << 16 | (self.yi & 0xFF) << 24
        elig = (self.de & 0xFFF) | (self.ap & 0xFF) << 16 | (self.am & 0xFF) << 24
        weight = (self.lr_shift & 0xF) | (self.wmin & 0xFF) << 8 | (self.wmax & 0xFF) << 16
        return trace, elig, weight

    @classmethod
    def unpack(cls, trace, elig, weight):
        return cls(
            dx=trace & 0xFF,
            xi=trace >> 8 & 0xFF,
            dy=trace >> 16 & 0xFF,
            yi=trace >> 24 & 0xFF,
            de=elig & 0xFFF,
            ap=elig >> 16 & 0xFF,
            am=elig >> 24 & 0xFF,
            lr_shift=weight & 0xF,
            wmin=to_signed(weight >> 8, 8),
            wmax=to_signed(weight >> 16, 8),
        )

    def replace(self, **changes):
        values = dict(self.__dict__)
        values.update(changes)
        return Rule(**values)


# ============================================================================
# Scalar rule, one row at a time
# ============================================================================
def elig_next(e, x, y, pre, post, rule):
    """e' of one row from its e, x[a], y[n] and fired flags."""
    value = (e * rule.de + 2048) >> 12
    if post:
        value += (rule.ap * x) >> 4
    if pre:
        value -= (rule.am * y) >> 4
    return clamp(value, ELIG_MIN, ELIG_MAX)


def delta_of(e_next, modulator, rule):
    return clamp(round_shift(modulator * e_next, rule.lr_shift), -DELTA_LIMIT, DELTA_LIMIT)


def trace_next(value, decay, increment, fired):
    return min(TRACE_MAX, ((value * decay + 128) >> 8) + (increment if fired else 0))


def new_slot(slot, delta, wmin, wmax):
    """Slot after an update of delta, the weight kept within WMIN and WMAX."""
    weight = min(max(weight_of(slot) + delta, wmin), wmax)
    return with_weight(slot, weight)


# ============================================================================
# Beat classification
# ============================================================================
def classify(tag, step, enable, cycle=0, request_cycle=None, done_cycle=None):
    """Outcome of one beat handshaken in cycle, and the N it was judged by.

    step is N before the step, request_cycle the cycle the request was taken
    and done_cycle the first cycle with step_done high, in which N is already
    incremented. A beat in the request cycle itself is still recorded."""
    tag &= STEP_MASK
    if done_cycle is not None and cycle >= done_cycle:
        step = (step + 1) & STEP_MASK
        closed = False
    else:
        closed = request_cycle is not None and cycle > request_cycle
    if not enable:
        return IGNORED, step
    if tag == step:
        return RECORDED, step
    if tag == (step - 1) & STEP_MASK:
        return (LATE if closed else RECORDED), step
    return OUT_OF_WINDOW, step


def classify_beats(beats, step, enable, request_cycle=None, done_cycle=None):
    """Outcomes of (cycle, tag) pairs handshaken around one request."""
    return [classify(tag, step, enable, cycle, request_cycle, done_cycle)[0] for cycle, tag in beats]


# ============================================================================
# Step results
# ============================================================================
@dataclass
class Update:
    k: int
    index: int
    address: int
    delta: int
    wmin: int
    wmax: int
    step: int
    first: bool = False


@dataclass
class StepResult:
    step: int
    enabled: bool
    learn: bool
    modulator: int
    count: int = 0
    elig_before: np.ndarray = None
    elig_after: np.ndarray = None
    updates: list = field(default_factory=list)
    pre: list = field(default_factory=list)
    post: list = field(default_factory=list)
    events: set = field(default_factory=set)


# ============================================================================
# Model
# ============================================================================
class PlastModel:
    def __init__(self, slot_default=None):
        self.slot_default = slot_default or (lambda address: 0)
        self.slots = {}
        self.axon = np.zeros(NUM_PLASTIC, dtype=np.int64)
        self.neuron = np.zeros(NUM_PLASTIC, dtype=np.int64)
        self.elig = np.zeros(NUM_PLASTIC, dtype=np.int64)
        self.x = np.zeros(NUM_AXONS, dtype=np.int64)
        self.y = np.zeros(NUM_NEURONS, dtype=np.int64)
        self.staged_row = (0, 0)
        self.events = set()
        self.reset_engine()

    # ------------------------------------------------------------------------
    # Reset and registers
    # ------------------------------------------------------------------------
    def reset_engine(self):
        """rst_n: control state and registers; tables, traces and slots kept."""
        self.step = 0
        self.enable = False
        self.learn = False
        self.modulator = 0
        self.rule = Rule.reset()
        self.base = 0
        self.count = 0
        self.syn_addr = 0
        self.flags = {}
        self.closed = False
        self.current = None
        self.counters = {name: 0 for name in COUNTERS}
        self.errors = 0
        self.staged_row = (0, 0)

    def count_event(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & COUNTER_MASK

    def error(self, name, amount=1):
        if amount:
            self.errors |= ERROR_BITS[name]
            self.count_event(f"CNT_ERR_{name}", amount)

    def write_error(self, mask):
        self.errors &= ~mask & 0xFF

    def counter_clear(self):
        self.counters = {name: 0 for name in COUNTERS}

    def write_step(self, step):
        self.step = step & STEP_MASK
        self.flags = {}

    def set_rule(self, rule):
        self.rule = rule

    def set_window(self, base=None, count=None, syn_addr=None):
        if base is not None:
            self.base = base & INDEX_MASK
        if count is not None:
            assert 0 <= count <= NUM_PLASTIC
            self.count = count
        if syn_addr is not None:
            self.syn_addr = syn_addr & 0xFFFFFFFC

    def write_register(self, name, value):
        """Effect of a write that the block takes. Returns False for a write
        that the block refuses whatever its state."""
        value &= 0xFFFFFFFF
        if name == "CTRL":
            if value & 4:
                self.clear()
            if value & 8:
                self.counter_clear()
            self.enable = bool(value & 1)
            self.learn = bool(value & 2)
        elif name == "ERROR":
            self.write_error(value)
        elif name == "STEP":
            self.write_step(value)
        elif name == "MODULATOR":
            self.modulator = to_signed(value, 8)
        elif name in ("RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT"):
            words = dict(zip(("RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT"), self.rule.pack()))
            words[name] = value
            self.rule = Rule.unpack(words["RULE_TRACE"], words["RULE_ELIG"], words["RULE_WEIGHT"])
        elif name == "PLASTIC_BASE":
            self.base = value & INDEX_MASK
        elif name == "PLASTIC_COUNT":
            if value & 0x7FFF > NUM_PLASTIC or value >> 15:
                return False
            self.count = value & 0x7FFF
        elif name == "SYN_ADDR":
            self.syn_addr = value & 0xFFFFFFFC
        return True

    def read_register(self, name):
        """Value of a register that the model knows exactly (not STATUS or
        STEP_CYCLES)."""
        if name == "ID":
            return ID_VALUE
        if name == "CTRL":
            return int(self.enable) | int(self.learn) << 1
        if name == "ERROR":
            return self.errors
        if name == "STEP":
            return self.step
        if name == "MODULATOR":
            return self.modulator & 0xFF
        if name in ("RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT"):
            return dict(zip(("RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT"), self.rule.pack()))[name]
        if name == "PLASTIC_BASE":
            return self.base
        if name == "PLASTIC_COUNT":
            return self.count
        if name == "SYN_ADDR":
            return self.syn_addr
        return self.counters[name]

    # ------------------------------------------------------------------------
    # Tables
    # ------------------------------------------------------------------------
    def set_row(self, k, axon, neuron, elig):
        self.axon[k] = axon & (NUM_AXONS - 1)
        self.neuron[k] = neuron & (NUM_NEURONS - 1)
        self.elig[k] = to_signed(elig, 16)

    def row(self, k):
        return int(self.axon[k]), int(self.neuron[k]), int(self.elig[k])

    def set_x(self, axon, value):
        self.x[axon] = value & 0xFF

    def set_y(self, neuron, value):
        self.y[neuron] = value & 0xFF

    def window_write_row(self, axon, neuron):
        """PTAB[k].ROW: stage a and n, whatever k the write names."""
        self.staged_row = (axon & (NUM_AXONS - 1), neuron & (NUM_NEURONS - 1))

    def window_write_elig(self, k, elig):
        """PTAB[k].ELIG: commit the staged a and n with e to row k."""
        self.set_row(k, self.staged_row[0], self.staged_row[1], elig)

    def clear(self):
        self.x[:] = 0
        self.y[:] = 0
        self.elig[:] = 0
        self.flags = {}

    # ------------------------------------------------------------------------
    # External slots
    # ------------------------------------------------------------------------
    def slot(self, address):
        address &= ADDRESS_MASK & ~3
        if address in self.slots:
            return self.slots[address]
        return self.slot_default(address) & 0xFFFFFFFF

    def set_slot(self, address, value):
        self.slots[address & ADDRESS_MASK & ~3] = value & 0xFFFFFFFF

    # ------------------------------------------------------------------------
    # Beats
    # ------------------------------------------------------------------------
    def _bank(self, tag):
        if tag not in self.flags:
            self.flags[tag] = (np.zeros(NUM_AXONS, dtype=bool), np.zeros(NUM_NEURONS, dtype=bool))
        return self.flags[tag]

    def outcome(self, tag):
        return classify(tag, self.step, self.enable, 1, 0 if self.closed else None)[0]

    def beat(self, kind, unit, tag):
        """One beat handshaken now on the pre or the post tap."""
        tag &= STEP_MASK
        result = self.outcome(tag)
        if result == RECORDED:
            pre, post = self._bank(tag)
            if kind == "pre":
                pre[unit & (NUM_AXONS - 1)] = True
                self.count_event("CNT_PRE")
            else:
                post[unit & (NUM_NEURONS - 1)] = True
                self.count_event("CNT_POST")
        elif result == LATE:
            self.error("LATE")
        elif result == OUT_OF_WINDOW:
            self.error("OUT_OF_WINDOW")
        return result

    def fired(self, tag):
        pre, post = self.flags.get(tag & STEP_MASK, (None, None))
        if pre is None:
            return np.zeros(NUM_AXONS, dtype=bool), np.zeros(NUM_NEURONS, dtype=bool)
        return pre, post

    # ------------------------------------------------------------------------
    # Steps
    # ------------------------------------------------------------------------
    def take_request(self, enable=None, learn=None, modulator=None):
        """The request of step N is taken: sample ENABLE, LEARN and M and
        compute the whole step, whose flags of P are final from here on."""
        enable = self.enable if enable is None else enable
        learn = self.learn if learn is None else learn
        modulator = self.modulator if modulator is None else modulator
        result = StepResult(self.step, bool(enable), bool(learn), modulator)
        self.closed = True
        self.current = result
        if enable:
            self._compute(result)
        return result

    def step_done(self):
        """step_done rises: N increments and bank P mod 2 is cleared."""
        previous = (self.step - 1) & STEP_MASK
        self.flags.pop(previous, None)
        self.step = (self.step + 1) & STEP_MASK
        for tag in list(self.flags):
            if tag not in (self.step, (self.step - 1) & STEP_MASK):
                del self.flags[tag]
        self.closed = False
        self.count_event("CNT_STEPS")
        result, self.current = self.current, None
        return result

    def run_step(self, pre=(), post=(), modulator=None, learn=None, enable=None):
        """Offline step: the given axons and neurons fire at P, then N runs."""
        previous = (self.step - 1) & STEP_MASK
        if pre or post:
            bank_pre, bank_post = self._bank(previous)
            for axon in pre:
                bank_pre[axon] = True
            for neuron in post:
                bank_post[neuron] = True
        result = self.take_request(enable, learn, modulator)
        self.step_done()
        return result

    def _compute(self, result):
        rule = self.rule
        count = self.count
        previous = (self.step - 1) & STEP_MASK
        pre_fired, post_fired = self.fired(previous)
        result.pre = [int(a) for a in np.flatnonzero(pre_fired)]
        result.post = [int(n) for n in np.flatnonzero(post_fired)]
        result.count = count
        events = result.events

        # Eligibility of every plastic row, with the traces before the step
        axon = self.axon[:count]
        neuron = self.neuron[:count]
        elig = self.elig[:count].copy()
        pre = pre_fired[axon]
        post = post_fired[neuron]
        product = elig * rule.de
        decayed = (product + 2048) >> 12
        potentiation = np.where(post, (rule.ap * self.x[axon]) >> 4, 0)
        depression = np.where(pre, (rule.am * self.y[neuron]) >> 4, 0)
        raw = decayed + potentiation - depression
        elig_next_rows = np.clip(raw, ELIG_MIN, ELIG_MAX)
        result.elig_before = elig
        result.elig_after = elig_next_rows.copy()
        self.elig[:count] = elig_next_rows

        events.add({0: "count_zero", 1: "count_one", NUM_PLASTIC: "count_full"}.get(count, "count_other"))
        if count:
            if self.base + count - 1 > INDEX_MASK:
                events.add("window_wraps")
            if np.any(raw > ELIG_MAX):
                events.add("elig_rail_high")
            if np.any(raw < ELIG_MIN):
                events.add("elig_rail_low")
            half = (product & 0xFFF) == 0x800
            if np.any(half & (product > 0)):
                events.add("elig_half_positive")
            if np.any(half & (product < 0)):
                events.add("elig_half_negative")
            if np.any(pre & post):
                events.add("pre_post_same_row")

        # Updates in row order
        modulator = result.modulator
        if result.learn and modulator != 0 and count:
            shift = rule.lr_shift
            product = modulator * elig_next_rows
            rounded = product if shift == 0 else (product + (1 << (shift - 1))) >> shift
            delta = np.clip(rounded, -DELTA_LIMIT, DELTA_LIMIT)
            rows = np.flatnonzero(delta != 0)
            for position, k in enumerate(rows):
                index = (self.base + int(k)) & INDEX_MASK
                result.updates.append(
                    Update(int(k), index, slot_address(self.syn_addr, index), int(delta[k]),
                           rule.wmin, rule.wmax, result.step, position == 0)
                )
            self.count_event("CNT_UPDATES", len(rows))
            if shift:
                half = (product & ((1 << shift) - 1)) == 1 << (shift - 1)
                if np.any(half & (product > 0)):
                    events.add("delta_half_positive")
                if np.any(half & (product < 0)):
                    events.add("delta_half_negative")
            if np.any(rounded > DELTA_LIMIT):
                events.add("delta_limit_high")
            if np.any(rounded < -DELTA_LIMIT):
                events.add("delta_limit_low")
            events.add("modulator_negative" if modulator < 0 else "modulator_positive")

        # Traces, after every row has used them
        x_sum = ((self.x * rule.dx + 128) >> 8) + np.where(pre_fired, rule.xi, 0)
        y_sum = ((self.y * rule.dy + 128) >> 8) + np.where(post_fired, rule.yi, 0)
        if np.any(x_sum > TRACE_MAX) or np.any(y_sum > TRACE_MAX):
            events.add("trace_saturates")
        self.x = np.minimum(TRACE_MAX, x_sum).astype(np.int64)
        self.y = np.minimum(TRACE_MAX, y_sum).astype(np.int64)

    # ------------------------------------------------------------------------
    # Weight updates against the external memory
    # ------------------------------------------------------------------------
    def new_slot(self, slot, delta, wmin=None, wmax=None):
        return new_slot(slot, delta, self.rule.wmin if wmin is None else wmin,
                        self.rule.wmax if wmax is None else wmax)

    def expected_write(self, update, slot=None):
        """Slot value the update writes, from the slot it reads."""
        slot = self.slot(update.address) if slot is None else slot
        target = weight_of(slot) + update.delta
        if target > update.wmax:
            self.events.add("weight_clamp_wmax")
        elif target < update.wmin:
            self.events.add("weight_clamp_wmin")
        return new_slot(slot, update.delta, update.wmin, update.wmax)

    def apply_update(self, update, read_resp=RESP_OKAY, write_resp=RESP_OKAY):
        """One update through its read and write. Returns the slot written,
        or None when the read's error response dropped it."""
        if read_resp in ERROR_RESPONSES:
            self.error("AXI_READ")
            return None
        value = self.expected_write(update)
        if write_resp in ERROR_RESPONSES:
            self.error("AXI_WRITE")
        else:
            self.set_slot(update.address, value)
            self.count_event("CNT_WRITES")
        return value

    def apply_updates(self, updates, read_errors=(), write_errors=()):
        """Every update of a step; read_errors and write_errors are the
        addresses whose read or write was answered with an error."""
        for update in updates:
            self.apply_update(
                update,
                RESP_SLVERR if update.address in read_errors else RESP_OKAY,
                RESP_SLVERR if update.address in write_errors else RESP_OKAY,
            )
