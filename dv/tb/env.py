# ============================================================================
# env.py : pb_core testbench, drivers, monitor and scoreboard
# ============================================================================

import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster, AxiResp, AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

import dv.model.pb_model as pm
from dv.model.pb_model import PbModel
from dv.tb.barrier import Barrier
from dv.tb.coverage import (
    cover_corner,
    cover_error,
    cover_error_flags,
    cover_register,
    cover_status,
    cover_traffic,
    export,
)
from dv.tb.regs import FIELDS, RegisterMap

CLOCK_NS = 2.5
SWEEP_LIMIT_CYCLES = 200
SWEEP_START_CYCLES = 8

# A write shows in STATUS, ERROR and the counters to a read set up this late
WRITE_EFFECT_CYCLES = 8
IDLE_LIMIT_CYCLES = 200000

SPEC_OFFSETS = {
    "ID": pm.REG_ID,
    "CTRL": pm.REG_CTRL,
    "STATUS": pm.REG_STATUS,
    "ERROR": pm.REG_ERROR,
    "STEP": pm.REG_STEP,
    "PHASE_CYCLES": pm.REG_PHASE_CYCLES,
    **{f"CNT_{name.upper()}": offset for name, offset in pm.COUNTER_OFFSETS.items()},
}

# Outputs that must be low while rst_n is low
QUIET_IN_RESET = (
    "s_axis_evt_tready",
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_arready",
    "s_apb_pready",
    "m_axis_spk_tvalid",
    "s_axi_bvalid",
    "s_axi_rvalid",
    "step_done",
)

# Readies that are low in the first cycle after reset, since each is a flop
# that the first edge out of reset sets
READY_FLOPS = ("s_axis_evt_tready", "s_axi_awready", "s_axi_wready", "s_axi_arready", "s_apb_pready")


def pauses(rng, probability, longest=8):
    """Pause pattern for a driver: idle runs of 1 to longest cycles."""
    while True:
        if rng.random() < probability:
            for _ in range(rng.randint(1, longest)):
                yield True
        else:
            yield False


class PbEnv:
    def __init__(self, dut, seed=None):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.random = random.Random(self.seed)
        self.log = dut._log
        self.model = PbModel()
        self.regs = RegisterMap()

        self.cycle = 0
        self.in_reset = True
        self.first_cycle_after_reset = False
        self.failures = []

        # Scoreboard state
        self.drain_done = False
        self.stepping = False
        self.accepted = []
        self.queued_tags = deque()
        self.outcomes = {pm.ACCEPTED: 0, pm.LATE: 0, pm.OUT_OF_WINDOW: 0}
        self.spikes_this_step = []
        self.step_log = []
        self.steps_completed = 0
        self.step_done_level = 0
        self.step_request_cycle = None
        self.last_neuron_slot = None

        dut.rst_n.value = 0
        dut.step_req.value = 0
        self.clock = Clock(dut.clk, CLOCK_NS, unit="ns")
        self.clock.start()

        reset = dict(reset=dut.rst_n, reset_active_level=False)
        self.events = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_evt"), dut.clk, **reset)
        self.spikes = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_spk"), dut.clk, **reset)
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, **reset)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk, seednum=self.seed)
        self.apb.return_int = True
        self.apb_gaps = 0.0
        self.last_write_cycle = -WRITE_EFFECT_CYCLES
        self.step_write_first_cycle = None

        # The drivers log every transfer at INFO, which slows long runs
        for driver_log in (self.events.log, self.spikes.log, self.axi.write_if.log, self.axi.read_if.log, self.apb.log):
            driver_log.setLevel(logging.WARNING)
        self.barrier = Barrier(self)

        cocotb.start_soon(self._monitor())

    # ========================================================================
    # Failures
    # ========================================================================
    def fail(self, message):
        if len(self.failures) < 50:
            self.log.error("cycle %d: %s", self.cycle, message)
        self.failures.append(message)

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    async def finish(self):
        export(self.log)
        if self.failures:
            for cycle, axon, tag, outcome in self.accepted[-24:]:
                self.log.info("accepted at cycle %d: axon %d tag %#06x, model %s", cycle, axon, tag, outcome)
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"

    # ========================================================================
    # Reset and backpressure
    # ========================================================================
    async def reset(self, cycles=5, wait_sweep=True):
        """Assert and release rst_n between clock edges."""
        if not self.in_reset:
            await Timer(self.random.choice([0.5, 1.0, 1.75]), unit="ns")
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.model.reset()
        self.drain_done = False
        self.stepping = False
        self.spikes_this_step = []
        self.spikes.clear()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

        # Release half a cycle from the edge, so no sampled value races it
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.first_cycle_after_reset = True
        self.in_reset = False
        if wait_sweep:
            await self.wait_sweep()

    async def wait_sweep(self):
        """Wait for STATUS.SWEEP_BUSY to be seen set and then clear."""
        sweep = self.regs.field("STATUS", "SWEEP_BUSY")
        start = self.cycle
        status = await self.read_reg("STATUS")
        while not status & sweep:
            if self.cycle - start > SWEEP_START_CYCLES:
                self.fail(f"STATUS {status:#x} shows no sweep {self.cycle - start} cycles after it started")
                return
            status = await self.read_reg("STATUS")
        while status & sweep:
            if self.cycle - start > SWEEP_LIMIT_CYCLES:
                self.fail(f"ring sweep still busy after {self.cycle - start} cycles")
                return
            status = await self.read_reg("STATUS")

    def backpressure(self, events=0.0, spikes=0.0, axi=0.0, apb=0.0):
        """Random stalls on every port, drawn from the env seed."""
        rng = random.Random(self.random.random())
        self.events.set_pause_generator(pauses(rng, events) if events else None)
        self.spikes.set_pause_generator(pauses(rng, spikes, 16) if spikes else None)
        channels = [
            self.axi.write_if.aw_channel,
            self.axi.write_if.w_channel,
            self.axi.write_if.b_channel,
            self.axi.read_if.ar_channel,
            self.axi.read_if.r_channel,
        ]
        for channel in channels:
            channel.set_pause_generator(pauses(rng, axi) if axi else None)
        self.apb_gaps = apb
        if spikes:
            cover_traffic("egress_backpressure")

    # ========================================================================
    # Port monitor
    # ========================================================================
    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                if self.cycle < 2:
                    continue
                for name in QUIET_IN_RESET:
                    if str(getattr(dut, name).value) != "0":
                        self.fail(f"{name} is {getattr(dut, name).value} during reset")
                continue

            if self.first_cycle_after_reset:
                for name in READY_FLOPS:
                    if str(getattr(dut, name).value) != "0":
                        self.fail(f"{name} is {getattr(dut, name).value} in the first cycle after reset")
            self.first_cycle_after_reset = False

            if int(dut.m_axis_spk_tvalid.value) and int(dut.m_axis_spk_tready.value):
                self._spike(int(dut.m_axis_spk_tdata.value))

            done = int(dut.step_done.value)
            if done and not self.step_done_level:
                self._step_complete()
            self.step_done_level = done

            if int(dut.s_axis_evt_tvalid.value) and int(dut.s_axis_evt_tready.value):
                self._event(int(dut.s_axis_evt_tdata.value))

    def _spike(self, beat):
        neuron, step, reserved = pm.unpack_spike_beat(beat)
        self.check(reserved == 0, f"spike beat {beat:#010x} has reserved bits set")
        self.spikes_this_step.append((neuron, step))

    def _event(self, beat):
        axon = beat & 0xFFF
        tag = beat >> 16

        # A beat that was on the port when reset came is lost, so skip it
        while self.queued_tags and self.queued_tags.popleft() != tag:
            pass
        result = self.model.event(axon, tag, drain_done=self.drain_done)
        self.outcomes[result.outcome] += 1
        self.accepted.append((self.cycle, axon, tag, result.outcome))
        if result.outcome == pm.LATE:
            cover_error("late")
        elif result.outcome == pm.OUT_OF_WINDOW:
            cover_error("out_of_window")
            return
        else:
            self._cover_contributions(axon, tag, result)

    def _cover_contributions(self, axon, tag, result):
        base, length = pm.unpack_axon(int(self.model.axon[axon]))
        if length == 0:
            cover_error("list_length_zero")
        elif base + length > pm.NUM_SYNAPSES:
            cover_error("list_wraps")
        if result.list_error:
            words = [int(self.model.synapse[(base + i) % pm.NUM_SYNAPSES]) for i in range(length)]
            if not words[-1] >> 23 & 1:
                cover_error("eol_missing")
            if any(word >> 23 & 1 for word in words[:-1]):
                cover_error("eol_early")
        if self.stepping and tag == self.model.step:
            cover_corner("tag_n_during_step")
        for contribution in result.contributions:
            key = (contribution.neuron, contribution.due)
            if key == self.last_neuron_slot:
                cover_corner("back_to_back_one_neuron")
            self.last_neuron_slot = key
            if self.stepping and contribution.delay == 16 and tag == self.model.step:
                cover_corner("delay16_onto_cleared_slot")
        for name in ("charge_saturates_high", "charge_saturates_low"):
            if self.model.saturations.get(name):
                cover_corner(name)

    # ========================================================================
    # Steps
    # ========================================================================
    def step_requested(self):
        self.stepping = True
        self.step_request_cycle = self.cycle

    def step_released(self):
        self.stepping = False

    def _step_complete(self):
        step = self.model.step
        fired = self.model.run_step()
        expected = [(neuron, step) for neuron in fired]
        observed = self.spikes_this_step
        self.spikes_this_step = []
        self.spikes.clear()
        self.drain_done = False
        self.steps_completed += 1
        self.step_log.append((step, len(expected), self.cycle - (self.step_request_cycle or self.cycle)))

        cover_traffic("step_with_spikes" if expected else "quiet_step")
        for name, count in self.model.last_step.items():
            if count:
                cover_corner("threshold_in_refractory" if name == "refractory_crossings" else name)

        if observed != expected:
            first = next(
                (i for i, pair in enumerate(zip(observed, expected)) if pair[0] != pair[1]),
                min(len(observed), len(expected)),
            )
            self.fail(
                f"step {step}: {len(observed)} spikes seen, {len(expected)} expected; first difference at "
                f"beat {first}: seen {observed[first:first + 3]}, expected {expected[first:first + 3]}"
            )

    def mark_drain_done(self):
        """From now on, events tagged N-1 are late by the drain rule."""
        self.drain_done = True

    # ========================================================================
    # Events
    # ========================================================================
    def send_events(self, events):
        for axon, tag in events:
            beat = pm.event_beat(axon, tag)
            self.events.send_nowait(AxiStreamFrame(beat.to_bytes(4, "little")))
            self.queued_tags.append(tag & pm.STEP_MASK)

    def previous_tag_queued(self):
        """Whether an event tagged N-1 still waits in the event source."""
        return (self.model.step - 1) & pm.STEP_MASK in self.queued_tags

    async def wait_events_sent(self):
        await self.events.wait()

    # ========================================================================
    # Registers
    # ========================================================================
    async def _apb_gap(self):
        if self.apb_gaps and self.random.random() < self.apb_gaps:
            for _ in range(self.random.randint(1, 6)):
                await RisingEdge(self.dut.clk)

    async def read_reg(self, name):
        await self._apb_gap()
        if name in ("STATUS", "ERROR") or name.startswith("CNT_"):
            while self.cycle - self.last_write_cycle < WRITE_EFFECT_CYCLES:
                await RisingEdge(self.dut.clk)
        value = await self.apb.read(self.regs.offset(name))
        cover_register(name)
        if name == "STATUS":
            cover_status(value, {field: self.regs.field("STATUS", field) for field in FIELDS["STATUS"]})
        elif name == "ERROR":
            cover_error_flags(value, {field: self.regs.field("ERROR", field) for field in FIELDS["ERROR"]})
        return value

    async def write_reg(self, name, value):
        await self._apb_gap()
        await self.apb.write(self.regs.offset(name), value)
        self.last_write_cycle = self.cycle

    async def read_offset(self, offset, error=False):
        return await self.apb.read(offset, error_expected=error)

    async def write_offset(self, offset, value, error=False):
        await self.apb.write(offset, value, error_expected=error)
        self.last_write_cycle = self.cycle

    def expected_reg(self, name):
        return self.model.read_register(SPEC_OFFSETS[name])

    async def check_reg(self, name):
        value = await self.read_reg(name)
        expected = self.expected_reg(name)
        self.check(value == expected, f"{name} reads {value:#x}, model {expected:#x}")
        return value

    async def check_counters(self):
        for name in ("CNT_ACCEPTED", "CNT_LATE", "CNT_OUT_OF_WINDOW", "CNT_RETIRED", "CNT_SPIKES", "CNT_STEPS"):
            await self.check_reg(name)
        await self.check_reg("CNT_LIST_ERRORS")
        await self.check_reg("ERROR")
        await self.check_reg("STEP")

    def _ctrl_bits(self, enable, ring_clear=False, counter_clear=False):
        value = self.regs.field("CTRL", "ENABLE") if enable else 0
        spec = pm.CTRL_ENABLE if enable else 0
        if ring_clear:
            value |= self.regs.field("CTRL", "RING_CLEAR")
            spec |= pm.CTRL_RING_CLEAR
            cover_register("CTRL.RING_CLEAR")
        if counter_clear:
            value |= self.regs.field("CTRL", "COUNTER_CLEAR")
            spec |= pm.CTRL_COUNTER_CLEAR
            cover_register("CTRL.COUNTER_CLEAR")
        return value, spec

    async def write_ctrl(self, enable, ring_clear=False, counter_clear=False, ring_clear_allowed=True):
        value, spec = self._ctrl_bits(enable, ring_clear, counter_clear)
        await self.write_reg("CTRL", value)
        self.model.write_ctrl(spec, ring_clear_allowed)
        cover_register("CTRL.ENABLE")
        if ring_clear and not (ring_clear_allowed and not enable):
            cover_error("ring_clear_refused")

    async def enable(self, on=True):
        await self.write_ctrl(on)

    async def write_step(self, value, stepping=False, in_flight=False):
        """STEP write. The caller states whether a step is in progress and
        whether traffic is in flight, and must have arranged either case for
        certain. A beat accepted in the cycle after the access phase makes
        the write refused in any case."""
        applied = cocotb.start_soon(self._second_cycle_after_step_write())
        await self.write_reg("STEP", value)
        beat_in_first_cycle = await applied
        in_flight = in_flight or beat_in_first_cycle
        self.model.write_step(value, stepping, in_flight)
        if stepping:
            cover_error("step_write_while_stepping")
        if in_flight and not stepping:
            cover_error("step_write_in_flight")
        return not (stepping or in_flight)

    async def _second_cycle_after_step_write(self):
        # N moves in the second cycle after the access phase. The monitor has
        # classified the beats of the first cycle by the falling edge after it,
        # so a beat stamped with the current cycle was accepted in that cycle.
        dut = self.dut
        step_word = self.regs.offset("STEP") >> 2
        while True:
            await RisingEdge(dut.clk)
            try:
                access = int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) and int(dut.s_apb_pready.value)
                access = access and int(dut.s_apb_pwrite.value) and (int(dut.s_apb_paddr.value) >> 2) == step_word
            except ValueError:
                access = False
            if access:
                break
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.step_write_first_cycle = self.cycle
        return bool(self.accepted) and self.accepted[-1][0] == self.cycle

    async def clear_errors(self, mask=0x3F):
        """W1C of ERROR, mask given in the specification's bit order."""
        value = 0
        for index, name in enumerate(FIELDS["ERROR"]):
            if mask >> index & 1:
                value |= self.regs.field("ERROR", name)
        await self.write_reg("ERROR", value)
        self.model.write_error(mask)

    async def write_profile(self, index, profile, in_phase=False):
        word = profile.pack()
        await self.write_reg_offset(self.regs.profile_lo_offsets[index], word & 0xFFFFFFFF)
        self.model.write_profile_lo(index, word & 0xFFFFFFFF)
        await self.write_reg_offset(self.regs.profile_hi_offsets[index], word >> 32)
        self.model.write_profile_hi(index, word >> 32, in_phase)
        cover_register("PROFILE_LO")
        cover_register("PROFILE_HI")
        if in_phase:
            cover_traffic("profile_commit_pending")

    async def write_reg_offset(self, offset, value):
        await self._apb_gap()
        await self.apb.write(offset, value)
        self.last_write_cycle = self.cycle

    async def check_profiles(self):
        for index in range(pm.NUM_PROFILES):
            word = self.model.profiles[index].pack()
            low = await self.apb.read(self.regs.profile_lo_offsets[index])
            high = await self.apb.read(self.regs.profile_hi_offsets[index])
            self.check(
                (high << 32 | low) == word,
                f"profile {index} reads {high << 32 | low:#x}, model {word:#x}",
            )

    async def wait_idle(self, limit=IDLE_LIMIT_CYCLES):
        """Wait until every event is sent and STATUS.IDLE is set."""
        await self.events.wait()
        idle = self.regs.field("STATUS", "IDLE")
        start = self.cycle
        while not (await self.read_reg("STATUS")) & idle:
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS.IDLE not set within {limit} cycles")

    async def wait_status(self, field, level=True, limit=IDLE_LIMIT_CYCLES):
        mask = self.regs.field("STATUS", field)
        start = self.cycle
        while bool((await self.read_reg("STATUS")) & mask) != level:
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS.{field} not {int(level)} within {limit} cycles")
        return self.cycle

    # ========================================================================
    # Tables through AXI4
    # ========================================================================
    async def axi_write(self, address, data, expect=AxiResp.OKAY):
        result = await self.axi.write(address, data)
        self.check(result.resp == expect, f"AXI write at {address:#07x} answered {result.resp!r}, expected {expect!r}")

    async def axi_read(self, address, length, expect=AxiResp.OKAY):
        result = await self.axi.read(address, length)
        self.check(result.resp == expect, f"AXI read at {address:#07x} answered {result.resp!r}, expected {expect!r}")
        return result.data

    async def _write_runs(self, base_address, slot_bytes, words):
        """Write {index: word} as bursts over runs of consecutive indices."""
        indices = sorted(words)
        start = 0
        while start < len(indices):
            end = start
            while end + 1 < len(indices) and indices[end + 1] == indices[end] + 1:
                end += 1
            run = indices[start : end + 1]
            data = b"".join(words[i].to_bytes(slot_bytes, "little") for i in run)
            await self.axi_write(base_address + slot_bytes * run[0], data)
            start = end + 1

    async def load_lists(self, lists):
        """lists maps axon to (base, entries); entries are (neuron, delay,
        weight) or (neuron, delay, weight, eol) where the eol bit is forced."""
        synapses = {}
        axons = {}
        for axon, (base, entries) in lists.items():
            axons[axon] = pm.pack_axon(base, len(entries))
            for i, entry in enumerate(entries):
                eol = entry[3] if len(entry) > 3 else i == len(entries) - 1
                synapses[(base + i) % pm.NUM_SYNAPSES] = pm.pack_synapse(entry[0], entry[1], entry[2], eol)
            if entries:
                cover_traffic(f"list_alignment_{base % 4}")
            if len(entries) == 4095:
                cover_traffic("list_length_max")
        await self._write_runs(self.regs.table_bases["SYN"], 4, synapses)
        await self._write_runs(self.regs.table_bases["AXON"], 4, axons)
        for index, word in synapses.items():
            self.model.synapse[index] = word
        for axon, word in axons.items():
            self.model.axon[axon] = word

    async def load_neurons(self, states):
        """states maps neuron to (membrane, refractory, profile)."""
        words = {neuron: pm.pack_neuron(*state) for neuron, state in states.items()}
        await self._write_runs(self.regs.table_bases["NEURON"], 8, words)
        for neuron, state in states.items():
            self.model.set_neuron(neuron, *state)

    async def load_profiles(self, profiles):
        for index, profile in profiles.items():
            await self.write_profile(index, profile)

    async def check_neurons(self, neurons=None):
        """Compare every neuron state from the lowest to the highest given."""
        neurons = sorted(neurons) if neurons is not None else list(range(pm.NUM_NEURONS))
        if not neurons:
            return
        first, last = neurons[0], neurons[-1]
        data = await self.axi_read(self.regs.table_bases["NEURON"] + 8 * first, 8 * (last - first + 1))
        bad = 0
        for neuron in range(first, last + 1):
            word = int.from_bytes(data[8 * (neuron - first) : 8 * (neuron - first + 1)], "little")
            expected = self.model.neuron_word(neuron)
            if word != expected:
                bad += 1
                if bad <= 8:
                    seen = pm.unpack_neuron(word & ((1 << 36) - 1))
                    self.fail(
                        f"neuron {neuron}: state {word:#x} {seen}, model {expected:#x} {pm.unpack_neuron(expected)}"
                    )
        if bad > 8:
            self.fail(f"{bad} neuron states differ from the model")

    async def check_ring(self, slots=range(pm.NUM_SLOTS), neurons=None):
        """Compare every slot value from the lowest to the highest neuron given."""
        neurons = sorted(neurons) if neurons is not None else list(range(pm.NUM_NEURONS))
        if not neurons:
            return
        first, last = neurons[0], neurons[-1]
        bad = 0
        for slot in slots:
            address = self.regs.table_bases["RING"] + 2 * (pm.NUM_NEURONS * slot + first)
            data = await self.axi_read(address, 2 * (last - first + 1))
            for neuron in range(first, last + 1):
                offset = 2 * (neuron - first)
                value = pm.to_signed(int.from_bytes(data[offset : offset + 2], "little"), 16)
                expected = self.model.ring_value(slot, neuron)
                if value != expected:
                    bad += 1
                    if bad <= 8:
                        self.fail(f"ring slot {slot} neuron {neuron}: {value}, model {expected}")
        if bad > 8:
            self.fail(f"{bad} ring values differ from the model")

    async def check_all(self, neurons=None, ring_neurons=None, slots=range(pm.NUM_SLOTS)):
        await self.wait_idle()
        await self.check_counters()
        await self.check_neurons(neurons)
        await self.check_ring(slots=slots, neurons=ring_neurons if ring_neurons is not None else neurons)

    # ========================================================================
    # Start-up
    # ========================================================================
    async def start(self, profiles=None, enable=True):
        await self.reset()
        await self.check_reg("ID")
        if profiles:
            await self.load_profiles(profiles)
        if enable:
            await self.enable()


async def wait_cycles(env, count):
    for _ in range(count):
        await RisingEdge(env.dut.clk)

