# ============================================================================
# mesh_grid_env.py : mesh of routers and tile models, model checks
# ============================================================================

import random
from collections import Counter, defaultdict
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time

import dv.model.pb_mesh_model as mm
import dv.tb.mesh_regs as regs
from dv.model.pb_mesh_model import MeshModel

CLOCK_NS = 2.5
APB_ADDR_W = 17
RESET_CYCLES = 6
POLL_CYCLES = 32
STEP_LIMIT_CYCLES = 20000
STALL_LIMIT_CYCLES = 4000

# A write shows in STATUS, ERROR and the counters to a read set up this late
WRITE_EFFECT_CYCLES = 8

# Axon bits [11:8] name the source tile in every generated record, so the
# order of each source can be picked out at a destination
SOURCE_SHIFT = 8

# Counters that the model keeps, CNT_BARRIER_CYCLES being a length
MODEL_COUNTERS = tuple(name for name in regs.REGISTERS if name.startswith("CNT_") and name != "CNT_BARRIER_CYCLES")

SPIKE_DEPTH = 8192
EVENT_LOG_DEPTH = 32768
STEP_LOG_DEPTH = 2048
MASK32 = 0xFFFFFFFF

# Tile model states
TILE_IDLE, TILE_PHASE, TILE_SEND, TILE_DONE = range(4)


@dataclass
class Event:
    cycle: int
    axon: int
    tag: int

    @property
    def source(self):
        return self.axon >> SOURCE_SHIFT


@dataclass
class StepRun:
    plan: list
    start_step: int
    end_step: int
    marks: list


@dataclass
class StepRecord:
    step: int
    request: int
    done: int
    spikes: int
    early_drop: bool


class ApbError(Exception):
    pass


def source_axon(source, rng):
    return source << SOURCE_SHIFT | rng.randrange(1 << SOURCE_SHIFT)


# ============================================================================
# Environment
# ============================================================================
class MeshGridEnv:
    def __init__(self, dut, seed=None):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.random = random.Random(self.seed)
        self.log = dut._log
        self.mesh_x = int(dut.MESH_X.value)
        self.mesh_y = int(dut.MESH_Y.value)
        self.tiles = self.mesh_x * self.mesh_y
        self.all_mask = (1 << self.tiles) - 1
        self.model = MeshModel(self.mesh_x, self.mesh_y)
        self.failures = []

        # Tile model settings
        self.spike_stall = [0] * self.tiles
        self.event_stall = [0] * self.tiles
        self.event_block = [0] * self.tiles
        self.phase_cycles = [0] * self.tiles
        self.contract_check = [1] * self.tiles
        self.spike_tails = [0] * self.tiles
        self.tile_models = [dut.g_tile[tile].u_tile for tile in range(self.tiles)]

        # Logs read so far
        self.events = [[] for _ in range(self.tiles)]
        self.step_records = [[] for _ in range(self.tiles)]
        self.ctrl = [0] * self.tiles
        self.planned = {}

        self.apb_lock = Lock()
        self.apb_edge_time = None
        self.write_cycle = [-WRITE_EFFECT_CYCLES] * self.tiles

        # The first edge comes half a cycle late, after the inputs above
        self._drive_defaults()
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)

    def _drive_defaults(self):
        dut = self.dut

        # Verilator starts every input at a random level, and a clock that
        # starts high would give the link checkers an edge at time 0 with
        # random inputs, so the clock and resets are driven low at once
        dut.clk.value = Immediate(0)
        dut.router_rst_n.value = Immediate(0)
        dut.tile_rst_n.value = Immediate(0)
        for name in ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata"):
            getattr(dut, name).value = 0
        for name in ("step_load", "step_load_value", "spike_force", "spike_force_tvalid", "spike_force_tdata",
                     "link_force", "link_force_rx_valid", "link_force_rx_flit", "link_force_tx_credit",
                     "link_force_live_in"):
            getattr(dut, name).value = 0
        dut.link_check.value = 0
        self._write_settings()

    @property
    def cycle(self):
        return int(self.dut.cycle.value)

    def xy(self, tile):
        return mm.tile_xy(tile, self.mesh_x)

    def tile_of(self, x, y):
        return mm.tile_index(x, y, self.mesh_x)

    # ========================================================================
    # Failures
    # ========================================================================
    def fail(self, message):
        if len(self.failures) < 40:
            self.log.error("cycle %d: %s", self.cycle, message)
        self.failures.append(message)

    def check(self, condition, message):
        if not condition:
            self.fail(message)
        return condition

    def finish(self):
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_for(self, predicate, limit, what, poll=POLL_CYCLES):
        """Poll a testbench-side condition every poll cycles."""
        start = self.cycle
        while not predicate():
            if self.cycle - start > limit:
                raise AssertionError(f"{what} not reached within {limit} cycles")
            await self.cycles(poll)
        return self.cycle

    # ========================================================================
    # Tile model settings
    # ========================================================================
    def _write_settings(self):
        dut = self.dut

        def pack(values, width):
            return sum((value & ((1 << width) - 1)) << (width * tile) for tile, value in enumerate(values))

        dut.spike_stall.value = pack(self.spike_stall, 8)
        dut.event_stall.value = pack(self.event_stall, 8)
        dut.event_block.value = pack(self.event_block, 1)
        dut.phase_cycles.value = pack(self.phase_cycles, 8)
        dut.contract_check.value = pack(self.contract_check, 1)
        dut.spike_tail.value = pack(self.spike_tails, 16)

    def set_tiles(self, tiles=None, spike_stall=None, event_stall=None, event_block=None, phase=None, check=None):
        """Stall chances are in 1/256 per cycle, phase is the longest random
        delay between step_req and the first spike."""
        for tile in self.tiles_of(tiles):
            if spike_stall is not None:
                self.spike_stall[tile] = spike_stall
            if event_stall is not None:
                self.event_stall[tile] = event_stall
            if event_block is not None:
                self.event_block[tile] = int(event_block)
            if phase is not None:
                self.phase_cycles[tile] = phase
            if check is not None:
                self.contract_check[tile] = int(check)
        self._write_settings()

    def random_stalls(self, tiles=None, spike=(0, 120), event=(0, 120), phase=(0, 40)):
        for tile in self.tiles_of(tiles):
            self.set_tiles([tile], spike_stall=self.random.randint(*spike), event_stall=self.random.randint(*event),
                           phase=self.random.randint(*phase))

    def set_tile_ready(self, tile, ready):
        """Hold the tile's event tready low, or let it take events again.
        Returns the events the model expects it to take at once."""
        self.set_tiles([tile], event_block=not ready)
        return self.model.set_tile_ready(tile, ready)

    def event_port(self, tile):
        """tvalid and tdata of the router's event port at tile."""
        valid = int(self.dut.evt_tvalid.value) >> tile & 1
        data = int(self.dut.evt_tdata.value) >> (32 * tile) & MASK32
        return valid, data

    def tiles_of(self, tiles):
        return range(self.tiles) if tiles is None else tiles

    async def load_tile_step(self, step, tiles=None):
        """Write the step of the tile models, which also empties their spike
        queues. The tiles must be idle."""
        mask = sum(1 << tile for tile in self.tiles_of(tiles))
        self.dut.step_load_value.value = step & mm.STEP_MASK
        self.dut.step_load.value = mask
        await RisingEdge(self.dut.clk)
        self.dut.step_load.value = 0
        await RisingEdge(self.dut.clk)

    def queue_spikes(self, tile, step, neurons):
        """Spike beats of one step, sent in the order given."""
        handle = self.tile_models[tile]
        head = int(handle.spike_head.value)
        used = (self.spike_tails[tile] - head) & 0xFFFF
        if used + len(neurons) >= SPIKE_DEPTH:
            raise AssertionError(f"tile {tile}: spike queue full")
        tail = self.spike_tails[tile]
        for neuron in neurons:
            handle.spike_beat[tail % SPIKE_DEPTH].value = mm.spike_beat(neuron, step)
            tail = (tail + 1) & 0xFFFF
        self.spike_tails[tile] = tail
        self._write_settings()

    def spikes_pending(self, tile):
        return (self.spike_tails[tile] - int(self.tile_models[tile].spike_head.value)) & 0xFFFF

    # ========================================================================
    # Logs
    # ========================================================================
    def collect(self):
        """Read the new entries of every tile log."""
        for tile, handle in enumerate(self.tile_models):
            count = int(handle.event_count.value)
            if count > EVENT_LOG_DEPTH:
                raise AssertionError(f"tile {tile}: {count} events overflow the log")
            for index in range(len(self.events[tile]), count):
                word = int(handle.event_log[index].value)
                beat = word & MASK32
                axon, tag, reserved = mm.unpack_event_beat(beat)
                self.check(reserved == 0, f"tile {tile}: event beat {beat:#010x} has reserved bits set")
                self.events[tile].append(Event(word >> 32, axon, tag))
            count = int(handle.step_count.value)
            if count > STEP_LOG_DEPTH:
                raise AssertionError(f"tile {tile}: {count} steps overflow the log")
            for index in range(len(self.step_records[tile]), count):
                word = int(handle.step_log[index].value)
                self.step_records[tile].append(
                    StepRecord(
                        step=(word >> 48) & 0xFFFF,
                        request=(word >> 96) & MASK32,
                        done=(word >> 64) & MASK32,
                        spikes=(word >> 32) & 0xFFFF,
                        early_drop=bool(word & MASK32),
                    )
                )

    def forget_logs(self, tiles=None):
        """After a tile model reset its logs start again from entry 0."""
        for tile in self.tiles_of(tiles):
            self.events[tile] = []
            self.step_records[tile] = []

    def mark(self):
        """Log positions, to check only what follows."""
        self.collect()
        return [len(events) for events in self.events], [len(records) for records in self.step_records]

    def steps_done(self, tile):
        return int(self.tile_models[tile].step_count.value)

    def contract_errors(self, tile):
        return int(self.tile_models[tile].contract_errors.value)

    # ========================================================================
    # APB
    # ========================================================================
    async def apb(self, tile, offset, write=False, data=0):
        """One APB transfer. Returns (PRDATA, PSLVERR)."""
        dut = self.dut
        async with self.apb_lock:
            # Start right after an edge, so the setup phase is a whole cycle
            if self.apb_edge_time != get_sim_time("step"):
                await RisingEdge(dut.clk)
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = int(write)
            dut.s_apb_paddr.value = tile << APB_ADDR_W | offset
            dut.s_apb_pwdata.value = data & MASK32
            await RisingEdge(dut.clk)
            dut.s_apb_penable.value = 1
            for _ in range(64):
                await RisingEdge(dut.clk)
                if int(dut.s_apb_pready.value):
                    break
            else:
                raise ApbError(f"tile {tile} offset {offset:#07x}: no PREADY within 64 cycles")
            result = int(dut.s_apb_prdata.value), int(dut.s_apb_pslverr.value)
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            self.apb_edge_time = get_sim_time("step")
            if write:
                self.write_cycle[tile] = self.cycle
            return result

    @staticmethod
    def offset(name):
        return regs.REGISTERS[name] if isinstance(name, str) else name

    async def read(self, tile, name, error=False):
        offset = self.offset(name)
        if isinstance(name, str) and (name in ("STATUS", "ERROR") or name.startswith("CNT_")):
            while self.cycle - self.write_cycle[tile] < WRITE_EFFECT_CYCLES:
                await RisingEdge(self.dut.clk)
        data, slverr = await self.apb(tile, offset)
        if slverr != error:
            raise ApbError(f"tile {tile}: read of {name} answered PSLVERR {slverr}, expected {int(error)}")
        return data

    async def write(self, tile, name, value, error=False):
        data, slverr = await self.apb(tile, self.offset(name), True, value)
        if slverr != error:
            raise ApbError(f"tile {tile}: write of {value:#x} to {name} answered PSLVERR {slverr}, "
                           f"expected {int(error)}")

    async def read_all(self, name, tiles=None):
        return [await self.read(tile, name) for tile in self.tiles_of(tiles)]

    async def write_ctrl(self, tile, value, error=False):
        await self.write(tile, "CTRL", value, error)
        if not error:
            self.ctrl[tile] = value & regs.CTRL_MASK
            self.model.set_tile_en(tile, value & regs.CTRL_TILE_EN)
            if value & regs.CTRL_FLUSH:
                self.model.routers[tile].flush()

    async def set_ctrl(self, tiles=None, run=None, tile_en=None, flush=None):
        """Change CTRL bits, keeping the others."""
        for tile in self.tiles_of(tiles):
            value = self.ctrl[tile]
            for bit, level in ((regs.CTRL_RUN, run), (regs.CTRL_TILE_EN, tile_en), (regs.CTRL_FLUSH, flush)):
                if level is not None:
                    value = value | bit if level else value & ~bit
            await self.write_ctrl(tile, value)

    async def write_step(self, step, tiles=None):
        for tile in self.tiles_of(tiles):
            await self.write(tile, "STEP", step & mm.STEP_MASK)
            self.model.routers[tile].step = step & mm.STEP_MASK

    async def write_stop(self, step, enable=True, tiles=None):
        value = (step & mm.STEP_MASK) | (regs.STOP_ENABLE if enable else 0)
        for tile in self.tiles_of(tiles):
            await self.write(tile, "STOP", value)

    async def status(self, tile):
        return await self.read(tile, "STATUS")

    async def wait_status(self, field, level=True, tiles=None, limit=STEP_LIMIT_CYCLES):
        """Poll STATUS until field (a mask) reads level at every tile."""
        start = self.cycle
        for tile in self.tiles_of(tiles):
            while bool(await self.status(tile) & field) != level:
                if self.cycle - start > limit:
                    raise AssertionError(f"tile {tile}: STATUS {field:#x} not {int(level)} within {limit} cycles")
                await self.cycles(8)
        return self.cycle

    # ========================================================================
    # Tables
    # ========================================================================
    async def write_neuron(self, tile, neuron, base, count):
        await self.write(tile, regs.neuron_address(neuron), mm.pack_neuron_entry(base, count))
        self.model.set_neuron(tile, neuron, base, count)

    async def write_record(self, tile, index, mask, axon):
        await self.write(tile, regs.record_address(index, regs.RECORD_MASK_LO), mask & MASK32)
        await self.write(tile, regs.record_address(index, regs.RECORD_MASK_HI), (mask >> 32) & MASK32)
        await self.write(tile, regs.record_address(index, regs.RECORD_AXON), axon & mm.AXON_MASK)
        self.model.set_record(tile, index, mask, axon)

    async def load_tables(self, tile, neurons, records):
        """neurons maps a neuron to (base, count), records an index to (mask,
        axon). Unwritten entries read as zero in the model, so the test
        writes every entry it uses."""
        for index, (mask, axon) in sorted(records.items()):
            await self.write_record(tile, index, mask, axon)
        for neuron, (base, count) in sorted(neurons.items()):
            await self.write_neuron(tile, neuron, base, count)

    # ========================================================================
    # Reset
    # ========================================================================
    async def reset_mesh(self, cycles=RESET_CYCLES, tiles_too=True):
        """Reset every router, and the tile models with them."""
        await self.reset_routers(range(self.tiles), cycles, tiles_too)
        self.dut.link_check.value = 1

    async def reset_router(self, tile, cycles=RESET_CYCLES, tile_too=False):
        await self.reset_routers([tile], cycles, tile_too)

    async def reset_routers(self, tiles, cycles=RESET_CYCLES, tiles_too=False):
        """Reset the routers of tiles together, and their tile models with
        tiles_too."""
        dut = self.dut
        mask = sum(1 << tile for tile in tiles)
        await FallingEdge(dut.clk)
        await Timer(0.3, unit="ns")
        dut.router_rst_n.value = int(dut.router_rst_n.value) & ~mask
        if tiles_too:
            dut.tile_rst_n.value = int(dut.tile_rst_n.value) & ~mask
        for tile in tiles:
            self.model.routers[tile].reset()
            self.model.set_tile_en(tile, False)
            self.ctrl[tile] = 0
            if tiles_too:
                self.spike_tails[tile] = 0
                self.forget_logs([tile])
        self._write_settings()
        await self.cycles(cycles)

        # Release between edges, as the system does
        await FallingEdge(dut.clk)
        dut.router_rst_n.value = int(dut.router_rst_n.value) | mask
        if tiles_too:
            dut.tile_rst_n.value = int(dut.tile_rst_n.value) | mask
        await RisingEdge(dut.clk)

    # ========================================================================
    # Start-up
    # ========================================================================
    async def start(self, step=0, tile_en=True):
        """Reset, step number in routers and tiles, TILE_EN set, RUN clear."""
        await self.reset_mesh()
        await self.cycles(2)
        for tile in range(self.tiles):
            config = await self.read(tile, "CONFIG")
            x, y = self.xy(tile)
            expected = regs.config_value(x, y, self.mesh_x, self.mesh_y)
            self.check(config == expected, f"tile {tile}: CONFIG {config:#x}, expected {expected:#x}")
        if step:
            await self.write_step(step)
        await self.load_tile_step(step)
        if tile_en:
            await self.set_ctrl(tile_en=True)

    # ========================================================================
    # Steps
    # ========================================================================
    async def run_steps(self, plan, limit=STEP_LIMIT_CYCLES):
        """Run one step per entry of plan, a list of {tile: [neuron, ...]},
        from the current S, and hold the mesh in front of the next step.
        Returns the model's StepResults."""
        return await self.end_steps(await self.begin_steps(plan), limit)

    async def begin_steps(self, plan):
        """Queue the spikes of plan, move STOP behind it and set RUN."""
        start_step = self.model.step
        for offset, spikes in enumerate(plan):
            step = (start_step + offset) & mm.STEP_MASK
            for tile in range(self.tiles):
                neurons = spikes.get(tile, [])
                self.queue_spikes(tile, step, neurons)
                self.planned[(tile, step)] = len(neurons)
        end_step = (start_step + len(plan)) & mm.STEP_MASK

        # With RUN still set, the first STOP write lets steps start
        marks = [self.steps_done(tile) for tile in range(self.tiles)]
        await self.write_stop(end_step)
        await self.set_ctrl(run=True)
        return StepRun(plan, start_step, end_step, marks)

    async def end_steps(self, run, limit=STEP_LIMIT_CYCLES):
        """Wait for the steps of run and play them on the model."""
        await self.wait_stopped(run.end_step, run.marks, len(run.plan), limit)
        return [self.model.run_step(spikes) for spikes in run.plan]

    def tile_state(self, tile):
        return int(self.tile_models[tile].state.value)

    async def wait_tile_state(self, states, limit=STEP_LIMIT_CYCLES, tiles=None):
        """Wait until some tile model is in one of states. Returns the tile."""
        start = self.cycle
        while True:
            for tile in self.tiles_of(tiles):
                if self.tile_state(tile) in states:
                    return tile
            if self.cycle - start > limit:
                raise AssertionError(f"no tile reached state {states} within {limit} cycles")
            await RisingEdge(self.dut.clk)

    async def wait_quiet(self, cycles=300, limit=STEP_LIMIT_CYCLES):
        """Wait until the tile logs have not moved for cycles cycles."""
        last = self.progress()
        still = self.cycle
        start = self.cycle
        while self.cycle - still < cycles:
            await self.cycles(POLL_CYCLES)
            now = self.progress()
            if now != last:
                last, still = now, self.cycle
            if self.cycle - start > limit:
                raise AssertionError(f"mesh still moving after {limit} cycles")

    async def check_held(self, cycles=400, note=""):
        """Nothing starts for cycles cycles: no step_req, no handshake and
        no tile activity, and the routers' steps differ by at most one."""
        before = self.progress()
        states = [self.tile_state(tile) for tile in range(self.tiles)]
        await self.cycles(cycles)
        self.check(self.progress() == before, f"{note}: tiles moved while the mesh should hold")
        self.check(all(state == TILE_IDLE for state in states), f"{note}: tile states {states} while holding")
        steps = []
        for tile in range(self.tiles):
            status = await self.status(tile)
            steps.append(await self.read(tile, "STEP"))
            self.check(not status & (regs.STATUS_STEP_REQ | regs.STATUS_BUSY),
                       f"{note}: tile {tile} STATUS {status:#x} shows a handshake while holding")
        spread = {(step - min(steps)) & mm.STEP_MASK for step in steps}
        self.check(spread <= {0, 1}, f"{note}: router steps {[hex(step) for step in steps]} differ by more than one")
        return steps

    def progress(self):
        """Anything that moves while the mesh works."""
        return tuple(int(handle.event_count.value) + int(handle.spike_count.value) + int(handle.step_count.value)
                     for handle in self.tile_models)

    async def wait_steps(self, marks, steps, limit=STALL_LIMIT_CYCLES):
        """Wait until every tile that takes part has run steps more steps
        than at marks. Fails once nothing has moved for limit cycles."""
        taking_part = [tile for tile in range(self.tiles) if self.ctrl[tile] & regs.CTRL_TILE_EN]
        last = self.progress()
        still = self.cycle
        while not all(self.steps_done(tile) - marks[tile] >= steps for tile in taking_part):
            await self.cycles(POLL_CYCLES)
            now = self.progress()
            if now != last:
                last, still = now, self.cycle
            elif self.cycle - still > limit:
                await self.diagnose()
                raise AssertionError(f"mesh stalled for {limit} cycles before {steps} steps at every tile")

    async def diagnose(self):
        """Log the state of every tile model and router."""
        for tile, handle in enumerate(self.tile_models):
            status = await self.read(tile, "STATUS")
            step = await self.read(tile, "STEP")
            self.log.info(
                "tile %d: model state %d step %#x steps %d spikes %d pending %d events %d | router STEP %#x "
                "ARMED %d REQ %d DONE %d BUSY %d MARKER_PENDING %d EMPTY %d SEEN %s SENT %s LIVE %s",
                tile, int(handle.state.value), int(handle.tile_step.value), int(handle.step_count.value),
                int(handle.spike_count.value), self.spikes_pending(tile), int(handle.event_count.value), step,
                status & 1, status >> 1 & 1, status >> 2 & 1, status >> 3 & 1, status >> 5 & 1, status >> 6 & 1,
                format(regs.status_field(status, regs.STATUS_SEEN_SHIFT), "05b"),
                format(regs.status_field(status, regs.STATUS_SENT_SHIFT), "05b"),
                format(regs.status_field(status, regs.STATUS_LIVE_SHIFT, 4), "04b"))

    async def wait_stopped(self, end_step, marks, steps, limit=STEP_LIMIT_CYCLES):
        """Wait until every handshaking tile has run its steps and every
        router stands at end_step, armed and idle."""
        await self.wait_steps(marks, steps)
        start = self.cycle
        for tile in range(self.tiles):
            while True:
                step = await self.read(tile, "STEP")
                status = await self.status(tile)
                if step == end_step and status & regs.STATUS_ARMED and not status & regs.STATUS_BUSY:
                    break
                if self.cycle - start > limit:
                    await self.diagnose()
                    raise AssertionError(f"tile {tile}: STEP {step:#x} STATUS {status:#x}, expected to stand "
                                         f"armed at {end_step:#x}")
                await self.cycles(8)

    # ========================================================================
    # Checks
    # ========================================================================
    def check_events(self, results, since=None, tiles=None):
        """Events of every step of results at every tile with TILE_EN set,
        as a multiset per step and in order per source."""
        self.collect()
        steps = {result.step: result for result in results}
        for tile in self.tiles_of(tiles):
            start = since[0][tile] if since else 0
            seen = defaultdict(list)
            for event in self.events[tile][start:]:
                if event.tag in steps:
                    seen[event.tag].append(event)
                else:
                    self.fail(f"tile {tile}: event axon {event.axon:#x} tagged {event.tag:#x} in cycle "
                              f"{event.cycle} belongs to no step of the run")
            for step, result in steps.items():
                expected = result.events.get(tile, Counter())
                observed = Counter((event.axon, event.tag) for event in seen[step])
                if observed != expected:
                    missing = expected - observed
                    extra = observed - expected
                    self.fail(f"tile {tile} step {step:#x}: {sum(observed.values())} events, model "
                              f"{sum(expected.values())}; missing {sorted(missing)[:6]}, extra {sorted(extra)[:6]}")
                    continue
                for source in range(self.tiles):
                    order = [event.axon for event in seen[step] if event.source == source]
                    model = [axon for axon, _ in result.order.get((source, tile), [])]
                    if tile in result.events and order != model:
                        first = next((i for i, pair in enumerate(zip(order, model)) if pair[0] != pair[1]), None)
                        self.fail(f"tile {tile} step {step:#x}: events from tile {source} out of order at "
                                  f"position {first}: {order[first:first + 4]}, model {model[first:first + 4]}")

    def check_events_partial(self, results, since=None, until=None):
        """Events delivered while traffic was thrown away: at each tile, a
        sub-multiset of the model's events of each step, and from each
        source a subsequence of the model's order."""
        self.collect()
        steps = {result.step: result for result in results}
        for tile in range(self.tiles):
            start = since[0][tile] if since else 0
            end = until[0][tile] if until else len(self.events[tile])
            seen = defaultdict(list)
            for event in self.events[tile][start:end]:
                if event.tag not in steps:
                    self.fail(f"tile {tile}: event axon {event.axon:#x} tagged {event.tag:#x} belongs to no step")
                    continue
                seen[event.tag].append(event)
            for step, events in seen.items():
                result = steps[step]
                extra = Counter((event.axon, event.tag) for event in events) - result.events.get(tile, Counter())
                self.check(not extra, f"tile {tile} step {step:#x}: events beyond the model {sorted(extra)[:6]}")
                for source in range(self.tiles):
                    order = iter(axon for axon, _ in result.order.get((source, tile), []))
                    kept = [event.axon for event in events if event.source == source]
                    self.check(all(axon in order for axon in kept),
                               f"tile {tile} step {step:#x}: events from tile {source} out of the model's order")

    def check_spikes_sent(self, since=None):
        """Every tile sent the spikes planned for each step it ran, inside a
        whole handshake."""
        self.collect()
        for tile in range(self.tiles):
            start = since[1][tile] if since else 0
            for record in self.step_records[tile][start:]:
                planned = self.planned.get((tile, record.step), 0)
                self.check(record.spikes == planned, f"tile {tile} step {record.step:#x}: {record.spikes} spikes "
                                                     f"sent, {planned} planned")
                self.check(not record.early_drop, f"tile {tile} step {record.step:#x}: step_req fell early")
            self.check(self.spikes_pending(tile) == 0, f"tile {tile}: {self.spikes_pending(tile)} spikes unsent")

    def check_barrier_order(self, since=None, tiles=None):
        """step_req of S + 1 rises at a tile only after step_done of S has
        risen at every tile. Returns {step: (last done of S, last request
        of S + 1)}."""
        self.collect()
        dones = defaultdict(list)
        requests = defaultdict(list)
        for tile in self.tiles_of(tiles):
            start = since[1][tile] if since else 0
            for record in self.step_records[tile][start:]:
                dones[record.step].append((record.done, tile))
                requests[record.step].append((record.request, tile))
        spans = {}
        for step, finished in dones.items():
            following = requests.get((step + 1) & mm.STEP_MASK)
            if not following:
                continue
            last_done, late_tile = max(finished)
            first_request, early_tile = min(following)
            self.check(first_request > last_done,
                       f"step_req of step {(step + 1) & mm.STEP_MASK:#x} rose at tile {early_tile} in cycle "
                       f"{first_request}, before step_done of step {step:#x} at tile {late_tile} in cycle {last_done}")
            spans[step] = (last_done, max(following)[0])
        return spans

    async def check_counters(self, tiles=None, skip=()):
        """Every counter and ERROR against the model. The mesh must be idle."""
        for tile in self.tiles_of(tiles):
            router = self.model.routers[tile]
            for name in MODEL_COUNTERS:
                if name in skip:
                    continue
                value = await self.read(tile, name)
                expected = router.read_counter(name)
                self.check(value == expected, f"tile {tile}: {name} reads {value}, model {expected}")
            value = await self.read(tile, "ERROR")
            self.check(value == router.error_flags, f"tile {tile}: ERROR reads {value:#x}, model "
                                                    f"{router.error_flags:#x}")

    async def clear_counters(self, tiles=None):
        """Clear every counter and error flag, with the mesh idle."""
        for tile in self.tiles_of(tiles):
            for name in MODEL_COUNTERS:
                await self.write(tile, name, 0)
                self.model.routers[tile].clear_counter(name)
            await self.write(tile, "ERROR", regs.ERROR_ALL)
            self.model.routers[tile].clear_errors(regs.ERROR_ALL)

    def check_contract_clean(self, tiles=None):
        for tile in self.tiles_of(tiles):
            errors = self.contract_errors(tile)
            self.check(errors == 0, f"tile {tile}: {errors} events broke the barrier contract")

    def link_events(self):
        """Event and marker flits counted on every link output, with the
        model's marker counts, for check_link_flits."""
        dut = self.dut
        return {
            (tile, port): (
                int(dut.link_event_count[tile][port].value),
                int(dut.link_marker_count[tile][port].value),
                self.model.routers[tile].markers[port],
            )
            for tile in range(self.tiles)
            for port in mm.LINKS
        }

    def check_link_flits(self, before, results):
        """Event and marker flits on each link against the model, from a
        link_events() sample taken before the steps."""
        after = self.link_events()
        expected = Counter()
        for result in results:
            expected.update(result.link_flits)
        for key, (events, markers, model_markers) in after.items():
            tile, port = key
            name = f"tile {tile} port {mm.PORT_NAMES[port]}"
            sent = (events - before[key][0]) & MASK32
            self.check(sent == expected[key], f"{name}: {sent} event flits, model {expected[key]}")
            sent = (markers - before[key][1]) & MASK32
            model = model_markers - before[key][2]
            self.check(sent == model, f"{name}: {sent} markers, model {model}")

    # ========================================================================
    # Recovery
    # ========================================================================
    async def recover(self, step, limit=STEP_LIMIT_CYCLES):
        """The recovery procedure, ending with RUN clear. The caller sets RUN."""
        self.log.info("recovery to step %#x: RUN clear in cycle %d", step, self.cycle)
        await self.set_ctrl(run=False)
        await self.wait_status(regs.STATUS_BUSY, False, limit=limit)
        await self.wait_for(lambda: all(self.tile_idle(tile) for tile in range(self.tiles)), limit, "tiles idle")
        self.log.info("recovery: FLUSH set from cycle %d", self.cycle)
        await self.set_ctrl(flush=True)
        await self.wait_status(regs.STATUS_EMPTY, True, limit=limit)
        self.log.info("recovery: FLUSH clear from cycle %d", self.cycle)
        await self.set_ctrl(flush=False)
        await self.write_step(step)
        await self.load_tile_step(step)

    def tile_idle(self, tile):
        handle = self.tile_models[tile]
        return int(handle.state.value) == 0 and not int(handle.step_done.value)


# ============================================================================
# Random tables and spikes
# ============================================================================
class TrafficPlan:
    """Neuron and record tables of every tile, with the source tile in the
    axon bits above SOURCE_SHIFT."""

    def __init__(self, env, neurons=48, longest=4, kinds=None, hot=None, out_of_range=0.0, zero_count=0.0):
        self.env = env
        self.rng = env.random
        self.neurons = neurons
        self.tables = {}
        tiles = env.tiles
        kinds = kinds or {"unicast": 4, "multicast": 4, "broadcast": 1, "hot": 2 if hot is not None else 0}
        names = list(kinds)
        weights = [kinds[name] for name in names]
        for tile in range(tiles):
            neuron_table = {}
            record_table = {}
            base = self.rng.randrange(mm.NUM_RECORDS)
            for neuron in range(neurons):
                count = self.rng.randint(1, longest)
                if self.rng.random() < zero_count:
                    count = 0
                neuron_table[neuron] = (base, count)
                for offset in range(count):
                    kind = self.rng.choices(names, weights)[0]
                    mask = self._mask(kind, tile, hot)
                    if self.rng.random() < out_of_range and tiles < mm.MESH_TILES:
                        mask |= 1 << self.rng.randrange(tiles, mm.MESH_TILES)
                    record_table[(base + offset) % mm.NUM_RECORDS] = (mask, source_axon(tile, self.rng))
                base = (base + count) % mm.NUM_RECORDS
            self.tables[tile] = (neuron_table, record_table)

    def _mask(self, kind, tile, hot):
        tiles = self.env.tiles
        if kind == "unicast":
            return 1 << self.rng.randrange(tiles)
        if kind == "broadcast":
            return self.env.all_mask
        if kind == "hot":
            return 1 << hot | (1 << self.rng.randrange(tiles) if self.rng.random() < 0.5 else 0)
        mask = 0
        while not mask:
            mask = self.rng.getrandbits(tiles)
        return mask

    async def load(self, tiles=None):
        for tile in self.env.tiles_of(tiles):
            neurons, records = self.tables[tile]
            await self.env.load_tables(tile, neurons, records)

    def spikes(self, steps, most=16, tiles=None, quiet=0.1):
        """Per step, ascending neurons for each tile."""
        plan = []
        for _ in range(steps):
            spikes = {}
            for tile in self.env.tiles_of(tiles):
                if self.rng.random() < quiet:
                    spikes[tile] = []
                    continue
                count = self.rng.randint(0, most)
                spikes[tile] = sorted(self.rng.sample(range(self.neurons), min(count, self.neurons)))
            plan.append(spikes)
        return plan
