# ============================================================================
# plast_env.py : plasticity engine testbench and scoreboard
# ============================================================================

import os
import random
from collections import deque
from dataclasses import dataclass
from pathlib import Path
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, First, RisingEdge, Timer
from cocotb_coverage.coverage import CoverPoint, coverage_db

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import PlastModel
from dv.tb import plast_regs as regs
from dv.tb.plast_memory import RESP_OKAY, AxiMemory
from dv.tb.ports import ApbPort, level, now_cycle

CLOCK_NS = 2.5
STEP_LIMIT_CYCLES = 60000
IDLE_LIMIT_CYCLES = 100000
CLEAR_LIMIT_CYCLES = 20000
DISABLED_STEP_CYCLES = 4

# A write shows in STATUS, ERROR and the counters to a read set up this late
WRITE_EFFECT_CYCLES = 8

READS_MAX = 16
WRITES_MAX = 16

ENGINE_QUIET = ("s_axis_pre_tready", "s_axis_post_tready", "step_done", "s_apb_pready")
PORT_QUIET = ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready", "m_axi_bready")

# ============================================================================
# Cover points
# ============================================================================
COVER_BINS = {
    "plast.corner": (
        "elig_rail_high",
        "elig_rail_low",
        "elig_half_positive",
        "elig_half_negative",
        "delta_half_positive",
        "delta_half_negative",
        "delta_limit_high",
        "delta_limit_low",
        "weight_clamp_wmin",
        "weight_clamp_wmax",
        "trace_saturates",
        "pre_post_same_row",
        "count_zero",
        "count_one",
        "count_full",
        "window_wraps",
        "modulator_positive",
        "modulator_negative",
        "modulator_sign_change",
    ),
    "plast.beat": (
        "pre_recorded",
        "post_recorded",
        "pre_late",
        "post_late",
        "pre_out_of_window",
        "post_out_of_window",
        "pre_ignored",
        "post_ignored",
        "tag_p_in_request_cycle",
        "tag_p_after_request_cycle",
        "tag_n_during_step",
        "beat_in_done_cycle",
        "both_taps_one_cycle",
        "duplicate_beat",
    ),
    "plast.axi": (
        "read_slverr",
        "read_decerr",
        "write_slverr",
        "write_decerr",
        "stray_r",
        "stray_b",
        "reads_16_outstanding",
        "writes_16_outstanding",
        "b_held",
        "first_read_waits_for_response",
        "upper_slot",
        "lower_slot",
        "ar_stalled",
        "aw_stalled",
        "w_stalled",
    ),
    "plast.step": (
        "enabled_step",
        "disabled_step",
        "learn_off_step",
        "modulator_zero_step",
        "step_with_updates",
        "step_wraps",
        "engine_reset",
        "port_reset",
        "clear",
    ),
}


def _cover_point(name, bins):
    @CoverPoint(name, xf=lambda value: value, bins=list(bins))
    def sample(value):
        pass

    return sample


COVER_SAMPLERS = {name: _cover_point(name, bins) for name, bins in COVER_BINS.items()}


def cover(point, name):
    if name in COVER_BINS[point]:
        COVER_SAMPLERS[point](name)


def cover_export():
    """Write the cover points beside the results file of the run."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path("build") / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    coverage_db.export_to_yaml(filename=str(folder / "cover_points.yml"))


def cover_report(log, points=None):
    """Log every bin of the plast.* cover points. Returns the bins never hit."""
    cover_export()
    missing = []
    for name in points or COVER_BINS:
        point = coverage_db[name]
        log.info("cover %s: %d of %d bins", name, point.coverage, point.size)
        for bin_name, hits in point.detailed_coverage.items():
            log.info("  %-32s %6d", bin_name, hits)
            if hits == 0:
                missing.append(f"{name}.{bin_name}")
    return missing


# ============================================================================
# Records
# ============================================================================
@dataclass
class TapBeat:
    cycle: int
    unit: int
    tag: int
    outcome: str


@dataclass
class StepRecord:
    step: int
    raised_cycle: int
    taken_cycle: int = None
    done_cycle: int = None
    fall_cycle: int = None
    enabled: bool = None
    learn: bool = None
    modulator: int = None
    result: object = None

    @property
    def cycles(self):
        if self.taken_cycle is None or self.done_cycle is None:
            return None
        return self.done_cycle - self.taken_cycle


class Expected:
    """One queued update on its way through the port."""

    __slots__ = ("update", "optional", "stale", "write_value", "read_resp", "aw_seen", "w_seen", "drop_if_missing")

    def __init__(self, update, optional=False, stale=False):
        self.update = update
        self.optional = optional
        self.stale = stale
        self.drop_if_missing = False
        self.write_value = None
        self.read_resp = None
        self.aw_seen = False
        self.w_seen = False


# ============================================================================
# APB host with the 20-bit address of this block
# ============================================================================
class PlastApb(ApbPort):
    def setup(self, write, address, data=0):
        self.dut.s_apb_psel.value = 1
        self.dut.s_apb_penable.value = 0
        self.dut.s_apb_pwrite.value = int(write)
        self.dut.s_apb_paddr.value = address & 0xFFFFF
        self.dut.s_apb_pwdata.value = data & 0xFFFFFFFF


# ============================================================================
# Tap driver
# ============================================================================
class TapDriver:
    """Offers beats on one tap and keeps each one's handshake cycle."""

    def __init__(self, env, kind):
        self.env = env
        self.kind = kind
        prefix = f"s_axis_{kind}"
        self.valid_pin = getattr(env.dut, f"{prefix}_tvalid")
        self.ready_pin = getattr(env.dut, f"{prefix}_tready")
        self.data_pin = getattr(env.dut, f"{prefix}_tdata")
        self.queue = deque()
        self.generator = None
        self.gap = 0.0
        self.reserved_noise = False
        self.rng = random.Random(env.random.random())
        self.valid = 0
        self.current = None
        self.log = []
        self.last_unit_tag = None
        self.valid_pin.value = Immediate(0)
        self.data_pin.value = Immediate(0)
        self.valid_driven = 0

    def send(self, beats):
        """beats: (unit, tag) pairs, offered in order."""
        self.queue.extend((unit, tag) for unit, tag in beats)

    def send_kind(self, beats):
        """beats: (unit, kind) where kind is "P", "N", "N+1" or a tag, resolved
        against N when the beat is first offered."""
        self.queue.extend(beats)

    @property
    def idle(self):
        return not self.queue and not self.valid

    async def wait_idle(self, limit=IDLE_LIMIT_CYCLES):
        start = self.env.cycle
        while not self.idle:
            await ClockCycles(self.env.dut.clk, 4)
            if self.env.cycle - start > limit:
                raise AssertionError(f"{self.kind} tap still busy after {limit} cycles")

    def flush(self):
        self.queue.clear()

    def _resolve(self, tag):
        step = self.env.model.step
        if tag == "P":
            return (step - 1) & plm.STEP_MASK
        if tag == "N":
            return step
        if tag == "N+1":
            return (step + 1) & plm.STEP_MASK
        return tag & plm.STEP_MASK

    def handshake(self, cycle):
        """Called by the edge loop when this cycle's beat was taken."""
        unit, tag = self.current
        outcome = self.env.model.beat(self.kind, unit, tag)
        self.log.append(TapBeat(cycle, unit, tag, outcome))
        self.env.on_beat(self.kind, cycle, unit, tag, outcome)
        self.valid = 0
        self.current = None

    def drive(self, cycle):
        """Values for cycle + 1."""
        if self.valid:
            return
        item = None
        if self.gap and self.rng.random() < self.gap:
            item = None
        elif self.queue:
            item = self.queue.popleft()
        elif self.generator is not None:
            item = self.generator(cycle + 1, self.env.model.step)
        if item is None:
            if self.valid_driven:
                self.valid_pin.value = 0
                self.valid_driven = 0
            return
        unit, tag = item
        tag = self._resolve(tag)
        limit = plm.NUM_AXONS if self.kind == "pre" else plm.NUM_NEURONS
        unit &= limit - 1
        self.current = (unit, tag)
        word = plm.pre_beat(unit, tag) if self.kind == "pre" else plm.post_beat(unit, tag)
        if self.reserved_noise:
            reserved = (0xF << 12) if self.kind == "pre" else (0x1F << 11)
            word |= self.rng.getrandbits(32) & reserved
        self.data_pin.value = word
        if not self.valid_driven:
            self.valid_pin.value = 1
            self.valid_driven = 1
        self.valid = 1


# ============================================================================
# Step barrier
# ============================================================================
class StepBarrier:
    """Barrier controller model: drives step_req, watches step_done."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.records = []
        self.current = None
        self.request = 0
        self.done_rise = Event()
        self.done_fall = Event()
        self.dut.step_req.value = Immediate(0)

    def raise_request(self):
        """step_req high from the next cycle."""
        self.dut.step_req.value = 1
        self.request = 1
        self.current = StepRecord(self.env.model.step, self.env.cycle + 1)
        self.records.append(self.current)
        self.done_rise.clear()
        self.done_fall.clear()
        return self.current

    def drop_request(self):
        self.dut.step_req.value = 0
        self.request = 0

    def abort(self):
        """Engine reset: the handshake starts idle."""
        self.drop_request()
        self.current = None
        self.done_fall.set()

    async def wait_done(self, level_wanted, limit=STEP_LIMIT_CYCLES):
        event = self.done_rise if level_wanted else self.done_fall
        if not event.is_set():
            await First(event.wait(), Timer(limit * CLOCK_NS, unit="ns"))
        if not event.is_set():
            raise AssertionError(f"step_done not {level_wanted} within {limit} cycles")

    async def step(self, rise=0, drop=0, limit=STEP_LIMIT_CYCLES):
        env = self.env
        await env.wait_cycles(rise)
        while env.clearing:
            await env.wait_cycles(1)
        if env.step_done_level:
            raise AssertionError("step_done still high before step_req rises")
        record = self.raise_request()
        await self.wait_done(1, limit)
        await env.wait_cycles(drop)
        self.drop_request()
        await self.wait_done(0, 8)
        return record


# ============================================================================
# AXI4 protocol monitor
# ============================================================================
class AxiMonitor:
    """Checks the master side of the port every cycle."""

    def __init__(self, env):
        self.env = env
        self.held = {"ar": None, "aw": None, "w": None}
        self.reads = 0
        self.writes = 0
        self.max_reads = 0
        self.max_writes = 0
        self.ar_cycles = []
        self.aw_cycles = []
        self.b_cycles = []
        self.r_cycles = []
        self.last_b_cycle = None

    def port_reset(self):
        self.held = {"ar": None, "aw": None, "w": None}
        self.reads = 0
        self.writes = 0

    def _held(self, channel, valid, ready, payload):
        """A valid, once raised, stays with its payload until its handshake."""
        previous = self.held[channel]
        if previous is not None:
            if not valid:
                self.env.fail(f"{channel.upper()}VALID fell before its handshake, payload {previous}")
            elif payload != previous:
                self.env.fail(f"{channel.upper()} payload changed from {previous} to {payload} before its handshake")
        self.held[channel] = payload if valid and not ready else None

    def edge(self, cycle, port, memory):
        env = self.env
        if port.arvalid:
            self._held("ar", 1, memory.ar_ready, port.ar)
            address, length, size, burst, ident = port.ar
            env.check(length == 0 and size == 2 and burst == 1 and ident == 0,
                      f"AR {address:#010x}: ARLEN {length}, ARSIZE {size}, ARBURST {burst}, ARID {ident}")
            env.check(address & 3 == 0, f"ARADDR {address:#010x} not slot aligned")
        else:
            self._held("ar", 0, 0, None)
        if port.awvalid:
            self._held("aw", 1, memory.aw_ready, port.aw)
            address, length, size, burst, ident = port.aw
            env.check(length == 0 and size == 2 and burst == 1 and ident == 0,
                      f"AW {address:#010x}: AWLEN {length}, AWSIZE {size}, AWBURST {burst}, AWID {ident}")
            env.check(address & 3 == 0, f"AWADDR {address:#010x} not slot aligned")
        else:
            self._held("aw", 0, 0, None)
        if port.wvalid:
            self._held("w", 1, memory.w_ready, port.w)
            env.check(port.w[2] == 1, "WLAST low")
        else:
            self._held("w", 0, 0, None)

        # Outstanding transfers, stray beats apart
        if port.arvalid and memory.ar_ready:
            self.reads += 1
            self.ar_cycles.append(cycle)
        if memory.r_valid and port.rready and not memory.r_current.stray:
            self.reads -= 1
            self.r_cycles.append(cycle)
        if port.awvalid and memory.aw_ready:
            self.writes += 1
            self.aw_cycles.append(cycle)
        if memory.b_valid and port.bready and not memory.b_current.stray:
            self.writes -= 1
            self.b_cycles.append(cycle)
            self.last_b_cycle = cycle
        self.max_reads = max(self.max_reads, self.reads)
        self.max_writes = max(self.max_writes, self.writes)
        env.check(self.reads <= READS_MAX, f"{self.reads} reads outstanding")
        env.check(self.writes <= WRITES_MAX, f"{self.writes} writes awaiting their response")
        if self.reads == READS_MAX:
            cover("plast.axi", "reads_16_outstanding")
        if self.writes == WRITES_MAX:
            cover("plast.axi", "writes_16_outstanding")
        if port.arvalid and not memory.ar_ready:
            cover("plast.axi", "ar_stalled")
        if port.awvalid and not memory.aw_ready:
            cover("plast.axi", "aw_stalled")
        if port.wvalid and not memory.w_ready:
            cover("plast.axi", "w_stalled")


# ============================================================================
# Environment
# ============================================================================
class PlastEnv:
    def __init__(self, dut, seed=None):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.random = random.Random(self.seed)
        self.log = dut._log
        self.failures = []
        self.cycle = now_cycle()

        # Both resets start low, driven at once so that no checker sees an
        # unknown level on the first edge
        dut.rst_n.value = Immediate(0)
        dut.axi_rst_n.value = Immediate(0)
        self.engine_low = True
        self.port_low = True
        self.release_cycle = None
        self.port_release_cycle = None
        self.ever_released = False

        self.memory = AxiMemory(dut, random.Random(self.random.random()), seed=self.seed)
        self.model = PlastModel(slot_default=self.memory.initial_slot)
        self.apb = PlastApb(dut, self.fail)
        self.pre = TapDriver(self, "pre")
        self.post = TapDriver(self, "post")
        self.barrier = StepBarrier(self)
        self.monitor = AxiMonitor(self)
        self.memory.observers.append(self._memory_beat)

        # Scoreboard
        self.expected_updates = deque()
        self.waiting_r = deque()
        self.waiting_aw = deque()
        self.waiting_w = deque()
        self.waiting_b = deque()
        self.first_read_pending = False
        self.stale_reads = deque()
        self.write_valid = False

        # Every cycle with port activity, for debugging, when PLAST_PORT_LOG names a file
        path = os.environ.get("PLAST_PORT_LOG")
        self.port_log = open(path, "w") if path else None
        self.port_reset_drops = (0, 0)
        self.results = []

        # Register effects, each applied from the cycle after its access
        self.effects = deque()
        self.last_write_cycle = -WRITE_EFFECT_CYCLES
        self.clearing = False
        self.step_done_level = 0
        self.request_low_cycle = None
        self.last_modulator = None
        self.recorded_p_cycle = None
        self.pending_at_request = None

        pins = SimpleNamespace()
        for name in ("rst_n", "axi_rst_n", "step_req", "step_done", "s_apb_psel", "s_apb_paddr", "s_apb_pwrite",
                     "s_apb_pready", *PORT_QUIET, "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst",
                     "m_axi_arid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst", "m_axi_awid",
                     "m_axi_wdata", "m_axi_wstrb", "m_axi_wlast", "s_axis_pre_tready", "s_axis_post_tready"):
            setattr(pins, name, getattr(dut, name))
        self.pins = pins
        for name in ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata"):
            getattr(dut, name).value = Immediate(0)

        Clock(dut.clk, CLOCK_NS, unit="ns").start()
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
        cover_export()
        counts = ", ".join(f"{name} {value}" for name, value in self.model.counters.items() if value)
        self.log.info("cycle %d, model counters: %s", self.cycle, counts or "none")
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # ========================================================================
    # Resets
    # ========================================================================
    def assert_engine_reset(self):
        self.dut.rst_n.value = 0

    def release_engine_reset(self):
        self.dut.rst_n.value = 1

    def assert_port_reset(self):
        self.dut.axi_rst_n.value = 0

    def release_port_reset(self):
        self.dut.axi_rst_n.value = 1

    async def _pulse(self, assert_reset, release_reset, cycles):
        """Reset driven right after an edge and held for cycles edges."""
        await RisingEdge(self.dut.clk)
        assert_reset()
        await self.wait_cycles(cycles)
        release_reset()
        await self.wait_cycles(2)

    async def reset(self, cycles=5):
        await RisingEdge(self.dut.clk)
        self.assert_engine_reset()
        self.assert_port_reset()
        await self.wait_cycles(cycles)
        self.release_engine_reset()
        self.release_port_reset()
        await self.wait_cycles(2)

    async def reset_engine(self, cycles=5):
        await self._pulse(self.assert_engine_reset, self.release_engine_reset, cycles)

    async def reset_port(self, cycles=5):
        await self._pulse(self.assert_port_reset, self.release_port_reset, cycles)

    def _engine_reset_seen(self):
        """First cycle with rst_n low: the model and scoreboard follow."""
        self.model.reset_engine()
        self.effects.clear()
        self.clearing = False
        self.barrier.abort()
        self.lose_in_flight()
        cover("plast.step", "engine_reset")

    def _port_reset_seen(self):
        self.memory.port_reset()
        self.monitor.port_reset()
        self.drop_at_port_reset()
        cover("plast.step", "port_reset")

    # ========================================================================
    # Edge loop
    # ========================================================================
    async def _edges(self):
        clock = self.dut.clk
        while True:
            await RisingEdge(clock)
            self.cycle = now_cycle()
            self._edge(self.cycle)

    def _quiet(self, names, when):
        for name in names:
            value = level(getattr(self.dut, name))
            if value != 0:
                self.fail(f"{name} is {getattr(self.dut, name).value} {when}")

    def _edge(self, cycle):
        pins = self.pins
        engine_low = level(pins.rst_n) != 1
        port_low = level(pins.axi_rst_n) != 1

        # Resets and the first cycle after each
        if engine_low and not self.engine_low:
            self._engine_reset_seen()
        if port_low and not self.port_low:
            self._port_reset_seen()
        engine_first = self.engine_low and not engine_low
        port_first = self.port_low and not port_low
        self.engine_low, self.port_low = engine_low, port_low
        if engine_first:
            self.release_cycle = cycle
            self.ever_released = True
        if port_first:
            self.port_release_cycle = cycle
        if self.ever_released or cycle > 2:
            if engine_low or engine_first:
                self._quiet(ENGINE_QUIET, "during rst_n" if engine_low else "in the first cycle after rst_n")
            if port_low or port_first:
                self._quiet(PORT_QUIET, "during axi_rst_n" if port_low else "in the first cycle after axi_rst_n")

        # Register effects due in this cycle
        while self.effects and self.effects[0][0] <= cycle:
            _, apply = self.effects.popleft()
            apply()

        # AXI4 port
        if port_low:
            self.memory.port_reset()
        else:
            self._port_edge(cycle, port_first)

        if engine_low:
            self.step_done_level = 0
            self._drive_taps(cycle)
            return

        # step_done, and N with it
        done = level(pins.step_done)
        request = level(pins.step_req)
        if done is None:
            self.fail("step_done unknown")
            done = 0
        if done and not self.step_done_level:
            self._step_done(cycle)
        elif not done and self.step_done_level:
            self._step_released(cycle)
        if self.step_done_level and done and self.request_low_cycle is not None and self.request_low_cycle < cycle:
            self.fail(f"step_done still high in cycle {cycle}, step_req low since cycle {self.request_low_cycle}")
        self.request_low_cycle = cycle if done and not request else None
        self.step_done_level = done

        # Taps. tready is read in the cycles in which a beat is offered, and
        # must be high there from the second cycle after reset.
        both = self.pre.valid and self.post.valid
        ready_due = not engine_first and self.release_cycle is not None and cycle > self.release_cycle
        for tap in (self.pre, self.post):
            if not tap.valid:
                continue
            ready = level(tap.ready_pin)
            if ready == 1:
                tap.handshake(cycle)
            elif ready_due:
                self.fail(f"s_axis_{tap.kind}_tready is {tap.ready_pin.value} in cycle {cycle}, "
                          f"{cycle - self.release_cycle} cycles after reset")
        if both and not self.pre.valid and not self.post.valid:
            cover("plast.beat", "both_taps_one_cycle")

        # Request taken
        if request and not done and not self.model.closed and not self.clearing and not self._apb_holds():
            self._request_taken(cycle)

        self._drive_taps(cycle)

    def _drive_taps(self, cycle):
        self.pre.drive(cycle)
        self.post.drive(cycle)

    def _apb_holds(self):
        pins = self.pins
        if level(pins.s_apb_psel) != 1:
            return False
        return regs.holds_requests(level(pins.s_apb_pwrite), level(pins.s_apb_paddr) or 0)

    # ------------------------------------------------------------------------
    # Port sampling
    # ------------------------------------------------------------------------
    def _port_edge(self, cycle, first):
        pins = self.pins
        memory = self.memory

        # RREADY and BREADY are read only when a beat is offered on them
        port = SimpleNamespace(
            arvalid=level(pins.m_axi_arvalid),
            awvalid=level(pins.m_axi_awvalid),
            wvalid=level(pins.m_axi_wvalid),
            rready=level(pins.m_axi_rready) if memory.r_valid else 1,
            bready=level(pins.m_axi_bready) if memory.b_valid else 1,
            ar=None, aw=None, w=None, araddr=0, awaddr=0, wdata=0, wstrb=0,
        )
        for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
            if getattr(port, name) is None:
                self.fail(f"m_axi_{name} unknown")
                setattr(port, name, 0)
        if not first and self.port_release_cycle is not None and cycle > self.port_release_cycle:
            if not (port.rready and port.bready):
                self.fail(f"RREADY {port.rready} BREADY {port.bready} after the port reset")
        if port.arvalid:
            port.ar = tuple(level(getattr(pins, f"m_axi_ar{name}")) for name in ("addr", "len", "size", "burst", "id"))
            port.araddr = port.ar[0] or 0
        if port.awvalid:
            port.aw = tuple(level(getattr(pins, f"m_axi_aw{name}")) for name in ("addr", "len", "size", "burst", "id"))
            port.awaddr = port.aw[0] or 0
        if port.wvalid:
            port.w = (level(pins.m_axi_wdata), level(pins.m_axi_wstrb), level(pins.m_axi_wlast))
            port.wdata, port.wstrb = port.w[0] or 0, port.w[1] or 0

        if self.port_log is not None and (port.arvalid or port.awvalid or port.wvalid or memory.r_valid
                                          or memory.b_valid):
            self.port_log.write(
                f"{cycle} AR {port.arvalid}/{memory.ar_ready} {port.araddr:#x} AW {port.awvalid}/{memory.aw_ready} "
                f"{port.awaddr:#x} W {port.wvalid}/{memory.w_ready} {port.wdata:#x} {port.wstrb:#x} "
                f"R {memory.r_valid}/{port.rready} B {memory.b_valid}/{port.bready}\n")
            self.port_log.flush()
        self.write_valid = bool(port.awvalid or port.wvalid)
        if port.arvalid and self.monitor.held["ar"] is None:
            self._on_ar_raised(cycle, port.araddr)
        self.monitor.edge(cycle, port, memory)
        if port.arvalid and memory.ar_ready:
            self._on_ar(cycle, port.araddr)
        if port.awvalid and memory.aw_ready:
            self._on_aw(cycle, port.awaddr)
        if port.wvalid and memory.w_ready:
            self._on_w(cycle, port.wdata, port.wstrb)
        memory.edge(cycle, port)

    # ========================================================================
    # Steps
    # ========================================================================
    def _request_taken(self, cycle):
        model = self.model
        result = model.take_request()
        record = self.barrier.current
        if record is None or record.taken_cycle is not None:
            record = StepRecord(model.step, cycle)
            self.barrier.records.append(record)
            self.barrier.current = record
        record.taken_cycle = cycle
        record.enabled = result.enabled
        record.learn = result.learn
        record.modulator = result.modulator
        record.result = result
        self.results.append(result)
        if self.writer_pending:
            self.pending_at_request = result.step
        if self.recorded_p_cycle == cycle:
            cover("plast.beat", "tag_p_in_request_cycle")

        if not result.enabled:
            cover("plast.step", "disabled_step")
            return
        cover("plast.step", "enabled_step")
        if not result.learn:
            cover("plast.step", "learn_off_step")
        elif result.modulator == 0:
            cover("plast.step", "modulator_zero_step")
        if result.updates:
            cover("plast.step", "step_with_updates")
        if self.last_modulator is not None and result.modulator * self.last_modulator < 0:
            cover("plast.corner", "modulator_sign_change")
        if result.learn and result.modulator:
            self.last_modulator = result.modulator
        for name in result.events:
            cover("plast.corner", name)
        for index, update in enumerate(result.updates):
            self.expected_updates.append(Expected(update))

    def _step_done(self, cycle):
        record = self.barrier.current
        if not self.model.closed:
            self.fail("step_done rose with no request taken")
        self.model.step_done()
        if self.model.step == 0:
            cover("plast.step", "step_wraps")
        if record is not None:
            record.done_cycle = cycle
            if record.enabled is False and record.cycles is not None:
                self.check(record.cycles <= DISABLED_STEP_CYCLES,
                           f"disabled step answered {record.cycles} cycles after its request")
        self.barrier.done_rise.set()

    def _step_released(self, cycle):
        record = self.barrier.current
        if record is not None:
            record.fall_cycle = cycle
        self.barrier.done_fall.set()

    async def step(self, rise=0, drop=0, limit=STEP_LIMIT_CYCLES):
        return await self.barrier.step(rise, drop, limit)

    # ========================================================================
    # Beats
    # ========================================================================
    def on_beat(self, kind, cycle, unit, tag, outcome):
        cover("plast.beat", f"{kind}_{outcome}")
        previous = (self.model.step - 1) & plm.STEP_MASK
        record = self.barrier.current
        if tag == previous and outcome == plm.RECORDED:
            self.recorded_p_cycle = cycle
        if record is not None and record.taken_cycle is not None and record.done_cycle is None:
            if tag == previous:
                cover("plast.beat", "tag_p_after_request_cycle")
            elif tag == self.model.step and outcome == plm.RECORDED:
                cover("plast.beat", "tag_n_during_step")
        if record is not None and record.done_cycle == cycle:
            cover("plast.beat", "beat_in_done_cycle")
        tap = self.pre if kind == "pre" else self.post
        if tap.last_unit_tag == (unit, tag) and outcome == plm.RECORDED:
            cover("plast.beat", "duplicate_beat")
        tap.last_unit_tag = (unit, tag)

    # ========================================================================
    # Scoreboard of the port
    # ========================================================================
    def _on_ar_raised(self, cycle, address):
        """arvalid rises for a new read: the step order rule applies here."""
        if self.stale_reads and address == self.stale_reads[0].address:
            return
        if self.first_read_pending:
            self._check_first_read(cycle, None)
            self.first_read_pending = False
            return
        for entry in self.expected_updates:
            if entry.update.address == address:
                if entry.update.first:
                    self._check_first_read(cycle, entry)
                return
            if not entry.optional:
                return

    def _on_ar(self, cycle, address):
        # At most one read offered before an engine reset is still taken
        if self.stale_reads and address == self.stale_reads[0].address:
            self.waiting_r.append(Expected(self.stale_reads.popleft(), stale=True))
            self.stale_reads.clear()
            return
        self.stale_reads.clear()
        self.first_read_pending = False
        while self.expected_updates:
            head = self.expected_updates[0]
            if head.update.address == address:
                break
            self.expected_updates.popleft()
            if head.optional:
                self._missing(head)
                continue
            self.fail(f"read of {address:#010x}, expected {head.update.address:#010x} "
                      f"(row {head.update.k}, index {head.update.index}, step {head.update.step:#06x})")
            return
        else:
            self.fail(f"read of {address:#010x} with no update queued")
            self.waiting_r.append(Expected(None, stale=True))
            return
        entry = self.expected_updates.popleft()
        entry.optional = False
        self.waiting_r.append(entry)

    def _check_first_read(self, cycle, entry):
        """A step's first read waits for every earlier update to finish. After
        an engine reset (entry None) the first read waits for the writes."""
        busy = []
        if entry is not None and any(not item.stale for item in self.waiting_r):
            busy.append(f"{len(self.waiting_r)} reads outstanding")
        unissued = max(sum(not item.optional for item in self.waiting_aw),
                       sum(not item.optional for item in self.waiting_w))
        if unissued:
            busy.append(f"{unissued} writes of returned reads not finished on AW or W")
        if self.waiting_b or self.monitor.writes or self.write_valid:
            busy.append(f"a write pending at the port ({len(self.waiting_b)} awaiting B, "
                        f"{self.monitor.writes} AW without B, AW/W valid {int(self.write_valid)})")
        if busy:
            what = f"of step {entry.update.step:#06x}" if entry is not None else "after an engine reset"
            self.fail(f"first read {what} issued with {', '.join(busy)}")
        elif entry is not None and entry.update.step == self.pending_at_request:
            cover("plast.axi", "first_read_waits_for_response")

    def _on_aw(self, cycle, address):
        if not self.waiting_aw:
            self.fail(f"write address {address:#010x} with no read data returned for it")
            self.waiting_b.append(Expected(None, stale=True))
            return
        entry = self.waiting_aw.popleft()
        entry.aw_seen = True
        if entry.update is not None and address != entry.update.address:
            self.fail(f"write of {address:#010x}, expected {entry.update.address:#010x} (index {entry.update.index})")
        self.waiting_b.append(entry)

    def _on_w(self, cycle, data, strobe):
        if not self.waiting_w:
            self.fail(f"write data {data:#018x} strobe {strobe:#04x} with no read data returned for it")
            return
        entry = self.waiting_w.popleft()
        entry.w_seen = True
        if entry.update is None:
            return
        upper = entry.update.address >> 2 & 1
        cover("plast.axi", "upper_slot" if upper else "lower_slot")
        want_strobe = 0xF0 if upper else 0x0F
        want_data = entry.write_value << (32 * upper)
        if strobe != want_strobe or data != want_data:
            self.fail(f"write of index {entry.update.index} ({entry.update.address:#010x}, delta "
                      f"{entry.update.delta}): data {data:#018x} strobe {strobe:#04x}, "
                      f"expected {want_data:#018x} strobe {want_strobe:#04x}")

    def _memory_beat(self, kind, record):
        if kind == "r":
            if record.stray:
                self.model.error("STRAY")
                cover("plast.axi", "stray_r")
                return
            if not self.waiting_r:
                self.fail(f"read data for {record.address:#010x} with no read outstanding in the scoreboard")
                return
            entry = self.waiting_r.popleft()
            entry.read_resp = record.resp
            if entry.update is None or entry.stale:
                return
            if record.resp in plm.ERROR_RESPONSES:
                cover("plast.axi", "read_slverr" if record.resp == 2 else "read_decerr")
                self.model.apply_update(entry.update, read_resp=record.resp)
                return
            slot = record.data >> (32 * (record.address >> 2 & 1)) & 0xFFFFFFFF
            expected_slot = self.model.slot(record.address)
            self.check(slot == expected_slot,
                       f"memory returned {slot:#010x} at {record.address:#010x}, model slot {expected_slot:#010x}")
            entry.write_value = self.model.expected_write(entry.update)
            self.waiting_aw.append(entry)
            self.waiting_w.append(entry)
            for name in self.model.events:
                cover("plast.corner", name)
            self.model.events.clear()
        else:
            if record.stray:
                self.model.error("STRAY")
                cover("plast.axi", "stray_b")
                return
            if not self.waiting_b:
                self.fail("write response with no write outstanding in the scoreboard")
                return
            entry = self.waiting_b.popleft()
            if self.memory.held_cycles:
                cover("plast.axi", "b_held")
            if entry.update is None:
                return
            if record.resp in plm.ERROR_RESPONSES:
                cover("plast.axi", "write_slverr" if record.resp == 2 else "write_decerr")
            if entry.stale:
                # Finished after an engine reset: the slot changes, no counter
                if record.committed:
                    self.model.set_slot(entry.update.address, entry.write_value)
                return
            self.model.apply_update(entry.update, RESP_OKAY, record.resp)

    @property
    def writer_pending(self):
        queues = (self.expected_updates, self.waiting_r, self.waiting_aw, self.waiting_w, self.waiting_b)
        return sum(not entry.optional for queue in queues for entry in queue)

    def lose_in_flight(self):
        """rst_n alone: the engine's queue is lost. A read or write already
        offered on the port still completes, and its response is discarded."""
        self.stale_reads = deque(entry.update for entry in self.expected_updates if entry.update is not None)
        self.expected_updates.clear()
        for entry in self.waiting_r:
            entry.stale = True
        for queue in (self.waiting_aw, self.waiting_w, self.waiting_b):
            for entry in queue:
                entry.stale = True
        for queue in (self.waiting_aw, self.waiting_w):
            for entry in queue:
                if not entry.aw_seen and not entry.w_seen:
                    entry.optional = True
        self.first_read_pending = True

    def drop_at_port_reset(self):
        """axi_rst_n alone: every update that had left the queue is dropped.
        The head of the queue may have left it too, and counts as dropped
        only if its read never shows."""
        entries = {}
        for queue in (self.waiting_r, self.waiting_aw, self.waiting_w, self.waiting_b):
            for entry in queue:
                if entry.update is not None and not entry.stale and not entry.optional:
                    entries[id(entry)] = entry
        dropped = len(entries)

        # A write that reached the memory whole keeps its new slot
        committed = {write.address for write in self.memory.writes if write.b_cycle is None and write.committed}
        for entry in self.waiting_b:
            if entry.update is not None and entry.update.address in committed:
                self.model.set_slot(entry.update.address, entry.write_value)

        uncertain = 0
        if self.monitor.held["ar"] is not None and self.expected_updates:
            self.expected_updates.popleft()
            dropped += 1
        elif self.expected_updates:
            self.expected_updates[0].optional = True
            self.expected_updates[0].drop_if_missing = True
            uncertain = 1
        self.model.error("BUS_RESET", dropped)
        self.port_reset_drops = (dropped, uncertain)
        for queue in (self.waiting_r, self.waiting_aw, self.waiting_w, self.waiting_b):
            queue.clear()

    def _missing(self, entry):
        """An optional update that never showed on the port."""
        if entry.drop_if_missing:
            self.model.error("BUS_RESET")

    async def wait_writer_idle(self, limit=IDLE_LIMIT_CYCLES):
        """Every expected update answered and STATUS.IDLE set."""
        start = self.cycle
        while self.writer_pending or not self.memory.idle:
            await ClockCycles(self.dut.clk, 8)
            if self.cycle - start > limit:
                self.fail(f"writer not idle after {limit} cycles: {self.writer_pending} updates pending, "
                          f"first {self._first_pending()}")
                return
        for queue in (self.expected_updates, self.waiting_aw, self.waiting_w):
            for entry in [entry for entry in queue if entry.optional]:
                queue.remove(entry)
                if queue is self.expected_updates:
                    self._missing(entry)
        await self.wait_status(regs.STATUS_IDLE, True, limit)

    def _first_pending(self):
        for queue in (self.expected_updates, self.waiting_r, self.waiting_aw, self.waiting_w, self.waiting_b):
            for entry in queue:
                if entry.update is not None:
                    return f"index {entry.update.index} address {entry.update.address:#010x}"
        return "none"

    async def wait_status(self, mask, wanted=True, limit=IDLE_LIMIT_CYCLES):
        start = self.cycle
        while bool(await self.read_reg("STATUS") & mask) != wanted:
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS mask {mask:#x} not {int(wanted)} within {limit} cycles")
        return self.cycle

    # ========================================================================
    # Registers
    # ========================================================================
    @staticmethod
    def _offset(name_or_offset):
        return regs.REGISTERS[name_or_offset] if isinstance(name_or_offset, str) else name_or_offset

    async def read_reg(self, name_or_offset, error=False):
        offset = self._offset(name_or_offset)
        name = regs.NAMES.get(offset, "")
        if name in ("STATUS", "ERROR") or name.startswith("CNT_"):
            while self.cycle - self.last_write_cycle < WRITE_EFFECT_CYCLES:
                await RisingEdge(self.dut.clk)
        value = await self.apb.read(offset, error_expected=error)
        if error:
            self.model.error("APB")
        return value

    async def write_reg(self, name_or_offset, value, error=False):
        offset = self._offset(name_or_offset)
        name = regs.NAMES.get(offset)
        await self.apb.write(offset, value, error_expected=error)
        end = self.apb.last.end_cycle
        self.last_write_cycle = end
        if error:
            self.model.error("APB")
            return
        if name == "CTRL" and value & regs.CTRL_CLEAR:
            self.clearing = True
            cover("plast.step", "clear")
        if name is not None and name not in regs.READ_ONLY:
            self.effects.append((end + 1, lambda: self.model.write_register(name, value)))
        await self.wait_cycles(1)
        while self.effects and self.effects[-1][0] > self.cycle:
            await RisingEdge(self.dut.clk)

    async def check_reg(self, name):
        value = await self.read_reg(name)
        expected = self.model.read_register(name)
        self.check(value == expected, f"{name} reads {value:#x}, model {expected:#x}")
        return value

    async def set_rule(self, rule):
        for name, word in zip(("RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT"), rule.pack()):
            await self.write_reg(name, word)

    async def set_window(self, base=None, count=None, syn_addr=None):
        if base is not None:
            await self.write_reg("PLASTIC_BASE", base & regs.PLASTIC_BASE_MASK)
        if count is not None:
            await self.write_reg("PLASTIC_COUNT", count)
        if syn_addr is not None:
            await self.write_reg("SYN_ADDR", syn_addr)

    async def set_ctrl(self, enable=True, learn=True):
        await self.write_reg("CTRL", (regs.CTRL_ENABLE if enable else 0) | (regs.CTRL_LEARN if learn else 0))

    async def set_modulator(self, modulator):
        await self.write_reg("MODULATOR", modulator & regs.MODULATOR_MASK)

    async def write_step(self, step):
        await self.write_reg("STEP", step & regs.STEP_MASK)

    async def clear(self, limit=CLEAR_LIMIT_CYCLES):
        """CLEAR, keeping ENABLE and LEARN, and wait until it is over."""
        value = regs.CTRL_CLEAR | int(self.model.enable) * regs.CTRL_ENABLE | int(self.model.learn) * regs.CTRL_LEARN
        await self.write_reg("CTRL", value)
        await self.wait_status(regs.STATUS_CLEARING, False, limit)
        self.clearing = False

    async def counter_clear(self):
        value = regs.CTRL_COUNTER_CLEAR | int(self.model.enable) * regs.CTRL_ENABLE
        await self.write_reg("CTRL", value | int(self.model.learn) * regs.CTRL_LEARN)

    async def clear_errors(self, mask=regs.ERROR_ALL):
        await self.write_reg("ERROR", mask)

    async def check_counters(self, names=None):
        for name in names or plm.COUNTERS:
            value = await self.read_reg(name)
            expected = self.model.counters[name]
            self.check(value == expected, f"{name} reads {value}, model {expected}")

    async def check_errors(self):
        value = await self.read_reg("ERROR")
        self.check(value == self.model.errors, f"ERROR reads {value:#04x}, model {self.model.errors:#04x}")

    async def start(self, rule=None, base=0, count=0, syn_addr=0, enable=True, learn=True, clear=False):
        await self.reset()
        await self.check_reg("ID")
        if rule is not None:
            await self.set_rule(rule)
        await self.set_window(base, count, syn_addr)
        if clear:
            await self.clear()
        await self.set_ctrl(enable, learn)

    # ========================================================================
    # Table windows
    # ========================================================================
    async def load_rows(self, rows):
        """rows: {k: (a, n, e)}. ROW is written only when the staged a and n
        differ, because the staging register outlives each commit."""
        for k in sorted(rows):
            axon, neuron, elig = rows[k]
            axon &= plm.NUM_AXONS - 1
            neuron &= plm.NUM_NEURONS - 1
            if self.model.staged_row != (axon, neuron):
                await self.apb.write(regs.row_address(k), regs.pack_row(axon, neuron))
                self.model.window_write_row(axon, neuron)
            await self.apb.write(regs.elig_address(k), elig & regs.ELIG_MASK)
            self.model.window_write_elig(k, elig)

    async def dump_rows(self, ks):
        rows = {}
        for k in ks:
            axon, neuron = regs.unpack_row(await self.apb.read(regs.row_address(k)))
            elig = plm.to_signed(await self.apb.read(regs.elig_address(k)), 16)
            rows[k] = (axon, neuron, elig)
        return rows

    async def load_x(self, values):
        for axon, value in sorted(values.items()):
            await self.apb.write(regs.x_address(axon), value & regs.TRACE_MASK)
            self.model.set_x(axon, value)

    async def load_y(self, values):
        for neuron, value in sorted(values.items()):
            await self.apb.write(regs.y_address(neuron), value & regs.TRACE_MASK)
            self.model.set_y(neuron, value)

    async def dump_x(self, axons):
        return {axon: await self.apb.read(regs.x_address(axon)) for axon in axons}

    async def dump_y(self, neurons):
        return {neuron: await self.apb.read(regs.y_address(neuron)) for neuron in neurons}

    async def sync_model(self, rows=(), axons=range(plm.NUM_AXONS), neurons=range(plm.NUM_NEURONS)):
        """Take the block's tables into the model, for a random start state."""
        for k, (axon, neuron, elig) in (await self.dump_rows(rows)).items():
            self.model.set_row(k, axon, neuron, elig)
        for axon, value in (await self.dump_x(axons)).items():
            self.check(value >> 8 == 0, f"X[{axon}] reads {value:#x}, reserved bits set")
            self.model.set_x(axon, value)
        for neuron, value in (await self.dump_y(neurons)).items():
            self.check(value >> 8 == 0, f"Y[{neuron}] reads {value:#x}, reserved bits set")
            self.model.set_y(neuron, value)

    async def check_rows(self, ks):
        bad = 0
        for k, row in (await self.dump_rows(ks)).items():
            expected = self.model.row(k)
            if row != expected:
                bad += 1
                if bad <= 8:
                    self.fail(f"row {k}: (a, n, e) reads {row}, model {expected}")
        if bad > 8:
            self.fail(f"{bad} rows differ from the model")
        return bad

    async def check_traces(self, axons=(), neurons=()):
        bad = 0
        for name, values, model in (("X", await self.dump_x(axons), self.model.x),
                                    ("Y", await self.dump_y(neurons), self.model.y)):
            for unit, value in values.items():
                if value != int(model[unit]):
                    bad += 1
                    if bad <= 8:
                        self.fail(f"{name}[{unit}] reads {value}, model {int(model[unit])}")
        if bad > 8:
            self.fail(f"{bad} traces differ from the model")
        return bad

    def set_slot(self, address, value):
        """Memory contents before a test, given to the model as well."""
        self.memory.set_slot(address, value)
        self.model.set_slot(address, value)

    def check_memory(self):
        """Every slot that either side has written, which covers the whole
        memory because both start from the same contents."""
        bad = 0
        for address in sorted(set(self.memory.written) | set(self.model.slots)):
            seen, expected = self.memory.slot(address), self.model.slot(address)
            if seen != expected:
                bad += 1
                if bad <= 8:
                    self.fail(f"slot {address:#010x} holds {seen:#010x} (weight {plm.weight_of(seen)}), model "
                              f"{expected:#010x} (weight {plm.weight_of(expected)})")
        if bad > 8:
            self.fail(f"{bad} slots differ from the model")
        return bad

    def sample_units(self, rows, sample):
        """Axons and neurons of up to 64 of the given rows, up to sample units
        that fired in the last step, and sample others."""
        rows = list(rows)
        rows = self.random.sample(rows, min(64, len(rows)))
        axons = {int(self.model.axon[k]) for k in rows}
        neurons = {int(self.model.neuron[k]) for k in rows}
        if self.results:
            pre, post = self.results[-1].pre, self.results[-1].post
            axons.update(self.random.sample(pre, min(sample, len(pre))))
            neurons.update(self.random.sample(post, min(sample, len(post))))
        axons.update(self.random.sample(range(plm.NUM_AXONS), sample))
        neurons.update(self.random.sample(range(plm.NUM_NEURONS), sample))
        return sorted(axons), sorted(neurons)

    async def check_state(self, rows=None, sample=64, full_traces=False):
        """Rows (all below PLASTIC_COUNT unless given), traces of those rows
        plus a sample, and the memory."""
        rows = range(self.model.count) if rows is None else rows
        await self.check_rows(rows)
        if full_traces:
            await self.check_traces(range(plm.NUM_AXONS), range(plm.NUM_NEURONS))
        else:
            axons, neurons = self.sample_units(rows, sample)
            await self.check_traces(axons, neurons)
        self.check_memory()

    async def run_step(self, rise=0, drop=0, check=True, rows=None, sample=64):
        """One step, the writer drained and the state compared."""
        record = await self.step(rise, drop)
        await self.wait_writer_idle()
        if check:
            await self.check_state(rows, sample)
        return record
