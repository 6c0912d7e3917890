# ============================================================================
# test_bank_model.py : self-tests of the ring bank model
# ============================================================================

import random

import pytest

from bank_model import (
    CHARGE_MAX,
    CHARGE_MIN,
    NUM_SLOTS,
    RING_LANES,
    RING_WORDS,
    STAGE,
    Contribution,
    ModelError,
    RingBankModel,
    apply_chain,
    apply_triple,
    group_triple,
    neuron_of,
    pack_head,
    pack_word,
    unpack_word,
)


def fresh_bank(bank=0, step=0):
    model = RingBankModel(bank=bank)
    model.reset(cycle=0, step=step)
    model.sweep(cycle=0)
    return model


def run_walk(model, start_cycle):
    model.phase_start(start_cycle)
    handed = [model.clear(start_cycle + 1 + 4 * index) for index in range(RING_WORDS)]
    return handed


# ============================================================================
# Formats
# ============================================================================
def test_contribution_fields():
    entry = Contribution(neuron=0x5A5, weight=-2, slot=9, delay16=True, epoch=1)
    assert entry.pack() == (0x5A5 << 14) | (0xFE << 6) | (9 << 2) | (1 << 1) | 1
    assert Contribution.unpack(entry.pack()) == entry


def test_head_packing():
    first = Contribution(neuron=4, weight=1, slot=1, delay16=False, epoch=0)
    second = Contribution(neuron=8, weight=-1, slot=2, delay16=False, epoch=1)
    value = pack_head([first, second])
    assert value & ((1 << 25) - 1) == first.pack()
    assert value >> 25 == second.pack()


def test_neuron_placement():
    entry = Contribution.make(neuron=neuron_of(2, 37, 3), weight=1, tag=0, delay=1)
    assert (entry.bank, entry.word, entry.lane) == (2, 37, 3)


def test_word_packing():
    lanes = (CHARGE_MIN, -1, 0, CHARGE_MAX)
    assert unpack_word(pack_word(lanes)) == lanes
    assert pack_word(lanes) & 0xFFFF == 0x8000


def test_make_slot_and_epoch():
    entry = Contribution.make(neuron=0, weight=5, tag=0xFFFF, delay=16)
    assert (entry.slot, entry.delay16, entry.epoch) == (15, True, 1)
    with pytest.raises(ModelError):
        Contribution.make(neuron=0, weight=5, tag=0, delay=17)


# ============================================================================
# Saturation and combining
# ============================================================================
def test_triples_match_the_chain():
    generator = random.Random(1)
    starts = [CHARGE_MIN, CHARGE_MIN + 5, -1, 0, CHARGE_MAX - 200, CHARGE_MAX]
    for _ in range(20000):
        start = generator.choice(starts + [generator.randint(CHARGE_MIN, CHARGE_MAX)])
        weights = [generator.randint(-128, 127) for _ in range(generator.randint(1, 4))]
        assert apply_triple(start, group_triple(weights)) == apply_chain(start, weights)


def test_plain_sum_differs_across_a_rail():
    weights = [127, 127, -128]
    assert apply_chain(32700, weights) == 32639
    assert min(max(32700 + sum(weights), CHARGE_MIN), CHARGE_MAX) == CHARGE_MAX
    assert apply_chain(-32700, [-128, -128, 127]) == -32641


# ============================================================================
# Wrap stage and Clear
# ============================================================================
def test_delay16_goes_to_the_stage_until_its_word_is_cleared():
    model = fresh_bank(step=3)
    neuron = neuron_of(0, 10, 1)
    early = Contribution.make(neuron, 7, tag=3, delay=16)
    assert model.accumulate(early, cycle=1) == STAGE

    model.phase_start(10)
    for index in range(10):
        model.clear(11 + 4 * index)
    assert model.accumulate(early, cycle=60) == STAGE
    word, handed = model.clear(51)
    assert word == 10 and handed == (0, 0, 0, 0)
    assert model.word_value(3, 10) == (0, 14, 0, 0)
    assert model.stage_value(10) == (0, 0, 0, 0)
    assert model.accumulate(early, cycle=70) == 3
    assert model.word_value(3, 10) == (0, 21, 0, 0)


def test_clear_hands_the_slot_before_the_stage_moves_in():
    model = fresh_bank(step=5)
    neuron = neuron_of(0, 0, 2)
    model.accumulate(Contribution.make(neuron, 40, tag=4, delay=1), cycle=1)
    model.accumulate(Contribution.make(neuron, -9, tag=5, delay=16), cycle=2)
    handed = run_walk(model, 10)
    assert handed[0] == (0, (0, 0, 40, 0))
    assert model.word_value(5, 0) == (0, 0, -9, 0)
    model.step_increment(600)
    assert model.step == 6


def test_adjacent_pair_shares_a_slot_but_not_a_step():
    model = fresh_bank(step=8)
    neuron = neuron_of(0, 100, 0)
    older = Contribution.make(neuron, 100, tag=7, delay=1)
    newer = Contribution.make(neuron, 50, tag=8, delay=16)
    assert older.slot == newer.slot and older.key != newer.key
    assert model.accumulate(older, 1) == 8
    assert model.accumulate(newer, 2) == STAGE
    handed = run_walk(model, 10)
    assert handed[100] == (100, (100, 0, 0, 0))
    assert model.word_value(8, 100) == (50, 0, 0, 0)


def test_pointer_returns_to_zero_at_the_increment():
    model = fresh_bank(step=2)
    run_walk(model, 10)
    neuron = neuron_of(0, 127, 3)
    late = Contribution.make(neuron, 1, tag=2, delay=16)
    assert model.accumulate(late, 550) == 2
    model.step_increment(600)
    assert model.accumulate(late, 601) == 2
    upcoming = Contribution.make(neuron, 1, tag=3, delay=16)
    assert model.accumulate(upcoming, 602) == STAGE


def test_stage_must_be_empty_at_the_increment():
    model = fresh_bank(step=2)
    model.phase_start(10)
    for index in range(RING_WORDS - 1):
        model.clear(11 + 4 * index)
    model.accumulate(Contribution.make(neuron_of(0, 127, 0), 3, tag=2, delay=16), 600)
    with pytest.raises(ModelError):
        model.step_increment(601)


def test_illegal_contributions_are_refused():
    model = fresh_bank(step=4)
    with pytest.raises(ModelError):
        model.accumulate(Contribution.make(1, 1, tag=4, delay=1), 1)
    with pytest.raises(ModelError):
        model.accumulate(Contribution(neuron=0, weight=1, slot=4, delay16=False, epoch=0), 1)
    with pytest.raises(ModelError):
        model.accumulate(Contribution(neuron=0, weight=1, slot=5, delay16=True, epoch=0), 1)
    model.accumulate(Contribution.make(0, 1, tag=4, delay=2), 2)
    with pytest.raises(ModelError):
        model.accumulate(Contribution.make(0, 1, tag=3, delay=2), 3)


def test_step_n_minus_one_after_the_drain_is_refused():
    model = fresh_bank(step=4)
    model.phase_start(10)
    with pytest.raises(ModelError):
        model.accumulate(Contribution.make(0, 1, tag=3, delay=2), 11)


# ============================================================================
# Ring reads
# ============================================================================
def test_read_window():
    model = fresh_bank(step=0)
    neuron = neuron_of(0, 3, 0)
    for cycle in range(10, 20):
        model.accumulate(Contribution.make(neuron, 1, tag=0, delay=2), cycle)
    assert model.read_candidates(2, 3, 5, 9) == {(0, 0, 0, 0)}
    assert model.read_candidates(2, 3, 12, 14) == {(value, 0, 0, 0) for value in (2, 3, 4, 5)}
    assert model.read_candidates(2, 3, 30, 40) == {(10, 0, 0, 0)}


def test_read_window_takes_either_order_of_a_racing_clear():
    model = fresh_bank(step=0)
    model.phase_start(0)
    neuron = neuron_of(0, 0, 1)
    model.accumulate(Contribution.make(neuron, 5, tag=0, delay=16), 0)
    model.accumulate(Contribution.make(neuron, 6, tag=0, delay=16), 1)
    model.clear(1)
    candidates = model.read_candidates(0, 0, 1, 1)
    assert (0, 5, 0, 0) in candidates and (0, 11, 0, 0) in candidates


# ============================================================================
# Against an oracle of due steps
# ============================================================================
def test_against_due_step_oracle():
    generator = random.Random(7)
    bank = 1
    step = 0xFFF0
    model = fresh_bank(bank=bank, step=step)
    due = {}
    cycle = 0

    def push(tag, count):
        nonlocal cycle
        for _ in range(count):
            neuron = neuron_of(bank, generator.randrange(4), generator.randrange(RING_LANES))
            delay = generator.choice([1, 2, 15, 16, 16, generator.randint(1, 16)])
            weight = generator.choice([127, -128, generator.randint(-128, 127)])
            entry = Contribution.make(neuron, weight, tag, delay)
            key = (neuron, (tag + delay) & 0xFFFF)
            due[key] = apply_chain(due.get(key, 0), [weight])
            model.accumulate(entry, cycle)
            cycle += 1

    for _ in range(40):
        push(step - 1, 60)
        push(step, 60)
        model.phase_start(cycle)
        base = cycle
        for index in range(RING_WORDS):
            cycle = base + 1 + 4 * index
            word, handed = model.clear(cycle)
            for lane in range(RING_LANES):
                expected = due.pop((neuron_of(bank, word, lane), step), 0)
                assert handed[lane] == expected
            if index % 32 == 0:
                push(step, 10)
        cycle += 8
        model.step_increment(cycle)
        step = (step + 1) & 0xFFFF

        for (neuron, when), value in due.items():
            offset = (when - step) & 0xFFFF
            assert offset < NUM_SLOTS
            assert model.neuron_charge(when % NUM_SLOTS, neuron) == value
