# ============================================================================
# test_pb_plast_model.py : self-tests of the plasticity reference model
# ============================================================================

from fractions import Fraction
import math

import numpy as np
import pytest

import pb_plast_model as plm
from pb_plast_model import IGNORED, LATE, OUT_OF_WINDOW, RECORDED, PlastModel, Rule, Update, classify


def half_up(value):
    """Exact rounding of a rational, halves toward +infinity."""
    return math.floor(value + Fraction(1, 2))


def model_with(rule, rows=(), x=None, y=None, base=0, syn_addr=0, learn=True, enable=True, modulator=0):
    model = PlastModel()
    model.set_rule(rule)
    for k, (axon, neuron, elig) in enumerate(rows):
        model.set_row(k, axon, neuron, elig)
    model.set_window(base=base, count=len(rows), syn_addr=syn_addr)
    for axon, value in (x or {}).items():
        model.set_x(axon, value)
    for neuron, value in (y or {}).items():
        model.set_y(neuron, value)
    model.enable = enable
    model.learn = learn
    model.modulator = modulator
    model.step = 10
    return model


WORKED_RULE = Rule(dx=230, xi=64, dy=200, yi=96, de=3900, ap=40, am=36, lr_shift=6, wmin=-100, wmax=100)


# ============================================================================
# Worked examples
# ============================================================================
def test_worked_example_post_only():
    # e' = floor((1000 * 3900 + 2048) / 4096) + (40 * 100 >> 4) = 952 + 250
    model = model_with(WORKED_RULE, [(5, 9, 1000)], x={5: 100}, y={9: 50}, modulator=5)
    result = model.run_step(post=[9])
    assert model.row(0) == (5, 9, 1202)
    assert int(model.x[5]) == 90
    assert int(model.y[9]) == 135

    # d = (5 * 1202 + 32) >> 6 = 94, so the weight 50 clamps at WMAX
    assert [(u.k, u.index, u.delta) for u in result.updates] == [(0, 0, 94)]
    slot = 0x12345678 & ~plm.WEIGHT_MASK | (50 << 15)
    assert model.expected_write(result.updates[0], slot) == slot & ~plm.WEIGHT_MASK | (100 << 15)


def test_worked_example_pre_only():
    # e' = floor((-700 * 3900 + 2048) / 4096) - (36 * 50 >> 4) = -667 - 112
    model = model_with(WORKED_RULE, [(5, 9, -700)], x={5: 100}, y={9: 50}, modulator=-3)
    result = model.run_step(pre=[5])
    assert model.row(0) == (5, 9, -779)
    assert int(model.x[5]) == 90 + 64
    assert int(model.y[9]) == 39

    # d = (-3 * -779 + 32) >> 6 = 2369 >> 6 = 37
    assert [u.delta for u in result.updates] == [37]


def test_worked_example_pre_and_post():
    # both terms: 952 + 250 - 112 = 1090, and M = 0 writes nothing
    model = model_with(WORKED_RULE, [(5, 9, 1000)], x={5: 100}, y={9: 50}, modulator=0)
    result = model.run_step(pre=[5], post=[9])
    assert model.row(0)[2] == 1090
    assert result.updates == []
    assert "pre_post_same_row" in result.events
    assert int(model.x[5]) == 154 and int(model.y[9]) == 135


def test_contract_rounding_examples():
    rule = Rule(de=2048)
    for elig, expected in ((-3, -1), (1, 1), (-1, 0), (3, 2), (-2, -1), (2, 1)):
        assert plm.elig_next(elig, 0, 0, False, False, rule) == expected


# ============================================================================
# Worked examples of the datasheet
# ============================================================================
# e, DE, post, AP, x, pre, AM, y, decay, e'
DATASHEET_ELIG = [
    (1, 2048, False, 0, 0, False, 0, 0, 1, 1),
    (-1, 2048, False, 0, 0, False, 0, 0, 0, 0),
    (3, 2048, False, 0, 0, False, 0, 0, 2, 2),
    (-3, 2048, False, 0, 0, False, 0, 0, -1, -1),
    (-1000, 4000, False, 0, 0, False, 0, 0, -977, -977),
    (0, 4095, True, 200, 100, False, 0, 0, 0, 1250),
    (100, 4095, False, 0, 0, True, 255, 255, 100, -3964),
    (-20, 2048, True, 16, 31, True, 16, 17, -10, 4),
    (32767, 4095, True, 255, 255, False, 0, 0, 32759, 32767),
    (-32768, 4095, False, 0, 0, True, 255, 255, -32760, -32768),
    (500, 0, True, 1, 15, False, 0, 0, 0, 0),
]

# M, e', LR_SHIFT, q, d
DATASHEET_DELTA = [
    (1, 3, 1, 3, 2),
    (1, -3, 1, -3, -1),
    (1, -1, 1, -1, 0),
    (-1, 24, 4, -24, -1),
    (127, 1000, 0, 127000, 255),
    (-128, 32767, 4, -4194176, -255),
    (-128, -32768, 15, 4194304, 128),
    (2, 5, 15, 10, 0),
]

# slot read, w, d, WMIN, WMAX, w', slot written
DATASHEET_SLOT = [
    (0x003C0123, 120, 20, -128, 127, 127, 0x003F8123),
    (0x00C40456, -120, -20, -128, 127, -128, 0x00C00456),
    (0x00012345, 2, -3, -128, 127, -1, 0x007FA345),
    (0x008007FF, 0, 50, -10, 10, 10, 0x008507FF),
    (0x007F8000, -1, 1, 20, 10, 10, 0x00050000),
]

# x, DX, pre, XI, x'
DATASHEET_TRACE = [
    (200, 128, False, 0, 100),
    (3, 128, False, 0, 2),
    (1, 128, False, 0, 1),
    (1, 127, False, 0, 0),
    (100, 200, True, 30, 108),
    (255, 255, True, 255, 255),
]


@pytest.mark.parametrize("example", DATASHEET_ELIG)
def test_datasheet_elig(example):
    elig, decay, post, ap, x, pre, am, y, decayed, expected = example
    rule = Rule(de=decay, ap=ap, am=am)
    assert plm.elig_next(elig, 0, 0, False, False, rule) == decayed
    assert plm.elig_next(elig, x, y, pre, post, rule) == expected
    model = model_with(rule, [(17, 33, elig)], x={17: x}, y={33: y})
    model.run_step(pre=[17] if pre else [], post=[33] if post else [])
    assert model.row(0) == (17, 33, expected)


@pytest.mark.parametrize("example", DATASHEET_DELTA)
def test_datasheet_delta(example):
    modulator, elig_next, shift, product, delta = example
    assert modulator * elig_next == product
    assert plm.delta_of(elig_next, modulator, Rule(lr_shift=shift)) == delta


@pytest.mark.parametrize("example", DATASHEET_SLOT)
def test_datasheet_slot(example):
    slot, weight, delta, wmin, wmax, new_weight, written = example
    assert plm.weight_of(slot) == weight
    assert plm.new_slot(slot, delta, wmin, wmax) == written
    assert plm.weight_of(written) == new_weight
    model = PlastModel()
    update = Update(0, 5, 0x40014, delta, wmin, wmax, 0)
    model.set_slot(0x40014, slot)
    assert model.apply_update(update) == written and model.slot(0x40014) == written


@pytest.mark.parametrize("example", DATASHEET_TRACE)
def test_datasheet_trace(example):
    value, decay, fired, increment, expected = example
    assert plm.trace_next(value, decay, increment, fired) == expected
    model = model_with(Rule(dx=decay, xi=increment, dy=decay, yi=increment), [], x={9: value}, y={9: value})
    model.run_step(pre=[9] if fired else [], post=[9] if fired else [])
    assert int(model.x[9]) == expected and int(model.y[9]) == expected


def test_datasheet_address_example():
    # SYN_ADDR 0x40000, index 5: address 0x40014, upper half of the beat
    assert plm.slot_address(0x40000, 5) == 0x40014


# ============================================================================
# Rounding at one half, both signs
# ============================================================================
@pytest.mark.parametrize("decay", [0, 1, 1024, 2048, 2049, 3071, 4095])
def test_elig_decay_against_fractions(decay):
    rule = Rule(de=decay)
    for elig in list(range(-300, 301)) + [plm.ELIG_MIN, plm.ELIG_MAX, -32767, 32766]:
        assert plm.elig_next(elig, 0, 0, False, False, rule) == half_up(Fraction(elig * decay, 4096))


def test_elig_decay_half_cases_both_signs():
    # e * DE a multiple of 2048 and odd in 4096: exact halves
    rule = Rule(de=2048)
    for elig in range(-41, 42, 2):
        assert plm.elig_next(elig, 0, 0, False, False, rule) == Fraction(elig, 2) + Fraction(1, 2)
    model = model_with(rule, [(0, 0, 5), (1, 1, -5)])
    result = model.run_step()
    assert result.events >= {"elig_half_positive", "elig_half_negative"}
    assert model.row(0)[2] == 3 and model.row(1)[2] == -2


@pytest.mark.parametrize("shift", range(16))
def test_delta_against_fractions(shift):
    rule = Rule(lr_shift=shift)
    for modulator in (-128, -127, -3, -1, 1, 2, 5, 127):
        for elig in (-32768, -4097, -2048, -129, -64, -1, 0, 1, 63, 64, 65, 128, 2048, 32767):
            exact = half_up(Fraction(modulator * elig, 1 << shift))
            assert plm.delta_of(elig, modulator, rule) == max(-255, min(255, exact))


def test_delta_half_both_signs():
    # M * e' = +-32 with LR_SHIFT 6 is exactly one half: +1 and 0
    rule = Rule(lr_shift=6)
    assert plm.delta_of(32, 1, rule) == 1
    assert plm.delta_of(-32, 1, rule) == 0
    assert plm.delta_of(96, 1, rule) == 2
    assert plm.delta_of(-96, 1, rule) == -1
    assert plm.delta_of(32, -1, rule) == 0
    assert plm.delta_of(-32, -1, rule) == 1


def test_delta_half_rows_queue_only_nonzero():
    rule = Rule(de=4096 - 1, lr_shift=1)
    model = model_with(rule, [(0, 0, 0), (1, 1, 0), (2, 2, 0)], modulator=1)
    model.elig[:3] = 0
    model.set_rule(rule.replace(de=0, ap=16))
    model.set_x(0, 1)
    model.set_x(1, 3)
    result = model.run_step(post=[0, 1])
    # e' = 1 and 3; d = (1 + 1) >> 1 = 1 and (3 + 1) >> 1 = 2; row 2 has e' 0
    assert [(u.k, u.delta) for u in result.updates] == [(0, 1), (1, 2)]
    assert result.updates[0].first and not result.updates[1].first


@pytest.mark.parametrize("decay", [0, 1, 127, 128, 129, 200, 255])
def test_trace_decay_against_fractions(decay):
    for value in range(256):
        expected = half_up(Fraction(value * decay, 256))
        assert plm.trace_next(value, decay, 0, False) == expected
        assert plm.trace_next(value, decay, 200, True) == min(255, expected + 200)


# ============================================================================
# Rails and clamps
# ============================================================================
def test_elig_rail_high():
    rule = Rule(de=4095, ap=255)
    model = model_with(rule, [(1, 2, 32767), (3, 4, 32000)], x={1: 255, 3: 255})
    result = model.run_step(post=[2, 4])
    # 32759 + 4064 and 31993 + 4064 both pass the rail
    assert model.row(0)[2] == 32767 and model.row(1)[2] == 32767
    assert "elig_rail_high" in result.events


def test_elig_rail_low():
    rule = Rule(de=4095, am=255)
    model = model_with(rule, [(1, 2, -32768), (3, 4, -30000)], y={2: 255, 4: 255})
    result = model.run_step(pre=[1, 3])
    assert model.row(0)[2] == -32768 and model.row(1)[2] == -32768
    assert "elig_rail_low" in result.events


def test_elig_product_exact_at_extremes():
    assert plm.elig_next(-32768, 0, 0, False, False, Rule(de=4095)) == half_up(Fraction(-32768 * 4095, 4096))
    assert plm.elig_next(32767, 0, 0, False, False, Rule(de=4095)) == half_up(Fraction(32767 * 4095, 4096))


def test_delta_limits():
    rule = Rule(lr_shift=0)
    assert plm.delta_of(32767, 127, rule) == 255
    assert plm.delta_of(-32768, 127, rule) == -255
    assert plm.delta_of(-32768, -128, rule) == 255
    assert plm.delta_of(256, 1, rule) == 255
    assert plm.delta_of(-256, 1, rule) == -255


@pytest.mark.parametrize(
    "weight, delta, wmin, wmax, expected",
    [
        (120, 20, -128, 127, 127),
        (-120, -20, -128, 127, -128),
        (10, 255, -128, 127, 127),
        (-10, -255, -128, 127, -128),
        (0, 5, -3, 3, 3),
        (0, -5, -3, 3, -3),
        (2, -1, -3, 3, 1),
        (50, 0, -3, 3, 3),
        (0, 1, 10, -10, -10),
        (-50, -1, 10, -10, -10),
        (127, 1, -128, 127, 127),
        (-128, -1, -128, 127, -128),
    ],
)
def test_weight_clamp(weight, delta, wmin, wmax, expected):
    for other in (0, 0xFFFFFFFF, 0x807F7FFF, 0x12345678):
        slot = plm.with_weight(other, weight)
        result = plm.new_slot(slot, delta, wmin, wmax)
        assert plm.weight_of(result) == expected
        assert result & ~plm.WEIGHT_MASK & 0xFFFFFFFF == other & ~plm.WEIGHT_MASK & 0xFFFFFFFF


def test_trace_saturates():
    rule = Rule(dx=255, xi=255, dy=255, yi=255)
    model = model_with(rule, [], x={7: 200}, y={8: 1})
    result = model.run_step(pre=[7], post=[8])
    assert int(model.x[7]) == 255 and int(model.y[8]) == 255
    assert "trace_saturates" in result.events


# ============================================================================
# Window, indices and addresses
# ============================================================================
def test_window_wraps_at_65536():
    rule = Rule(de=4096 - 1)
    rows = [(0, 0, 1000)] * 10
    model = model_with(rule, rows, base=65530, syn_addr=0x40000, modulator=1)
    result = model.run_step()
    assert [u.index for u in result.updates] == [65530 + i for i in range(6)] + [0, 1, 2, 3]
    assert [u.address for u in result.updates] == [0x40000 + 4 * u.index for u in result.updates]
    assert "window_wraps" in result.events


def test_address_wraps_at_2_to_32():
    assert plm.slot_address(0xFFFFFFF0, 5) == 0x00000004
    assert plm.slot_address(0x1003, 1) == 0x1004
    model = PlastModel()
    assert model.write_register("SYN_ADDR", 0xFFFFFFFF) and model.syn_addr == 0xFFFFFFFC


def test_count_zero_touches_nothing_but_traces():
    rule = Rule(dx=128, de=4095)
    model = model_with(rule, [], x={0: 100})
    model.set_row(0, 1, 1, 500)
    result = model.run_step(pre=[0], modulator=100)
    assert result.updates == [] and model.row(0)[2] == 500
    assert int(model.x[0]) == 50
    assert "count_zero" in result.events


def test_rows_above_count_kept():
    rule = Rule(de=2048)
    model = model_with(rule, [(0, 0, 100), (1, 1, 100)])
    model.set_row(2, 2, 2, 100)
    model.run_step()
    assert [model.row(k)[2] for k in range(3)] == [50, 50, 100]


def test_count_full_vector_against_scalar():
    rng = np.random.default_rng(5)
    rule = Rule(dx=201, xi=33, dy=177, yi=90, de=3333, ap=77, am=99, lr_shift=5, wmin=-90, wmax=110)
    model = PlastModel()
    model.set_rule(rule)
    model.set_window(base=60000, count=plm.NUM_PLASTIC, syn_addr=0x1000)
    model.enable = model.learn = True
    model.modulator = -77
    model.axon[:] = rng.integers(0, plm.NUM_AXONS, plm.NUM_PLASTIC)
    model.neuron[:] = rng.integers(0, plm.NUM_NEURONS, plm.NUM_PLASTIC)
    model.elig[:] = rng.integers(plm.ELIG_MIN, plm.ELIG_MAX + 1, plm.NUM_PLASTIC)
    model.x[:] = rng.integers(0, 256, plm.NUM_AXONS)
    model.y[:] = rng.integers(0, 256, plm.NUM_NEURONS)
    pre = set(int(a) for a in rng.choice(plm.NUM_AXONS, 900, replace=False))
    post = set(int(n) for n in rng.choice(plm.NUM_NEURONS, 500, replace=False))
    before = (model.axon.copy(), model.neuron.copy(), model.elig.copy(), model.x.copy(), model.y.copy())

    result = model.run_step(pre=sorted(pre), post=sorted(post))
    axon, neuron, elig, x, y = before
    expected_updates = []
    for k in range(plm.NUM_PLASTIC):
        a, n = int(axon[k]), int(neuron[k])
        e_next = plm.elig_next(int(elig[k]), int(x[a]), int(y[n]), a in pre, n in post, rule)
        assert int(model.elig[k]) == e_next
        delta = plm.delta_of(e_next, -77, rule)
        if delta:
            expected_updates.append(((60000 + k) % 65536, delta))
    assert [(u.index, u.delta) for u in result.updates] == expected_updates
    assert model.counters["CNT_UPDATES"] == len(expected_updates)
    for a in range(plm.NUM_AXONS):
        assert int(model.x[a]) == plm.trace_next(int(x[a]), 201, 33, a in pre)
    for n in range(plm.NUM_NEURONS):
        assert int(model.y[n]) == plm.trace_next(int(y[n]), 177, 90, n in post)
    assert {"count_full", "window_wraps"} <= result.events


# ============================================================================
# Steps, flags and beats
# ============================================================================
def test_duplicate_beats_count_but_fire_once():
    rule = Rule(dx=0, xi=10, ap=16, de=0)
    single = model_with(rule, [(3, 4, 0)], x={3: 16})
    double = model_with(rule, [(3, 4, 0)], x={3: 16})
    previous = (single.step - 1) & plm.STEP_MASK
    single.beat("pre", 3, previous)
    single.beat("post", 4, previous)
    for _ in range(3):
        double.beat("pre", 3, previous)
        double.beat("post", 4, previous)
    single.run_step()
    double.run_step()
    assert single.row(0) == double.row(0) == (3, 4, 16)
    assert int(single.x[3]) == int(double.x[3]) == 10
    assert double.counters["CNT_PRE"] == 3 and double.counters["CNT_POST"] == 3
    assert single.counters["CNT_PRE"] == 1


def test_beats_tagged_n_wait_for_next_step():
    rule = Rule(xi=50)
    model = model_with(rule, [])
    step = model.step
    model.beat("pre", 9, step)
    model.take_request()
    model.beat("pre", 10, step)
    model.step_done()
    assert int(model.x[9]) == 0 and int(model.x[10]) == 0
    model.run_step()
    assert int(model.x[9]) == 50 and int(model.x[10]) == 50


def test_late_and_out_of_window_in_model():
    model = model_with(Rule(), [])
    step = model.step
    assert model.beat("pre", 1, step - 1) == RECORDED
    model.take_request()
    assert model.beat("pre", 2, step - 1) == LATE
    assert model.beat("post", 2, step - 1) == LATE
    assert model.beat("pre", 2, step + 1) == OUT_OF_WINDOW
    assert model.beat("post", 3, step) == RECORDED
    model.step_done()
    assert model.beat("pre", 4, step) == RECORDED
    assert model.counters["CNT_ERR_LATE"] == 2 and model.counters["CNT_ERR_OUT_OF_WINDOW"] == 1
    assert model.counters["CNT_PRE"] == 2 and model.counters["CNT_POST"] == 1
    assert model.errors == plm.ERROR_BITS["LATE"] | plm.ERROR_BITS["OUT_OF_WINDOW"]


def test_disabled_step_changes_nothing_and_clears_bank():
    rule = Rule(dx=128, de=2048)
    model = model_with(rule, [(0, 0, 100)], x={0: 80})
    model.enable = False
    previous = model.step - 1
    assert model.beat("pre", 0, previous) == IGNORED
    model.enable = True
    model.beat("pre", 0, previous)
    result = model.run_step(enable=False, modulator=50)
    assert not result.enabled and result.updates == []
    assert model.row(0)[2] == 100 and int(model.x[0]) == 80
    assert model.step == 11 and model.counters["CNT_STEPS"] == 1
    assert previous not in model.flags


def test_learn_clear_writes_nothing():
    rule = Rule(de=4095, ap=255)
    model = model_with(rule, [(0, 0, 1000)], x={0: 255}, learn=False, modulator=100)
    result = model.run_step(post=[0])
    assert result.updates == [] and model.row(0)[2] != 1000


def test_step_write_clears_both_banks():
    model = model_with(Rule(xi=9), [])
    model.beat("pre", 1, model.step)
    model.beat("pre", 2, model.step - 1)
    model.write_register("STEP", 500)
    assert model.step == 500 and model.flags == {}
    model.run_step()
    assert int(model.x[1]) == 0 and int(model.x[2]) == 0


def test_step_wraps_at_65536():
    model = model_with(Rule(xi=7), [])
    model.write_step(0xFFFF)
    assert model.beat("pre", 5, 0xFFFE) == RECORDED
    assert model.beat("pre", 6, 0xFFFF) == RECORDED
    model.run_step()
    assert model.step == 0 and int(model.x[5]) == 7 and int(model.x[6]) == 0
    model.run_step()
    assert int(model.x[6]) == 7


def test_modulator_sign_changes_per_step():
    rule = Rule(de=4095, lr_shift=4)
    model = model_with(rule, [(0, 0, 1600)])
    deltas = []
    for modulator in (3, -3, 127, -128, 0, 1):
        result = model.run_step(modulator=modulator)
        deltas.append([u.delta for u in result.updates])
        expected = plm.delta_of(int(result.elig_after[0]), modulator, rule)
        assert deltas[-1] == ([expected] if expected else [])
    assert deltas[0][0] > 0 and deltas[1][0] < 0 and deltas[4] == []


def test_clear_keeps_axon_and_neuron():
    model = model_with(Rule(), [(11, 22, 333)], x={1: 5}, y={2: 6})
    model.beat("pre", 1, model.step)
    model.write_register("CTRL", 4)
    assert model.row(0) == (11, 22, 0) and int(model.x.sum()) == 0 and int(model.y.sum()) == 0
    assert model.flags == {}


def test_window_staging():
    model = PlastModel()
    model.window_write_row(0xABC, 0x155)
    model.window_write_elig(7, 0x8001)
    model.window_write_elig(9, 5)
    assert model.row(7) == (0xABC, 0x155, -32767)
    assert model.row(9) == (0xABC, 0x155, 5)


# ============================================================================
# Classification by cycle
# ============================================================================
@pytest.mark.parametrize(
    "tag, cycle, taken, done, enable, expected",
    [
        (100, 50, 60, None, True, RECORDED),
        (99, 50, 60, None, True, RECORDED),
        (99, 60, 60, None, True, RECORDED),
        (99, 61, 60, None, True, LATE),
        (99, 99, 60, 100, True, LATE),
        (100, 99, 60, 100, True, RECORDED),
        (101, 99, 60, 100, True, OUT_OF_WINDOW),
        (99, 100, 60, 100, True, OUT_OF_WINDOW),
        (100, 100, 60, 100, True, RECORDED),
        (101, 100, 60, 100, True, RECORDED),
        (98, 50, None, None, True, OUT_OF_WINDOW),
        (99, 61, 60, None, False, IGNORED),
        (7, 61, 60, None, False, IGNORED),
        (100, 61, 60, None, False, IGNORED),
    ],
)
def test_classify(tag, cycle, taken, done, enable, expected):
    assert classify(tag, 100, enable, cycle, taken, done)[0] == expected


def test_classify_beats_around_a_request():
    beats = [(58, 99), (60, 99), (60, 100), (61, 99), (61, 100), (75, 101), (80, 100), (80, 99), (80, 101)]
    outcomes = plm.classify_beats(beats, 100, True, request_cycle=60, done_cycle=80)
    assert outcomes == [RECORDED, RECORDED, RECORDED, LATE, RECORDED, OUT_OF_WINDOW, RECORDED, OUT_OF_WINDOW,
                        RECORDED]


def test_classify_step_zero_wraps():
    assert classify(0xFFFF, 0, True, 5)[0] == RECORDED
    assert classify(0xFFFF, 0, True, 5, request_cycle=4)[0] == LATE
    assert classify(0, 0xFFFF, True, 9, 4, 9) == (RECORDED, 0)
    assert classify(0xFFFE, 0xFFFF, True, 9, 4, 9)[0] == OUT_OF_WINDOW


# ============================================================================
# Weight updates against the memory
# ============================================================================
def test_read_error_drops_update():
    rule = Rule(de=4095)
    model = model_with(rule, [(0, 0, 10000), (1, 1, 10000)], syn_addr=0x100, modulator=1)
    model.slot_default = lambda address: 0x00400000
    result = model.run_step()
    first, second = result.updates
    model.apply_updates(result.updates, read_errors={first.address})
    assert model.slot(first.address) == 0x00400000
    assert plm.weight_of(model.slot(second.address)) == -128 + 255
    assert model.counters["CNT_ERR_AXI_READ"] == 1 and model.counters["CNT_WRITES"] == 1
    assert model.errors == plm.ERROR_BITS["AXI_READ"]


def test_write_error_counts_and_keeps_slot():
    rule = Rule(de=4095)
    model = model_with(rule, [(0, 0, 10000)], modulator=1)
    result = model.run_step()
    model.apply_updates(result.updates, write_errors={result.updates[0].address})
    assert model.slots == {}
    assert model.counters["CNT_ERR_AXI_WRITE"] == 1 and model.counters["CNT_WRITES"] == 0


def test_updates_chain_across_steps():
    rule = Rule(de=4095, wmin=-128, wmax=127)
    model = model_with(rule, [(0, 0, 60)], modulator=1)
    for _ in range(3):
        result = model.run_step()
        model.apply_updates(result.updates)
    address = result.updates[0].address
    # e' = 60, 60, 60 (4095/4096 keeps 60); three writes of +60 from 0 clamp at 127
    assert plm.weight_of(model.slot(address)) == 127


def test_counters_wrap():
    model = PlastModel()
    model.counters["CNT_PRE"] = 0xFFFFFFFF
    model.enable = True
    model.beat("pre", 0, model.step)
    assert model.counters["CNT_PRE"] == 0


# ============================================================================
# Registers
# ============================================================================
def test_rule_pack_and_reset():
    assert Rule.reset().pack() == (0, 0, 0x007F8000)
    rule = Rule(dx=1, xi=2, dy=3, yi=4, de=0xABC, ap=5, am=6, lr_shift=15, wmin=-1, wmax=-2)
    assert Rule.unpack(*rule.pack()) == rule
    assert rule.pack() == (0x04030201, 0x06050ABC, 0x00FEFF0F)


def test_plastic_count_limit():
    model = PlastModel()
    assert model.write_register("PLASTIC_COUNT", 16384) and model.count == 16384
    assert not model.write_register("PLASTIC_COUNT", 16385) and model.count == 16384


def test_modulator_register_signed():
    model = PlastModel()
    model.write_register("MODULATOR", 0x180)
    assert model.modulator == -128 and model.read_register("MODULATOR") == 0x80
