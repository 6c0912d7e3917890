# ============================================================================
# test_mesh_system.py : neuron engines exchanging spikes over the mesh
# ============================================================================

import logging
import random
from collections import Counter
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster, AxiResp

import dv.model.pb_mesh_model as mm
import dv.model.pb_model as pm
from dv.model.pb_mesh_model import MeshModel
from dv.model.pb_model import PbModel, Profile
from dv.tb.ports import ApbPort
from dv.tb import mesh_regs as regs
from dv.tb.regs import RegisterMap
from dv.tb.stimulus import SynapseSpace

ROOT = Path(__file__).resolve().parents[2]
CLOCK_NS = 2.5
RESET_CYCLES = 8

CORE_REGS = RegisterMap()

# Neurons that take part on each tile, and the axons each source tile owns
ACTIVE_NEURONS = 48
ACTIVE_WINDOW = 256
DRIVERS = 4
AXONS_PER_SOURCE = 64

QUIET = Profile(0, pm.MEMBRANE_MAX, 0, 0)
STEP_LIMIT_CYCLES = 20000


def lanes(signal, count, width):
    """Lane values of a packed array, None where a bit is unknown."""
    text = str(signal.value)
    values = []
    for index in range(count):
        bits = text[len(text) - (index + 1) * width : len(text) - index * width]
        values.append(int(bits, 2) if set(bits) <= {"0", "1"} else None)
    return values


def bits(signal, count):
    return [value or 0 for value in lanes(signal, count, 1)]


# ============================================================================
# Host ports
# ============================================================================
class BusView:
    """A prefixed APB bus under the names that ApbPort drives."""

    def __init__(self, dut, prefix):
        self.clk = dut.clk
        self.rst_n = dut.rst_n
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "prdata", "pready", "pslverr"):
            setattr(self, f"s_apb_{name}", getattr(dut, f"{prefix}_{name}"))


class PrefixedApb(ApbPort):
    def __init__(self, dut, prefix, address_bits, report):
        self.address_mask = (1 << address_bits) - 1
        super().__init__(BusView(dut, prefix), report)

    def setup(self, write, address, data=0):
        super().setup(write, address, data)
        self.dut.s_apb_paddr.value = address & self.address_mask


# ============================================================================
# Tiles
# ============================================================================
class Tile:
    def __init__(self, index, mesh_x):
        self.index = index
        self.x, self.y = mm.tile_xy(index, mesh_x)
        self.model = PbModel()
        self.spikes = []
        self.fired = {}
        self.events = {}
        self.arrivals = []
        self.requests = []
        self.done_level = 0
        self.request_level = 0
        self.first_step = 0


class MeshSystemEnv:
    def __init__(self, dut):
        self.dut = dut
        self.random = random.Random(cocotb.RANDOM_SEED)
        self.log = dut._log
        self.failures = []
        self.cycle = 0
        self.tiles = []
        self.mesh = None
        self.steps = {}
        self.expected = {}

        # Verilator starts rst_n at a random level and may take its first
        # evaluation for a clock edge, so reset is driven low at once
        dut.rst_n.value = Immediate(0)
        dut.host_tile.value = 0
        # The first rising edge comes half a cycle in, once rst_n is low
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, reset=dut.rst_n, reset_active_level=False)
        for driver_log in (self.axi.write_if.log, self.axi.read_if.log):
            driver_log.setLevel(logging.WARNING)
        self.core_apb = PrefixedApb(dut, "core_apb", 12, self.fail)
        self.mesh_apb = PrefixedApb(dut, "mesh_apb", 17, self.fail)

    async def start(self):
        """Reset, then size the mesh from the CONFIG register of tile 0."""
        await self.reset()
        config = await self.mesh_read(0, regs.CONFIG)
        self.mesh_x = config >> regs.CONFIG_MESH_X_SHIFT & 0xF
        self.mesh_y = config >> regs.CONFIG_MESH_Y_SHIFT & 0xF
        assert 1 <= self.mesh_x <= mm.MESH_MAX_DIM and 1 <= self.mesh_y <= mm.MESH_MAX_DIM, f"CONFIG reads {config:#x}"
        self.tiles = [Tile(index, self.mesh_x) for index in range(self.mesh_x * self.mesh_y)]
        self.mesh = MeshModel(self.mesh_x, self.mesh_y)
        for tile in self.tiles:
            config = await self.mesh_read(tile.index, regs.CONFIG)
            expected = regs.config_value(tile.x, tile.y, self.mesh_x, self.mesh_y)
            self.check(config == expected, f"tile {tile.index}: CONFIG {config:#x}, {expected:#x} expected")
        cocotb.start_soon(self._monitor())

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

    def finish(self):
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"

    # ========================================================================
    # Reset
    # ========================================================================
    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # ========================================================================
    # Host accesses, one tile at a time
    # ========================================================================
    def select(self, tile):
        self.dut.host_tile.value = tile

    async def core_read(self, tile, name):
        self.select(tile)
        return await self.core_apb.read(CORE_REGS.offset(name))

    async def core_write(self, tile, offset, value):
        self.select(tile)
        await self.core_apb.write(offset, value)

    async def mesh_read(self, tile, offset):
        self.select(tile)
        return await self.mesh_apb.read(offset)

    async def mesh_write(self, tile, offset, value):
        self.select(tile)
        await self.mesh_apb.write(offset, value)

    async def axi_write(self, tile, address, data):
        self.select(tile)
        result = await self.axi.write(address, data)
        self.check(result.resp == AxiResp.OKAY, f"tile {tile}: AXI write at {address:#07x} answered {result.resp!r}")

    async def axi_read(self, tile, address, length):
        self.select(tile)
        result = await self.axi.read(address, length)
        self.check(result.resp == AxiResp.OKAY, f"tile {tile}: AXI read at {address:#07x} answered {result.resp!r}")
        return result.data

    # ========================================================================
    # Monitor of the tile streams and handshakes
    # ========================================================================
    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue
            count = len(self.tiles)
            spike_valid = bits(dut.core_router_spk_tvalid, count)
            spike_ready = bits(dut.router_core_spk_tready, count)
            spike_data = lanes(dut.core_router_spk_tdata, count, 32)
            event_valid = bits(dut.router_core_evt_tvalid, count)
            event_ready = bits(dut.core_router_evt_tready, count)
            event_data = lanes(dut.router_core_evt_tdata, count, 32)
            done = bits(dut.core_router_step_done, count)
            request = bits(dut.router_core_step_req, count)

            for tile in self.tiles:
                index = tile.index
                if spike_valid[index] and spike_ready[index]:
                    self._spike(tile, spike_data[index])
                if done[index] and not tile.done_level:
                    self._step_complete(tile)
                tile.done_level = done[index]
                if request[index] and not tile.request_level:
                    self._step_request(tile)
                tile.request_level = request[index]
                if event_valid[index] and event_ready[index]:
                    self._event(tile, event_data[index])

    def _spike(self, tile, beat):
        if beat is None:
            self.fail(f"tile {tile.index}: spike beat with unknown bits")
            return
        neuron, step, reserved = pm.unpack_spike_beat(beat)
        self.check(reserved == 0, f"tile {tile.index}: spike beat {beat:#010x} has reserved bits set")
        tile.spikes.append((neuron, step))

    def _event(self, tile, beat):
        if beat is None:
            self.fail(f"tile {tile.index}: event beat with unknown bits")
            return
        axon, tag, reserved = mm.unpack_event_beat(beat)
        self.check(reserved == 0, f"tile {tile.index}: event beat {beat:#010x} has reserved bits set")
        tile.events.setdefault(tag, Counter())[axon] += 1
        tile.arrivals.append((axon, tag))
        result = tile.model.event(axon, tag)
        self.check(
            result.outcome == pm.ACCEPTED,
            f"tile {tile.index}: event axon {axon} tag {tag:#06x} is {result.outcome} at N = {tile.model.step:#06x}",
        )

    def _step_request(self, tile):
        step = (tile.first_step + len(tile.requests)) & pm.STEP_MASK
        tile.requests.append((step, self.cycle))
        self.check(
            tile.model.step == step,
            f"tile {tile.index}: step_req for step {step:#06x} while the neuron engine is at {tile.model.step:#06x}",
        )

        # Every event of the previous step has been taken by now
        previous = (step - 1) & pm.STEP_MASK
        if previous in self.expected:
            self._compare_events(tile, previous, "at the next step_req")

    def _step_complete(self, tile):
        step = tile.model.step
        fired = tile.model.run_step()
        expected = [(neuron, step) for neuron in fired]
        observed, tile.spikes = tile.spikes, []
        if observed != expected:
            self.fail(
                f"tile {tile.index} step {step:#06x}: {len(observed)} spikes seen, {len(expected)} expected, "
                f"seen {observed[:4]}, model {expected[:4]}"
            )
        tile.fired[step] = [neuron for neuron, _ in observed]
        self.log.info("tile %d step %#06x: %d spikes at cycle %d", tile.index, step, len(observed), self.cycle)

        # Once every tile has ended the step, the mesh model gives what each
        # tile must receive for it
        if all(step in other.fired for other in self.tiles):
            self._route_step(step)

    def _route_step(self, step):
        self.check(self.mesh.step == step, f"mesh model at step {self.mesh.step:#06x}, tiles ended {step:#06x}")
        result = self.mesh.run_step({tile.index: tile.fired[step] for tile in self.tiles})
        self.steps[step] = result
        self.expected[step] = {
            tile.index: Counter({axon: count for (axon, _), count in result.events.get(tile.index, {}).items()})
            for tile in self.tiles
        }

    def _compare_events(self, tile, step, when):
        observed = tile.events.get(step, Counter())
        expected = self.expected[step][tile.index]
        if observed != expected:
            missing = expected - observed
            extra = observed - expected
            self.fail(
                f"tile {tile.index} step {step:#06x} {when}: {sum(observed.values())} events taken, "
                f"{sum(expected.values())} expected, missing axons {dict(missing)}, extra axons {dict(extra)}"
            )

    # ========================================================================
    # Checks after the run
    # ========================================================================
    def check_order(self):
        """Events from one source keep their injection order at each tile."""
        for tile in self.tiles:
            for source in self.tiles:
                low = AXONS_PER_SOURCE * source.index
                observed = [event for event in tile.arrivals if low <= event[0] < low + AXONS_PER_SOURCE]
                expected = []
                for step in sorted(self.steps, key=lambda value: (value - tile.first_step) & pm.STEP_MASK):
                    expected += self.steps[step].order.get((source.index, tile.index), [])
                if observed != expected:
                    first = next(
                        (i for i, pair in enumerate(zip(observed, expected)) if pair[0] != pair[1]),
                        min(len(observed), len(expected)),
                    )
                    self.fail(
                        f"tile {tile.index} from tile {source.index}: order differs at event {first}, "
                        f"seen {observed[first:first + 3]}, expected {expected[first:first + 3]}"
                    )

    async def check_core(self, tile, active):
        model = tile.model
        for name in pm.COUNTER_NAMES:
            value = await self.core_read(tile.index, f"CNT_{name.upper()}")
            expected = model.counters[name]
            self.check(value == expected, f"tile {tile.index}: CNT_{name.upper()} {value}, model {expected}")
        for name, expected in (("ERROR", model.errors), ("STEP", model.step)):
            value = await self.core_read(tile.index, name)
            self.check(value == expected, f"tile {tile.index}: core {name} {value:#x}, model {expected:#x}")

        data = await self.axi_read(tile.index, CORE_REGS.table_bases["NEURON"], 8 * pm.NUM_NEURONS)
        bad = 0
        for neuron in range(pm.NUM_NEURONS):
            word = int.from_bytes(data[8 * neuron : 8 * neuron + 8], "little")
            if word != model.neuron_word(neuron):
                bad += 1
                if bad <= 6:
                    self.fail(
                        f"tile {tile.index} neuron {neuron}: state {pm.unpack_neuron(word & (1 << 36) - 1)}, "
                        f"model {pm.unpack_neuron(model.neuron_word(neuron))}"
                    )
        if bad > 6:
            self.fail(f"tile {tile.index}: {bad} neuron states differ from the model")

        # Charge still in the ring for the active neurons
        first, last = min(active), max(active)
        for slot in range(pm.NUM_SLOTS):
            address = CORE_REGS.table_bases["RING"] + 2 * (pm.NUM_NEURONS * slot + first)
            data = await self.axi_read(tile.index, address, 2 * (last - first + 1))
            for neuron in active:
                offset = 2 * (neuron - first)
                value = pm.to_signed(int.from_bytes(data[offset : offset + 2], "little"), 16)
                expected = model.ring_value(slot, neuron)
                self.check(value == expected,
                           f"tile {tile.index} ring slot {slot} neuron {neuron}: {value}, model {expected}")

    async def check_router(self, tile):
        router = self.mesh.routers[tile.index]
        for name in mm.COUNTERS:
            value = await self.mesh_read(tile.index, regs.REGISTERS[name])
            expected = router.read_counter(name)
            self.check(value == expected, f"router {tile.index}: {name} {value}, model {expected}")
        value = await self.mesh_read(tile.index, regs.ERROR)
        expected = router.error_flags
        self.check(value == expected, f"router {tile.index}: ERROR {value:#x}, model {expected:#x}")
        value = await self.mesh_read(tile.index, regs.STEP)
        self.check(value == router.step, f"router {tile.index}: STEP {value:#06x}, model {router.step:#06x}")


# ============================================================================
# Set-up
# ============================================================================
def integrator_profiles(rng):
    """Profiles 1 to 7 integrate events, 8 to 11 fire on a fixed period."""
    profiles = {index: QUIET for index in range(pm.NUM_PROFILES)}
    for index in range(1, 8):
        profiles[index] = Profile(rng.randint(3000, 4095), rng.randint(80, 320), rng.randint(0, 1), rng.randint(0, 2))
    for period in range(4):
        profiles[8 + period] = Profile(0, pm.MEMBRANE_MIN, 0, period + 1)
    return profiles


async def load_core(env, tile, active, profiles):
    rng = env.random
    model = tile.model

    # Profiles and neuron states
    for index, profile in profiles.items():
        word = profile.pack()
        await env.core_write(tile.index, CORE_REGS.profile_lo_offsets[index], word & 0xFFFFFFFF)
        await env.core_write(tile.index, CORE_REGS.profile_hi_offsets[index], word >> 32)
        model.set_profile(index, profile)
    states = {neuron: (0, 0, 0) for neuron in range(pm.NUM_NEURONS)}
    for position, neuron in enumerate(active):
        if position < DRIVERS:
            states[neuron] = (0, 0, 8 + position % 4)
        else:
            states[neuron] = (rng.randint(-50, 250), rng.choice((0, 0, 1)), rng.randint(1, 7))
    data = b"".join(pm.pack_neuron(*states[neuron]).to_bytes(8, "little") for neuron in range(pm.NUM_NEURONS))
    await env.axi_write(tile.index, CORE_REGS.table_bases["NEURON"], data)
    for neuron, state in states.items():
        model.set_neuron(neuron, *state)

    # One synapse list per axon of every source tile, onto the integrators
    targets = active[DRIVERS:]
    space = SynapseSpace(rng, start=rng.randrange(1000, 20000))
    synapses = {}
    axons = {}
    for axon in range(AXONS_PER_SOURCE * len(env.tiles)):
        length = rng.randint(1, 8)
        base = space.take(length)
        axons[axon] = pm.pack_axon(base, length)
        for offset in range(length):
            word = pm.pack_synapse(rng.choice(targets), rng.randint(1, 4), rng.randint(-30, 110), offset == length - 1)
            synapses[base + offset] = word
    for index in sorted(synapses):
        model.synapse[index] = synapses[index]
    for axon, word in axons.items():
        model.axon[axon] = word
    await write_runs(env, tile.index, CORE_REGS.table_bases["SYN"], 4, synapses)
    await write_runs(env, tile.index, CORE_REGS.table_bases["AXON"], 4, axons)


async def write_runs(env, tile, base_address, slot_bytes, words):
    indices = sorted(words)
    start = 0
    while start < len(indices):
        end = start
        while end + 1 < len(indices) and indices[end + 1] == indices[end] + 1 and end - start < 255:
            end += 1
        run = indices[start : end + 1]
        data = b"".join(words[index].to_bytes(slot_bytes, "little") for index in run)
        await env.axi_write(tile, base_address + slot_bytes * run[0], data)
        start = end + 1


async def load_router(env, tile, active):
    """Records of every active neuron, each to one tile or several."""
    rng = env.random
    tiles = len(env.tiles)
    record = rng.randrange(mm.NUM_RECORDS)
    low = AXONS_PER_SOURCE * tile.index
    for neuron in active:
        count = rng.randint(1, 3)
        base = record
        for _ in range(count):
            mask = rng.randrange(1, 1 << tiles)
            axon = rng.randrange(low, low + AXONS_PER_SOURCE)
            await env.mesh_write(tile.index, regs.record_address(record, regs.RECORD_MASK_LO), mask & 0xFFFFFFFF)
            await env.mesh_write(tile.index, regs.record_address(record, regs.RECORD_MASK_HI), mask >> 32)
            await env.mesh_write(tile.index, regs.record_address(record, regs.RECORD_AXON), axon)
            env.mesh.set_record(tile.index, record, mask, axon)
            record = (record + 1) % mm.NUM_RECORDS
        entry = mm.pack_neuron_entry(base, count)
        await env.mesh_write(tile.index, regs.neuron_address(neuron), entry)
        env.mesh.set_neuron(tile.index, neuron, base, count)


async def wait_sweep(env, tile):
    busy = CORE_REGS.field("STATUS", "SWEEP_BUSY")
    for _ in range(200):
        if not await env.core_read(tile.index, "STATUS") & busy:
            return
    env.fail(f"tile {tile.index}: ring sweep still busy")


async def wait_idle(env, tile):
    idle = CORE_REGS.field("STATUS", "IDLE")
    for _ in range(2000):
        if await env.core_read(tile.index, "STATUS") & idle:
            return
    env.fail(f"tile {tile.index}: neuron engine not idle")


async def wait_stopped(env, stop_step):
    """Every router armed in front of the stop step, handshake idle."""
    armed = regs.STATUS_ARMED
    busy = regs.STATUS_BUSY
    start = env.cycle
    for tile in env.tiles:
        while True:
            step = await env.mesh_read(tile.index, regs.STEP)
            status = await env.mesh_read(tile.index, regs.STATUS)
            if step == stop_step and status & armed and not status & busy:
                break
            if env.cycle - start > STEP_LIMIT_CYCLES * 16:
                raise AssertionError(f"router {tile.index} at step {step:#06x}, STATUS {status:#x}, not stopped")
            await env.wait_cycles(64)


# ============================================================================
# Spikes crossing the mesh
# ============================================================================
async def run_system(dut, steps, first_step=0):
    env = MeshSystemEnv(dut)
    rng = env.random
    await env.start()

    # Active neurons lie in a window, so the ring check reads little
    profiles = integrator_profiles(rng)
    active = {}
    for tile in env.tiles:
        low = rng.randrange(pm.NUM_NEURONS - ACTIVE_WINDOW)
        active[tile.index] = sorted(rng.sample(range(low, low + ACTIVE_WINDOW), ACTIVE_NEURONS))
    for tile in env.tiles:
        await wait_sweep(env, tile)
        await load_core(env, tile, active[tile.index], profiles)
        await load_router(env, tile, active[tile.index])

    # Both blocks of every tile start from the same step
    stop_step = (first_step + steps) & pm.STEP_MASK
    for tile in env.tiles:
        tile.first_step = first_step
        if first_step:
            await env.core_write(tile.index, CORE_REGS.offset("STEP"), first_step)
            tile.model.set_step_value(first_step)
            await env.mesh_write(tile.index, regs.STEP, first_step)
        await env.core_write(tile.index, CORE_REGS.offset("CTRL"), CORE_REGS.field("CTRL", "ENABLE"))
        tile.model.enable = True
        await env.mesh_write(tile.index, regs.STOP, regs.STOP_ENABLE | stop_step)
        await env.mesh_write(tile.index, regs.CTRL, regs.CTRL_TILE_EN)
    for router in env.mesh.routers:
        router.reset(first_step)
        router.tile_en = True
    for tile in env.tiles:
        await env.mesh_write(tile.index, regs.CTRL, regs.CTRL_TILE_EN | regs.CTRL_RUN)

    await wait_stopped(env, stop_step)
    await env.wait_cycles(200)
    for tile in env.tiles:
        requests = len(tile.requests)
        env.check(requests == steps, f"tile {tile.index}: {requests} step requests, {steps} expected")
        for step in env.expected:
            env._compare_events(tile, step, "after the run")
    env.check(len(env.steps) == steps, f"{len(env.steps)} steps routed, {steps} expected")
    env.check_order()

    crossing = Counter()
    for result in env.steps.values():
        for (source, destination), events in result.order.items():
            if source != destination:
                crossing[(source, destination)] += len(events)
    env.log.info("events between tiles (source, destination): %s", dict(crossing))
    for source in env.tiles:
        for destination in env.tiles:
            if source is not destination:
                env.check(crossing[(source.index, destination.index)] > 0,
                          f"no event from tile {source.index} to tile {destination.index}")

    for tile in env.tiles:
        await wait_idle(env, tile)
        await env.check_core(tile, active[tile.index])
        await env.check_router(tile)
    env.finish()


# ============================================================================
# Tests
# ============================================================================
def listed_files(name):
    lines = (ROOT / name).read_text().splitlines()
    return [line.strip() for line in lines if line.strip() and not line.lstrip().startswith(("//", "#"))]


@cocotb.test()
async def system_filelist(dut):
    """The testbench list holds both blocks' files once each, in order."""
    core = listed_files("rtl/pb_core.f")
    router = [name for name in listed_files("rtl/pb_mesh_router.f") if name not in core]
    expected = core + router + listed_files("rtl/chk/pb_chk.f") + listed_files("rtl/chk/pb_mesh_chk.f")
    expected += ["dv/mesh/tb_mesh_evt_chk.sv", "dv/mesh/tb_mesh_system.sv"]
    observed = listed_files("dv/mesh/tb_mesh_system.f")
    assert observed == expected, f"dv/mesh/tb_mesh_system.f lists {observed}, expected {expected}"
    assert len(set(observed)) == len(observed), "a file is listed twice"


@cocotb.test()
async def system_spikes_both_ways(dut):
    await run_system(dut, steps=8)


@cocotb.test()
async def system_step_wrap(dut):
    await run_system(dut, steps=5, first_step=0xFFFD)
