# ============================================================================
# test_syn_fetch.py : synapse fetch unit tests
# ============================================================================

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from fetch_model import (
    NUM_SYNAPSES,
    ROW_ENTRIES,
    Contribution,
    Descriptor,
    RowHistory,
    entry_eol,
    expected_chunk,
    list_error,
    list_indexes,
    make_entry,
    pack_row,
    row_chunks,
    unpack_row,
)

CLOCK_NS = 4
LANES = 4
NEURON_W = 11
WEIGHT_W = 8
SLOT_W = 4
TPORT_GRANT_LIMIT = 8
RATE_TARGET = 3.9


# ============================================================================
# Signal helpers
# ============================================================================
def lane_field(value, lane, width):
    bits = str(value)
    low = len(bits) - (lane + 1) * width
    return int(bits[low : low + width], 2)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class ListCheck:
    desc: Descriptor
    accept_cycle: int
    chunks: list
    chunk: int = 0
    observed: list = field(default_factory=list)


# ============================================================================
# Bench
# ============================================================================
class FetchBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.history = RowHistory()

        # stimulus settings
        self.desc_idle_probability = 0.0
        self.ready_probability = 1.0
        self.tport_rate = 0.0
        self.tport_write_share = 0.5
        self.tport_rows = []
        self.reset_cycles = 0

        # descriptor driver
        self.desc_queue = deque()
        self.desc_offered = None

        # table-port driver
        self.tport_ops = deque()
        self.tport_current = None
        self.tport_wait = 0
        self.tport_max_wait = 0
        self.tport_grants = 0
        self.read_expect = deque()

        # scoreboard
        self.pending = deque()
        self.errors_expected = 0
        self.errors_seen = 0
        self.contributions = 0
        self.first_cycle = None
        self.last_cycle = None
        self.groups = 0
        self.partial_groups = 0
        self.router_ready = 0

    # ------------------------------------------------------------------------
    # Per-cycle loop
    # ------------------------------------------------------------------------
    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut

        # reset with every driver idle
        if self.reset_cycles:
            self.reset_cycles -= 1
            self.drop_in_flight()
            dut.rst_n.value = 0
            dut.ingress_fetch_desc_valid.value = 0
            dut.tport_syn_req.value = 0
            dut.router_fetch_ready.value = self.router_ready = int(self.rng.random() < 0.5)
            return
        dut.rst_n.value = 1

        # descriptors
        if self.desc_offered is None and self.desc_queue:
            if self.rng.random() >= self.desc_idle_probability:
                self.desc_offered = self.desc_queue.popleft()
        desc = self.desc_offered
        dut.ingress_fetch_desc_valid.value = int(desc is not None)
        if desc is not None:
            dut.desc_base.value = desc.base
            dut.desc_length.value = desc.length
            dut.desc_tag.value = desc.tag
            dut.desc_epoch.value = desc.epoch

        # router
        self.router_ready = int(self.rng.random() < self.ready_probability)
        dut.router_fetch_ready.value = self.router_ready

        # table port
        if self.tport_current is None:
            if self.tport_ops:
                self.tport_current = self.tport_ops.popleft()
            elif self.tport_rows and self.rng.random() < self.tport_rate:
                self.tport_current = self.random_tport_op()
            self.tport_wait = 0
        op = self.tport_current
        dut.tport_syn_req.value = int(op is not None)
        if op is not None:
            write, row, word = op
            dut.tport_syn_we.value = int(write)
            dut.tport_syn_addr.value = row
            dut.tport_syn_wdata.value = word

    def random_tport_op(self):
        row = self.rng.choice(self.tport_rows)
        if self.rng.random() >= self.tport_write_share:
            return (False, row, 0)

        # Rewrite everything but the end-of-list bits, so list errors stay fixed.
        entries = []
        for old in unpack_row(self.history.current(row)):
            entries.append(
                make_entry(
                    self.rng.randrange(2048),
                    self.rng.randint(1, 16),
                    self.rng.randint(-128, 127),
                    entry_eol(old),
                )
            )
        return (True, row, pack_row(entries))

    def sample(self):
        dut = self.dut
        if not dut.rst_n.value:
            assert not dut.fetch_ingress_desc_ready.value, "descriptor ready in reset"
            assert not dut.fetch_router_valid.value.to_unsigned(), "group valid in reset"
            assert not dut.syn_tport_rvalid.value, "table-port read data in reset"
            return

        # descriptors
        if self.desc_offered is not None and dut.fetch_ingress_desc_ready.value:
            self.accept(self.desc_offered)
            self.desc_offered = None

        # contribution groups
        valid = dut.fetch_router_valid.value.to_unsigned()
        assert valid in (0, 0b1, 0b11, 0b111, 0b1111), f"lanes not contiguous: {valid:04b}"
        if valid and self.router_ready:
            lanes = bin(valid).count("1")
            self.groups += 1
            self.partial_groups += lanes < LANES
            for lane in range(lanes):
                self.check_contribution(
                    Contribution(
                        neuron=lane_field(dut.contrib_neuron.value, lane, NEURON_W),
                        weight=signed(lane_field(dut.contrib_weight.value, lane, WEIGHT_W), WEIGHT_W),
                        slot=lane_field(dut.contrib_slot.value, lane, SLOT_W),
                        delay16=bool(lane_field(dut.contrib_delay16.value, lane, 1)),
                        epoch=lane_field(dut.contrib_epoch.value, lane, 1),
                    )
                )

        # list errors
        if dut.fetch_regs_list_error.value:
            self.errors_seen += 1
            assert self.errors_seen <= self.errors_expected, "list error pulse with no faulty list accepted"

        # table port
        if self.tport_current is not None:
            self.tport_wait += 1
            if dut.syn_tport_gnt.value:
                write, row, word = self.tport_current
                if write:
                    self.history.write(row, word, self.cycle)
                else:
                    self.read_expect.append((row, self.history.current(row)))
                self.tport_max_wait = max(self.tport_max_wait, self.tport_wait)
                self.tport_grants += 1
                self.tport_current = None
            assert self.tport_wait < TPORT_GRANT_LIMIT or self.tport_current is None, (
                f"table-port request waited {self.tport_wait} cycles"
            )
        else:
            assert not dut.syn_tport_gnt.value, "grant without a request"

        if dut.syn_tport_rvalid.value:
            assert self.read_expect, "table-port read data with no read granted"
            row, word = self.read_expect.popleft()
            got = dut.syn_tport_rdata.value.to_unsigned()
            assert got == word, f"row {row:#x} read {got:#026x}, expected {word:#026x}"

    # ------------------------------------------------------------------------
    # Scoreboard
    # ------------------------------------------------------------------------
    def accept(self, desc):
        for row, _, _ in row_chunks(desc):
            assert self.history.loaded(row), f"list reads row {row:#x}, which was never loaded"
        entries = []
        for index in list_indexes(desc):
            entries.append(unpack_row(self.history.current(index // ROW_ENTRIES))[index % ROW_ENTRIES])
        self.errors_expected += list_error(entries)
        self.pending.append(ListCheck(desc, self.cycle, row_chunks(desc)))

    def check_contribution(self, contrib):
        assert self.pending, f"contribution {contrib} with no list in flight"
        if self.first_cycle is None:
            self.first_cycle = self.cycle
        self.last_cycle = self.cycle
        self.contributions += 1

        check = self.pending[0]
        check.observed.append(contrib)
        row, position, count = check.chunks[check.chunk]
        if len(check.observed) < count:
            return

        candidates = self.history.candidates(row, check.accept_cycle, self.cycle)
        matched = any(expected_chunk(word, check.desc, position, count) == check.observed for word in candidates)
        assert matched, (
            f"list {check.desc} entries {position} to {position + count - 1} (row {row:#x}) "
            f"came out as {check.observed}, expected "
            f"{[expected_chunk(word, check.desc, position, count) for word in candidates]}"
        )
        check.chunk += 1
        check.observed = []
        if check.chunk == len(check.chunks):
            self.pending.popleft()

    def drop_in_flight(self):
        self.desc_offered = None
        self.tport_current = None
        self.pending.clear()
        self.read_expect.clear()
        self.errors_expected = 0
        self.errors_seen = 0

    def idle(self):
        return (
            not self.desc_queue
            and self.desc_offered is None
            and not self.pending
            and not self.tport_ops
            and self.tport_current is None
            and not self.read_expect
        )

    def rate(self):
        return self.contributions / (self.last_cycle - self.first_cycle + 1)


# ============================================================================
# Memory images
# ============================================================================
def lay_out_lists(rng, count, lengths, error_share, start):
    """Places lists one after another from start, wrapping past the last index."""
    entries = {}
    lists = []
    position = start
    for _ in range(count):
        length = rng.randint(*lengths)
        base = position % NUM_SYNAPSES
        flags = [offset == length - 1 for offset in range(length)]
        if rng.random() < error_share:
            fault = rng.choice(("missing", "early", "both")) if length > 1 else "missing"
            if fault in ("missing", "both"):
                flags[-1] = False
            if fault in ("early", "both"):
                flags[rng.randrange(length - 1)] = True
        for offset, eol in enumerate(flags):
            entries[(base + offset) % NUM_SYNAPSES] = make_entry(
                rng.randrange(2048), rng.randint(1, 16), rng.randint(-128, 127), eol
            )
        lists.append((base, length))
        position += length + rng.choice((0, 0, 0, rng.randint(1, 9)))
    assert position - start < NUM_SYNAPSES, "lists overlap"
    return lists, entries


def row_image(rng, entries):
    """Whole rows covering every list entry, other entries random."""
    rows = {}
    for index in entries:
        rows.setdefault(index // ROW_ENTRIES, None)
    image = {}
    for row in sorted(rows):
        words = []
        for position in range(ROW_ENTRIES):
            index = row * ROW_ENTRIES + position
            if index in entries:
                words.append(entries[index])
            else:
                words.append(rng.randrange(1 << 24))
        image[row] = pack_row(words)
    return image


def descriptors(rng, lists, count):
    result = []
    for _ in range(count):
        base, length = rng.choice(lists)
        result.append(Descriptor(base, length, rng.randrange(16), rng.randrange(2)))
    return result


# ============================================================================
# Common steps
# ============================================================================
async def start(dut, seed):
    rng = random.Random(seed)
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    dut.rst_n.value = 0
    dut.ingress_fetch_desc_valid.value = 0
    dut.router_fetch_ready.value = 0
    dut.tport_syn_req.value = 0
    dut.tport_syn_we.value = 0
    dut.tport_syn_addr.value = 0
    dut.tport_syn_wdata.value = 0
    dut.desc_base.value = 0
    dut.desc_length.value = 0
    dut.desc_tag.value = 0
    dut.desc_epoch.value = 0
    for _ in range(5):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    bench = FetchBench(dut, rng)
    cocotb.start_soon(bench.run())
    return bench


async def wait_until(bench, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await FallingEdge(bench.dut.clk)
    assert condition(), f"{what} not done after {limit} cycles"


async def load(bench, image):
    for row, word in image.items():
        bench.tport_ops.append((True, row, word))
    await wait_until(bench, lambda: not bench.tport_ops and bench.tport_current is None, 4 * len(image) + 100, "load")
    bench.tport_rows = sorted(image)


async def finish(bench, limit):
    await wait_until(bench, bench.idle, limit, "traffic")
    for _ in range(10):
        await FallingEdge(bench.dut.clk)
    assert bench.idle()
    assert bench.errors_seen == bench.errors_expected, (
        f"{bench.errors_seen} list error pulses, expected {bench.errors_expected}"
    )


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_random_lists(dut):
    """Random lists, eol errors, index wrap, router backpressure and table-port traffic."""
    bench = await start(dut, 11)
    rng = bench.rng
    lists, entries = lay_out_lists(rng, 140, (1, 300), 0.25, NUM_SYNAPSES - rng.randint(1, 3000))
    assert any(base + length > NUM_SYNAPSES for base, length in lists), "no list wraps"
    await load(bench, row_image(rng, entries))

    bench.desc_idle_probability = 0.2
    bench.ready_probability = 0.7
    bench.tport_rate = 0.15
    events = descriptors(rng, lists, 260)
    bench.desc_queue.extend(events)
    await finish(bench, 200000)

    dut._log.info(
        "%d lists, %d contributions, %d list errors, %d table-port accesses, longest grant wait %d",
        len(events),
        bench.contributions,
        bench.errors_seen,
        bench.tport_grants,
        bench.tport_max_wait,
    )
    assert bench.tport_max_wait <= TPORT_GRANT_LIMIT


@cocotb.test()
async def test_short_lists(dut):
    """Lists of one to three entries back to back at every alignment."""
    bench = await start(dut, 12)
    rng = bench.rng
    lists, entries = lay_out_lists(rng, 400, (1, 3), 0.2, rng.randrange(NUM_SYNAPSES))
    await load(bench, row_image(rng, entries))

    bench.ready_probability = 0.8
    events = descriptors(rng, lists, 1500)
    bench.desc_queue.extend(events)
    await finish(bench, 20000)

    bench.ready_probability = 1.0
    bench.contributions = 0
    bench.first_cycle = None
    events = [Descriptor(base, length, 3, 1) for base, length in lists if length == 1]
    bench.desc_queue.extend(events)
    await finish(bench, 20000)
    dut._log.info("FIGURE fetch_rate_length_1 %.3f", bench.rate())
    assert bench.rate() >= 0.9, "lists of one entry must go at one a cycle"


@cocotb.test()
async def test_rate_64(dut):
    """Back-to-back 64-entry lists at random alignments, router always ready."""
    bench = await start(dut, 13)
    rng = bench.rng
    lists, entries = lay_out_lists(rng, 120, (64, 64), 0.0, rng.randrange(NUM_SYNAPSES))
    await load(bench, row_image(rng, entries))

    events = descriptors(rng, lists, 250)
    bench.desc_queue.extend(events)
    await finish(bench, 20000)

    rate = bench.rate()
    dut._log.info("FIGURE fetch_rate_64 %.3f", rate)
    dut._log.info("%d groups, %d of them partial", bench.groups, bench.partial_groups)
    assert rate >= RATE_TARGET, f"{rate:.3f} contributions a cycle, target {RATE_TARGET}"


@cocotb.test()
async def test_rate_64_to_256(dut):
    """Back-to-back lists of 64 to 256 entries, router always ready."""
    bench = await start(dut, 14)
    rng = bench.rng
    lists, entries = lay_out_lists(rng, 100, (64, 256), 0.1, rng.randrange(NUM_SYNAPSES))
    await load(bench, row_image(rng, entries))

    bench.desc_queue.extend(descriptors(rng, lists, 120))
    await finish(bench, 20000)

    rate = bench.rate()
    dut._log.info("FIGURE fetch_rate_64_to_256 %.3f", rate)
    assert rate >= RATE_TARGET, f"{rate:.3f} contributions a cycle, target {RATE_TARGET}"


@cocotb.test()
async def test_table_port_under_load(dut):
    """A table-port request every cycle while lists stream at full rate."""
    bench = await start(dut, 15)
    rng = bench.rng
    lists, entries = lay_out_lists(rng, 100, (64, 128), 0.1, rng.randrange(NUM_SYNAPSES))
    await load(bench, row_image(rng, entries))

    bench.tport_rate = 1.0
    bench.tport_write_share = 0.3
    bench.desc_queue.extend(descriptors(rng, lists, 150))
    await wait_until(bench, lambda: not bench.desc_queue and not bench.pending, 40000, "traffic")
    bench.tport_rate = 0.0
    await finish(bench, 100)

    dut._log.info(
        "FIGURE fetch_rate_table_port_busy %.3f, %d table-port accesses, longest grant wait %d",
        bench.rate(),
        bench.tport_grants,
        bench.tport_max_wait,
    )
    assert bench.tport_max_wait <= TPORT_GRANT_LIMIT


@cocotb.test()
async def test_table_port_starved(dut):
    """Every cycle reads the even row bank, so table-port requests there must be forced."""
    bench = await start(dut, 17)
    rng = bench.rng
    entries = {}
    lists = []
    for row in range(0, 2048, 2):
        base = row * ROW_ENTRIES
        for offset in range(ROW_ENTRIES):
            entries[base + offset] = make_entry(
                rng.randrange(2048), rng.randint(1, 16), rng.randint(-128, 127), offset == ROW_ENTRIES - 1
            )
        lists.append((base, ROW_ENTRIES))
    await load(bench, row_image(rng, entries))

    bench.tport_rate = 1.0
    bench.tport_write_share = 0.0
    bench.desc_queue.extend(descriptors(rng, lists, 1500))
    await wait_until(bench, lambda: not bench.desc_queue and not bench.pending, 10000, "traffic")
    bench.tport_rate = 0.0
    await finish(bench, 100)

    dut._log.info(
        "FIGURE fetch_rate_table_port_starved %.3f, %d table-port accesses, longest grant wait %d",
        bench.rate(),
        bench.tport_grants,
        bench.tport_max_wait,
    )
    assert bench.tport_max_wait == TPORT_GRANT_LIMIT, "the forced grant was not reached"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with lists and table-port accesses in flight, then traffic from the first cycle."""
    bench = await start(dut, 16)
    rng = bench.rng
    lists, entries = lay_out_lists(rng, 80, (1, 200), 0.2, rng.randrange(NUM_SYNAPSES))
    image = row_image(rng, entries)
    await load(bench, image)

    bench.ready_probability = 0.6
    bench.tport_rate = 0.2
    bench.tport_write_share = 0.0
    for _ in range(3):
        bench.desc_queue.extend(descriptors(rng, lists, 60))
        for _ in range(rng.randint(50, 400)):
            await FallingEdge(dut.clk)

        # The next descriptor and table-port request go out in the first
        # cycle after reset.
        bench.reset_cycles = rng.randint(1, 4)
        await wait_until(bench, lambda: not bench.reset_cycles, 10, "reset")

    await finish(bench, 60000)
    assert bench.contributions > 0
