# ============================================================================
# test_mesh_errors.py : router error table, directed
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

import dv.model.pb_mesh_model as mm
from dv.model.pb_mesh_model import EAST, LINKS, PORT_NAMES, WEST, Flit, event_flit, marker_flit
from dv.tb import mesh_regs as regs
from dv.tb.mesh_control import MeshControlEnv, position_with
from dv.tb.ports import level

STEP = 0x2A51


def pick(rng, mask, count):
    """Up to count random set bits of mask."""
    bits = [bit for bit in range(mm.MESH_TILES) if mask >> bit & 1]
    return sum(1 << bit for bit in rng.sample(bits, min(count, len(bits))))


def other_tile(env):
    """Mask bit of a tile of the mesh that is not this one."""
    others = mm.mesh_mask(env.model.mesh_x, env.model.mesh_y) & ~env.local_bit
    return pick(env.random, others, 1)


async def expect_status(env, field, expected, note):
    status = await env.read_reg("STATUS")
    env.check(bool(status & field) == expected, f"{note}: STATUS {status:#x}, bit {field:#x} not {int(expected)}")
    return status


# ============================================================================
# Mask bits outside the subtree of a link input
# ============================================================================
@cocotb.test()
async def route_outside_subtree(dut):
    env = None
    for port in LINKS:
        name = PORT_NAMES[port]
        if env is None:
            env = MeshControlEnv(dut, ports=[port])
        else:
            mesh_x, mesh_y = env.model.mesh_x, env.model.mesh_y
            env.place(*position_with(mesh_x, mesh_y, [port]))
        await env.start(step=STEP, tile_en=True)
        rng = env.random
        inside = env.subtree(port)
        outside = mm.MASK_ALL & ~inside

        # Some bits in and some out, only bits out, and a clean flit
        flits = [
            event_flit(0x101, STEP, pick(rng, inside, 3) | pick(rng, outside, 3) | env.local_bit),
            event_flit(0x202, STEP, pick(rng, outside, 4)),
            event_flit(0x303, STEP, pick(rng, inside, 2) | env.local_bit),
        ]
        if env.tiles < mm.MESH_TILES:
            flits.append(event_flit(0x404, STEP, env.local_bit | 1 << env.tiles | 1 << (mm.MESH_TILES - 1)))
        errors = len(flits) - 1
        env.links[port].send(*flits)
        await env.drain()

        note = f"flits on input {name} at {env.model.x, env.model.y}"
        await env.expect_reg("CNT_ERR_ROUTE", errors, note)
        await env.expect_reg("CNT_DROPPED", 1, note)
        await env.expect_reg("CNT_EVENTS_EJECTED", len(flits) - 1, note)
        await env.check_counters()
        await env.clear_error("ROUTE", note)
    env.finish()


@cocotb.test()
async def route_on_every_input_at_once(dut):
    """Errors of several inputs in one cycle each count."""
    env = MeshControlEnv(dut)
    await env.start(step=STEP, tile_en=True)
    rng = env.random
    links = env.live_links
    for link in links:
        outside = mm.MASK_ALL & ~env.subtree(link.port)
        flits = []
        for index in range(6):
            mask = pick(rng, outside, 3) | (env.local_bit if index % 2 else 0)
            flits.append(event_flit(0x100 * link.port + index, STEP, mask))
        link.send(*flits, marker_flit(STEP - 1))
        env.model.marker(STEP - 1, link.port)
    await env.drain()

    note = f"route errors and wrong markers on inputs {[link.name for link in links]} together"
    await env.expect_reg("CNT_ERR_ROUTE", 6 * len(links), note)
    await env.expect_reg("CNT_ERR_BARRIER_STEP", len(links), note)
    await env.expect_reg("CNT_DROPPED", 4 * len(links), note)
    await env.check_counters()
    env.finish()


@cocotb.test()
async def route_marker_mask_ignored(dut):
    """The axon and mask of a marker from a link are ignored, so neither
    marker is a route error."""
    env = MeshControlEnv(dut, ports=[WEST])
    await env.start(step=STEP, tile_en=True)
    west = env.links[WEST]
    outside = mm.MASK_ALL & ~env.subtree(WEST)

    west.send(Flit(mm.KIND_MARKER, STEP + 1, 0xABC, outside), Flit(mm.KIND_MARKER, STEP, 0x123, outside))
    env.model.marker(STEP + 1, WEST)
    await env.stop_at(STEP + 1)
    env.send_markers(STEP, ports=[port for port in LINKS if port != WEST])
    await env.write_ctrl(run=True, tile_en=True)
    await env.run_to_step(STEP + 1)
    await env.drain()

    note = "markers with a mask outside the subtree of input W"
    await env.expect_reg("CNT_ERR_ROUTE", 0, note)
    await env.expect_reg("CNT_ERR_BARRIER_STEP", 1, note)
    await env.check_counters()
    env.finish()


# ============================================================================
# Record mask bits that stand for no tile
# ============================================================================
@cocotb.test()
async def mask_range_at_injection(dut):
    env = MeshControlEnv(dut)
    assert env.tiles < mm.MESH_TILES, "every mask bit stands for a tile at 8 by 8, so the case needs a smaller mesh"
    await env.start(step=STEP, tile_en=True)
    no_tile = mm.MASK_ALL & ~mm.mesh_mask(env.model.mesh_x, env.model.mesh_y)
    other = other_tile(env)

    # The list wraps past the last record
    records = {
        4094: (env.local_bit | other | 1 << env.tiles | 1 << 63, 0x011),
        4095: (env.local_bit | other, 0x022),
        0: (pick(env.random, no_tile, 5), 0x033),
        1: (other | 1 << 40, 0x044),
    }
    await env.load_tables({77: (4094, 4), 78: (4095, 1)}, records)
    await env.run_one_step(spikes=[77, 78, 77])

    note = "two spikes on four records with bits outside the mesh"
    await env.expect_reg("CNT_ERR_MASK_RANGE", 6, note)
    await env.expect_reg("CNT_ERR_EMPTY_MASK", 2, note)
    await env.expect_reg("CNT_FLITS_INJECTED", 7, note)
    await env.check_counters()
    await env.clear_error("MASK_RANGE", note)
    await env.clear_error("EMPTY_MASK", note)
    env.finish()


# ============================================================================
# Records and entries that send nothing
# ============================================================================
@cocotb.test()
async def empty_mask_record(dut):
    env = MeshControlEnv(dut)
    await env.start(step=STEP, tile_en=True)
    other = other_tile(env)
    records = {
        10: (env.local_bit | other, 0x0A0),
        11: (0, 0x0A1),
        12: (env.local_bit, 0x0A2),
        13: (0, 0xFFF),
    }
    await env.load_tables({3: (10, 4), 4: (11, 1)}, records)
    await env.run_one_step(spikes=[3, 4, 3])

    note = "records with an empty mask"
    await env.expect_reg("CNT_ERR_EMPTY_MASK", 5, note)
    await env.expect_reg("CNT_FLITS_INJECTED", 4, note)
    await env.expect_reg("CNT_ERR_MASK_RANGE", 0, note)
    await env.check_counters()
    await env.clear_error("EMPTY_MASK", note)
    env.finish()


@cocotb.test()
async def zero_count_entry(dut):
    env = MeshControlEnv(dut)
    await env.start(step=STEP, tile_en=True)

    # Valid records under the empty entry, so a wrong read would show
    records = {index: (env.local_bit | other_tile(env), 0x100 + index) for index in range(50, 54)}
    records[4095] = (env.local_bit, 0x1FF)
    await env.load_tables({100: (50, 0), 101: (52, 2), 102: (4095, 0)}, records)
    await env.run_one_step(spikes=[100, 101, 100, 102, 101])

    note = "spikes on entries with a count of 0"
    await env.expect_reg("CNT_ERR_ZERO_COUNT", 3, note)
    await env.expect_reg("CNT_FLITS_INJECTED", 4, note)
    await env.expect_reg("CNT_SPIKES", 5, note)
    await env.check_counters()
    await env.clear_error("ZERO_COUNT", note)
    env.finish()


# ============================================================================
# Spikes outside step S and its open handshake
# ============================================================================
@cocotb.test()
async def spike_step_dropped(dut):
    env = MeshControlEnv(dut)
    env.manual_tile()
    await env.start(step=STEP, tile_en=True)
    other = other_tile(env)
    await env.load_tables({5: (200, 2), 9: (300, 1)},
                          {200: (env.local_bit | other, 0x050), 201: (other, 0x051), 300: (env.local_bit, 0x090)})

    # No step running
    env.send_spikes([(9, STEP)])
    await env.spikes.wait()
    await env.settle()

    # Open handshake: step S is taken, other steps are dropped
    await env.stop_at(STEP + 1)
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)
    env.send_spikes([(5, STEP + 1), (9, STEP), (5, STEP - 1), (9, STEP ^ 0x8000), (5, STEP)])

    # Reserved bits [15:11] of a spike beat are ignored
    word = mm.spike_beat(9, STEP) | 0x1F << 11
    env.spikes.send_nowait(AxiStreamFrame(word.to_bytes(4, "little")))
    await env.spikes.wait()
    await env.settle()

    # After step_done: while it is still high, and once the handshake is idle
    await env.raise_done()
    await env.wait_signal(dut.step_req, 0)
    env.send_spikes([(9, STEP)])
    await env.spikes.wait()
    await env.settle()
    await env.drop_done()
    await env.settle()
    env.send_spikes([(5, STEP)])
    await env.spikes.wait()
    await env.settle()

    env.send_markers(STEP)
    await env.run_to_step(STEP + 1)
    await env.drain()
    note = "spikes before, during and after the handshake"
    await env.expect_reg("CNT_SPIKES", 9, note)
    await env.expect_reg("CNT_ERR_SPIKE_STEP", 6, note)
    await env.expect_reg("CNT_FLITS_INJECTED", 4, note)
    await env.check_counters()
    await env.clear_error("SPIKE_STEP", note)

    # A step with TILE_EN clear opens no handshake
    step = STEP + 1
    await env.write_ctrl(run=False, tile_en=True)
    await env.write_ctrl(run=False, tile_en=False)
    await env.stop_at(step + 1)
    await env.write_ctrl(run=True, tile_en=False)
    await env.settle()
    env.send_spikes([(9, step), (5, step)])
    await env.spikes.wait()
    await env.settle()
    env.check(level(dut.step_req) == 0, "step_req rose in a step with TILE_EN clear")
    env.send_markers(step)
    await env.run_to_step(step + 1)
    await env.drain()
    await env.expect_reg("CNT_ERR_SPIKE_STEP", 8, "spikes in a step with TILE_EN clear")
    await env.check_counters()
    env.finish()


@cocotb.test()
async def spike_step_under_flush(dut):
    """FLUSH drops every spike, and the step check still runs on each."""
    env = MeshControlEnv(dut)
    env.manual_tile()
    await env.start(step=STEP, tile_en=True)
    await env.load_tables({5: (200, 2)}, {200: (env.local_bit, 0x050), 201: (other_tile(env), 0x051)})
    await env.stop_at(STEP + 1)
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)

    await env.write_ctrl(run=True, tile_en=True, flush=True)
    env.send_spikes([(5, STEP), (5, STEP + 1), (5, STEP), (5, STEP - 1)])
    await env.spikes.wait()
    await env.settle()
    await env.write_ctrl(run=True, tile_en=True)
    env.send_spikes([(5, STEP)])
    await env.spikes.wait()
    await env.finish_handshake()
    env.send_markers(STEP)
    await env.run_to_step(STEP + 1)
    await env.drain()

    note = "spikes under FLUSH"
    await env.expect_reg("CNT_SPIKES", 5, note)
    await env.expect_reg("CNT_ERR_SPIKE_STEP", 2, note)
    await env.expect_reg("CNT_FLITS_INJECTED", 2, note)
    await env.check_counters()
    env.finish()


# ============================================================================
# Markers of the wrong step
# ============================================================================
@cocotb.test()
async def barrier_step_marker(dut):
    env = MeshControlEnv(dut, ports=[WEST, EAST])
    await env.start(step=STEP, tile_en=True)
    await env.load_tables({}, {})
    west = env.links[WEST]
    seen_west = 1 << (regs.STATUS_SEEN_SHIFT + WEST)

    # Markers ahead and behind at a head that does not hold, an event between
    wrong = (STEP + 1, STEP - 1, STEP ^ 0x8000)
    west.send(marker_flit(wrong[0]), event_flit(0x0EE, STEP, env.local_bit), marker_flit(wrong[1]),
              marker_flit(wrong[2]))
    for step in wrong:
        env.model.marker(step, WEST)
    await env.drain()
    note = "markers with a wrong step on input W"
    await env.expect_reg("CNT_ERR_BARRIER_STEP", 3, note)
    await env.expect_reg("CNT_DROPPED", 3, note)
    await env.expect_reg("CNT_EVENTS_EJECTED", 1, note)
    await env.expect_error(note)
    await expect_status(env, seen_west, False, note)

    # The step runs and every other input sends marker(S): the barrier waits for W
    await env.stop_at(STEP + 1)
    env.send_markers(STEP, ports=[port for port in LINKS if port != WEST])
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)
    await env.wait_signal(dut.step_req, 0)
    await env.wait_cycles(400)
    await env.expect_reg("STEP", STEP, "barrier without the marker of input W")
    status = await expect_status(env, seen_west, False, "barrier without the marker of input W")
    env.check(status & regs.STATUS_ARMED == 0, f"STATUS {status:#x} armed before the marker of input W")

    # marker(S) completes it, and marker(S + 1) behind the hold waits for S + 1
    west.send(marker_flit(STEP), marker_flit(STEP + 1))
    await env.run_to_step(STEP + 1)
    await env.expect_reg("CNT_ERR_BARRIER_STEP", 3, "marker(S + 1) held behind marker(S)")
    await expect_status(env, seen_west, True, "marker(S + 1) held behind marker(S)")
    await env.stop_at(STEP + 2)
    env.send_markers(STEP + 1, ports=[port for port in LINKS if port != WEST])
    await env.run_to_step(STEP + 2)
    await env.drain()
    await env.check_counters()
    await env.clear_error("BARRIER_STEP", note)
    env.finish()


# ============================================================================
# Breaks of the step handshake
# ============================================================================
@cocotb.test()
async def step_protocol_breaks(dut):
    env = MeshControlEnv(dut)
    env.manual_tile()
    await env.start(step=STEP, tile_en=True)
    await env.load_tables({}, {})

    # Rise with RUN clear and no request, then a one-cycle pulse
    await env.raise_done()
    await env.wait_cycles(5)
    await env.drop_done()
    await env.wait_cycles(4)
    env.model.error("STEP_PROTOCOL")
    await env.raise_done()
    await env.drop_done()
    await env.wait_cycles(4)
    env.model.error("STEP_PROTOCOL")
    note = "step_done rising with no request"
    await env.expect_error(note)
    status = await env.read_reg("STATUS")
    env.check(status & (regs.STATUS_ARMED | regs.STATUS_BUSY | regs.STATUS_STEP_REQ) == regs.STATUS_ARMED,
              f"{note}: STATUS {status:#x}, armed and idle expected")
    await env.expect_reg("STEP", STEP, note)

    # Held high when RUN is set: the rise is an error, and no step starts until it falls
    await env.stop_at(STEP + 1)
    await env.raise_done()
    await env.wait_cycles(3)
    env.model.error("STEP_PROTOCOL")
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_cycles(60)
    env.check(level(dut.step_req) == 0, "step_req rose while step_done was high")
    await env.expect_error("step_done high when RUN is set")
    await env.drop_done()
    await env.wait_signal(dut.step_req, 1, limit=20)

    # A normal handshake is no error, a second rise once it is idle is one
    await env.finish_handshake()
    await env.wait_cycles(6)
    await env.expect_error("after a normal handshake")
    await env.raise_done()
    await env.wait_cycles(8)
    await env.drop_done()
    await env.wait_cycles(4)
    env.model.error("STEP_PROTOCOL")
    await env.expect_error("second rise after the handshake")
    env.send_markers(STEP)
    await env.run_to_step(STEP + 1)

    # A step with TILE_EN clear runs no handshake, so any rise is an error
    await env.write_ctrl(run=False, tile_en=True)
    await env.write_ctrl(run=False, tile_en=False)
    await env.stop_at(STEP + 2)
    await env.write_ctrl(run=True, tile_en=False)
    await env.wait_cycles(10)
    await env.raise_done()
    await env.wait_cycles(3)
    await env.drop_done()
    await env.wait_cycles(4)
    env.model.error("STEP_PROTOCOL")
    env.send_markers(STEP + 1)
    await env.run_to_step(STEP + 2)
    await env.drain()
    await env.expect_reg("CNT_ERR_STEP_PROTOCOL", 5, "rises of step_done outside a handshake")
    await env.check_counters()
    await env.clear_error("STEP_PROTOCOL", "rises of step_done outside a handshake")
    env.finish()


# ============================================================================
# APB errors
# ============================================================================
def unmapped_addresses(rng):
    registers = [0x00018, 0x0001C, 0x00050, 0x00054, 0x00058, 0x0005C, 0x0007C, 0x00080, 0x00100, 0x01000, 0x04000,
                 0x07FFC, 0x0001B, 0x0005E]
    windows = [0x0A000, 0x0A004, 0x0C000, 0x0E000, 0x0FFFC, 0x0A002]
    records = [0x1000C, 0x1001C, 0x1000C + 16 * 2047, 0x1FFFC, 0x1000F]
    records += [0x1000C + 16 * rng.randrange(mm.NUM_RECORDS) for _ in range(4)]
    return registers + windows + records


@cocotb.test()
async def apb_unmapped(dut):
    env = MeshControlEnv(dut)
    await env.start(step=STEP, tile_en=True)
    rng = env.random

    # Known contents on both sides of every hole
    records = {index: (rng.getrandbits(64), rng.getrandbits(12)) for index in (0, 1, 2, 2047, 4095)}
    addresses = unmapped_addresses(rng)
    for address in addresses:
        if address >= regs.RECORD_BASE:
            index = (address - regs.RECORD_BASE) // regs.RECORD_STRIDE
            records.setdefault(index, (rng.getrandbits(64), rng.getrandbits(12)))
    neurons = {0: (0x123, 7), 1: (0xABC, 255), 2047: (0xFFF, 1)}
    await env.load_tables(neurons, records)
    staged = rng.getrandbits(64)
    await env.write_address(regs.record_address(9, regs.RECORD_MASK_LO), staged & 0xFFFFFFFF)
    await env.write_address(regs.record_address(9, regs.RECORD_MASK_HI), staged >> 32)
    await env.write_reg("STOP", 0x80001234)

    for address in addresses:
        value = await env.read_address(address, error=True)
        env.check(value == 0, f"read of unmapped {address:#07x} returns {value:#x}")
        await env.write_address(address, 0xFFFFFFFF, error=True)
        await env.write_address(address, rng.getrandbits(32), error=True)

    # Nothing moved: registers, tables and the staging register
    note = "after accesses to unmapped addresses"
    await env.expect_reg("CTRL", regs.CTRL_TILE_EN, note)
    await env.expect_reg("STEP", STEP, note)
    await env.expect_reg("STOP", 0x80001234, note)
    await env.check_counters()
    for neuron, entry in neurons.items():
        seen = await regs.read_neuron(env.apb, neuron)
        env.check(seen == entry, f"{note}: neuron {neuron} holds {seen}, written {entry}")
    for index, record in records.items():
        seen = await regs.read_record(env.apb, index)
        env.check(seen == record, f"{note}: record {index} holds {seen}, written {record}")
    await env.write_address(regs.record_address(3000, regs.RECORD_AXON), 0x5A5)
    seen = await regs.read_record(env.apb, 3000)
    env.check(seen == (staged, 0x5A5), f"{note}: commit gives {seen}, staged mask {staged:#x}")
    env.finish()


@cocotb.test()
async def apb_tile_en_change_refused(dut):
    env = MeshControlEnv(dut)
    env.manual_tile()
    await env.start(step=STEP, tile_en=False)
    await env.stop_at(STEP)

    # RUN and BUSY as before the write: one write sets TILE_EN and RUN
    await env.write_ctrl(run=True, tile_en=True)
    await env.expect_reg("CTRL", regs.CTRL_RUN | regs.CTRL_TILE_EN, "TILE_EN and RUN in one write")

    # With RUN set, every write that changes TILE_EN is refused whole
    for run, flush in ((True, False), (False, False), (True, True), (False, True)):
        await env.write_ctrl(run=run, tile_en=False, flush=flush, error=True)
        await env.expect_reg("CTRL", regs.CTRL_RUN | regs.CTRL_TILE_EN,
                             f"refused write of RUN {int(run)}, FLUSH {int(flush)} with TILE_EN clear")
    await env.write_ctrl(run=False, tile_en=True)
    await env.expect_reg("CTRL", regs.CTRL_TILE_EN, "RUN cleared with TILE_EN kept")

    # Handshake busy with RUN clear, before and after step_done
    await env.stop_at(STEP + 1)
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)
    await env.write_ctrl(run=False, tile_en=True)
    await expect_status(env, regs.STATUS_BUSY, True, "handshake open")
    await env.write_ctrl(run=False, tile_en=False, error=True)
    await env.expect_reg("CTRL", regs.CTRL_TILE_EN, "TILE_EN write while the handshake is open")
    await env.raise_done()
    await env.wait_signal(dut.step_req, 0)
    await env.wait_cycles(2)
    await env.write_ctrl(run=False, tile_en=False, error=True)
    await env.expect_reg("CTRL", regs.CTRL_TILE_EN, "TILE_EN write while step_done is still high")
    await env.drop_done()
    await env.wait_cycles(4)
    await expect_status(env, regs.STATUS_BUSY, False, "handshake idle")
    await env.write_ctrl(run=False, tile_en=False)
    await env.expect_reg("CTRL", 0, "TILE_EN write once idle")

    env.send_markers(STEP)
    await env.run_to_step(STEP + 1)
    await env.drain()
    await env.check_counters()
    env.finish()


@cocotb.test()
async def apb_step_write_refused(dut):
    env = MeshControlEnv(dut, ports=[WEST, EAST])
    env.manual_tile()
    await env.start(step=STEP, tile_en=True)
    await env.load_tables({}, {})

    # RUN set, stopped in front of S
    await env.stop_at(STEP)
    await env.write_ctrl(run=True, tile_en=True)
    await env.write_reg("STEP", 0x1111, error=True)
    await env.expect_reg("STEP", STEP, "STEP write with RUN set")

    # RUN clear, handshake open and then closing
    await env.stop_at(STEP + 1)
    await env.wait_signal(dut.step_req, 1)
    await env.write_ctrl(run=False, tile_en=True)
    await env.write_reg("STEP", 0x2222, error=True)
    await env.expect_reg("STEP", STEP, "STEP write with the handshake open")
    await env.raise_done()
    await env.wait_signal(dut.step_req, 0)
    await env.wait_cycles(2)
    await env.write_reg("STEP", 0x3333, error=True)
    await env.expect_reg("STEP", STEP, "STEP write with step_done still high")
    await env.drop_done()
    await env.wait_cycles(4)

    # Idle in mid-wave: the write is taken and clears the barrier flags
    status = await env.read_reg("STATUS")
    env.check(status & (regs.STATUS_ARMED | regs.STATUS_BUSY) == 0, f"STATUS {status:#x} in mid-wave")
    await env.write_step(0x4444)
    await env.expect_reg("STEP", 0x4444, "STEP write once idle")
    status = await env.read_reg("STATUS")
    edges = regs.port_bits(env.model.edges)
    env.check(status & regs.STATUS_ARMED, f"STATUS {status:#x} not armed after the STEP write")
    env.check(regs.status_field(status, regs.STATUS_SEEN_SHIFT) == 0, f"STATUS {status:#x} keeps seen flags")
    env.check(regs.status_field(status, regs.STATUS_SENT_SHIFT) == edges, f"STATUS {status:#x} keeps sent flags")
    env.check(not status & regs.STATUS_MARKER_PENDING, f"STATUS {status:#x} keeps a marker request")

    # The router steps on from the written S
    env.tile_active = True
    await env.run_one_step()
    await env.check_counters()
    env.finish()


@cocotb.test()
async def apb_step_write_marker_waiting(dut):
    """A STEP write that keeps S while marker(S) waits in the ejection queue
    behind a beat the tile does not take. The write is refused, and the
    marker completes the barrier of S once the tile has taken the beat."""
    env = MeshControlEnv(dut)
    env.manual_tile()
    await env.start(step=STEP, tile_en=True)
    await env.load_tables({0: (0, 1)}, {0: (env.local_bit, 0x1A5)})
    env.set_stalls(events=1.0)

    # Step S with one event for the tile and every neighbour's marker
    env.send_markers(STEP)
    await env.stop_at(STEP + 1)
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(dut.step_req, 1)
    env.send_spikes([(0, STEP)])
    await env.spikes.wait()
    await env.finish_handshake()
    await env.write_ctrl(run=False, tile_en=True)
    await env.settle(80)
    status = await env.read_reg("STATUS")
    live_sent = regs.port_bits(LINKS)
    sent = regs.status_field(status, regs.STATUS_SENT_SHIFT)
    env.check(sent == live_sent, f"STATUS {status:#x}: SENT {sent:#07b}, every link output and not the local one "
                                 f"expected")
    env.check(not status & (regs.STATUS_ARMED | regs.STATUS_BUSY | regs.STATUS_EMPTY),
              f"STATUS {status:#x} with marker(S) in the ejection queue")

    # Another step and then S itself, each refused
    for value in (STEP + 3, STEP):
        taken = env.model.write_step(value, empty=False)
        await env.write_reg("STEP", value, error=not taken)
        await env.expect_reg("STEP", STEP, f"STEP write of {value:#x} with marker(S) in the ejection queue")
        await env.expect_reg("STATUS", status, f"STATUS after the STEP write of {value:#x}")
    env.check(status & regs.STATUS_EVT_WAITING, f"STATUS {status:#x} without EVT_WAITING")

    # The tile takes the beat, then the marker completes the barrier
    env.set_stalls(events=0.0)
    await env.run_to_step(STEP + 1)
    await env.drain()
    await env.expect_reg("CNT_BARRIERS", 1, "barrier of S after the beat was taken")
    await env.check_counters()
    env.finish()


@cocotb.test()
async def apb_step_write_not_empty(dut):
    """STEP writes with RUN and BUSY clear are refused while EMPTY is clear,
    first with flits held in an input buffer behind a link output without
    credit, then with a beat waiting at the event port. Each write is taken
    once EMPTY is set."""
    env = MeshControlEnv(dut, ports=[WEST, EAST])
    await env.start(step=STEP, tile_en=True)
    west, east = env.links[WEST], env.links[EAST]

    # Flits for the east link while its receiver holds all 8
    east.frozen = True
    west.send(*[event_flit(0x200 + k, STEP, pick(env.random, env.region(EAST), 2)) for k in range(12)])
    await env.settle(100)
    status = await expect_status(env, regs.STATUS_EMPTY, False, "flits held for the east link")
    env.check(not status & (regs.STATUS_EVT_WAITING | regs.STATUS_BUSY), f"STATUS {status:#x} with flits held")
    await env.write_reg("STEP", STEP + 1, error=not env.model.write_step(STEP + 1, empty=False))
    await env.expect_reg("STEP", STEP, "STEP write with flits held")
    east.frozen = False
    await env.drain()
    await expect_status(env, regs.STATUS_EMPTY, True, "east link drained")
    await env.write_step(STEP + 1)
    await env.expect_reg("STEP", STEP + 1, "STEP write once empty")

    # A beat waiting at the event port
    env.set_stalls(events=1.0)
    west.send(*[event_flit(0x300 + k, STEP + 1, env.local_bit) for k in range(3)])
    await env.settle(60)
    status = await expect_status(env, regs.STATUS_EVT_WAITING, True, "beat waiting")
    env.check(not status & regs.STATUS_EMPTY, f"STATUS {status:#x}: EMPTY with a beat waiting and TILE_EN set")
    await env.write_reg("STEP", STEP + 2, error=not env.model.write_step(STEP + 2, empty=False))
    await env.expect_reg("STEP", STEP + 1, "STEP write with a beat waiting")
    env.set_stalls(events=0.0)
    await env.drain()
    status = await expect_status(env, regs.STATUS_EVT_WAITING, False, "beats taken")
    env.check(status & regs.STATUS_EMPTY, f"STATUS {status:#x}: EMPTY clear once every beat was taken")
    await env.write_step(STEP + 2)
    await env.expect_reg("STEP", STEP + 2, "STEP write once the beats were taken")

    await env.run_one_step()
    await env.check_counters()
    env.finish()


# ============================================================================
# STEP write across the marker wave
# ============================================================================
WAVE_OFFSETS = 40

# With TILE_EN clear, the write that clears RUN follows the one that sets it
# at once, so the first setup phase that sees RUN clear is at offset 3
FIRST_SETUP_OFFSET = 1
RUN_CLEAR_OFFSET = 3


async def drop_done_at_fall(env):
    await env.wait_signal(env.dut.step_req, 0)
    await env.drop_done()


async def wave_access(env, tile_en, offset, write):
    """Run step S from reset with every neighbour's marker held, and make one
    access whose setup phase falls offset cycles into the wave: a STEP write
    of S, or else a STATUS read. Returns the access and whether RUN was set
    at its setup phase."""
    for link in env.links:
        link.program.clear()
    env.manual_tile()
    await env.start(step=STEP, tile_en=tile_en)
    env.send_markers(STEP)
    await env.stop_at(STEP + 1)
    await env.settle()
    address, data = (regs.STEP, STEP) if write else (regs.STATUS, 0)

    # Offset 0 is the access phase of the write that sets RUN, and the
    # marker is requested as the step starts
    if not tile_en:
        await env.write_ctrl(run=True, tile_en=False)
        run_set = offset < RUN_CLEAR_OFFSET
        if run_set:
            await env.wait_cycles(offset - 1)
            access = await env.apb.access(write, address, data)
            await env.write_ctrl(run=False, tile_en=False)
        else:
            await env.write_ctrl(run=False, tile_en=False)
            await env.wait_cycles(offset - RUN_CLEAR_OFFSET)
            access = await env.apb.access(write, address, data)
        return access, run_set

    # Offset 0 is the first cycle with step_done high, and the tile drops it
    # as soon as step_req falls
    await env.write_ctrl(run=True, tile_en=True)
    await env.wait_signal(env.dut.step_req, 1)
    await env.write_ctrl(run=False, tile_en=True)
    await env.wait_cycles(4)
    await env.raise_done()
    cocotb.start_soon(drop_done_at_fall(env))
    await env.wait_cycles(offset)
    access = await env.apb.access(write, address, data)
    return access, False


def in_window(env, status):
    """EMPTY set with marker(S) seen on every input and still owed by the
    local output."""
    seen = regs.status_field(status, regs.STATUS_SEEN_SHIFT)
    sent = regs.status_field(status, regs.STATUS_SENT_SHIFT)
    inputs = regs.port_bits(env.model.live_links) | 1 << mm.LOCAL
    return (bool(status & regs.STATUS_EMPTY) and not status & regs.STATUS_ARMED and seen == inputs
            and not sent >> mm.LOCAL & 1)


def barriers_allowed(probes, offset):
    """CNT_BARRIERS a taken write may find, from the wave of the probes. A
    completion in the setup or access phase of the write may fall either way."""
    started = [k for k, status in probes.items() if not status & regs.STATUS_ARMED]
    done = [k for k, status in probes.items() if status & regs.STATUS_ARMED and started and k > min(started)]
    first_done = min(done) if done else WAVE_OFFSETS + 3
    if offset >= first_done:
        return {1}
    if offset + 2 < first_done:
        return {0}
    return {0, 1}


async def check_taken_write(env, allowed, note):
    """No completion follows from the old marker, then a new step of S
    completes the barrier once its own marker has come through."""
    env.last_write_cycle = env.cycle
    env.steps_started = 0

    edges = regs.port_bits(env.model.edges)
    status = await env.read_reg("STATUS")
    sent = regs.status_field(status, regs.STATUS_SENT_SHIFT)
    seen = regs.status_field(status, regs.STATUS_SEEN_SHIFT)
    env.check(not sent >> mm.LOCAL & 1, f"{note}: STATUS {status:#x}, local SENT set by the old marker")
    env.check(sent == edges, f"{note}: STATUS {status:#x}, SENT {sent:#07b}, {edges:#07b} expected")
    env.check(seen == 0, f"{note}: STATUS {status:#x} keeps seen flags")
    env.check(status & regs.STATUS_ARMED, f"{note}: STATUS {status:#x} not armed")
    env.check(not status & regs.STATUS_MARKER_PENDING, f"{note}: STATUS {status:#x} keeps a marker request")
    await env.expect_reg("STEP", STEP, note)
    barriers = await env.read_reg("CNT_BARRIERS")

    # A link marker granted as the write was taken can reach the wire after
    # it, so the link models look for marker(S) again only from here
    for link in env.links:
        link.next_marker = STEP
    env.check(barriers in allowed, f"{note}: CNT_BARRIERS {barriers}, {sorted(allowed)} allowed")

    # Long enough for any marker left in ejection to have been consumed
    await env.wait_cycles(200)
    env.check(level(env.dut.step_req) == 0, f"{note}: step_req high with RUN clear")
    later = await env.read_reg("STATUS")
    env.check(later == status, f"{note}: STATUS moved from {status:#x} to {later:#x} with the router idle")
    await env.expect_reg("STEP", STEP, f"{note}, 200 cycles on")
    await env.expect_reg("CNT_BARRIERS", barriers, f"{note}, 200 cycles on")

    # Counters of the wave cut short, as the link monitor saw it
    env.model.counters["CNT_BARRIERS"] = barriers
    env.model.counters["CNT_MARKERS"] = sum(link.markers_received for link in env.live_links)

    env.tile_active = True
    env.send_markers(STEP)
    await env.write_ctrl(run=True, tile_en=env.model.tile_en)
    await env.run_to_step(STEP + 1)
    await env.write_ctrl(run=False, tile_en=env.model.tile_en)
    await env.drain()
    await env.check_counters()


@cocotb.test()
async def apb_step_write_marker_in_flight(dut):
    """A STEP write keeping S, swept one cycle at a time across the marker
    wave from the start of the step to well after the barrier, first with
    TILE_EN clear and then with TILE_EN set. A STATUS read at the same offset
    gives RUN, BUSY and EMPTY as the write sees them."""
    env = MeshControlEnv(dut)
    await env.start(step=STEP, tile_en=True)
    await env.load_tables({}, {})
    tally = []

    for tile_en in (False, True):
        first = 0 if tile_en else FIRST_SETUP_OFFSET
        offsets = range(first, first + WAVE_OFFSETS)

        # Probe pass
        probes = {}
        for offset in offsets:
            access, _ = await wave_access(env, tile_en, offset, write=False)
            probes[offset] = access.data or 0
            await env.settle(100)

        # Write pass
        taken_offsets, refused_offsets, window = [], [], []
        for offset in offsets:
            status = probes[offset]
            note = f"STEP write of S at offset {offset}, TILE_EN {int(tile_en)}"
            if in_window(env, status):
                window.append(offset)
            access, run_set = await wave_access(env, tile_en, offset, write=True)
            busy, empty = bool(status & regs.STATUS_BUSY), bool(status & regs.STATUS_EMPTY)
            taken = env.model.write_step(STEP, run=run_set, busy=busy, empty=empty)
            env.check(access.error == int(not taken),
                      f"{note}: PSLVERR {access.error}, STATUS {status:#x} at the setup phase, RUN {int(run_set)}")
            env.log.info("%s: STATUS %#08x, %s%s", note, status, "taken" if taken else "refused",
                         ", marker owed with EMPTY set" if offset in window else "")
            if taken:
                taken_offsets.append(offset)
                await check_taken_write(env, barriers_allowed(probes, offset), note)
            else:
                refused_offsets.append(offset)
                await env.run_to_step(STEP + 1)
                await env.drain()
                await env.check_counters()

        tally.append((tile_en, refused_offsets, taken_offsets, window))
        env.check(set(window) & set(taken_offsets),
                  f"no STEP write was taken with EMPTY set while marker(S) was owed, TILE_EN {int(tile_en)}")

    for tile_en, refused_offsets, taken_offsets, window in tally:
        env.log.info("TILE_EN %d: %d refused, %d taken, marker owed with EMPTY set at offsets %s", int(tile_en),
                     len(refused_offsets), len(taken_offsets), window)
    env.finish()


@cocotb.test()
async def apb_access_across_reset(dut):
    """An access phase in the first cycle after reset whose setup fell in reset."""
    env = MeshControlEnv(dut)
    await env.start(step=STEP, tile_en=True)

    for write in (True, False):
        reset = cocotb.start_soon(env.reset())
        await RisingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_paddr.value = regs.STOP
        dut.s_apb_pwdata.value = 0x80005555
        await RisingEdge(dut.rst_n)
        dut.s_apb_penable.value = 1
        waits = 0
        while True:
            await RisingEdge(dut.clk)
            if level(dut.s_apb_pready) == 1:
                break
            waits += 1
            if waits > 8:
                break
        error, data = level(dut.s_apb_pslverr), level(dut.s_apb_prdata)
        env.apb.idle()
        await reset
        kind = "write" if write else "read"
        env.check(waits == 1, f"{kind} across reset took {waits} wait states, 1 expected")
        env.check(error == 1, f"{kind} across reset answered PSLVERR {error}")
        env.check(write or data == 0, f"read across reset returned {data}")
        await env.wait_cycles(2)
        await env.expect_reg("STOP", 0, f"after the {kind} across reset")
    env.finish()
