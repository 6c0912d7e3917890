# ============================================================================
# bank_model.py : reference model of one ring bank
# ============================================================================

from dataclasses import dataclass

import numpy as np

# ============================================================================
# Geometry and formats
# ============================================================================
NUM_SLOTS = 16
RING_WORDS = 128
RING_LANES = 4
NUM_BANKS = 4
NUM_NEURONS = 2048
CHARGE_W = 16
CHARGE_MIN = -(1 << (CHARGE_W - 1))
CHARGE_MAX = (1 << (CHARGE_W - 1)) - 1
WEIGHT_MIN, WEIGHT_MAX = -128, 127
CLEAR_SPACING = 4

# pb_contrib_t, most significant field first
CONTRIB_W = 25
NEURON_SHIFT = 14
WEIGHT_SHIFT = 6
SLOT_SHIFT = 2
DELAY16_SHIFT = 1

# Ring read address {slot, word}
RING_WORD_W = 7

ZERO_WORD = (0, 0, 0, 0)


class ModelError(Exception):
    """Stimulus that the specification rules out, or a broken model invariant."""


def saturate(value):
    return min(max(value, CHARGE_MIN), CHARGE_MAX)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_word(lanes):
    return sum((value & 0xFFFF) << (CHARGE_W * lane) for lane, value in enumerate(lanes))


def unpack_word(value):
    return tuple(to_signed(value >> (CHARGE_W * lane), CHARGE_W) for lane in range(RING_LANES))


# ============================================================================
# Combining
# ============================================================================
# A chain of saturating adds is one clamp min(max(c + S, L), H). Two triples
# compose as (S1 + S2, clamp(L1 + S2, L2, H2), clamp(H1 + S2, L2, H2)).
IDENTITY_TRIPLE = (0, CHARGE_MIN, CHARGE_MAX)


def clamp(value, low, high):
    return min(max(value, low), high)


def compose(first, second):
    sum_first, low_first, high_first = first
    sum_second, low_second, high_second = second
    return (
        sum_first + sum_second,
        clamp(low_first + sum_second, low_second, high_second),
        clamp(high_first + sum_second, low_second, high_second),
    )


def weight_triple(weight):
    return (weight, CHARGE_MIN, CHARGE_MAX)


def group_triple(weights):
    triple = IDENTITY_TRIPLE
    for weight in weights:
        triple = compose(triple, weight_triple(weight))
    return triple


def apply_triple(charge, triple):
    total, low, high = triple
    return clamp(charge + total, low, high)


def apply_chain(charge, weights):
    for weight in weights:
        charge = saturate(charge + weight)
    return charge


# ============================================================================
# Contributions
# ============================================================================
@dataclass(frozen=True)
class Contribution:
    neuron: int
    weight: int
    slot: int
    delay16: bool
    epoch: int
    tag: int = None
    delay: int = None

    @classmethod
    def make(cls, neuron, weight, tag, delay):
        if not 1 <= delay <= NUM_SLOTS:
            raise ModelError(f"delay {delay} outside 1 to 16")
        if not WEIGHT_MIN <= weight <= WEIGHT_MAX:
            raise ModelError(f"weight {weight} outside the 8-bit range")
        return cls(
            neuron=neuron,
            weight=weight,
            slot=(tag + delay) % NUM_SLOTS,
            delay16=delay == NUM_SLOTS,
            epoch=tag & 1,
            tag=tag & 0xFFFF,
            delay=delay,
        )

    @property
    def bank(self):
        return self.neuron % NUM_BANKS

    @property
    def local(self):
        return self.neuron // NUM_BANKS

    @property
    def word(self):
        return self.local // RING_LANES

    @property
    def lane(self):
        return self.local % RING_LANES

    @property
    def key(self):
        return (self.slot, self.neuron, self.epoch)

    def pack(self):
        return (
            (self.neuron << NEURON_SHIFT)
            | ((self.weight & 0xFF) << WEIGHT_SHIFT)
            | (self.slot << SLOT_SHIFT)
            | (int(self.delay16) << DELAY16_SHIFT)
            | self.epoch
        )

    @classmethod
    def unpack(cls, value):
        return cls(
            neuron=(value >> NEURON_SHIFT) & (NUM_NEURONS - 1),
            weight=to_signed(value >> WEIGHT_SHIFT, 8),
            slot=(value >> SLOT_SHIFT) & (NUM_SLOTS - 1),
            delay16=bool((value >> DELAY16_SHIFT) & 1),
            epoch=value & 1,
        )


def pack_head(entries):
    value = 0
    for index, entry in enumerate(entries):
        bits = entry if isinstance(entry, int) else entry.pack()
        value |= (bits & ((1 << CONTRIB_W) - 1)) << (CONTRIB_W * index)
    return value


def ring_address(slot, word):
    return (slot << RING_WORD_W) | word


def neuron_of(bank, word, lane):
    return NUM_BANKS * (RING_LANES * word + lane) + bank


# ============================================================================
# Bank
# ============================================================================
STAGE = "stage"


class RingBankModel:
    """One bank: 16 slots and the wrap stage, each 128 words of four charges.

    Every call carries the cycle in which the bench saw the event, so that a
    ring read can be checked against the contents over a window of cycles.
    """

    def __init__(self, bank=0, race_window=8, history_depth=512):
        self.bank = bank
        self.race_window = race_window
        self.history_depth = history_depth
        self.reset(cycle=0)

    # ========================================================================
    # Control
    # ========================================================================
    def reset(self, cycle, step=0):
        self.slots = np.zeros((NUM_SLOTS, RING_WORDS, RING_LANES), dtype=np.int32)
        self.stage = np.zeros((RING_WORDS, RING_LANES), dtype=np.int32)
        self.defined = False
        self.phase = False
        self.clear_pointer = 0
        self.history = {}
        self.stage_chain = {}
        self.sweep_cycle = cycle
        self.step = step % NUM_SLOTS
        self.current_seen = False

    def sweep(self, cycle):
        self.slots[:] = 0
        self.stage[:] = 0
        self.defined = True
        self.phase = False
        self.clear_pointer = 0
        self.history = {}
        self.stage_chain = {}
        self.sweep_cycle = cycle

    def set_step(self, step, cycle):
        if self.phase:
            raise ModelError("step changed during a phase")
        if np.any(self.stage):
            raise ModelError("step changed while the wrap stage holds charge")
        self.step = step % NUM_SLOTS
        self.current_seen = False

    def phase_start(self, cycle):
        if self.phase:
            raise ModelError("phase started twice")
        if self.clear_pointer != 0:
            raise ModelError("phase started before the step increment")
        self.phase = True

    def step_increment(self, cycle):
        if self.clear_pointer != RING_WORDS:
            raise ModelError(f"step increment after {self.clear_pointer} of {RING_WORDS} Clears")
        if np.any(self.stage):
            raise ModelError("wrap stage not empty at the step increment")
        self.step = (self.step + 1) % NUM_SLOTS
        self.phase = False
        self.clear_pointer = 0
        self.current_seen = False

    @property
    def walk_done(self):
        return self.clear_pointer == RING_WORDS

    # ========================================================================
    # Clear walk
    # ========================================================================
    def clear(self, cycle):
        """Clear the next word of slot N mod 16 and return (word, lane charges)."""
        if not self.phase or self.walk_done:
            raise ModelError("Clear outside a phase walk")
        word = self.clear_pointer
        slot = self.step
        handed = tuple(int(value) for value in self.slots[slot, word])
        moved = tuple(int(value) for value in self.stage[word])
        self.slots[slot, word] = self.stage[word]
        self.stage[word] = 0

        # The Clear and a delay-16 contribution racing it may be ordered
        # either way, so every stage prefix of the race window is a slot
        # content that a read may see.
        chain = self.stage_chain.pop(word, [(self.sweep_cycle, ZERO_WORD)])
        earliest = cycle - self.race_window
        first = 0
        for index, (when, _) in enumerate(chain):
            if when <= earliest:
                first = index
        for _, value in chain[first:]:
            self._record((slot, word), cycle, value)
        self._record((slot, word), cycle, moved)
        self.stage_chain[word] = [(cycle, ZERO_WORD)]

        self.clear_pointer += 1
        return word, handed

    # ========================================================================
    # Accumulate
    # ========================================================================
    def destination(self, contribution):
        if (
            contribution.delay16
            and contribution.epoch == self.step & 1
            and contribution.word >= self.clear_pointer
        ):
            return STAGE
        return contribution.slot

    def check_legal(self, contribution):
        """Reject contributions whose tag could not be N-1 or N."""
        if contribution.bank != self.bank:
            raise ModelError(f"neuron {contribution.neuron} is not in bank {self.bank}")
        current = contribution.epoch == self.step & 1
        tag = self.step if current else (self.step - 1) % NUM_SLOTS
        if contribution.delay16 and contribution.slot != tag:
            raise ModelError(f"delay-16 contribution to slot {contribution.slot} with tag {tag} mod 16")
        if not contribution.delay16 and contribution.slot == tag:
            raise ModelError(f"contribution to slot {contribution.slot} without delay 16")
        if self.phase and not current:
            raise ModelError("contribution of step N-1 after the drain")
        if self.current_seen and not current:
            raise ModelError("contribution of step N-1 behind one of step N")
        self.current_seen |= current

    def accumulate(self, contribution, cycle):
        if not self.defined:
            raise ModelError("accumulate before the sweep")
        self.check_legal(contribution)
        target = self.destination(contribution)
        word, lane = contribution.word, contribution.lane
        if target == STAGE:
            self.stage[word, lane] = saturate(int(self.stage[word, lane]) + contribution.weight)
            chain = self.stage_chain.setdefault(word, [(self.sweep_cycle, ZERO_WORD)])
            chain.append((cycle, tuple(int(value) for value in self.stage[word])))
        else:
            self.slots[target, word, lane] = saturate(int(self.slots[target, word, lane]) + contribution.weight)
            self._record((target, word), cycle, tuple(int(value) for value in self.slots[target, word]))
        return target

    # ========================================================================
    # Reads
    # ========================================================================
    def word_value(self, slot, word):
        return tuple(int(value) for value in self.slots[slot, word])

    def stage_value(self, word):
        return tuple(int(value) for value in self.stage[word])

    def neuron_charge(self, slot, neuron):
        local = neuron // NUM_BANKS
        return int(self.slots[slot, local // RING_LANES, local % RING_LANES])

    def read_candidates(self, slot, word, first_cycle, last_cycle):
        """Every content of the word at some cycle from first_cycle to last_cycle."""
        entries = self.history.get((slot, word))
        if not entries:
            return {self.word_value(slot, word)}
        candidates = set()
        before = None
        for when, value in entries:
            if when < first_cycle:
                before = value
            elif when <= last_cycle:
                candidates.add(value)
        candidates.add(ZERO_WORD if before is None else before)
        return candidates

    def _record(self, key, cycle, value):
        entries = self.history.setdefault(key, [])
        entries.append((cycle, value))
        if len(entries) > 2 * self.history_depth:
            horizon = cycle - self.history_depth
            keep = [index for index, (when, _) in enumerate(entries) if when > horizon]
            start = max(0, (keep[0] if keep else len(entries)) - 1)
            del entries[:start]
