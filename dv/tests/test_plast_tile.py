# ============================================================================
# test_plast_tile.py : learning in a tile of both engines
# ============================================================================

import logging
import random
from collections import deque
from dataclasses import dataclass
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster, AxiResp

import dv.model.pb_model as pm
import dv.model.pb_plast_model as plm
from dv.model.pb_model import PbModel, Profile
from dv.model.pb_plast_model import PlastModel, Rule
from dv.tb import plast_regs
from dv.tb.ports import ApbPort, level, now_cycle
from dv.tb.regs import RegisterMap

ROOT = Path(__file__).resolve().parents[2]
CLOCK_NS = 2.5
RESET_CYCLES = 8

CORE_REGS = RegisterMap()
SYN_ADDR = CORE_REGS.table_bases["SYN"]

# A write shows in STATUS, ERROR and the counters to a read set up this late
WRITE_EFFECT_CYCLES = 8

STEP_LIMIT_CYCLES = 60000
IDLE_LIMIT_CYCLES = 60000
CLEAR_LIMIT_CYCLES = 20000

# Tile contents
LEARNING_NEURONS = 40
DRIVERS = 10
QUIET_NEURONS = 64
PLASTIC_AXONS = 40
OTHER_AXONS = 12
FILLER_AXONS = 40
FILLER_LENGTH = 256
TRAILING_EVENTS = 3

QUIET = Profile(0, pm.MEMBRANE_MAX, 0, 0)
HOLDER = Profile(4095, pm.MEMBRANE_MAX, 0, 0)
RULE = Rule(dx=200, xi=60, dy=196, yi=72, de=3600, ap=120, am=100, lr_shift=11, wmin=-100, wmax=110)


# ============================================================================
# Host ports
# ============================================================================
class BusView:
    """A prefixed APB bus under the names that ApbPort drives."""

    def __init__(self, dut, prefix, reset):
        self.clk = dut.clk
        self.rst_n = reset
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "prdata", "pready", "pslverr"):
            setattr(self, f"s_apb_{name}", getattr(dut, f"{prefix}_{name}"))


class PrefixedApb(ApbPort):
    def __init__(self, dut, prefix, reset, address_bits, report):
        self.address_mask = (1 << address_bits) - 1
        super().__init__(BusView(dut, prefix, reset), report)

    def setup(self, write, address, data=0):
        super().setup(write, address, data)
        self.dut.s_apb_paddr.value = address & self.address_mask


# ============================================================================
# Stream drivers
# ============================================================================
@dataclass
class EventBeat:
    axon: int
    tag: int
    offered: int = None
    accepted: int = None
    trigger: object = None


class EventDriver:
    """Offers event beats on the neuron engine's ingress, one at a time."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = deque()
        self.current = None
        self.sent = []
        dut.s_axis_evt_tvalid.value = Immediate(0)
        dut.s_axis_evt_tdata.value = Immediate(0)

    def send(self, beats):
        self.queue.extend(beats)

    @property
    def idle(self):
        return self.current is None and not self.queue

    def accepted(self, cycle):
        self.current.accepted = cycle
        self.sent.append(self.current)
        self.current = None

    def drive(self, cycle):
        """Values for cycle + 1."""
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
            self.current.offered = cycle + 1
            self.dut.s_axis_evt_tdata.value = pm.event_beat(self.current.axon, self.current.tag)
        self.dut.s_axis_evt_tvalid.value = int(self.current is not None)


def pauses(rng, probability, longest):
    while True:
        if rng.random() < probability:
            for _ in range(rng.randint(1, longest)):
                yield 0
        else:
            yield 1


# ============================================================================
# Step records
# ============================================================================
@dataclass
class TileStep:
    step: int
    raised: int = None
    core_done: int = None
    plast_done: int = None
    taken: int = None
    result: object = None
    held: bool = False
    updates: int = 0
    first_ar: int = None
    last_b: int = None

    @property
    def cycles(self):
        if self.raised is None or self.core_done is None or self.plast_done is None:
            return None
        return max(self.core_done, self.plast_done) - self.raised

    @property
    def update_cycles(self):
        if self.first_ar is None or self.last_b is None:
            return None
        return self.last_b - self.first_ar


class Flight:
    """One engine update on its way through the table port."""

    __slots__ = ("update", "record", "write_value")

    def __init__(self, update, record):
        self.update = update
        self.record = record
        self.write_value = None


# ============================================================================
# Tile environment
# ============================================================================
class TileEnv:
    def __init__(self, dut):
        self.dut = dut
        self.random = random.Random(cocotb.RANDOM_SEED)
        self.log = dut._log
        self.failures = []
        self.cycle = now_cycle()

        for name in ("core_rst_n", "plast_rst_n", "plast_axi_rst_n"):
            getattr(dut, name).value = Immediate(0)
        dut.step_req.value = Immediate(0)
        dut.host_axi_select.value = Immediate(1)
        dut.m_axis_spk_tready.value = Immediate(0)
        self.plast_low = True
        self.plast_release = None

        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "host_axi"), dut.clk, reset=dut.core_rst_n,
                             reset_active_level=False)
        for driver_log in (self.axi.write_if.log, self.axi.read_if.log):
            driver_log.setLevel(logging.WARNING)
        self.core_apb = PrefixedApb(dut, "core_apb", dut.core_rst_n, 12, self.fail)
        self.plast_apb = PrefixedApb(dut, "plast_apb", dut.plast_rst_n, 20, self.fail)
        self.last_plast_write = -WRITE_EFFECT_CYCLES
        self.last_core_write = -WRITE_EFFECT_CYCLES

        self.core = PbModel()
        self.initial_slots = {}
        self.plast = PlastModel(slot_default=lambda address: self.initial_slots.get(address, 0))

        # Streams
        self.events = EventDriver(dut)
        self.spike_ready = pauses(random.Random(self.random.random()), 0.3, 6)
        self.evt_waiting = False
        self.spk_waiting = False
        self.core_spikes = []
        self.fired = {}
        self.driven = {}

        # Steps
        self.steps = []
        self.current = None
        self.core_done_level = 0
        self.plast_done_level = 0
        self.core_done_event = Event()
        self.plast_done_event = Event()
        self.core_fall_event = Event()
        self.plast_fall_event = Event()
        self.request_watch = None

        # Engine updates through the table port
        self.pending_ar = deque()
        self.pending_r = deque()
        self.pending_aw = deque()
        self.pending_w = deque()
        self.pending_b = deque()

        cocotb.start_soon(self._edges())

    # ========================================================================
    # Failures
    # ========================================================================
    def fail(self, message):
        if len(self.failures) < 40:
            self.log.error("cycle %d: %s", self.cycle, message)
        self.failures.append(f"cycle {self.cycle}: {message}")

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    def finish(self):
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # ========================================================================
    # Reset
    # ========================================================================
    async def reset(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        for name in ("core_rst_n", "plast_rst_n", "plast_axi_rst_n"):
            getattr(dut, name).value = 0
        await self.wait_cycles(RESET_CYCLES)

        # Release half a cycle from the edge, so no sampled value races it
        await FallingEdge(dut.clk)
        for name in ("core_rst_n", "plast_rst_n", "plast_axi_rst_n"):
            getattr(dut, name).value = 1
        await self.wait_cycles(2)

    # ========================================================================
    # Edge loop
    # ========================================================================
    async def _edges(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle = now_cycle()
            self._edge(self.cycle)

    def _edge(self, cycle):
        dut = self.dut
        core_low = level(dut.core_rst_n) != 1
        plast_low = level(dut.plast_rst_n) != 1
        port_low = level(dut.plast_axi_rst_n) != 1
        if self.plast_low and not plast_low:
            self.plast_release = cycle
        self.plast_low = plast_low
        request = level(dut.step_req) == 1

        beat = self.events.current
        if beat is not None and beat.trigger is not None and beat.offered == cycle:
            beat.trigger(beat, cycle)
        if not core_low and not plast_low:
            self._broadcast(cycle)
        if not core_low:
            self._core_edge(cycle)
        if not plast_low:
            self._plast_edge(cycle, request)
        if not port_low and not core_low:
            self._port_edge(cycle)
        if request and self.current is not None and self.current.raised is None:
            self.current.raised = cycle

        self.events.drive(cycle)
        dut.m_axis_spk_tready.value = next(self.spike_ready)

    # ------------------------------------------------------------------------
    # Broadcast
    # ------------------------------------------------------------------------
    def _broadcast(self, cycle):
        """A beat first offered on a stream of the neuron engine is taken by
        its tap in that cycle, and no other beat is."""
        dut = self.dut
        awake = self.plast_release is not None and cycle > self.plast_release
        for kind, valid, ready, data, waiting in (
            ("pre", dut.s_axis_evt_tvalid, dut.s_axis_evt_tready, dut.s_axis_evt_tdata, "evt_waiting"),
            ("post", dut.m_axis_spk_tvalid, dut.m_axis_spk_tready, dut.m_axis_spk_tdata, "spk_waiting"),
        ):
            offered = level(valid) == 1
            first = offered and not getattr(self, waiting)
            beat = level(data) if offered else None
            tap_valid = level(getattr(dut, f"bcast_plast_{kind}_tvalid")) == 1
            tap_ready = level(getattr(dut, f"plast_bcast_{kind}_tready")) == 1
            tap_data = level(getattr(dut, f"bcast_plast_{kind}_tdata"))
            if awake:
                if first and not (tap_valid and tap_ready and tap_data == beat):
                    self.fail(f"{kind} beat {beat} first offered, tap valid {int(tap_valid)} ready {int(tap_ready)} "
                              f"data {tap_data}")
                elif not first and tap_valid:
                    self.fail(f"{kind} tap offered {tap_data} with no beat first offered")
            setattr(self, waiting, offered and level(ready) != 1)

    # ------------------------------------------------------------------------
    # Neuron engine
    # ------------------------------------------------------------------------
    def _core_edge(self, cycle):
        dut = self.dut
        if level(dut.m_axis_spk_tvalid) == 1 and level(dut.m_axis_spk_tready) == 1:
            beat = level(dut.m_axis_spk_tdata)
            if beat is None:
                self.fail("spike beat with unknown bits")
            else:
                neuron, step, reserved = pm.unpack_spike_beat(beat)
                self.check(reserved == 0, f"spike beat {beat:#010x} has reserved bits set")
                self.core_spikes.append((neuron, step))

        done = level(dut.core_step_done)
        if done is None:
            self.fail("core_step_done unknown")
            done = 0
        if done and not self.core_done_level:
            self._core_step_done(cycle)
        elif not done and self.core_done_level:
            self.core_fall_event.set()
        self.core_done_level = done

        if level(dut.s_axis_evt_tvalid) == 1 and level(dut.s_axis_evt_tready) == 1:
            beat = self.events.current
            if beat is None:
                self.fail("event accepted with none offered")
                return
            result = self.core.event(beat.axon, beat.tag)
            self.check(result.outcome == pm.ACCEPTED,
                       f"event axon {beat.axon} tag {beat.tag:#06x} is {result.outcome} at N = {self.core.step:#06x}")
            self.events.accepted(cycle)

    def _core_step_done(self, cycle):
        step = self.core.step
        fired = self.core.run_step()
        expected = [(neuron, step) for neuron in fired]
        observed, self.core_spikes = self.core_spikes, []
        if observed != expected:
            first = next((i for i, pair in enumerate(zip(observed, expected)) if pair[0] != pair[1]),
                         min(len(observed), len(expected)))
            self.fail(f"step {step:#06x}: {len(observed)} spikes seen, {len(expected)} expected, first difference "
                      f"at beat {first}: seen {observed[first:first + 3]}, model {expected[first:first + 3]}")
        self.fired[step] = fired
        if self.current is not None:
            self.current.core_done = cycle
        self.core_done_event.set()

    # ------------------------------------------------------------------------
    # Plasticity engine
    # ------------------------------------------------------------------------
    def _plast_edge(self, cycle, request):
        dut = self.dut
        done = level(dut.plast_step_done)
        if done is None:
            self.fail("plast_step_done unknown")
            done = 0
        if done and not self.plast_done_level:
            self._plast_step_done(cycle)
        elif not done and self.plast_done_level:
            self.plast_fall_event.set()
        self.plast_done_level = done

        for kind in ("pre", "post"):
            if level(getattr(dut, f"bcast_plast_{kind}_tvalid")) == 1 and \
                    level(getattr(dut, f"plast_bcast_{kind}_tready")) == 1:
                word = level(getattr(dut, f"bcast_plast_{kind}_tdata"))
                unit, tag = plm.unpack_pre_beat(word) if kind == "pre" else plm.unpack_post_beat(word)
                outcome = self.plast.beat(kind, unit, tag)
                self.check(outcome == plm.RECORDED,
                           f"{kind} beat unit {unit} tag {tag:#06x} is {outcome} at N = {self.plast.step:#06x}")

        if request and not done and not self.plast.closed and not self._apb_holds():
            self._request_taken(cycle)

    def _apb_holds(self):
        dut = self.dut
        if level(dut.plast_apb_psel) != 1:
            return False
        return plast_regs.holds_requests(level(dut.plast_apb_pwrite), level(dut.plast_apb_paddr) or 0)

    def _request_taken(self, cycle):
        result = self.plast.take_request()
        record = self.current
        if record is None:
            self.fail("engine took a request that the barrier never raised")
            return

        # The engine learns from exactly the tile's activity of step P
        previous = (result.step - 1) & pm.STEP_MASK
        for kind, seen, sent in (("axons", result.pre, self.driven.get(previous, ())),
                                 ("neurons", result.post, self.fired.get(previous, ()))):
            missing = sorted(set(sent) - set(seen))
            extra = sorted(set(seen) - set(sent))
            self.check(not missing and not extra, f"step {result.step:#06x}: engine activity of step {previous:#06x} "
                                                  f"lacks {kind} {missing}, has extra {kind} {extra}")
        record.taken = cycle
        record.result = result
        record.updates = len(result.updates)
        for update in result.updates:
            self.pending_ar.append(Flight(update, record))
        if self.request_watch is not None:
            self.request_watch(cycle)
            self.request_watch = None

    def _plast_step_done(self, cycle):
        if not self.plast.closed:
            self.fail("engine step_done rose with no request taken")
        self.plast.step_done()
        if self.current is not None:
            self.current.plast_done = cycle
        self.plast_done_event.set()

    # ------------------------------------------------------------------------
    # Engine transfers on the table port
    # ------------------------------------------------------------------------
    def _port_edge(self, cycle):
        dut = self.dut
        if level(dut.plast_arb_arvalid) == 1 and level(dut.arb_plast_arready) == 1:
            self._engine_ar(cycle, level(dut.plast_arb_araddr))
        if level(dut.arb_plast_rvalid) == 1 and level(dut.plast_arb_rready) == 1:
            self._engine_r(str(dut.core_arb_rdata.value), level(dut.core_arb_rresp))
        if level(dut.plast_arb_awvalid) == 1 and level(dut.arb_plast_awready) == 1:
            self._engine_aw(level(dut.plast_arb_awaddr))
        if level(dut.plast_arb_wvalid) == 1 and level(dut.arb_plast_wready) == 1:
            self._engine_w(level(dut.plast_arb_wdata), level(dut.plast_arb_wstrb))
        if level(dut.arb_plast_bvalid) == 1 and level(dut.plast_arb_bready) == 1:
            self._engine_b(cycle, level(dut.core_arb_bresp))

    def _engine_ar(self, cycle, address):
        if not self.pending_ar:
            self.fail(f"engine read of {address:#010x} with no update expected")
            return
        flight = self.pending_ar.popleft()
        update = flight.update
        self.check(address == update.address,
                   f"engine read of {address:#010x}, model update of index {update.index} at {update.address:#010x}")
        earlier = [entry for entry in (*self.pending_r, *self.pending_aw, *self.pending_w, *self.pending_b)
                   if entry.record is not flight.record]
        self.check(not earlier, f"first read of step {flight.record.step:#06x} left before {len(earlier)} "
                                "updates of an earlier step had their write response")
        if flight.record.first_ar is None:
            flight.record.first_ar = cycle
        self.pending_r.append(flight)

    def _engine_r(self, bits, resp):
        if not self.pending_r:
            self.fail("read data for the engine with no read outstanding")
            return
        flight = self.pending_r.popleft()
        update = flight.update
        self.check(resp == pm.RESP_OKAY, f"engine read of {update.address:#010x} answered {resp}")
        half = bits[:32] if update.address & 4 else bits[32:]
        if not set(half) <= {"0", "1"}:
            self.fail(f"engine read of {update.address:#010x} returned {half}")
            return
        slot = int(half, 2)
        expected = self.plast.slot(update.address)
        self.check(slot == expected, f"slot {update.address:#010x} read by the engine {slot:#010x}, "
                                     f"model {expected:#010x}")
        flight.write_value = self.plast.expected_write(update, expected)
        self.pending_aw.append(flight)
        self.pending_w.append(flight)

    def _engine_aw(self, address):
        if not self.pending_aw:
            self.fail(f"engine write address {address:#010x} with no update read")
            return
        flight = self.pending_aw.popleft()
        self.check(address == flight.update.address,
                   f"engine write of {address:#010x}, model update at {flight.update.address:#010x}")
        self.pending_b.append(flight)

    def _engine_w(self, data, strobe):
        if not self.pending_w:
            self.fail("engine write data with no update read")
            return
        flight = self.pending_w.popleft()
        update = flight.update
        upper = update.address & 4
        expected_data = flight.write_value << 32 if upper else flight.write_value
        expected_strobe = 0xF0 if upper else 0x0F
        self.check(data == expected_data and strobe == expected_strobe,
                   f"engine write of {update.address:#010x}: WDATA {data}, WSTRB {strobe}, model "
                   f"{expected_data:#018x} {expected_strobe:#04x}")

    def _engine_b(self, cycle, resp):
        if not self.pending_b:
            self.fail("write response for the engine with no write outstanding")
            return
        flight = self.pending_b.popleft()
        self.check(resp == pm.RESP_OKAY, f"engine write of {flight.update.address:#010x} answered {resp}")
        self.plast.apply_update(flight.update)
        flight.record.last_b = cycle

    @property
    def updates_pending(self):
        return sum(len(queue) for queue in (self.pending_ar, self.pending_r, self.pending_aw, self.pending_w,
                                            self.pending_b))

    # ========================================================================
    # Events and the shared barrier
    # ========================================================================
    def send_events(self, beats):
        for beat in beats:
            self.driven.setdefault(beat.tag, set()).add(beat.axon)
        self.events.send(beats)

    def raise_request(self, held=False):
        """step_req high from the next cycle, for both blocks."""
        self.check(not self.core_done_level and not self.plast_done_level,
                   "step_done still high before step_req rises")
        self.current = TileStep(self.plast.step, held=held)
        self.steps.append(self.current)
        for event in (self.core_done_event, self.plast_done_event, self.core_fall_event, self.plast_fall_event):
            event.clear()
        self.dut.step_req.value = 1
        return self.current

    async def wait_event(self, event, what, limit):
        start = self.cycle
        while not event.is_set():
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                raise AssertionError(f"{what} not seen within {limit} cycles")

    async def complete_step(self, limit=STEP_LIMIT_CYCLES):
        """Wait for both step_done, lower step_req and wait for both to fall."""
        await self.wait_event(self.core_done_event, "neuron engine step_done", limit)
        await self.wait_event(self.plast_done_event, "plasticity engine step_done", limit)
        self.dut.step_req.value = 0
        await self.wait_event(self.core_fall_event, "neuron engine step_done falling", 8)
        await self.wait_event(self.plast_fall_event, "plasticity engine step_done falling", 8)

    # ========================================================================
    # Table port owner
    # ========================================================================
    def select_host(self):
        self.check(not self.updates_pending, "table port taken from the engine with updates in flight")
        self.dut.host_axi_select.value = 1

    def select_engine(self):
        self.dut.host_axi_select.value = 0

    async def wait_writer_idle(self, record, limit=IDLE_LIMIT_CYCLES):
        """Every update of the step answered, then STATUS.WB_BUSY clear."""
        start = self.cycle
        while record.taken is None or self.updates_pending:
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                head = self.pending_ar[0].update if self.pending_ar else None
                raise AssertionError(f"{self.updates_pending} engine updates still pending after {limit} cycles, "
                                     f"next read expected {head}")
        while await self.plast_read("STATUS") & plast_regs.STATUS_WB_BUSY:
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS.WB_BUSY still set {limit} cycles on")

    # ========================================================================
    # Registers
    # ========================================================================
    async def core_read(self, name):
        if name in ("STATUS", "ERROR") or name.startswith("CNT_"):
            while self.cycle - self.last_core_write < WRITE_EFFECT_CYCLES:
                await RisingEdge(self.dut.clk)
        return await self.core_apb.read(CORE_REGS.offset(name))

    async def core_write(self, offset, value):
        await self.core_apb.write(offset, value)
        self.last_core_write = self.cycle

    async def plast_read(self, name, error=False):
        offset = plast_regs.REGISTERS[name]
        if name in ("STATUS", "ERROR") or name.startswith("CNT_"):
            while self.cycle - self.last_plast_write < WRITE_EFFECT_CYCLES:
                await RisingEdge(self.dut.clk)
        return await self.plast_apb.read(offset, error_expected=error)

    async def plast_write(self, name, value):
        await self.plast_apb.write(plast_regs.REGISTERS[name], value)
        self.last_plast_write = self.cycle
        self.plast.write_register(name, value)

    async def wait_core_status(self, name, wanted, limit=IDLE_LIMIT_CYCLES):
        mask = CORE_REGS.field("STATUS", name)
        start = self.cycle
        while bool(await self.core_read("STATUS") & mask) != wanted:
            if self.cycle - start > limit:
                raise AssertionError(f"neuron engine STATUS.{name} not {int(wanted)} within {limit} cycles")

    async def wait_events_taken(self, limit=IDLE_LIMIT_CYCLES):
        start = self.cycle
        while not self.events.idle:
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                raise AssertionError(f"events still waiting at the ingress after {limit} cycles")

    # ========================================================================
    # Table port accesses of the host
    # ========================================================================
    async def axi_write(self, address, data):
        result = await self.axi.write(address, data)
        self.check(result.resp == AxiResp.OKAY, f"table write at {address:#07x} answered {result.resp!r}")

    async def axi_read(self, address, length):
        result = await self.axi.read(address, length)
        self.check(result.resp == AxiResp.OKAY, f"table read at {address:#07x} answered {result.resp!r}")
        return result.data

    async def write_runs(self, base_address, slot_bytes, words):
        indices = sorted(words)
        start = 0
        while start < len(indices):
            end = start
            while end + 1 < len(indices) and indices[end + 1] == indices[end] + 1 and end - start < 255:
                end += 1
            run = indices[start : end + 1]
            data = b"".join(words[index].to_bytes(slot_bytes, "little") for index in run)
            await self.axi_write(base_address + slot_bytes * run[0], data)
            start = end + 1

    # ========================================================================
    # Engine tables through its windows
    # ========================================================================
    async def load_rows(self, rows):
        staged = None
        for k in sorted(rows):
            axon, neuron, elig = rows[k]
            if staged != (axon, neuron):
                await self.plast_apb.write(plast_regs.row_address(k), plast_regs.pack_row(axon, neuron))
                self.plast.window_write_row(axon, neuron)
                staged = (axon, neuron)
            await self.plast_apb.write(plast_regs.elig_address(k), elig & plast_regs.ELIG_MASK)
            self.plast.window_write_elig(k, elig)

    async def load_traces(self, x_values, y_values):
        for axon, value in sorted(x_values.items()):
            await self.plast_apb.write(plast_regs.x_address(axon), value)
            self.plast.set_x(axon, value)
        for neuron, value in sorted(y_values.items()):
            await self.plast_apb.write(plast_regs.y_address(neuron), value)
            self.plast.set_y(neuron, value)

    async def check_elig(self, count):
        bad = 0
        for k in range(count):
            value = plm.to_signed(await self.plast_apb.read(plast_regs.elig_address(k)), 16)
            expected = int(self.plast.elig[k])
            if value != expected:
                bad += 1
                if bad <= 8:
                    self.fail(f"row {k}: eligibility {value}, model {expected}")
        if bad > 8:
            self.fail(f"{bad} eligibilities differ from the model")

    async def check_rows(self, count):
        bad = 0
        for k in range(count):
            axon, neuron = plast_regs.unpack_row(await self.plast_apb.read(plast_regs.row_address(k)))
            elig = plm.to_signed(await self.plast_apb.read(plast_regs.elig_address(k)), 16)
            if (axon, neuron, elig) != self.plast.row(k):
                bad += 1
                if bad <= 8:
                    self.fail(f"row {k}: (a, n, e) reads {(axon, neuron, elig)}, model {self.plast.row(k)}")
        if bad > 8:
            self.fail(f"{bad} rows differ from the model")

    async def check_traces(self, axons, neurons):
        bad = 0
        for name, units, address, model in (("x", axons, plast_regs.x_address, self.plast.x),
                                            ("y", neurons, plast_regs.y_address, self.plast.y)):
            for unit in sorted(units):
                value = await self.plast_apb.read(address(unit))
                if value != int(model[unit]):
                    bad += 1
                    if bad <= 8:
                        self.fail(f"{name}[{unit}] reads {value}, model {int(model[unit])}")
        if bad > 8:
            self.fail(f"{bad} traces differ from the model")

    # ========================================================================
    # Weights
    # ========================================================================
    def slot_address(self, index):
        return plm.slot_address(SYN_ADDR, index)

    def sync_core_weights(self, indices):
        """The neuron engine's model takes the slots the engine's model wrote."""
        for index in indices:
            self.core.synapse[index] = self.plast.slot(self.slot_address(index)) & 0xFFFFFF

    async def check_weights(self, indices, margin):
        """Every plastic slot against the engine's model, and the slots around
        the window against the neuron engine's model."""
        low, high = min(indices) - margin, max(indices) + margin + 1
        data = await self.axi_read(self.slot_address(low), 4 * (high - low))
        plastic = set(indices)
        bad = 0
        for index in range(low, high):
            seen = int.from_bytes(data[4 * (index - low) : 4 * (index - low) + 4], "little")
            if index in plastic:
                expected, owner = self.plast.slot(self.slot_address(index)), "engine model"
            else:
                expected, owner = int(self.core.synapse[index]), "neuron engine model"
            if seen != expected:
                bad += 1
                if bad <= 8:
                    self.fail(f"synapse {index}: slot {seen:#08x} (weight {plm.weight_of(seen)}), {owner} "
                              f"{expected:#08x} (weight {plm.weight_of(expected)})")
        if bad > 8:
            self.fail(f"{bad} synapse slots differ")

    async def check_neurons(self):
        data = await self.axi_read(CORE_REGS.table_bases["NEURON"], 8 * pm.NUM_NEURONS)
        bad = 0
        for neuron in range(pm.NUM_NEURONS):
            word = int.from_bytes(data[8 * neuron : 8 * neuron + 8], "little")
            if word != self.core.neuron_word(neuron):
                bad += 1
                if bad <= 8:
                    self.fail(f"neuron {neuron}: state {pm.unpack_neuron(word & (1 << 36) - 1)}, "
                              f"model {pm.unpack_neuron(self.core.neuron_word(neuron))}")
        if bad > 8:
            self.fail(f"{bad} neuron states differ from the model")

    async def check_ring(self, neurons):
        first, last = min(neurons), max(neurons)
        bad = 0
        for slot in range(pm.NUM_SLOTS):
            address = CORE_REGS.table_bases["RING"] + 2 * (pm.NUM_NEURONS * slot + first)
            data = await self.axi_read(address, 2 * (last - first + 1))
            for neuron in neurons:
                offset = 2 * (neuron - first)
                value = pm.to_signed(int.from_bytes(data[offset : offset + 2], "little"), 16)
                expected = self.core.ring_value(slot, neuron)
                if value != expected:
                    bad += 1
                    if bad <= 8:
                        self.fail(f"ring slot {slot} neuron {neuron}: {value}, model {expected}")
        if bad > 8:
            self.fail(f"{bad} ring values differ from the model")


# ============================================================================
# Tile contents
# ============================================================================
def neuron_plan(rng):
    """Profiles and the neurons that learn, drive or only hold charge."""
    profiles = {index: QUIET for index in range(pm.NUM_PROFILES)}
    profiles[1] = HOLDER
    for index in range(2, 8):
        profiles[index] = Profile(rng.randint(3000, 4095), rng.randint(60, 240), rng.randint(0, 1),
                                  rng.randint(0, 2))
    for period in range(4):
        profiles[8 + period] = Profile(0, pm.MEMBRANE_MIN, 0, period + 1)

    chosen = rng.sample(range(pm.NUM_NEURONS), LEARNING_NEURONS + QUIET_NEURONS)
    learning = sorted(chosen[:LEARNING_NEURONS])
    holding = sorted(chosen[LEARNING_NEURONS:])
    states = {neuron: (0, 0, 0) for neuron in range(pm.NUM_NEURONS)}
    for position, neuron in enumerate(learning):
        if position < DRIVERS:
            states[neuron] = (0, rng.randint(0, 3), 8 + position % 4)
        else:
            states[neuron] = (rng.randint(-40, 120), rng.choice((0, 0, 1)), rng.randint(2, 7))
    for neuron in holding:
        states[neuron] = (rng.randint(-500, 500), 0, 1)
    return profiles, states, learning, holding


def synapse_plan(rng, learning, holding):
    """Plastic lists laid end to end with the window inside them, other lists
    before and after, and one long list shared by the filler axons."""
    axons = rng.sample(range(pm.NUM_AXONS), PLASTIC_AXONS + OTHER_AXONS + FILLER_AXONS)
    plastic_axons = axons[:PLASTIC_AXONS]
    other_axons = axons[PLASTIC_AXONS : PLASTIC_AXONS + OTHER_AXONS]
    filler_axons = axons[PLASTIC_AXONS + OTHER_AXONS :]

    synapses = {}
    axon_words = {}
    owner = {}
    cursor = rng.randrange(4000, 40000)

    def lay(axon, length, targets, weights, delays):
        nonlocal cursor
        base = cursor
        axon_words[axon] = pm.pack_axon(base, length)
        for i in range(length):
            synapses[base + i] = pm.pack_synapse(rng.choice(targets), rng.choice(delays), rng.randint(*weights),
                                                 i == length - 1)
            owner[base + i] = axon
        cursor += length

    for axon in other_axons[: OTHER_AXONS // 2]:
        lay(axon, rng.randint(2, 8), learning, (-30, 90), range(1, 5))
    first_plastic = cursor
    for axon in plastic_axons:
        lay(axon, rng.randint(4, 14), learning, (-60, 100), range(1, 5))
    last_plastic = cursor
    for axon in other_axons[OTHER_AXONS // 2 :]:
        lay(axon, rng.randint(2, 8), learning, (-30, 90), range(1, 5))

    # The window starts and ends inside a list
    first_length = pm.unpack_axon(axon_words[plastic_axons[0]])[1]
    last_length = pm.unpack_axon(axon_words[plastic_axons[-1]])[1]
    base = first_plastic + rng.randint(1, first_length - 1)
    end = last_plastic - rng.randint(1, last_length - 1)

    cursor += rng.randint(1, 5)
    filler_base = cursor
    lay(filler_axons[0], FILLER_LENGTH, holding, (-3, 3), range(1, 17))
    for axon in filler_axons[1:]:
        axon_words[axon] = pm.pack_axon(filler_base, FILLER_LENGTH)

    return SimpleNamespace(synapses=synapses, axon_words=axon_words, owner=owner, base=base, count=end - base,
                           plastic_axons=plastic_axons, other_axons=other_axons, filler_axons=filler_axons)


def step_events(rng, plan, tag):
    """One step's events: about a third of the plastic and other axons, one
    of them twice, in random order."""
    axons = [axon for axon in plan.plastic_axons + plan.other_axons if rng.random() < 0.35]
    axons.append(rng.choice(plan.plastic_axons))
    rng.shuffle(axons)
    return [EventBeat(axon, tag) for axon in axons]


# ============================================================================
# Set-up
# ============================================================================
async def load_tile(env, first_step):
    rng = env.random
    core = env.core
    dut = env.dut

    # Neuron engine: ring sweep over, profiles, neuron states, tables
    await env.wait_core_status("SWEEP_BUSY", False)
    identifier = await env.core_read("ID")
    env.check(identifier == pm.ID_VALUE, f"neuron engine ID {identifier:#010x}")
    profiles, states, learning, holding = neuron_plan(rng)
    for index, profile in profiles.items():
        word = profile.pack()
        await env.core_write(CORE_REGS.profile_lo_offsets[index], word & 0xFFFFFFFF)
        await env.core_write(CORE_REGS.profile_hi_offsets[index], word >> 32)
        core.set_profile(index, profile)
    words = {neuron: pm.pack_neuron(*state) for neuron, state in states.items()}
    await env.write_runs(CORE_REGS.table_bases["NEURON"], 8, words)
    for neuron, state in states.items():
        core.set_neuron(neuron, *state)

    plan = synapse_plan(rng, learning, holding)
    await env.write_runs(SYN_ADDR, 4, plan.synapses)
    await env.write_runs(CORE_REGS.table_bases["AXON"], 4, plan.axon_words)
    for index, word in plan.synapses.items():
        core.synapse[index] = word
        env.initial_slots[env.slot_address(index)] = word
    for axon, word in plan.axon_words.items():
        core.axon[axon] = word

    # Plasticity engine: CLEAR, rule, window, rows that match the table
    identifier = await env.plast_read("ID")
    env.check(identifier == plm.ID_VALUE, f"plasticity engine ID {identifier:#010x}")
    await env.plast_write("CTRL", plast_regs.CTRL_CLEAR)
    start = env.cycle
    while await env.plast_read("STATUS") & plast_regs.STATUS_CLEARING:
        if env.cycle - start > CLEAR_LIMIT_CYCLES:
            raise AssertionError("CLEAR still running")
    for name, word in zip(("RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT"), RULE.pack()):
        await env.plast_write(name, word)
    await env.plast_write("PLASTIC_BASE", plan.base)
    await env.plast_write("PLASTIC_COUNT", plan.count)
    await env.plast_write("SYN_ADDR", SYN_ADDR)

    rows = {}
    for k in range(plan.count):
        index = plan.base + k
        neuron = pm.unpack_synapse(plan.synapses[index])[0]
        rows[k] = (plan.owner[index], neuron, rng.randint(-3000, 3000))
    await env.load_rows(rows)
    await env.load_traces({axon: rng.randint(0, 120) for axon in plan.plastic_axons},
                          {neuron: rng.randint(0, 120) for neuron in learning})

    # Both blocks at the first step
    if first_step:
        await env.core_write(CORE_REGS.offset("STEP"), first_step)
        core.write_step(first_step)
        await env.plast_write("STEP", first_step)
    await env.core_write(CORE_REGS.offset("CTRL"), CORE_REGS.field("CTRL", "ENABLE"))
    core.enable = True
    await env.plast_write("CTRL", plast_regs.CTRL_ENABLE | plast_regs.CTRL_LEARN)
    dut.host_axi_select.value = 0

    plan.learning = learning
    plan.holding = holding
    plan.indices = [plan.base + k for k in range(plan.count)]
    return plan


# ============================================================================
# Steps
# ============================================================================
def trailing_beats(rng, plan, tag, on_offer):
    """Filler events that fill the ingress, then plastic events behind them.
    The last one calls on_offer in the first cycle it is offered."""
    beats = [EventBeat(axon, tag) for axon in plan.filler_axons]
    beats += [EventBeat(axon, tag) for axon in rng.sample(plan.plastic_axons, TRAILING_EVENTS)]
    beats[-1].trigger = on_offer
    return beats


async def check_engine(env, plan, record):
    """Eligibility of every plastic row and the traces of every unit that the
    rows use or that fired, plus a sample."""
    result = record.result
    await env.check_elig(plan.count)
    axons = set(plan.plastic_axons) | set(result.pre) | set(env.random.sample(range(pm.NUM_AXONS), 16))
    neurons = set(plan.learning) | set(result.post) | set(env.random.sample(range(pm.NUM_NEURONS), 16))
    await env.check_traces(axons, neurons)
    step = await env.plast_read("STEP")
    env.check(step == env.plast.step, f"engine STEP {step:#06x}, model {env.plast.step:#06x}")


async def held_request(env, plan, tag):
    """The next step's request rises in the cycle after this step's last
    event is first offered, with the ingress full, so the event is still
    waiting when the request is seen."""
    offered = Event()
    state = SimpleNamespace(beat=None, record=None, request=None)

    def watch(cycle):
        beat = state.beat
        state.request = cycle
        env.check(env.events.current is beat and level(env.dut.s_axis_evt_tready) != 1,
                  f"last event of step {tag:#06x} (axon {beat.axon}) taken by cycle {cycle}, so the request "
                  "did not meet it at the full ingress")

    def on_offer(beat, cycle):
        env.check(level(env.dut.s_axis_evt_tready) != 1,
                  f"ingress not full when the last event of step {tag:#06x} was first offered in cycle {cycle}")
        state.beat = beat
        state.record = env.raise_request(held=True)
        env.request_watch = watch
        offered.set()

    env.send_events(trailing_beats(env.random, plan, tag, on_offer))
    start = env.cycle
    while not offered.is_set():
        await RisingEdge(env.dut.clk)
        if env.cycle - start > IDLE_LIMIT_CYCLES:
            raise AssertionError(f"the last event of step {tag:#06x} was never offered")
    return state.record, state


async def hand_over_at_core_done(env):
    await env.wait_event(env.core_done_event, "neuron engine step_done", STEP_LIMIT_CYCLES)
    env.select_engine()


async def run_tile(dut, modulators, first_step=0, held_after=()):
    """Learning steps of both engines behind one barrier, one modulator per
    step. After each step in held_after the next request meets a full
    ingress."""
    env = TileEnv(dut)
    rng = env.random
    await env.reset()
    plan = await load_tile(env, first_step)
    env.log.info("plastic window: base %d, %d rows over %d axons", plan.base, plan.count, PLASTIC_AXONS)

    record = None
    held_cases = []
    await env.plast_write("MODULATOR", modulators[0] & plast_regs.MODULATOR_MASK)
    for position, modulator in enumerate(modulators):
        step = (first_step + position) & pm.STEP_MASK
        if record is None:
            record = env.raise_request()
            handover = None
        else:
            handover = cocotb.start_soon(hand_over_at_core_done(env))

        # This step's events once its writes are in
        await env.wait_writer_idle(record)
        env.sync_core_weights(plan.indices)
        held = position in held_after and position + 1 < len(modulators)
        if not held:
            env.send_events(step_events(rng, plan, step))

        await env.complete_step()
        if handover is not None:
            await handover
        result = record.result
        env.check(result is not None and result.learn and result.modulator == modulator,
                  f"step {step:#06x} ran without the modulator {modulator}")
        env.log.info("step %#06x: %d cycles, %d updates, %d pre and %d post units, %d spikes", step,
                     record.cycles, record.updates, len(result.pre), len(result.post), len(env.fired.get(step, [])))

        # Engine state and the weights as the neuron engine holds them
        await check_engine(env, plan, record)
        env.select_host()
        await env.check_weights(plan.indices, margin=8)

        if position + 1 == len(modulators):
            break
        next_modulator = modulators[position + 1]
        await env.plast_write("MODULATOR", next_modulator & plast_regs.MODULATOR_MASK)
        if held:
            env.send_events(step_events(rng, plan, step))
            record, state = await held_request(env, plan, step)
            held_cases.append((step, state))
        else:
            env.select_engine()
            await env.wait_events_taken()
            await env.wait_core_status("IDLE", True)
            record = None

    # Both engines idle
    await env.wait_events_taken()
    await env.wait_core_status("IDLE", True)
    env.check(not env.updates_pending, "engine updates still pending at the end")
    env.select_host()
    return env, plan, held_cases


async def final_checks(env, plan, held_cases):
    """Counters, rows, traces, weights, neuron states and the ring."""
    for step, state in held_cases:
        beat = state.beat
        env.check(state.request is not None, f"request after step {step:#06x} never taken by the engine")
        env.check(beat.accepted is not None and state.request is not None and beat.accepted > state.request,
                  f"last event of step {step:#06x} accepted in cycle {beat.accepted}, request in {state.request}")
        env.log.info("held request after step %#06x: event offered in cycle %d, request %s, accepted %s",
                     step, beat.offered, state.request, beat.accepted)

    plast = env.plast
    for name in plm.COUNTERS:
        value = await env.plast_read(name)
        env.check(value == plast.counters[name], f"engine {name} {value}, model {plast.counters[name]}")
    for name, expected in (("ERROR", plast.errors), ("STEP", plast.step)):
        value = await env.plast_read(name)
        env.check(value == expected, f"engine {name} {value:#x}, model {expected:#x}")
    await env.check_rows(plan.count)
    await env.check_traces(range(plm.NUM_AXONS), range(plm.NUM_NEURONS))
    await env.check_weights(plan.indices, margin=8)

    core = env.core
    for name in pm.COUNTER_NAMES:
        value = await env.core_read(f"CNT_{name.upper()}")
        env.check(value == core.counters[name], f"neuron engine CNT_{name.upper()} {value}, model "
                                                f"{core.counters[name]}")
    for name, expected in (("ERROR", core.errors), ("STEP", core.step)):
        value = await env.core_read(name)
        env.check(value == expected, f"neuron engine {name} {value:#x}, model {expected:#x}")
    await env.check_neurons()
    await env.check_ring(sorted(plan.learning + plan.holding))

    corners = set(plast.events)
    for record in env.steps:
        corners |= record.result.events if record.result is not None else set()
    env.log.info("engine model corners reached: %s", ", ".join(sorted(corners)))


def figures(env):
    """Tile step time over the steps whose request found the table port with
    the engine, and the update rate over every learning step."""
    free = [record.cycles for record in env.steps if not record.held and record.cycles is not None]
    timed = [record for record in env.steps if record.update_cycles]
    updates = sum(record.updates for record in timed)
    cycles = sum(record.update_cycles for record in timed)
    env.check(free and timed, "no step measured")
    if not (free and timed):
        return
    for record in env.steps:
        env.log.info("step %#06x: request to last step_done %s cycles%s (neuron engine %d, plasticity engine %d), "
                     "%d updates in %s cycles", record.step, record.cycles, " with the table port held" if record.held
                     else "", record.core_done - record.raised, record.plast_done - record.raised, record.updates,
                     record.update_cycles)
    for line in (f"figure: tile_step_cycles: {max(free)}", f"figure: tile_update_rate: {updates / cycles:.3f}"):
        print(line, flush=True)
        env.log.info(line)


# ============================================================================
# Tests
# ============================================================================
def listed_files(name):
    lines = (ROOT / name).read_text().splitlines()
    return [line.strip() for line in lines if line.strip() and not line.lstrip().startswith(("//", "#"))]


@cocotb.test()
async def tile_filelist(dut):
    """The testbench list holds both blocks and their checkers once each, in order."""
    expected = []
    for name in ("rtl/pb_core.f", "rtl/pb_plast.f", "rtl/chk/pb_chk.f", "rtl/chk/pb_plast_chk.f"):
        expected += [entry for entry in listed_files(name) if entry not in expected]
    expected.append("dv/plast/tb_plast_tile.sv")
    observed = listed_files("dv/plast/tb_plast_tile.f")
    assert observed == expected, f"dv/plast/tb_plast_tile.f lists {observed}, expected {expected}"


@cocotb.test()
async def tile_learning(dut):
    """Eight learning steps with both signs of the modulator. The requests
    after the third and sixth steps rise while the ingress is full and the
    step's last event is still offered, so the engine has that event only
    from the broadcast.

    The neuron engine runs a step's events only once the engine's writer is
    idle for that step, which keeps the weights it uses exact. The next
    request rises only once the neuron engine is idle, so every list is
    fetched between two steps' writes. Where the request meets a full
    ingress, the events still queued are fetched after the request, so the
    host port holds the table port and the engine gets it back only when the
    neuron engine's step_done has risen."""
    env, plan, held = await run_tile(dut, [40, -24, 56, 17, -60, 33, -9, 48], held_after=(2, 5))
    await final_checks(env, plan, held)
    figures(env)
    env.finish()


@cocotb.test()
async def tile_learning_step_wrap(dut):
    """Five learning steps across the wrap of the step number, one request
    meeting a full ingress."""
    env, plan, held = await run_tile(dut, [-70, 25, 90, -12, 64], first_step=0xFFFD, held_after=(1,))
    await final_checks(env, plan, held)
    env.finish()
