# ============================================================================
# test_common.py : random tests of pb_fifo and pb_skid
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

CLOCK_NS = 2.5
WIDTH = 16

# (push or offer probability, pop or ready probability) per traffic phase
PHASES = [(0.9, 0.3), (0.3, 0.9), (0.7, 0.7), (1.0, 1.0), (0.5, 0.5), (1.0, 0.1), (0.1, 1.0)]


# ============================================================================
# Reference models
# ============================================================================
class FifoModel:
    def __init__(self, dut, prefix, depth):
        self.dut = dut
        self.prefix = prefix
        self.depth = depth
        self.items = deque()
        self.pushed = 0
        self.popped = 0

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def idle(self):
        self.signal("push").value = 0
        self.signal("pop").value = 0
        self.signal("push_data").value = 0

    def check(self):
        held = len(self.items)
        assert int(self.signal("count").value) == held, f"{self.prefix}: count {int(self.signal('count').value)}, expected {held}"
        assert int(self.signal("full").value) == (held == self.depth), f"{self.prefix}: full wrong at {held}"
        assert int(self.signal("empty").value) == (held == 0), f"{self.prefix}: empty wrong at {held}"

    def step(self, push_probability, pop_probability):
        self.check()
        pop = bool(self.items) and random.random() < pop_probability
        push = len(self.items) < self.depth and random.random() < push_probability
        if pop:
            observed = int(self.signal("pop_data").value)
            expected = self.items.popleft()
            assert observed == expected, f"{self.prefix}: popped {observed:#x}, expected {expected:#x}"
            self.popped += 1
        data = random.getrandbits(WIDTH)
        if push:
            self.items.append(data)
            self.pushed += 1
        self.signal("push").value = int(push)
        self.signal("push_data").value = data
        self.signal("pop").value = int(pop)


class SkidModel:
    def __init__(self, dut):
        self.dut = dut
        self.items = deque()
        self.offer = None
        self.passed = 0

    def idle(self):
        self.offer = None
        self.dut.skid_in_valid.value = 0
        self.dut.skid_in_data.value = 0
        self.dut.skid_out_ready.value = 0

    def step(self, offer_probability, ready_probability):
        dut = self.dut
        held = len(self.items)
        assert int(dut.skid_out_valid.value) == (held > 0), f"skid: out_valid wrong with {held} held"
        assert int(dut.skid_in_ready.value) == (held < 2), f"skid: in_ready wrong with {held} held"

        # the source keeps a beat on offer until it is taken
        if self.offer is None and random.random() < offer_probability:
            self.offer = random.getrandbits(WIDTH)
        ready = random.random() < ready_probability
        if ready and held > 0:
            observed = int(dut.skid_out_data.value)
            expected = self.items.popleft()
            assert observed == expected, f"skid: out {observed:#x}, expected {expected:#x}"
            self.passed += 1

        dut.skid_in_valid.value = int(self.offer is not None)
        dut.skid_in_data.value = self.offer if self.offer is not None else 0
        dut.skid_out_ready.value = int(ready)
        if self.offer is not None and held < 2:
            self.items.append(self.offer)
            self.offer = None


# ============================================================================
# Helpers
# ============================================================================
def models(dut):
    return [FifoModel(dut, "small", 4), FifoModel(dut, "large", 32)], SkidModel(dut)


async def reset(dut, fifos, skid):
    for fifo in fifos:
        fifo.idle()
    skid.idle()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for fifo in fifos:
        fifo.items.clear()
    skid.items.clear()


async def start(dut):
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    fifos, skid = models(dut)
    await reset(dut, fifos, skid)
    return fifos, skid


async def run_cycles(dut, fifos, skid, cycles, push_probability, pop_probability):
    for _ in range(cycles):
        for fifo in fifos:
            fifo.step(push_probability, pop_probability)
        skid.step(push_probability, pop_probability)
        await FallingEdge(dut.clk)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_random_traffic(dut):
    """Random push, pop and backpressure in phases that fill and drain."""
    fifos, skid = await start(dut)
    for _ in range(6):
        for push_probability, pop_probability in PHASES:
            await run_cycles(dut, fifos, skid, random.randint(100, 600), push_probability, pop_probability)
    for fifo in fifos:
        dut._log.info(f"{fifo.prefix}: {fifo.pushed} pushed, {fifo.popped} popped")
        assert fifo.popped > 1000
    dut._log.info(f"skid: {skid.passed} beats")
    assert skid.passed > 1000


@cocotb.test()
async def test_full_rate(dut):
    """Every primitive moves one item a cycle when both sides are always ready."""
    fifos, skid = await start(dut)
    await run_cycles(dut, fifos, skid, 8, 1.0, 0.0)
    before = [fifo.popped for fifo in fifos] + [skid.passed]
    await run_cycles(dut, fifos, skid, 200, 1.0, 1.0)
    after = [fifo.popped for fifo in fifos] + [skid.passed]
    for name, count in zip(("small", "large", "skid"), (a - b for a, b in zip(after, before))):
        assert count == 200, f"{name}: {count} transfers in 200 cycles"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic empties everything, and the first cycle after it works."""
    fifos, skid = await start(dut)
    for _ in range(5):
        await run_cycles(dut, fifos, skid, random.randint(20, 200), 0.8, 0.4)
        await Timer(CLOCK_NS / 4, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ps")
        for name in ("small", "large"):
            assert int(getattr(dut, f"{name}_empty").value) == 1
            assert int(getattr(dut, f"{name}_count").value) == 0
        assert int(dut.skid_out_valid.value) == 0
        await reset(dut, fifos, skid)
        await run_cycles(dut, fifos, skid, 1, 1.0, 0.0)
        await run_cycles(dut, fifos, skid, 40, 0.5, 0.5)
