# ============================================================================
# mesh_router_env.py : one-router testbench with neighbour link models
# ============================================================================

import logging
import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

import dv.model.pb_mesh_model as mm
from dv.model.pb_mesh_model import LINKS, LOCAL, PORT_NAMES, PORTS, Flit, RouterModel
from dv.tb import mesh_regs as regs

CLOCK_NS = 2.5
RESET_LONGEST_CYCLES = 6
DRAIN_LIMIT_CYCLES = 20000
STEP_LIMIT_CYCLES = 40000

# A write shows in STATUS, ERROR and the counters to a read set up this late
WRITE_EFFECT_CYCLES = 8

# Outputs that are low in reset and in the first cycle after it
QUIET_IN_RESET = (
    "s_axis_spk_tready",
    "m_axis_evt_tvalid",
    "link_tx_valid",
    "link_rx_credit",
    "link_live_out",
    "step_req",
    "s_apb_pready",
)

# ============================================================================
# Cover points
# ============================================================================
COVER_BINS = (
    "head_granted_over_cycles",
    "marker_meets_full_output",
    "marker_behind_hold",
    "record_list_wraps",
    "multicast_five_outputs",
    "contention_N",
    "contention_E",
    "contention_S",
    "contention_W",
    "contention_L",
)


@CoverPoint("mesh.router", xf=lambda name: name, bins=list(COVER_BINS))
def cover(name):
    pass


def cover_export():
    """Write the cover points beside the results file of the run."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path("build") / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    # YAML keeps the point's own name, where the XML export puts top. before it
    coverage_db.export_to_yaml(filename=str(folder / "cover_points.yml"))


def cover_report(log):
    """Log every bin of the router's cover point. Returns the bins never hit."""
    cover_export()
    point = coverage_db["mesh.router"]
    log.info("cover mesh.router: %d of %d bins", point.coverage, point.size)
    missing = []
    for name, hits in point.detailed_coverage.items():
        log.info("  %-28s %6d", name, hits)
        if hits == 0:
            missing.append(str(name))
    return missing


# ============================================================================
# Helpers
# ============================================================================
def stalls(rng, probability, longest=8):
    """Stall pattern: runs of 1 to longest stalled cycles."""
    while True:
        if probability and rng.random() < probability:
            for _ in range(rng.randint(1, longest)):
                yield True
        else:
            yield False


def level(signal):
    """Integer value of a signal, or None while any bit is X or Z."""
    try:
        return int(signal.value)
    except ValueError:
        return None


def flit_of(flits, port):
    """One link's flit from the value of the link bus, or None while unknown.

    Each link is resolved alone, because a netlist started from unknown values
    holds X in the flit register of every link that has not sent yet."""
    flit = flits[(port + 1) * mm.FLIT_WIDTH - 1 : port * mm.FLIT_WIDTH]
    return flit.to_unsigned() if flit.is_resolvable else None


def describe(flit):
    if flit.marker:
        return f"marker({flit.step:#06x})"
    return f"event(axon {flit.axon:#05x}, step {flit.step:#06x}, mask {flit.mask:#018x})"


# ============================================================================
# Scoreboard
# ============================================================================
class Copy:
    __slots__ = ("flit", "group", "optional")

    def __init__(self, flit, group):
        self.flit = flit
        self.group = group
        self.optional = False


class Group:
    """Copies of one flit that entered the router, for the grant cover."""

    __slots__ = ("links", "cycles")

    def __init__(self, links):
        self.links = links
        self.cycles = {}


class Scoreboard:
    """Expected copies per (input, output), each queue in arrival order."""

    def __init__(self):
        self.expected = {(source, output): deque() for source in PORTS for output in PORTS}
        self.grants = {output: [] for output in PORTS}
        self.lost = 0

    def clear(self):
        for queue in self.expected.values():
            queue.clear()

    def add(self, source, copies):
        links = {port for port in copies if port != LOCAL}
        group = Group(links)
        for output, flit in copies.items():
            self.expected[(source, output)].append(Copy(flit, group))
        if len(copies) == len(PORTS):
            cover("multicast_five_outputs")

    @staticmethod
    def same(expected, flit, output):
        if expected.step != flit.step or expected.axon != flit.axon:
            return False
        return output == LOCAL or expected.mask == flit.mask

    def lose(self, port):
        """A neighbour reset: what came from it, and what was granted to it,
        may be lost."""
        for output in PORTS:
            for copy in self.expected[(port, output)]:
                copy.optional = True
        for source in PORTS:
            for copy in list(self.expected[(source, port)])[:2]:
                copy.optional = True

    def discard_optional(self):
        for queue in self.expected.values():
            kept = [copy for copy in queue if not copy.optional]
            self.lost += len(queue) - len(kept)
            queue.clear()
            queue.extend(kept)

    def take(self, output, flit, cycle):
        """Source input of a copy seen on output, or None. Copies that may be
        lost are passed over."""
        waiting = [source for source in PORTS if self.expected[(source, output)]]
        for source in waiting:
            queue = self.expected[(source, output)]
            position = 0
            while position < len(queue) and queue[position].optional and not self.same(queue[position].flit, flit, output):
                position += 1
            if position == len(queue) or not self.same(queue[position].flit, flit, output):
                continue
            head = queue[position]
            backlog = {other for other in waiting if len(self.expected[(other, output)]) >= 3}
            self.grants[output].append((cycle, source, backlog))
            for _ in range(position):
                queue.popleft()
                self.lost += 1
            queue.popleft()
            if len(waiting) > 1:
                cover(f"contention_{PORT_NAMES[output]}")
            if output != LOCAL:
                head.group.cycles[output] = cycle
                if len(head.group.cycles) == len(head.group.links) > 1 and len(set(head.group.cycles.values())) > 1:
                    cover("head_granted_over_cycles")
            return source
        return None

    def heads(self, output):
        return {PORT_NAMES[source]: describe(self.expected[(source, output)][0].flit) for source in PORTS
                if self.expected[(source, output)]}

    def pending(self, output=None):
        return sum(1 for (_, out), queue in self.expected.items() if output is None or out == output
                   for copy in queue if not copy.optional)

    def pending_local_before(self, step):
        """Expected local events of a step before step, modulo 2^16."""
        count = 0
        for source in PORTS:
            for copy in self.expected[(source, LOCAL)]:
                if not copy.optional and 0 < (step - copy.flit.step) & mm.STEP_MASK < 0x8000:
                    count += 1
        return count


# ============================================================================
# Neighbour link model
# ============================================================================
class LinkModel:
    """The neighbour router on one link port.

    Its receiver takes the router's flits into a buffer of LINK_DEPTH entries
    and returns each credit as early as a router does, later while it stalls.
    Its sender sends its program into the router against credit. The program
    holds flits, ("after_marker", step) to wait until the router has sent
    marker(step) on this port, and ("wait", cycles)."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.name = PORT_NAMES[port]
        self.rng = random.Random(env.random.random())
        self.edge = port in env.model.edges
        self.enabled = not self.edge
        self.live_in_reset = False
        self.noise = False
        self.credit_noise = False
        self.hold_probability = 0.0
        self.hold_longest = 8
        self.frozen = False
        self.gap_probability = 0.0
        self.program = deque()

        # Stray credit pulses, which the router must ignore because it still
        # sees this live level low: None, "low" in every such cycle, or
        # "rise" only in those in which the level driven is already high.
        self.stray_credit = None
        self.stray_cycles = []
        self.reset()

    def reset(self):
        # receiver
        self.buffer = deque()
        self.credit = 0
        self.next_marker = self.env.model.step
        self.wire_count = 0
        self.credit_cycles = deque()
        self.credits_usable = 0
        self.zero_credit_cycle = -100
        self.received = []
        self.flits_received = 0
        self.markers_received = 0

        # sender
        self.credits = mm.LINK_DEPTH
        self.credit_pipe = deque()
        self.in_router = 0
        self.router_live = 0
        self.router_live_next = 0
        self.valid = 0
        self.flit = 0
        self.wait_until = 0
        self.resume_cycle = 0
        self.sent = []
        self.markers_sent = set()

        # live level
        self.live = 0
        self.live_low_cycles = 100

    # ------------------------------------------------------------------------
    # Program
    # ------------------------------------------------------------------------
    def send(self, *items):
        self.program.extend(items)

    def send_steps(self, steps, marker_gap=(0, 6)):
        """Events of each step followed by its marker, as a neighbour sends them.

        steps maps a step to its event flits. A neighbour can send step T + 1
        only after its own barrier of step T, which waits for marker(T) from
        this router."""
        first = True
        for step in sorted(steps, key=lambda value: (value - self.env.model.step) & mm.STEP_MASK):
            if not first:
                self.program.append(("after_marker", (step - 1) & mm.STEP_MASK))
            first = False
            self.program.extend(steps[step])
            gap = self.rng.randint(*marker_gap)
            if gap:
                self.program.append(("wait", gap))
            self.program.append(mm.marker_flit(step))

    @property
    def idle(self):
        return not self.program and not self.valid

    def sent_marker(self, step):
        return step in self.markers_sent

    # ------------------------------------------------------------------------
    # One clock edge
    # ------------------------------------------------------------------------
    def sample(self, cycle, tx_valid, tx_flit, rx_credit, live_out):
        """Outputs of the router towards this port during cycle."""
        env = self.env
        if self.edge:
            if tx_valid:
                env.fail(f"flit on the edge output {self.name}")
            if rx_credit:
                env.fail(f"credit on the edge input {self.name}")
            return

        if tx_valid:
            if tx_flit is None:
                env.fail(f"unknown flit on output {self.name}")
            else:
                self.receive(cycle, Flit.unpack(tx_flit))
            self.wire_count += 1

        # The router's counter as seen from here: a grant in cycle n is on the
        # wire in n + 1, and a credit high in cycle n is usable in n + 2.
        while self.credit_cycles and self.credit_cycles[0] <= cycle - 2:
            self.credit_cycles.popleft()
            self.credits_usable += 1
        if mm.LINK_DEPTH - self.wire_count + self.credits_usable <= 0:
            self.zero_credit_cycle = cycle

        if rx_credit and self.router_live and self.live:
            if self.in_router == 0:
                env.fail(f"credit on input {self.name} with no flit outstanding")
            else:
                self.in_router -= 1
                self.credit_pipe.append(cycle + 2)
        self.router_live_next = live_out

    def receive(self, cycle, flit):
        env = self.env
        if self.live_low_cycles >= 2:
            env.fail(f"{describe(flit)} on output {self.name} while the receiver is not live")
            return
        if len(self.buffer) >= mm.LINK_DEPTH:
            env.fail(f"{describe(flit)} on output {self.name} with the receiver buffer full")
        hold = 0
        if self.hold_probability and self.rng.random() < self.hold_probability:
            hold = self.rng.randint(1, self.hold_longest)
        ready = cycle + 2 + hold
        if self.buffer:
            ready = max(ready, self.buffer[-1])
        self.buffer.append(ready)
        self.received.append((cycle, flit))

        if flit.marker:
            self.markers_received += 1
            if flit.axon or flit.mask:
                env.fail(f"marker on output {self.name} carries axon {flit.axon:#x} mask {flit.mask:#x}")
            if flit.step != self.next_marker:
                env.fail(f"{describe(flit)} on output {self.name}, marker({self.next_marker:#06x}) expected")
            if cycle - self.zero_credit_cycle <= 4:
                cover("marker_meets_full_output")
            self.next_marker = (flit.step + 1) & mm.STEP_MASK
            return

        self.flits_received += 1
        region = env.model.regions[self.port]
        if not flit.mask or flit.mask & ~region:
            env.fail(f"{describe(flit)} on output {self.name} outside its region {region:#018x}")
        if flit.step != self.next_marker:
            env.fail(f"{describe(flit)} on output {self.name} on the wrong side of marker({self.next_marker:#06x})")
        env.check_released(flit.step, self.name)
        if env.scoreboard.take(self.port, flit, cycle) is None:
            env.fail(f"unexpected {describe(flit)} on output {self.name}; heads {env.scoreboard.heads(self.port)}")

    def drive(self, cycle):
        """Values towards the router for cycle + 1: (valid, flit, credit, live)."""
        env = self.env
        # An edge port ignores its valid, flit, credit and live level, which
        # carry noise here. The credit stays tied to zero, as the mesh ties
        # it, unless credit_noise is set as well.
        if self.edge:
            if self.noise:
                rng = self.rng
                valid, flit, live = rng.getrandbits(1), rng.getrandbits(mm.FLIT_WIDTH), rng.getrandbits(1)
                credit = rng.getrandbits(1) if self.credit_noise else 0
                return valid, flit, credit, live
            return 0, 0, 0, 0

        # A neighbour out of reset sees the router live one cycle after its own
        # live level rises, and can send from the cycle after that
        live = int(self.enabled and (self.live_in_reset or not env.in_reset))
        seen_low = env.in_reset or not self.live
        stray = int(seen_low and (self.stray_credit == "low" or self.stray_credit == "rise" and live))
        if stray:
            self.stray_cycles.append(cycle + 1)
        self.live_low_cycles = 0 if self.live else self.live_low_cycles + 1
        if self.live and not live and not env.in_reset:
            env.scoreboard.lose(self.port)
        if live and not self.live:
            self.resume_cycle = cycle + 2
        self.live = live
        router_live, self.router_live = self.router_live, self.router_live_next

        # receiver: one credit per freed entry
        self.credit = 0
        if not live:
            self.buffer.clear()
            self.wire_count = self.credits_usable = 0
            self.credit_cycles.clear()
        elif self.buffer and self.buffer[0] <= cycle and not self.frozen:
            self.buffer.popleft()
            self.credit = 1
            self.credit_cycles.append(cycle + 1)

        # sender: counter held at 8 while the router is not live
        self.valid = 0
        while self.credit_pipe and self.credit_pipe[0] <= cycle:
            self.credit_pipe.popleft()
            self.credits += 1
        if not router_live or not live or cycle < self.resume_cycle:
            self.credits = mm.LINK_DEPTH
            self.credit_pipe.clear()
            self.in_router = 0
            return 0, 0, self.credit | stray, live
        if self.credits > mm.LINK_DEPTH:
            env.fail(f"sender on input {self.name} holds {self.credits} credits")

        while self.program and not isinstance(self.program[0], Flit):
            kind, value = self.program[0]
            if kind == "wait":
                if not self.wait_until:
                    self.wait_until = cycle + value
                if cycle < self.wait_until:
                    break
                self.wait_until = 0
            elif kind == "after_marker":
                if (self.next_marker - value - 1) & mm.STEP_MASK >= 0x8000:
                    break
            self.program.popleft()

        if self.program and isinstance(self.program[0], Flit) and self.credits > 0:
            if self.gap_probability and self.rng.random() < self.gap_probability:
                return 0, 0, self.credit | stray, live
            flit = self.program.popleft()
            self.credits -= 1
            self.in_router += 1
            self.valid = 1
            self.flit = flit.pack()
            self.sent.append((cycle + 1, flit))
            if flit.marker:
                self.markers_sent.add(flit.step)
            env.link_flit_sent(self.port, flit)
        return self.valid, self.flit if self.valid else 0, self.credit | stray, live


# ============================================================================
# Environment
# ============================================================================
class MeshRouterEnv:
    def __init__(self, dut, x=3, y=4, mesh_x=8, mesh_y=8, seed=None):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.random = random.Random(self.seed)
        self.log = dut._log
        self.model = RouterModel(x, y, mesh_x, mesh_y)
        self.scoreboard = Scoreboard()
        self.failures = []

        self.cycle = 0
        self.in_reset = True
        self.release_cycle = None
        self.last_write_cycle = -WRITE_EFFECT_CYCLES
        self.flush = False
        self.steps_started = 0
        self.step_done_count = 0

        # tile
        self.spike_plan = {}
        self.step_req = 0
        self.step_done = 0
        self.step_done_driven = 0
        self.step_done_before = 0
        self.step_req_rise = Event()
        self.step_req_fall = Event()
        self.done_delay = (2, 12)
        self.drop_delay = (0, 6)
        self.tile_active = True
        self.spike_log = []
        self.event_log = []

        # event sink
        self.event_stalls = stalls(self.random, 0.0)
        self.event_ready = 0
        self.event_offer = None
        self.event_offer_cycle = None
        self.tile_en_cleared = None
        self.tile_en_settled = None

        # The clock rises as it starts, and Verilator starts rst_n at a random
        # level, so reset is driven at once to hold the checkers off that edge
        dut.rst_n.value = Immediate(0)
        dut.tile_x.value = x
        dut.tile_y.value = y
        dut.step_done.value = 0
        dut.m_axis_evt_tready.value = 0
        for name in ("link_rx_valid", "link_rx_flit", "link_tx_credit", "link_live_in"):
            getattr(dut, name).value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()

        master = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        master.return_int = True
        self.apb = regs.SerialApb(master)
        self.spikes = AxiStreamSource(
            AxiStreamBus.from_prefix(dut, "s_axis_spk"), dut.clk, reset=dut.rst_n, reset_active_level=False
        )
        for driver_log in (master.log, self.spikes.log):
            driver_log.setLevel(logging.WARNING)

        self.links = [LinkModel(self, port) for port in LINKS]
        self.driven = None
        cocotb.start_soon(self._clock_edges())
        cocotb.start_soon(self._tile())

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

    # ========================================================================
    # Geometry
    # ========================================================================
    def place(self, x, y):
        """New straps, driven in the next reset."""
        tables = (self.model.neurons, self.model.records)
        self.model = RouterModel(x, y, self.model.mesh_x, self.model.mesh_y)
        self.model.neurons, self.model.records = tables
        for link in self.links:
            link.edge = link.port in self.model.edges
            link.enabled = not link.edge
            link.program.clear()

    @property
    def live_links(self):
        return [link for link in self.links if not link.edge]

    # ========================================================================
    # Reset
    # ========================================================================
    async def reset(self, cycles=None, first_cycle=None):
        """Assert rst_n between clock edges and release it at a falling edge.

        first_cycle is called at the release, to drive the first cycle after
        reset."""
        if not self.in_reset:
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.dut.tile_x.value = self.model.x
        self.dut.tile_y.value = self.model.y
        self.in_reset = True
        self.model.reset()
        self.scoreboard.clear()
        self.flush = False
        self.event_offer = None
        self.tile_en_cleared = None
        self.tile_en_settled = None
        self.steps_started = 0
        self.step_done_count = 0
        self.step_req = 0
        self.step_done = 0
        for link in self.links:
            link.reset()
        for _ in range(cycles or self.random.randint(mm.MIN_RESET_CYCLES, RESET_LONGEST_CYCLES)):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle + 1
        if first_cycle:
            first_cycle()
            self.driven = None

    async def start(self, step=0, tile_en=True, run=False):
        await self.reset()
        await self.wait_cycles(2)
        if step:
            await self.write_step(step)
        await self.write_ctrl(run=run, tile_en=tile_en)

    # ========================================================================
    # Registers
    # ========================================================================
    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def read_reg(self, name, error=False):
        if name in ("STATUS", "ERROR") or name.startswith("CNT_"):
            while self.cycle - self.last_write_cycle < WRITE_EFFECT_CYCLES:
                await RisingEdge(self.dut.clk)
        return await regs.read_reg(self.apb, name, error)

    async def write_reg(self, name, value, error=False):
        await regs.write_reg(self.apb, name, value, error)
        self.last_write_cycle = self.cycle

    async def write_ctrl(self, run=False, tile_en=True, flush=False, error=False):
        value = (regs.CTRL_RUN if run else 0) | (regs.CTRL_TILE_EN if tile_en else 0) | (regs.CTRL_FLUSH if flush else 0)
        await self.write_reg("CTRL", value, error)
        if not error:
            # A beat can still enter the event port register in the cycle
            # after the write, so the sink is accounted two cycles later
            if self.model.tile_en and not tile_en:
                self.tile_en_cleared = self.cycle
                self.tile_en_settled = self.cycle + 2
            self.model.tile_en = tile_en
            self.flush = flush

    def _tile_en_cleared(self):
        """Every event still expected at the tile is sunk, except the beat
        waiting in the event port register, which stays expected."""
        self.tile_en_settled = None
        waiting = None
        if self.event_offer is not None:
            axon, step, _ = mm.unpack_event_beat(self.event_offer)
            waiting = mm.event_flit(axon, step, 0)
        for source in PORTS:
            for copy in self.scoreboard.expected[(source, LOCAL)]:
                if copy.optional:
                    continue
                if waiting is not None and self.scoreboard.same(copy.flit, waiting, LOCAL):
                    waiting = None
                    continue
                copy.optional = True
                self.model.count("CNT_EVENTS_EJECTED", -1)
                self.model.count("CNT_EVENTS_SUNK")

    async def write_step(self, step):
        await self.write_reg("STEP", step)
        self.model.step = step & mm.STEP_MASK
        for link in self.links:
            link.next_marker = self.model.step

    async def write_neuron(self, neuron, base, count):
        await regs.write_neuron(self.apb, neuron, base, count)
        self.model.set_neuron(neuron, base, count)

    async def write_record(self, index, mask, axon):
        await regs.write_record(self.apb, index, mask, axon)
        self.model.set_record(index, mask, axon)

    async def load_tables(self, neurons, records):
        """neurons: {neuron: (base, count)}, records: {index: (mask, axon)}"""
        for index, (mask, axon) in records.items():
            await self.write_record(index, mask, axon)
        for neuron, (base, count) in neurons.items():
            await self.write_neuron(neuron, base, count)

    async def check_counters(self, names=None):
        """Counters, ERROR and STEP against the model, with the router idle."""
        for name in names or mm.COUNTERS:
            value = await self.read_reg(name)
            expected = self.model.read_counter(name)
            self.check(value == expected, f"{name} reads {value}, model {expected}")
        value = await self.read_reg("ERROR")
        self.check(value == self.model.error_flags, f"ERROR reads {value:#x}, model {self.model.error_flags:#x}")
        value = await self.read_reg("STEP")
        self.check(value == self.model.step, f"STEP reads {value:#06x}, model {self.model.step:#06x}")

    # ========================================================================
    # Stalls
    # ========================================================================
    def set_stalls(self, spikes=0.0, events=0.0, link_hold=0.0, link_gaps=0.0):
        rng = random.Random(self.random.random())
        self.spikes.set_pause_generator(stalls(rng, spikes) if spikes else None)
        self.event_stalls = stalls(rng, events)
        for link in self.links:
            link.hold_probability = link_hold
            link.gap_probability = link_gaps

    # ========================================================================
    # Traffic
    # ========================================================================
    def plan(self, step, beats):
        """Spike beats the tile sends in step, each a neuron or (neuron, step)."""
        self.spike_plan.setdefault(step & mm.STEP_MASK, []).extend(beats)

    def send_spikes(self, beats):
        """Offer spike beats now, outside the tile's own handshake."""
        for beat in beats:
            neuron, step = beat if isinstance(beat, tuple) else (beat, self.model.step)
            word = mm.spike_beat(neuron, step)
            self.spikes.send_nowait(AxiStreamFrame(word.to_bytes(4, "little")))

    def link_flit_sent(self, port, flit):
        if flit.marker:
            behind = (flit.step - self.model.step) & mm.STEP_MASK == 1
            if behind and any(link.next_marker == self.model.step for link in self.live_links):
                cover("marker_behind_hold")
            return
        copies = self.model.route(flit, port)
        self._expect(port, copies)

    def check_released(self, step, where):
        """An event of step S + 1 needs the barrier of S, so every marker of S."""
        if step == self.model.step:
            return
        missing = [link.name for link in self.live_links if link.enabled and not link.sent_marker(self.model.step)]
        if self.model.tile_en and self.step_done_count <= self.steps_started - 1:
            missing.append("step_done")
        if missing:
            self.fail(f"event of step {step:#06x} on {where} before the barrier of step {self.model.step:#06x} "
                      f"could complete, waiting for {', '.join(missing)}")

    def _expect(self, source, copies):
        if LOCAL in copies and not self.model.tile_en:
            copies = {port: flit for port, flit in copies.items() if port != LOCAL}
        self.scoreboard.add(source, copies)

    def _spike(self, word, request):
        neuron = word & (mm.NUM_NEURONS - 1)
        step = (word >> 16) & mm.STEP_MASK
        open_window = bool(request) and not self.step_done_before
        self.spike_log.append((self.cycle, neuron, step, open_window))
        base, count = self.model.neurons.get(neuron, (0, 0))
        if open_window and step == self.model.step and base + count > mm.NUM_RECORDS:
            cover("record_list_wraps")
        for flit in self.model.spike(neuron, step, open_window, self.flush):
            self._expect(LOCAL, self.model.route(flit, LOCAL))

    def _event(self, word):
        axon, step, reserved = mm.unpack_event_beat(word)
        self.event_log.append((self.cycle, axon, step))
        self.check(reserved == 0, f"event beat {word:#010x} has reserved bits set")
        # A CTRL write takes effect in the cycle after it completes
        waited = self.tile_en_cleared is not None and self.event_offer_cycle <= self.tile_en_cleared + 1
        self.check(self.model.tile_en or waited, f"event beat {word:#010x} offered with TILE_EN clear")
        earlier = self.scoreboard.pending_local_before(step)
        self.check(not earlier, f"event tag {step:#06x} ahead of {earlier} events of an earlier step")
        self.check_released(step, "the event port")
        if self.scoreboard.take(LOCAL, mm.event_flit(axon, step, 0), self.cycle) is None:
            self.fail(f"unexpected event axon {axon:#05x} tag {step:#06x}; heads {self.scoreboard.heads(LOCAL)}")

    # ========================================================================
    # Clock edges
    # ========================================================================
    async def _clock_edges(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle

            if self.in_reset or cycle == self.release_cycle:
                self._check_quiet("during reset" if self.in_reset else "in the first cycle after reset")
                self._drive(cycle)
                continue

            tx_valid = level(dut.link_tx_valid)
            rx_credit = level(dut.link_rx_credit)
            live_out = level(dut.link_live_out)
            self.check(tx_valid is not None, f"link_tx_valid is {dut.link_tx_valid.value}")
            self.check(rx_credit is not None, f"link_rx_credit is {dut.link_rx_credit.value}")
            self.check(live_out in (0, 0xF), f"link_live_out is {dut.link_live_out.value}")
            tx_flits = dut.link_tx_flit.value
            for link in self.links:
                valid = (tx_valid or 0) >> link.port & 1
                link.sample(cycle, valid, flit_of(tx_flits, link.port) if valid else 0,
                            (rx_credit or 0) >> link.port & 1, (live_out or 0) >> link.port & 1)

            request = level(dut.step_req)
            self.check(request is not None, "step_req is unknown")
            if request and not self.step_req:
                self._step_started()
            elif self.step_req and not request:
                self.check(self.step_done_before, "step_req fell before step_done was seen")
                self.step_req_fall.set()
            self.step_req = request or 0

            if level(dut.s_axis_spk_tvalid) and level(dut.s_axis_spk_tready):
                self._spike(level(dut.s_axis_spk_tdata) or 0, request)

            # A waiting beat stays offered and unchanged whatever CTRL does
            valid = level(dut.m_axis_evt_tvalid)
            self.check(valid is not None, "m_axis_evt_tvalid is unknown")
            word = level(dut.m_axis_evt_tdata) if valid else None
            if self.event_offer is not None and not valid:
                self.fail(f"event beat {self.event_offer:#010x} withdrawn before its handshake")
            elif self.event_offer is not None and word != self.event_offer:
                self.fail(f"event beat changed from {self.event_offer:#010x} to {word} before its handshake")
            if valid and self.event_offer is None:
                self.event_offer_cycle = cycle
            if valid and self.event_ready:
                self._event(word or 0)
                self.event_offer = None
            elif valid:
                self.event_offer = word
            else:
                self.event_offer = None
            if self.tile_en_settled is not None and cycle >= self.tile_en_settled:
                self._tile_en_cleared()

            self._drive(cycle)

    def _check_quiet(self, when):
        if self.cycle < 3:
            return
        for name in QUIET_IN_RESET:
            value = level(getattr(self.dut, name))
            if value != 0:
                self.fail(f"{name} is {getattr(self.dut, name).value} {when}")

    def _drive(self, cycle):
        valid = word = credit = live = 0
        for link in self.links:
            link_valid, link_flit, link_credit, link_live = link.drive(cycle)
            valid |= link_valid << link.port
            word |= link_flit << (link.port * mm.FLIT_WIDTH)
            credit |= link_credit << link.port
            live |= link_live << link.port
        driven = (valid, word, credit, live)
        if driven != self.driven:
            dut = self.dut
            dut.link_rx_valid.value = valid
            dut.link_rx_flit.value = word
            dut.link_tx_credit.value = credit
            dut.link_live_in.value = live
            self.driven = driven

        self.event_ready = 0 if self.in_reset else int(not next(self.event_stalls))
        self.dut.m_axis_evt_tready.value = self.event_ready
        self.step_done_before = self.step_done_driven
        self.step_done_driven = self.step_done
        self.dut.step_done.value = self.step_done

    # ========================================================================
    # Tile
    # ========================================================================
    def _step_started(self):
        if self.steps_started:
            self.complete_barrier()
        self.steps_started += 1
        earlier = self.scoreboard.pending_local_before(self.model.step)
        self.check(not earlier, f"step_req of step {self.model.step:#06x} with {earlier} earlier events pending")
        self.step_req_rise.set()

    def complete_barrier(self):
        step = self.model.step
        for link in self.live_links:
            if link.enabled:
                self.check(link.next_marker != step, f"barrier of step {step:#06x} done before marker on {link.name}")
        self.model.complete_barrier()

    async def _tile(self):
        """The tile's side of the step handshake, sending its planned spikes."""
        while True:
            await self.step_req_rise.wait()
            self.step_req_rise.clear()
            if not self.tile_active:
                continue
            step = self.model.step
            self.send_spikes([beat if isinstance(beat, tuple) else (beat, step)
                              for beat in self.spike_plan.pop(step, [])])
            await self.spikes.wait()
            await self.wait_cycles(self.random.randint(*self.done_delay))
            self.step_done = 1
            self.step_done_count += 1
            if self.step_req:
                self.step_req_fall.clear()
                await self.step_req_fall.wait()
            await self.wait_cycles(self.random.randint(*self.drop_delay))
            self.step_done = 0

    async def run_to_step(self, step, limit=STEP_LIMIT_CYCLES):
        """Poll STEP until it reads step and account the last barrier."""
        start = self.cycle
        while True:
            value = await self.read_reg("STEP")
            status = await self.read_reg("STATUS")
            if value == step & mm.STEP_MASK and status & regs.STATUS_ARMED and not status & regs.STATUS_BUSY:
                break
            if self.cycle - start > limit:
                self.fail(f"STEP reads {value:#06x} after {limit} cycles, {step:#06x} awaited; STATUS {status:#x}")
                return
        for _ in range(1 << 16):
            if self.model.step == step & mm.STEP_MASK:
                break
            self.complete_barrier()
        self.steps_started = 0
        self.step_done_count = 0
        self.check(self.model.step == step & mm.STEP_MASK, f"model at step {self.model.step:#06x}, router at {step:#06x}")

    async def run_steps(self, steps, events=None):
        """Run steps with the tile and every neighbour taking part.

        events(link, step) gives the event flits a neighbour sends in a step.
        STOP holds the router in front of the step after the last."""
        first = self.model.step
        numbers = [(first + k) & mm.STEP_MASK for k in range(steps)]
        for link in self.live_links:
            link.send_steps({step: events(link, step) if events else [] for step in numbers})
        last = (first + steps) & mm.STEP_MASK
        await self.write_reg("STOP", regs.STOP_ENABLE | last)
        await self.write_ctrl(run=True, tile_en=self.model.tile_en)
        await self.run_to_step(last)
        await self.write_ctrl(run=False, tile_en=self.model.tile_en)
        await self.drain()

    async def drain(self, limit=DRAIN_LIMIT_CYCLES):
        """Wait until every expected copy has left and every link is quiet."""
        start = self.cycle
        while True:
            await RisingEdge(self.dut.clk)
            busy = (
                self.scoreboard.pending()
                or not self.spikes.idle()
                or any(not link.idle or link.buffer for link in self.links)
            )
            if not busy:
                self.scoreboard.discard_optional()
                break
            if self.cycle - start > limit:
                for output in PORTS:
                    if self.scoreboard.pending(output):
                        self.fail(f"{self.scoreboard.pending(output)} copies never left on "
                                  f"{PORT_NAMES[output]}; heads {self.scoreboard.heads(output)}")
                for link in self.links:
                    if link.program:
                        self.fail(f"link {link.name} still holds {len(link.program)} program items")
                return
        await self.wait_cycles(30)
