# ============================================================================
# test_pb_model.py : self-tests of the reference model
# ============================================================================

import math
from fractions import Fraction

import numpy as np
import pytest

import pb_model as pm
from pb_model import PbModel, Profile

# ============================================================================
# Worked examples of the neuron model
# ============================================================================
# v, D, r, c, T, mode, R, v', r', spike
WORKED_EXAMPLES = [
    (1000, 4000, 0, 50, 1000, 1, 3, 27, 3, True),
    (-1000, 4000, 0, 0, 1000, 0, 3, -977, 0, False),
    (3, 2048, 0, 0, 100, 0, 0, 2, 0, False),
    (-3, 2048, 0, 0, 100, 0, 0, -1, 0, False),
    (8388600, 4095, 2, 32767, 100, 0, 5, 8388607, 1, False),
    (-8388608, 4095, 0, -32768, 0, 0, 0, -8388608, 0, False),
    (500, 0, 0, 700, 600, 0, 2, 0, 2, True),
    (5000000, 4095, 1, 0, 100, 1, 2, 4998779, 0, False),
    (4998779, 4095, 0, 0, 100, 1, 2, 4997459, 2, True),
    (0, 4095, 0, 10, -8388608, 1, 0, 8388607, 0, True),
]


# Profile 0 resets to threshold 0, which fires every neuron at rest
QUIET = Profile(0, pm.MEMBRANE_MAX, 0, 0)


@pytest.mark.parametrize("example", WORKED_EXAMPLES)
def test_worked_example_scalar(example):
    v, decay, r, c, threshold, mode, period, v_next, r_next, spike = example
    profile = Profile(decay, threshold, mode, period)
    assert pm.neuron_update(v, r, c, profile) == (v_next, r_next, spike)


@pytest.mark.parametrize("example", WORKED_EXAMPLES)
def test_worked_example_block(example):
    v, decay, r, c, threshold, mode, period, v_next, r_next, spike = example
    model = PbModel()
    model.set_profile(0, QUIET)
    model.set_profile(7, Profile(decay, threshold, mode, period))
    model.set_neuron(1234, v, r, 7)
    model.ring[0, 1234] = c
    fired = model.run_step()
    assert model.membrane[1234] == v_next
    assert model.refractory[1234] == r_next
    assert fired == ([1234] if spike else [])


def test_vector_matches_scalar():
    rng = np.random.default_rng(11)
    count = 20000
    v = rng.integers(pm.MEMBRANE_MIN, pm.MEMBRANE_MAX + 1, count)
    r = rng.integers(0, 4, count)
    c = rng.integers(pm.CHARGE_MIN, pm.CHARGE_MAX + 1, count)
    decay = rng.integers(0, 4096, count)
    threshold = rng.integers(pm.MEMBRANE_MIN, pm.MEMBRANE_MAX + 1, count)
    mode = rng.integers(0, 2, count)
    period = rng.integers(0, 256, count)
    v_next, r_next, spike = pm.neuron_update_vector(v, r, c, decay, threshold, mode, period)
    for i in range(0, count, 7):
        profile = Profile(int(decay[i]), int(threshold[i]), int(mode[i]), int(period[i]))
        expected = pm.neuron_update(int(v[i]), int(r[i]), int(c[i]), profile)
        assert (int(v_next[i]), int(r_next[i]), bool(spike[i])) == expected


def test_leak_rounding_exhaustive_small():
    # Half-up rounding of v * D / 4096, against exact rational arithmetic
    for v in range(-300, 301, 7):
        for decay in (0, 1, 1024, 2048, 2049, 4095):
            exact = Fraction(v * decay, 4096) + Fraction(1, 2)
            profile = Profile(decay, pm.MEMBRANE_MAX, 0, 0)
            membrane, _, _ = pm.neuron_update(v, 0, 0, profile)
            assert membrane == math.floor(exact)


# ============================================================================
# Formats
# ============================================================================
def test_pack_round_trip():
    for neuron, delay, weight, eol in [(0, 1, -128, 0), (2047, 16, 127, 1), (5, 9, -1, 1)]:
        assert pm.unpack_synapse(pm.pack_synapse(neuron, delay, weight, eol)) == (neuron, delay, weight, eol)
    assert pm.pack_synapse(3, 16, -1, 1) == (1 << 23) | (0xFF << 15) | (15 << 11) | 3
    assert pm.unpack_neuron(pm.pack_neuron(-5, 200, 9)) == (-5, 200, 9)
    profile = Profile(4095, -8388608, 1, 255)
    assert Profile.unpack(profile.pack()) == profile
    assert profile.pack() < (1 << 45)
    assert pm.event_beat(0xABC, 0x1234) == 0x12340ABC
    assert pm.unpack_spike_beat(pm.spike_beat(2047, 0xFFFF)) == (2047, 0xFFFF, 0)


# ============================================================================
# Saturation and dispatch order
# ============================================================================
def load(model, axon, base, entries):
    model.set_list(axon, base, entries)


def test_saturation_upper_rail():
    model = PbModel()
    load(model, 1, 100, [(9, 1, 127)] * 300)
    model.event(1, 0)
    assert model.ring_due(1, 9) == 32767


def test_saturation_lower_rail():
    model = PbModel()
    load(model, 1, 100, [(9, 1, -128)] * 300)
    model.event(1, 0)
    assert model.ring_due(1, 9) == -32768


def test_saturation_depends_on_dispatch_order():
    model_a = PbModel()
    model_b = PbModel()
    for model in (model_a, model_b):
        load(model, 1, 0, [(4, 2, 127)] * 300)
        load(model, 2, 1000, [(4, 2, -128)] * 10)
    model_a.event(1, 0)
    model_a.event(2, 0)
    model_b.event(2, 0)
    model_b.event(1, 0)

    # Clamped at 32767 first, then 10 * -128
    assert model_a.ring_due(2, 4) == 32767 - 1280

    # -1280 first, then +38100 clamps at 32767
    assert model_b.ring_due(2, 4) == 32767


def test_saturation_inside_one_list_is_sequential():
    model = PbModel()
    load(model, 3, 0, [(1, 1, 127)] * 300 + [(1, 1, -128)])
    model.event(3, 0)
    assert model.ring_due(1, 1) == 32767 - 128


def test_saturated_charge_through_neuron():
    model = PbModel()
    model.set_profile(0, Profile(4095, pm.MEMBRANE_MAX, 0, 0))
    load(model, 1, 0, [(0, 1, -128)] * 300)
    model.set_neuron(0, pm.MEMBRANE_MIN, 0, 0)
    model.event(1, 0)
    model.run_step()
    model.run_step()
    assert model.membrane[0] == pm.MEMBRANE_MIN


# ============================================================================
# Ring and delay 16
# ============================================================================
def test_slot_addressing():
    model = PbModel()
    model.set_step_value(0xFFFE)
    load(model, 7, 65534, [(10, delay, 1) for delay in range(1, 17)])
    model.event(7, 0xFFFE)
    for delay in range(1, 16):
        due = (0xFFFE + delay) & 0xFFFF
        assert model.ring_value(due % 16, 10) == 1
    assert model.ring_due((0xFFFE + 16) & 0xFFFF, 10) == 1
    # Held aside, so slot N mod 16 still reads zero before the phase
    assert model.ring_value(0xFFFE % 16, 10) == 0


def test_delay16_held_until_phase():
    model = PbModel()
    model.set_step_value(5)
    load(model, 1, 0, [(3, 16, 40)])
    load(model, 2, 10, [(3, 16, 2)])
    model.ring[5, 3] = 7
    model.set_profile(0, Profile(4096 - 1, pm.MEMBRANE_MAX, 0, 0))
    model.event(1, 5)
    assert model.ring_value(5, 3) == 7
    model.run_step()

    # The phase consumed 7 and left only the N+16 charge
    assert model.membrane[3] == 7
    assert model.ring_value(5, 3) == 40

    # Now due at N+15 of the new N, a delay-16 event tagged N-1 adds on top
    model.event(2, 5)
    assert model.ring_value(5, 3) == 42
    assert model.ring_due(21, 3) == 42


def test_delay16_against_delay1_same_slot():
    # Tag N-1 with delay 1 is due at N, tag N with delay 16 at N+16, one slot
    model = PbModel()
    model.set_step_value(20)
    load(model, 1, 0, [(8, 1, 100)])
    load(model, 2, 5, [(8, 16, -30)])
    model.set_profile(0, Profile(0, pm.MEMBRANE_MAX, 0, 0))
    model.event(1, 19)
    model.event(2, 20)
    assert model.ring_value(20 % 16, 8) == 100
    assert model.ring_due(36, 8) == -30
    model.run_step()
    assert model.membrane[8] == 100
    assert model.ring_value(20 % 16, 8) == -30


def test_delay16_saturation_order_across_phase():
    model = PbModel()
    model.set_step_value(0)
    load(model, 1, 0, [(2, 16, 127)] * 300)
    load(model, 2, 400, [(2, 16, -128)] * 3)
    model.event(1, 0)
    model.run_step()
    model.event(2, 0)
    assert model.ring_value(0, 2) == 32767 - 384


def test_ring_sum_equals_weights_without_saturation():
    rng = np.random.default_rng(5)
    model = PbModel()
    model.set_step_value(100)
    total = 0
    for axon in range(8):
        entries = [
            (int(rng.integers(0, 2048)), int(rng.integers(1, 17)), int(rng.integers(-128, 128))) for _ in range(50)
        ]
        load(model, axon, axon * 50, entries)
        total += sum(weight for _, _, weight in entries)
        model.event(axon, 100)
    assert int(model.ring.sum() + model.held.sum()) == total
    assert model.counters["retired"] == 400


# ============================================================================
# Window rules
# ============================================================================
def test_window_outcomes():
    model = PbModel()
    model.set_step_value(10)
    load(model, 1, 0, [(0, 1, 1)])
    assert model.event(1, 9).outcome == pm.ACCEPTED
    assert model.event(1, 10).outcome == pm.ACCEPTED
    assert model.event(1, 9).outcome == pm.LATE
    assert model.event(1, 11).outcome == pm.OUT_OF_WINDOW
    assert model.event(1, 8).outcome == pm.OUT_OF_WINDOW
    assert model.counters["accepted"] == 2
    assert model.counters["late"] == 1
    assert model.counters["out_of_window"] == 2
    assert model.errors == pm.ERROR_LATE | pm.ERROR_OUT_OF_WINDOW


def test_window_late_after_drain():
    model = PbModel()
    model.set_step_value(3)
    load(model, 1, 0, [(0, 1, 1)])
    assert model.event(1, 2, drain_done=True).outcome == pm.LATE
    assert model.counters["retired"] == 0


def test_window_resets_when_step_changes():
    model = PbModel()
    model.set_step_value(3)
    load(model, 1, 0, [(0, 2, 1)])
    model.event(1, 3)
    model.run_step()

    # Tag 3 is now N-1 and no tag 4 has been seen since N changed
    assert model.event(1, 3).outcome == pm.ACCEPTED
    assert model.event(1, 4).outcome == pm.ACCEPTED
    assert model.event(1, 3).outcome == pm.LATE

    # A STEP write also reopens the N-1 window
    model.write_step(4)
    assert model.event(1, 3).outcome == pm.ACCEPTED


def test_window_wraps():
    model = PbModel()
    model.set_step_value(0)
    load(model, 1, 0, [(0, 1, 1)])
    assert model.event(1, 0xFFFF).outcome == pm.ACCEPTED
    assert model.ring_due(0, 0) == 1
    assert model.event(1, 0xFFFE).outcome == pm.OUT_OF_WINDOW


def test_step_write_while_stepping():
    model = PbModel()
    model.write_step(77, stepping=True)
    assert model.step == 0
    assert model.errors == pm.ERROR_STEP_WRITE
    model.write_step(77)
    assert model.step == 77


def test_step_write_in_flight():
    model = PbModel()
    model.set_step_value(40)
    model.profiles[0] = Profile(0, 3, 0, 0)
    load(model, 1, 0, [(7, 16, 5)])
    model.event(1, 40)
    model.write_step(42, in_flight=True)
    assert model.step == 40
    assert model.errors == pm.ERROR_STEP_WRITE
    fired = [model.run_step() for _ in range(17)]
    assert [i for i, neurons in enumerate(fired) if neurons] == [16]
    assert model.spikes[16] == (56, [7])


# ============================================================================
# Lists
# ============================================================================
def test_list_length_zero():
    model = PbModel()
    model.set_axon(5, 100, 0)
    result = model.event(5, 0)
    assert result.outcome == pm.ACCEPTED and result.contributions == []
    assert model.counters["accepted"] == 1 and model.counters["retired"] == 0


def test_list_wraps_past_last_index():
    model = PbModel()
    load(model, 1, 65534, [(1, 1, 5), (2, 1, 6), (3, 1, 7), (4, 1, 8)])
    assert [int(model.synapse[i] & 0x7FF) for i in (65534, 65535, 0, 1)] == [1, 2, 3, 4]
    model.event(1, 0)
    assert [model.ring_due(1, n) for n in (1, 2, 3, 4)] == [5, 6, 7, 8]


def test_list_errors():
    model = PbModel()
    model.set_axon(1, 0, 3)
    for i in range(3):
        model.set_synapse(i, 1, 1, 1, eol=False)
    model.set_axon(2, 10, 3)
    model.set_synapse(10, 2, 1, 1, eol=True)
    model.set_synapse(11, 2, 1, 1, eol=False)
    model.set_synapse(12, 2, 1, 1, eol=True)
    assert model.event(1, 0).list_error
    assert model.event(2, 0).list_error
    assert model.counters["list_errors"] == 2
    assert model.ring_due(1, 1) == 3 and model.ring_due(1, 2) == 3
    assert model.errors & pm.ERROR_LIST_ERROR


# ============================================================================
# Steps, spikes, registers
# ============================================================================
def test_spikes_ascending_with_step_number():
    model = PbModel()
    model.set_step_value(0xFFFF)
    model.set_profile(0, QUIET)
    model.set_profile(1, Profile(4096 - 1, 10, 0, 0))
    for neuron in (2047, 3, 1024):
        model.set_neuron(neuron, 50, 0, 1)
    fired = model.run_step()
    assert fired == [3, 1024, 2047]
    assert model.spike_beats(0xFFFF, fired)[0] == 0xFFFF0003
    assert model.step == 0
    assert model.counters["spikes"] == 3 and model.counters["steps"] == 1


def test_profile_staging_and_pending():
    model = PbModel()
    value = Profile(100, -5, 1, 9).pack()
    model.write_profile_lo(3, value & 0xFFFFFFFF)
    model.write_profile_hi(4, value >> 32)
    assert model.profiles[4] == Profile(100, -5, 1, 9)
    assert model.read_register(pm.REG_PROFILE_BASE + 8 * 4) == value & 0xFFFFFFFF
    assert model.read_register(pm.REG_PROFILE_BASE + 8 * 4 + 4) == value >> 32

    model.write_profile_hi(5, 0, in_phase=True)
    assert model.profiles[5] == Profile()
    model.run_step()
    assert model.profiles[5] == Profile.unpack(value & 0xFFFFFFFF)


def test_ring_clear_rules():
    model = PbModel()
    model.ring[3, 3] = 9
    model.write_ctrl(pm.CTRL_ENABLE | pm.CTRL_RING_CLEAR)
    assert model.ring[3, 3] == 9 and model.errors == pm.ERROR_RING_CLEAR
    model.write_error(pm.ERROR_RING_CLEAR)
    model.write_ctrl(pm.CTRL_RING_CLEAR, ring_clear_allowed=False)
    assert model.ring[3, 3] == 9 and model.errors == pm.ERROR_RING_CLEAR
    model.write_ctrl(pm.CTRL_RING_CLEAR)
    assert model.ring[3, 3] == 0


def test_counter_wrap_and_clear():
    model = PbModel()
    model.counters["accepted"] = 0xFFFFFFFF
    model.set_axon(0, 0, 0)
    model.event(0, 0)
    assert model.counters["accepted"] == 0
    model.event(0, 5)
    model.write_ctrl(pm.CTRL_COUNTER_CLEAR)
    assert all(value == 0 for value in model.counters.values())
    assert model.errors == pm.ERROR_OUT_OF_WINDOW


def test_register_map():
    model = PbModel()
    assert model.read_register(pm.REG_ID) == pm.ID_VALUE
    assert model.read_register(pm.REG_ID + 3) == pm.ID_VALUE
    for offset in (0x018, 0x01C, 0x03C, 0x040, 0x0FC, 0x180, 0xFFC):
        assert not model.register_mapped(offset)
    for offset in (0x000, 0x014, 0x020, 0x038, 0x100, 0x17C):
        assert model.register_mapped(offset)


def test_apb_setup_in_reset():
    model = PbModel()
    assert not model.apb_error(pm.REG_ID)
    assert model.apb_error(0x03C)
    for offset in (pm.REG_ID, pm.REG_STATUS, pm.REG_STEP, pm.REG_PROFILE_BASE + 4):
        assert model.apb_error(offset, setup_seen=False)
        assert model.read_register(offset, setup_seen=False) == 0
    assert model.read_register(pm.REG_ID) == pm.ID_VALUE


def test_reset_keeps_tables():
    model = PbModel()
    model.set_list(1, 0, [(1, 1, 1)])
    model.set_neuron(1, 5, 1, 2)
    model.event(1, 0)
    model.write_step(9)
    model.reset()
    assert model.step == 0 and model.ring_due(1, 1) == 0
    assert model.neuron_word(1) == pm.pack_neuron(5, 1, 2)
    assert model.axon[1] == pm.pack_axon(0, 1)


# ============================================================================
# Table port
# ============================================================================
def test_table_port_regions():
    model = PbModel()
    assert model.table_write_beat(0x00004, {0x4: 0xFF, 0x5: 0xFF, 0x6: 0xFF, 0x7: 0xFF}) == pm.RESP_OKAY
    assert model.axon[1] == 0x0FFFFFFF
    assert model.table_write_beat(0x20000, {0x20000: 1}) == pm.RESP_SLVERR
    assert model.table_write_beat(0x04000, {0x04000: 1}) == pm.RESP_DECERR
    assert model.table_read_beat(0x90000, [0x90000])[0] == pm.RESP_DECERR
    model.set_neuron(2, -1, 3, 15)
    _, data = model.table_read_beat(0x10010, list(range(0x10010, 0x10018)))
    assert bytes(data.values()) == pm.pack_neuron(-1, 3, 15).to_bytes(8, "little")
    model.ring[1, 5] = -2
    _, data = model.table_read_beat(0x20000 + 2 * (2048 + 5), [0x20000 + 2 * (2048 + 5), 0x20000 + 2 * (2048 + 5) + 1])
    assert list(data.values()) == [0xFE, 0xFF]


def test_burst_addresses():
    assert pm.burst_addresses(0x1C, 4, 2, pm.BURST_WRAP) == [0x1C, 0x10, 0x14, 0x18]
    assert pm.burst_addresses(0x1E, 4, 2, pm.BURST_WRAP) is None
    assert pm.burst_addresses(0x10, 3, 2, pm.BURST_WRAP) is None
    assert pm.burst_addresses(0x3, 3, 2, pm.BURST_INCR) == [0x3, 0x4, 0x8]
    assert pm.burst_addresses(0x8, 2, 3, pm.BURST_FIXED) == [0x8, 0x8]
    assert pm.burst_addresses(0x8, 2, 4, pm.BURST_INCR) is None
    assert pm.burst_addresses(0x8, 2, 2, 3) is None


def test_step_corner_counts():
    model = PbModel()
    model.set_profile(0, QUIET)
    model.set_profile(1, Profile(4095, 100, 0, 3))
    model.set_profile(2, Profile(4095, pm.MEMBRANE_MAX, 0, 0))
    model.set_neuron(1, 5000, 2, 1)
    model.set_neuron(2, pm.MEMBRANE_MAX, 0, 2)
    model.set_neuron(3, pm.MEMBRANE_MIN, 0, 2)
    model.ring[0, 2] = 32767
    model.ring[0, 3] = -32768
    model.run_step()
    assert model.last_step == {
        "refractory_crossings": 1,
        "membrane_saturates_high": 1,
        "membrane_saturates_low": 1,
    }
