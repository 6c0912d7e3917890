# ============================================================================
# test_mesh_regs.py : router registers, table windows and counters
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import dv.model.pb_mesh_model as mm
from dv.model.pb_mesh_model import EAST, LINKS, LOCAL, MARKER_FEEDS, NORTH, PORT_NAMES, SOUTH, WEST
from dv.model.pb_mesh_model import event_flit, marker_flit
from dv.tb import mesh_regs as regs
from dv.tb.mesh_control import MeshControlEnv
from dv.tb.ports import level, now_cycle

STEP = 0x0C35
READ_ONLY = ("STATUS", "CONFIG")
COUNTER_NAMES = tuple(name for name in regs.REGISTERS if name.startswith("CNT_"))


def live_mask(env):
    return regs.port_bits(link.port for link in env.live_links)


def status_idle(env):
    """STATUS of an armed, idle router with every live link up."""
    return regs.status_reset(env.model.edges) | live_mask(env) << regs.STATUS_LIVE_SHIFT


class EdgeLog:
    """Levels of one port per cycle, in the numbering of env.cycle."""

    def __init__(self, env, signal):
        self.env = env
        self.signal = signal
        self.rises = []
        self.falls = []
        self.cycle = None
        cocotb.start_soon(self._run())

    async def _run(self):
        await FallingEdge(self.env.dut.clk)
        self.cycle = self.env.cycle
        previous = level(self.signal)
        while True:
            await RisingEdge(self.env.dut.clk)
            self.cycle += 1
            value = level(self.signal)
            if value == 1 and previous == 0:
                self.rises.append(self.cycle)
            elif value == 0 and previous == 1:
                self.falls.append(self.cycle)
            previous = value


async def cycle_offset(env):
    """env.cycle minus the cycle number of the APB host."""
    await FallingEdge(env.dut.clk)
    return env.cycle - now_cycle()


# ============================================================================
# Reset values
# ============================================================================
@cocotb.test()
async def regs_reset_values(dut):
    env = MeshControlEnv(dut)
    mesh_x, mesh_y = env.model.mesh_x, env.model.mesh_y
    corners = [(0, 0), (env.model.x, env.model.y), (mesh_x - 1, mesh_y - 1), (mesh_x - 1, 0)]
    for x, y in dict.fromkeys(corners):
        env.place(x, y)
        await env.reset()
        await env.wait_cycles(4)
        note = f"after reset at {x, y}"
        expected = dict(regs.RESET_VALUES)
        expected["STATUS"] = status_idle(env)
        expected["CONFIG"] = regs.config_value(x, y, mesh_x, mesh_y)
        for name, value in expected.items():
            await env.expect_reg(name, value, note)

        # Tables are kept and staging is cleared across a reset
        await env.write_neuron(5, 0x321, 9)
        await env.write_record(6, 0x0123456789ABCDEF, 0x654)
        await env.write_address(regs.record_address(6, regs.RECORD_MASK_LO), 0xFFFFFFFF)
        await env.reset()
        await env.wait_cycles(4)
        seen = await regs.read_neuron(env.apb, 5)
        env.check(seen == (0x321, 9), f"{note}: neuron 5 holds {seen} after a second reset")
        seen = await regs.read_record(env.apb, 6)
        env.check(seen == (0x0123456789ABCDEF, 0x654), f"{note}: record 6 holds {seen} after a second reset")
        await env.write_address(regs.record_address(7, regs.RECORD_AXON), 0x777)
        seen = await regs.read_record(env.apb, 7)
        env.check(seen == (0, 0x777), f"{note}: commit after reset gives {seen}, staging not cleared")
    env.finish()


# ============================================================================
# Register fields
# ============================================================================
@cocotb.test()
async def regs_fields(dut):
    env = MeshControlEnv(dut)
    env.manual_tile()
    await env.start(step=STEP, tile_en=False)
    rng = env.random

    # CTRL: three bits, TILE_EN fixed while RUN is set, steps held off by STOP
    await env.stop_at(STEP)
    current = 0
    for value in rng.sample(range(8), 8) * 3:
        refused = bool((value ^ current) & regs.CTRL_TILE_EN and current & regs.CTRL_RUN)
        await env.write_address(regs.CTRL, value | rng.getrandbits(32) & ~regs.CTRL_MASK, error=refused)
        if not refused:
            current = value
        await env.expect_reg("CTRL", current, f"CTRL after writing {value:#x}")
    await env.write_reg("CTRL", regs.CTRL_TILE_EN if current & regs.CTRL_TILE_EN else 0)
    await env.write_reg("CTRL", 0)
    await env.settle()

    # STEP, STOP: written bits only, the rest reads zero
    for value in [0xFFFFFFFF, 0] + [rng.getrandbits(32) for _ in range(6)] + [1 << bit for bit in range(32)]:
        await env.write_address(regs.STEP, value)
        await env.expect_reg("STEP", value & regs.STEP_MASK, f"STEP after writing {value:#x}")
        await env.write_address(regs.STOP, value)
        await env.expect_reg("STOP", value & (regs.STOP_ENABLE | regs.STOP_STEP_MASK), f"STOP after {value:#x}")
    await env.write_step(STEP)
    await env.write_reg("STOP", 0)

    # Read-only registers ignore writes without an error, ERROR clears only
    status = await env.read_reg("STATUS")
    for name in READ_ONLY + ("ERROR",):
        before = await env.read_reg(name)
        await env.write_reg(name, 0xFFFFFFFF)
        await env.write_reg(name, 0)
        await env.expect_reg(name, before, f"{name} after writes")
    env.check(status == status_idle(env), f"STATUS {status:#x}, idle {status_idle(env):#x} expected")

    # Address bits [1:0] are ignored
    await env.write_address(regs.STOP + 3, 0x80000042)
    for low in range(4):
        value = await env.read_address(regs.STOP + low)
        env.check(value == 0x80000042, f"STOP read at offset {low} returns {value:#x}")
    await env.write_address(regs.NEURON_BASE + 4 * 9 + 2, 0x12345)
    value = await env.read_address(regs.NEURON_BASE + 4 * 9 + 1)
    env.check(value == 0x12345, f"neuron 9 through unaligned addresses reads {value:#x}")

    # Counters clear on a write of any value
    for name in COUNTER_NAMES:
        await env.write_reg(name, rng.getrandbits(32))
        await env.expect_reg(name, 0, f"{name} after a write")
    env.finish()


# ============================================================================
# Table windows
# ============================================================================
@cocotb.test()
async def regs_neuron_window(dut):
    env = MeshControlEnv(dut)
    await env.start(step=STEP)
    rng = env.random

    # Every entry, with junk above bit 19
    written = {}
    for neuron in range(regs.NUM_NEURONS):
        value = rng.getrandbits(32)
        written[neuron] = value & regs.NEURON_ENTRY_MASK
        await env.write_address(regs.neuron_address(neuron) | rng.randrange(4), value)
    bad = 0
    for neuron in rng.sample(range(regs.NUM_NEURONS), regs.NUM_NEURONS):
        value = await env.read_address(regs.neuron_address(neuron))
        if value != written[neuron]:
            bad += 1
            if bad <= 8:
                env.fail(f"neuron {neuron} reads {value:#x}, written {written[neuron]:#07x}")
    env.check(bad == 0, f"{bad} neuron entries differ")

    # Extremes of both fields
    for neuron, word in ((0, 0xFFFFF), (1, 0x00000), (2047, 0xFF000), (1024, 0x00FFF)):
        await env.write_address(regs.neuron_address(neuron), word)
        value = await env.read_address(regs.neuron_address(neuron))
        env.check(value == word, f"neuron {neuron} reads {value:#x}, written {word:#x}")
    env.finish()


@cocotb.test()
async def regs_record_window(dut):
    env = MeshControlEnv(dut)
    await env.start(step=STEP)
    rng = env.random

    # Staging is shared: the mask words may name any record, AXON commits
    written = {}
    for index in range(regs.NUM_RECORDS):
        mask, axon = rng.getrandbits(64), rng.getrandbits(32)
        await env.write_address(regs.record_address(rng.randrange(regs.NUM_RECORDS), regs.RECORD_MASK_LO),
                                mask & 0xFFFFFFFF)
        await env.write_address(regs.record_address(rng.randrange(regs.NUM_RECORDS), regs.RECORD_MASK_HI),
                                mask >> 32)
        await env.write_address(regs.record_address(index, regs.RECORD_AXON), axon)
        written[index] = (mask, axon & 0xFFF)

    # Every word of every record
    bad = 0
    for index in rng.sample(range(regs.NUM_RECORDS), regs.NUM_RECORDS):
        words = [await env.read_address(regs.record_address(index, word))
                 for word in (regs.RECORD_MASK_LO, regs.RECORD_MASK_HI, regs.RECORD_AXON)]
        mask, axon = written[index]
        if words != [mask & 0xFFFFFFFF, mask >> 32, axon]:
            bad += 1
            if bad <= 8:
                env.fail(f"record {index} reads {[hex(word) for word in words]}, written {mask:#x} {axon:#x}")
    env.check(bad == 0, f"{bad} records differ")

    # Mask writes alone change no record, and staging outlives a commit
    index = rng.randrange(regs.NUM_RECORDS)
    await env.write_address(regs.record_address(index, regs.RECORD_MASK_LO), 0x11111111)
    await env.write_address(regs.record_address(index, regs.RECORD_MASK_HI), 0x22222222)
    seen = await regs.read_record(env.apb, index)
    env.check(seen == written[index], f"record {index} reads {seen} after mask writes alone")
    for other in (index, (index + 1) % regs.NUM_RECORDS, (index + 2000) % regs.NUM_RECORDS):
        await env.write_address(regs.record_address(other, regs.RECORD_AXON), 0xF00 | other & 0xFF)
        seen = await regs.read_record(env.apb, other)
        env.check(seen == (0x2222222211111111, 0xF00 | other & 0xFF), f"record {other} reads {seen} after a commit")
    env.finish()


# ============================================================================
# A table write that meets a lookup
# ============================================================================
class Capture:
    """Copies of each axon seen on the outputs, without the scoreboard."""

    def __init__(self, env):
        self.env = env
        env.scoreboard.add = lambda source, copies: None
        env.scoreboard.take = lambda output, flit, cycle: LOCAL
        self.marks = None

    def mark(self):
        self.marks = (len(self.env.event_log), [len(link.received) for link in self.env.links])

    def copies(self):
        """{axon: (mask, last cycle)} since the mark."""
        env = self.env
        events, received = self.marks
        seen = {}
        for cycle, axon, _ in env.event_log[events:]:
            mask, last = seen.get(axon, (0, 0))
            seen[axon] = (mask | env.local_bit, max(last, cycle))
        for link, start in zip(env.links, received):
            for cycle, flit in link.received[start:]:
                if not flit.marker:
                    mask, last = seen.get(flit.axon, (0, 0))
                    seen[flit.axon] = (mask | flit.mask, max(last, cycle))
        return seen


async def race(env, offset, write, spike, delay):
    """Starts the write delay cycles after the spike is offered, or before it
    for a negative delay. Returns the APB access and the handshake cycle."""
    spikes = len(env.spike_log)
    if delay < 0:
        access = cocotb.start_soon(write())
        await env.wait_cycles(-delay)
        env.send_spikes([spike])
    else:
        env.send_spikes([spike])
        await env.wait_cycles(delay)
        access = cocotb.start_soon(write())
    await access
    while len(env.spike_log) == spikes:
        await RisingEdge(env.dut.clk)
    await env.wait_cycles(60)
    result = env.apb.last
    return result.setup_cycle + offset, result.end_cycle + offset, env.spike_log[spikes][0]


@cocotb.test()
async def regs_table_write_meets_lookup(dut):
    env = MeshControlEnv(dut, ports=[EAST, NORTH])
    env.manual_tile()
    await env.start(step=STEP, tile_en=True)
    capture = Capture(env)
    offset = await cycle_offset(env)
    east = 1 << mm.tile_index(env.model.x + 1, env.model.y, env.model.mesh_x)
    north = 1 << mm.tile_index(env.model.x, env.model.y + 1, env.model.mesh_x)
    local = env.local_bit

    # Old and new versions differ in mask and axon, so a mix would show
    old_records = {200 + i: (local | east if i % 2 else local | north, 0x200 + i) for i in range(6)}
    new_records = {200 + i: (north | east if i % 2 else local | east, 0x600 + i) for i in range(6)}
    list_a = {300 + i: (local | north, 0x300 + i) for i in range(3)}
    list_b = {400 + i: (east, 0x400 + i) for i in range(5)}
    await env.load_tables({20: (200, 6), 21: (300, 3)}, {**old_records, **list_a, **list_b})

    await env.stop_at(STEP + 1)
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)
    outcomes = {}
    for delay in range(-6, 18):
        # Record 203 changes whole: stage the new mask, AXON commits it
        mask, axon = new_records[203]
        await env.write_address(regs.record_address(203, regs.RECORD_MASK_LO), mask & 0xFFFFFFFF)
        await env.write_address(regs.record_address(203, regs.RECORD_MASK_HI), mask >> 32)
        capture.mark()

        async def commit():
            await env.write_address(regs.record_address(203, regs.RECORD_AXON), axon)

        setup, end, handshake = await race(env, offset, commit, (20, STEP), delay)
        seen = capture.copies()
        last = max([cycle for _, cycle in seen.values()] + [handshake])
        version = None
        for index in range(200, 206):
            old, new = old_records[index], new_records[index]
            got_old, got_new = seen.pop(old[1], None), seen.pop(new[1], None)
            if index != 203:
                env.check(got_old and got_old[0] == old[0] and not got_new,
                          f"delay {delay}: record {index} seen as {got_old}, {got_new}, old {old} expected")
                continue
            if got_old and not got_new and got_old[0] == old[0]:
                version = "old"
            elif got_new and not got_old and got_new[0] == new[0]:
                version = "new"
            env.check(version is not None, f"delay {delay}: record 203 seen as {got_old} and {got_new}, "
                                           f"old {old} or new {new} expected whole")
        env.check(not seen, f"delay {delay}: copies of other axons {seen}")
        if end < handshake:
            env.check(version == "new", f"delay {delay}: spike at {handshake} after the commit at {end} used old")
        elif setup - 1 >= last:
            env.check(version == "old", f"delay {delay}: commit from {setup} after the list at {last} used new")
        outcomes[delay] = version

        # Restore record 203
        await env.write_record(203, *old_records[203])

    # The neuron entry moves between two lists whole
    for delay in range(-6, 18):
        capture.mark()

        async def move():
            await env.write_address(regs.neuron_address(21), mm.pack_neuron_entry(400, 5))

        setup, end, handshake = await race(env, offset, move, (21, STEP), delay)
        seen = capture.copies()
        axons = set(seen)
        if axons == {axon for _, axon in list_a.values()}:
            version = "old"
        elif axons == {axon for _, axon in list_b.values()}:
            version = "new"
        else:
            version = "mixed"
        env.check(version != "mixed", f"delay {delay}: entry move gave axons {sorted(axons)}")
        last = max([cycle for _, cycle in seen.values()] + [handshake])
        if end < handshake:
            env.check(version == "new", f"delay {delay}: spike at {handshake} after the write at {end} used old")
        elif setup - 1 >= last:
            env.check(version == "old", f"delay {delay}: write from {setup} after the list at {last} used new")
        outcomes[("entry", delay)] = version
        await env.write_address(regs.neuron_address(21), mm.pack_neuron_entry(300, 3))

    env.log.info("outcomes by delay: %s", outcomes)
    env.check("old" in outcomes.values() and "new" in outcomes.values(), f"the sweep saw one outcome only: {outcomes}")
    await env.finish_handshake()
    env.send_markers(STEP)
    await env.run_to_step(STEP + 1)
    env.finish()


# ============================================================================
# Counters after a known run
# ============================================================================
@cocotb.test()
async def regs_counters_after_run(dut):
    env = MeshControlEnv(dut)
    await env.start(step=STEP, tile_en=True)
    rng = env.random
    requests = EdgeLog(env, dut.step_req)
    mesh = mm.mesh_mask(env.model.mesh_x, env.model.mesh_y)

    # Lists with a zero count and an empty record among good ones
    records = {index: (rng.getrandbits(64) & mesh | env.local_bit, rng.randrange(4096)) for index in range(64)}
    records[7] = (0, 0x777)
    neurons = {neuron: (rng.randrange(60), rng.randint(1, 4)) for neuron in range(32)}
    neurons[30] = (6, 3)
    neurons[31] = (0, 0)
    if env.tiles < mm.MESH_TILES:
        records[9] = (records[9][0] | 1 << (mm.MESH_TILES - 1), 0x999)
        neurons[29] = (9, 1)
    await env.load_tables(neurons, records)

    # Step S: spikes and neighbour traffic with a route error, a dropped
    # flit and a marker of the wrong step
    events = {}
    for link in env.live_links:
        inside = env.subtree(link.port)
        events[link.port] = [event_flit(rng.randrange(4096), STEP, rng.getrandbits(64) & inside | env.local_bit)
                             for _ in range(rng.randint(4, 12))]
    west = env.links[WEST].port if not env.links[WEST].edge else env.live_links[0].port
    events[west] += [event_flit(0x0AA, STEP, ~env.subtree(west) & mm.MASK_ALL), marker_flit(STEP + 3),
                     event_flit(0x0BB, STEP, env.local_bit | ~env.subtree(west) & mesh)]
    env.model.marker(STEP + 3, west)
    spikes = [rng.randrange(32) for _ in range(40)] + [(5, STEP + 1), 29, 30, 31]
    await env.run_one_step(spikes=spikes, link_events=events)

    # Step S + 1 with TILE_EN clear sinks the tile's events
    await env.write_ctrl(run=False, tile_en=True)
    await env.write_ctrl(run=False, tile_en=False)
    events = {link.port: [event_flit(rng.randrange(4096), STEP + 1, env.local_bit)] * 3 for link in env.live_links}
    await env.run_one_step(link_events=events)

    # Step S + 2 runs, and its barrier is measured from the next step_req
    await env.write_ctrl(run=False, tile_en=False)
    await env.write_ctrl(run=False, tile_en=True)
    await env.stop_at(STEP + 4)
    env.plan(STEP + 2, [rng.randrange(32) for _ in range(10)])
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)
    await env.wait_signal(dut.step_req, 0, limit=40000)
    await env.wait_signal(dut.step_done, 0)
    await env.wait_cycles(20)
    env.send_markers(STEP + 2)
    await env.wait_signal(dut.step_req, 1, limit=40000)
    await FallingEdge(dut.clk)
    fall, rise = requests.falls[-1], requests.rises[-1]
    length = await env.read_reg("CNT_BARRIER_CYCLES")
    expected = rise - fall - 1
    env.check(length == expected, f"CNT_BARRIER_CYCLES {length}, step_req fell at {fall} and rose at {rise}, "
                                  f"{expected} expected")
    env.send_markers(STEP + 3)
    await env.run_to_step(STEP + 4)
    await env.drain()

    # Neighbours send into every input at once under FLUSH
    await env.write_ctrl(run=True, tile_en=True, flush=True)
    for link in env.live_links:
        link.send(*[event_flit(rng.randrange(4096), STEP + 4, env.local_bit) for _ in range(12)],
                  marker_flit(STEP + 4))
    await env.drain()
    await env.write_ctrl(run=True, tile_en=True)

    # A stray step_done while stopped
    env.tile_active = False
    await env.raise_done()
    await env.wait_cycles(2)
    await env.drop_done()
    env.model.error("STEP_PROTOCOL")

    # Every counter against the model, then cleared one at a time
    await env.check_counters()
    expected = {name: env.model.read_counter(name) for name in mm.COUNTERS}
    env.log.info("counters after the run: %s", expected)
    quiet = {mm.LINK_COUNTER[port] for port in env.model.edges}
    if env.tiles == mm.MESH_TILES:
        quiet.add("CNT_ERR_MASK_RANGE")
    for name in mm.COUNTERS:
        if name in quiet:
            continue
        env.check(expected[name] > 0, f"the run left {name} at 0")
    for name in rng.sample(COUNTER_NAMES, len(COUNTER_NAMES)):
        await env.write_reg(name, rng.getrandbits(32))
        if name in expected:
            env.model.clear_counter(name)
            expected[name] = 0
        for other in COUNTER_NAMES:
            value = await env.read_reg(other)
            if other == name:
                env.check(value == 0, f"{name} reads {value} after its clear")
            elif other in expected:
                env.check(value == expected[other], f"{other} reads {value} after clearing {name}, {expected[other]}")
    env.finish()


# ============================================================================
# STATUS through a step and a barrier
# ============================================================================
@cocotb.test()
async def regs_status_through_barrier(dut):
    env = MeshControlEnv(dut, ports=[EAST])
    env.manual_tile()
    await env.start(step=STEP, tile_en=True)
    edges = env.model.edges
    edge_bits = regs.port_bits(edges)
    live = live_mask(env)

    async def expect(note, set_bits=0, clear_bits=0, seen=None, sent=None):
        status = await env.read_reg("STATUS")
        env.check(status & set_bits == set_bits and not status & clear_bits,
                  f"{note}: STATUS {status:#x}, set {set_bits:#x} and clear {clear_bits:#x} expected")
        if seen is not None:
            env.check(regs.status_field(status, regs.STATUS_SEEN_SHIFT) == seen,
                      f"{note}: STATUS {status:#x}, SEEN {seen:#07b} expected")
        if sent is not None:
            env.check(regs.status_field(status, regs.STATUS_SENT_SHIFT) == sent,
                      f"{note}: STATUS {status:#x}, SENT {sent:#07b} expected")
        env.check(regs.status_field(status, regs.STATUS_LIVE_SHIFT, 4) == live,
                  f"{note}: STATUS {status:#x}, LIVE {live:#06b} expected")
        return status

    # A long list into the east link while it is down keeps the marker waiting
    east = env.links[EAST]
    region = env.region(EAST)
    records = {index: (region | env.local_bit, 0x100 + index) for index in range(16)}
    await env.load_tables({1: (0, 16)}, records)
    await expect("armed", regs.STATUS_ARMED | regs.STATUS_EMPTY,
                 regs.STATUS_STEP_REQ | regs.STATUS_BUSY | regs.STATUS_MARKER_PENDING | regs.STATUS_STEP_TILE_EN,
                 seen=0, sent=edge_bits)
    east.enabled = False
    live &= ~(1 << EAST)
    await env.wait_cycles(4)
    await env.stop_at(STEP + 1)
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)
    await expect("handshake open", regs.STATUS_STEP_REQ | regs.STATUS_BUSY | regs.STATUS_STEP_TILE_EN,
                 regs.STATUS_ARMED | regs.STATUS_STEP_DONE)
    env.send_spikes([(1, STEP)] * 3)
    await env.spikes.wait()
    await env.raise_done()
    await env.wait_signal(dut.step_req, 0)
    await expect("step_done high", regs.STATUS_STEP_DONE | regs.STATUS_BUSY | regs.STATUS_MARKER_PENDING,
                 regs.STATUS_STEP_REQ | regs.STATUS_EMPTY, seen=0, sent=edge_bits)
    await env.drop_done()
    await env.wait_cycles(3)
    await expect("handshake idle", regs.STATUS_MARKER_PENDING | regs.STATUS_STEP_TILE_EN,
                 regs.STATUS_BUSY | regs.STATUS_STEP_DONE | regs.STATUS_ARMED | regs.STATUS_EMPTY)

    # The link comes up, the list drains and the marker reaches the local head
    east.enabled = True
    live |= 1 << EAST
    await env.drain()
    seen = {LOCAL}
    sent = set(edges)

    def sent_by(seen):
        counted = seen | set(edges)
        return {output for output in LINKS if set(MARKER_FEEDS[output]) <= counted} | set(edges)

    await expect("marker at the local head", 0, regs.STATUS_MARKER_PENDING | regs.STATUS_ARMED,
                 seen=regs.port_bits(seen), sent=regs.port_bits(sent_by(seen)))

    # One neighbour's marker at a time
    order = [port for port in (WEST, EAST, SOUTH, NORTH) if port not in edges]
    for index, port in enumerate(order):
        env.links[port].send(marker_flit(STEP))
        await env.wait_cycles(30)
        seen.add(port)
        if index < len(order) - 1:
            await expect(f"after the marker of input {PORT_NAMES[port]}", 0, regs.STATUS_ARMED,
                         seen=regs.port_bits(seen), sent=regs.port_bits(sent_by(seen)))
    await env.run_to_step(STEP + 1)
    await expect("barrier complete", regs.STATUS_ARMED | regs.STATUS_EMPTY,
                 regs.STATUS_BUSY | regs.STATUS_MARKER_PENDING | regs.STATUS_STEP_REQ, seen=0, sent=edge_bits)
    await env.expect_reg("STEP", STEP + 1, "barrier complete")
    await env.expect_reg("CNT_BARRIERS", 1, "barrier complete")
    await env.drain()
    await env.check_counters()
    env.finish()


# ============================================================================
# Event port register in STATUS
# ============================================================================
@cocotb.test()
async def regs_status_evt_waiting(dut):
    """STATUS.EVT_WAITING and EMPTY with a beat waiting for tready, across
    TILE_EN cleared and set again, until the tile takes the beat. The beat
    stays offered with its data unchanged and the events behind it are
    sunk while TILE_EN is clear."""
    env = MeshControlEnv(dut, ports=[WEST])
    await env.start(step=STEP, tile_en=True)
    west = env.links[WEST]

    async def expect(note, waiting, empty):
        status = await env.read_reg("STATUS")
        env.check(bool(status & regs.STATUS_EVT_WAITING) == waiting and bool(status & regs.STATUS_EMPTY) == empty,
                  f"{note}: STATUS {status:#x}, EVT_WAITING {int(waiting)} and EMPTY {int(empty)} expected")
        if waiting:
            valid, data = level(dut.m_axis_evt_tvalid), level(dut.m_axis_evt_tdata)
            beat = mm.event_beat(0x40, STEP)
            env.check(valid == 1 and data == beat, f"{note}: event port tvalid {valid} tdata {data}, {beat:#010x} "
                                                   f"expected")

    # The model's sink of the same events at a tile that takes none
    flits = [event_flit(0x40 + k, STEP, env.local_bit) for k in range(6)]
    sink = mm.RouterModel(env.model.x, env.model.y, env.model.mesh_x, env.model.mesh_y, STEP)
    sink.tile_ready = False
    for flit in flits:
        sink.eject((flit.axon, flit.step))
    sink.set_tile_en(False)

    await expect("reset", False, True)
    env.set_stalls(events=1.0)
    west.send(*flits)
    await env.settle(80)
    await expect("TILE_EN set", True, False)
    await env.write_ctrl(tile_en=False)
    await env.settle(40)
    await expect("TILE_EN clear", True, True)
    await env.expect_reg("CNT_EVENTS_SUNK", sink.read_counter("CNT_EVENTS_SUNK"), "events behind the waiting beat")
    await env.write_ctrl(tile_en=True)
    await expect("TILE_EN set again", True, False)
    env.set_stalls(events=0.0)
    await env.drain()
    await expect("beat taken", False, True)
    await env.check_counters()
    env.finish()


# ============================================================================
# APB wait states under lookup traffic
# ============================================================================
@cocotb.test()
async def regs_wait_states_under_traffic(dut):
    env = MeshControlEnv(dut)
    await env.start(step=STEP, tile_en=True)
    rng = env.random

    # Spikes walk long lists while the host reads and writes other entries
    records = {index: (env.local_bit, rng.randrange(4096)) for index in range(128)}
    await env.load_tables({neuron: (rng.randrange(64), rng.randint(16, 64)) for neuron in range(8)}, records)
    env.plan(STEP, [rng.randrange(8) for _ in range(24)])
    await env.stop_at(STEP + 1)
    env.done_delay = (800, 1200)
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)
    for _ in range(60):
        neuron = rng.randrange(100, regs.NUM_NEURONS)
        record = rng.randrange(1000, regs.NUM_RECORDS)
        await env.write_address(regs.neuron_address(neuron), rng.getrandbits(20))
        await env.read_address(regs.neuron_address(neuron))
        for word in (regs.RECORD_MASK_LO, regs.RECORD_MASK_HI, regs.RECORD_AXON):
            await env.read_address(regs.record_address(record, word))
        await env.write_address(regs.record_address(record, regs.RECORD_MASK_LO), rng.getrandbits(32))
        await env.write_address(regs.record_address(record, regs.RECORD_MASK_HI), rng.getrandbits(32))
        await env.write_address(regs.record_address(record, regs.RECORD_AXON), rng.getrandbits(12))
        await env.read_reg("CTRL")
        await env.read_address(0x1000C + 16 * record, error=True)
        await env.write_address(0x00050, 1, error=True)
    env.send_markers(STEP)
    await env.run_to_step(STEP + 1)
    await env.drain()

    kinds = {(kind, access) for kind in ("register", "neuron", "mask_lo", "mask_hi", "axon", "unmapped")
             for access in ("read", "write")}
    missing = kinds - set(env.access_kinds)
    env.check(not missing, f"access kinds never measured: {sorted(missing)}")
    env.log.info("longest wait by access kind: %s", dict(sorted(env.access_kinds.items())))
    env.finish()
