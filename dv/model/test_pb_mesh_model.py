# ============================================================================
# test_pb_mesh_model.py : self-tests of the mesh router model
# ============================================================================

import random
import sys
from collections import Counter
from pathlib import Path

import pytest

import pb_mesh_model as mm
from pb_mesh_model import EAST, LOCAL, NORTH, SOUTH, WEST, Flit, MeshModel, RouterModel


def bits(*tiles):
    return sum(1 << tile for tile in tiles)


# ============================================================================
# Formats
# ============================================================================
def test_flit_fields():
    flit = mm.event_flit(0xABC, 0x8001, 1 << 63)
    assert flit.pack() == (1 << 92) | (0xABC << 17) | (0x8001 << 1)
    assert Flit.unpack(flit.pack()) == flit
    assert mm.marker_flit(0x1234).pack() == (0x1234 << 1) | 1
    assert mm.event_flit(0xFFF, 0xFFFF, mm.MASK_ALL).pack() == (1 << mm.FLIT_WIDTH) - 2


def test_table_and_beat_fields():
    assert mm.pack_neuron_entry(4095, 255) == 0xFFFFF
    assert mm.unpack_neuron_entry(mm.pack_neuron_entry(17, 3)) == (17, 3)
    assert mm.pack_record(1, 0xFFF) == (0xFFF << 64) | 1
    assert mm.unpack_record(mm.pack_record(1 << 63, 5)) == (1 << 63, 5)
    assert mm.spike_beat(2047, 0xFFFF) == 0xFFFF07FF
    assert mm.event_beat(0xABC, 0x1234) == 0x12340ABC
    assert mm.unpack_event_beat(0x12340ABC) == (0xABC, 0x1234, 0)


# ============================================================================
# Regions, subtrees and edges
# ============================================================================
def test_regions_centre_of_8x8():
    regions = mm.region_masks(3, 4, 8, 8)
    assert regions[EAST] == 0xF0F0F0F0F0F0F0F0
    assert regions[WEST] == 0x0707070707070707
    assert regions[NORTH] == bits(43, 51, 59)
    assert regions[SOUTH] == bits(3, 11, 19, 27)
    assert regions[LOCAL] == bits(35)


@pytest.mark.parametrize("mesh", [(8, 8), (4, 4), (1, 4), (4, 1), (3, 5), (1, 1)])
def test_regions_partition_the_mesh(mesh):
    mesh_x, mesh_y = mesh
    for y in range(mesh_y):
        for x in range(mesh_x):
            regions = mm.region_masks(x, y, mesh_x, mesh_y)
            union = 0
            for mask in regions:
                assert not union & mask
                union |= mask
            assert union == mm.mesh_mask(mesh_x, mesh_y)
            assert regions[LOCAL] == mm.tile_bit(x, y, mesh_x)


def test_regions_of_a_column():
    # 1 by 4: bit y is tile (0, y), and no tile lies east or west
    regions = mm.region_masks(0, 1, 1, 4)
    assert regions == [bits(2, 3), 0, bits(0), 0, bits(1)]


@pytest.mark.parametrize(
    "position, edges",
    [
        ((0, 0), {SOUTH, WEST}),
        ((7, 0), {SOUTH, EAST}),
        ((0, 7), {NORTH, WEST}),
        ((7, 7), {NORTH, EAST}),
        ((3, 0), {SOUTH}),
        ((7, 4), {EAST}),
        ((3, 4), set()),
    ],
)
def test_edges_of_8x8(position, edges):
    assert mm.edge_ports(*position, 8, 8) == edges


def test_edges_of_lines():
    assert mm.edge_ports(0, 2, 1, 4) == {EAST, WEST}
    assert mm.edge_ports(0, 3, 1, 4) == {EAST, WEST, NORTH}
    assert mm.edge_ports(2, 0, 4, 1) == {NORTH, SOUTH}
    assert mm.edge_ports(0, 0, 1, 1) == {NORTH, EAST, SOUTH, WEST}


def test_subtree_of_each_input():
    regions = mm.region_masks(3, 4, 8, 8)
    assert mm.subtree_mask(3, 4, 8, 8, WEST) == regions[EAST] | regions[NORTH] | regions[SOUTH] | regions[LOCAL]
    assert mm.subtree_mask(3, 4, 8, 8, EAST) == regions[WEST] | regions[NORTH] | regions[SOUTH] | regions[LOCAL]
    assert mm.subtree_mask(3, 4, 8, 8, SOUTH) == regions[NORTH] | regions[LOCAL]
    assert mm.subtree_mask(3, 4, 8, 8, NORTH) == regions[SOUTH] | regions[LOCAL]
    assert mm.subtree_mask(3, 4, 8, 8, LOCAL) == mm.MASK_ALL


# ============================================================================
# Split
# ============================================================================
def test_split_five_ways():
    mask = bits(36, 34, 43, 27, 35)
    result = mm.split(mask, 3, 4, 8, 8)
    assert result.copies == {EAST: bits(36), WEST: bits(34), NORTH: bits(43), SOUTH: bits(27), LOCAL: bits(35)}
    assert not result.route_error and not result.dropped


def test_split_clears_bits_outside_the_subtree():
    # From the north input only south and local are allowed
    mask = bits(27, 35, 36, 43)
    result = mm.split(mask, 3, 4, 8, 8, NORTH)
    assert result.copies == {SOUTH: bits(27), LOCAL: bits(35)}
    assert result.cleared == bits(36, 43)
    assert result.route_error


def test_split_drops_an_empty_request():
    result = mm.split(bits(34), 3, 4, 8, 8, WEST)
    assert result.dropped and result.route_error
    result = mm.split(0, 3, 4, 8, 8, WEST)
    assert result.dropped and not result.route_error


def test_split_of_bits_outside_a_small_mesh():
    # Bits past MESH_X * MESH_Y are in no region, so a link input clears them
    result = mm.split(bits(1, 2, 9), 0, 0, 1, 4, SOUTH)
    assert result.copies == {NORTH: bits(1, 2)}
    assert result.cleared == bits(9)


def test_router_counts_route_and_drop():
    router = RouterModel(3, 4)
    copies = router.route(mm.event_flit(7, 0, bits(27, 36)), NORTH)
    assert copies == {SOUTH: mm.event_flit(7, 0, bits(27))}
    assert router.error_flags == mm.ERROR_BIT["ROUTE"]
    assert router.counters["CNT_ERR_ROUTE"] == 1
    assert router.counters["CNT_FLITS_S"] == 1
    router.route(mm.event_flit(7, 0, bits(34)), WEST)
    assert router.counters["CNT_DROPPED"] == 1
    assert router.counters["CNT_ERR_ROUTE"] == 2


def test_path_is_x_first():
    assert mm.path(0, 26, 8) == [(0, EAST), (1, EAST), (2, NORTH), (10, NORTH), (18, NORTH), (26, LOCAL)]
    assert mm.path(5, 5, 8) == [(5, LOCAL)]
    assert mm.path(63, 0, 8)[:2] == [(63, WEST), (62, WEST)]


# ============================================================================
# Injection
# ============================================================================
def test_record_list_wraps_at_the_table_end():
    neurons = {5: (4095, 3)}
    records = {4095: (bits(1), 10), 0: (bits(2), 11), 1: (bits(3), 12)}
    result = mm.expand_spike(neurons, records, 5, 9, 8, 8)
    assert result.records == [4095, 0, 1]
    assert [(flit.axon, flit.mask) for flit in result.flits] == [(10, bits(1)), (11, bits(2)), (12, bits(3))]
    assert all(flit.step == 9 and flit.kind == mm.KIND_EVENT for flit in result.flits)


def test_zero_count_sends_nothing():
    result = mm.expand_spike({5: (100, 0)}, {100: (1, 1)}, 5, 0, 8, 8)
    assert result.flits == [] and result.zero_count == 1


def test_mask_range_and_empty_mask():
    # 1 by 4 mesh: bits 0 to 3 are tiles, the rest are out of range
    neurons = {0: (10, 4)}
    records = {10: (bits(1, 4), 1), 11: (bits(40), 2), 12: (0, 3), 13: (bits(3), 4)}
    result = mm.expand_spike(neurons, records, 0, 0, 1, 4)
    assert [(flit.axon, flit.mask) for flit in result.flits] == [(1, bits(1)), (4, bits(3))]
    assert result.mask_range == 2
    assert result.empty_mask == 2


def test_router_spike_errors():
    router = RouterModel(0, 0, 4, 1, step=7)
    router.set_neuron(1, 0, 2)
    router.set_record(0, bits(1, 5), 3)
    router.set_record(1, bits(6), 4)
    router.set_neuron(2, 50, 0)

    flits = router.spike(1, 7)
    assert flits == [mm.event_flit(3, 7, bits(1))]
    assert router.spike(2, 7) == []
    assert router.spike(1, 8) == []
    assert router.spike(1, 7, open_window=False) == []
    assert router.spike(1, 7, flush=True) == []
    assert router.spike(1, 3, flush=True) == []

    assert router.counters["CNT_SPIKES"] == 6
    assert router.counters["CNT_FLITS_INJECTED"] == 1
    assert router.counters["CNT_ERR_MASK_RANGE"] == 2
    assert router.counters["CNT_ERR_EMPTY_MASK"] == 1
    assert router.counters["CNT_ERR_ZERO_COUNT"] == 1
    assert router.counters["CNT_ERR_SPIKE_STEP"] == 3
    names = ("MASK_RANGE", "EMPTY_MASK", "ZERO_COUNT", "SPIKE_STEP")
    assert router.error_flags == sum(mm.ERROR_BIT[name] for name in names)


# ============================================================================
# Barrier
# ============================================================================
def test_reset_keeps_tables_and_clears_the_rest():
    router = RouterModel(3, 4, step=9)
    router.set_record(5, 1, 2)
    router.complete_barrier()
    router.reset()
    assert router.records == {5: (1, 2)}
    assert router.step == 0 and not router.tile_en
    assert not any(router.counters.values()) and router.error_flags == 0


def test_marker_of_another_step_is_dropped():
    router = RouterModel(3, 4, step=4)
    assert router.marker(4, WEST)
    assert not router.marker(5, WEST)
    assert router.error_flags == mm.ERROR_BIT["BARRIER_STEP"]
    assert router.counters["CNT_DROPPED"] == 1


def test_barrier_counts_markers_on_live_links():
    corner, edge, centre = RouterModel(0, 0), RouterModel(3, 0), RouterModel(3, 4)
    for router in (corner, edge, centre):
        router.complete_barrier()
    assert [router.counters["CNT_MARKERS"] for router in (corner, edge, centre)] == [2, 3, 4]
    assert corner.markers == Counter({NORTH: 1, EAST: 1, SOUTH: 0, WEST: 0})
    assert centre.counters["CNT_BARRIERS"] == 1 and centre.step == 1
    wrap = RouterModel(0, 0, step=0xFFFF)
    wrap.complete_barrier()
    assert wrap.step == 0


def test_marker_feeds_follow_the_subtrees():
    # An output waits for exactly the inputs that may send flits to it
    for output in mm.PORTS:
        feeds = {source for source in mm.PORTS if output in mm.SUBTREE[source]}
        assert set(mm.MARKER_FEEDS[output]) == feeds


# ============================================================================
# Mesh runs
# ============================================================================
def test_broadcast_on_4x4():
    mesh = MeshModel(4, 4)
    mesh.set_neuron(0, 0, 0, 1)
    mesh.set_record(0, 0, mm.MASK_ALL, 0x77)
    result = mesh.run_step({0: [0]})

    assert all(result.events[tile] == Counter({(0x77, 0): 1}) for tile in range(16))
    assert sum(result.link_flits.values()) == 15
    assert result.link_flits[(0, EAST)] == 1 and result.link_flits[(3, EAST)] == 0
    assert all(result.link_flits[(x, NORTH)] == 1 for x in range(4))
    assert mesh.routers[0].counters["CNT_ERR_MASK_RANGE"] == 1
    assert sum(router.counters["CNT_ERR_ROUTE"] for router in mesh.routers) == 0


def test_unicast_follows_the_path():
    mesh = MeshModel(8, 8)
    mesh.set_neuron(0, 3, 100, 1)
    mesh.set_record(0, 100, bits(26), 9)
    result = mesh.run_step({0: [3]})
    hops = [(tile, port) for tile, port in mm.path(0, 26, 8) if port != LOCAL]
    assert dict(result.link_flits) == {hop: 1 for hop in hops}
    assert result.order == {(0, 26): [(9, 0)]}


def test_order_is_spike_then_record_order():
    mesh = MeshModel(4, 1, step=0x20)
    mesh.set_neuron(0, 1, 4094, 3)
    mesh.set_neuron(0, 2, 7, 1)
    for index, axon in ((4094, 1), (4095, 2), (0, 3), (7, 4)):
        mesh.set_record(0, index, bits(3), axon)
    result = mesh.run_step({0: [1, 2, 1]})
    assert result.order[(0, 3)] == [(axon, 0x20) for axon in (1, 2, 3, 4, 1, 2, 3)]
    assert mesh.step == 0x21


def test_tile_disabled_sinks_and_drops_its_spikes():
    mesh = MeshModel(1, 4)
    mesh.set_tile_en(2, False)
    for tile in range(4):
        mesh.set_neuron(tile, 0, 0, 1)
        mesh.set_record(tile, 0, mm.mesh_mask(1, 4), tile)
    result = mesh.run_step({0: [0], 2: [0]})
    assert result.sunk[2] == 1
    assert 2 not in result.events
    assert result.events[3] == Counter({(0, 0): 1})
    assert mesh.routers[2].counters["CNT_ERR_SPIKE_STEP"] == 1
    assert mesh.routers[2].counters["CNT_EVENTS_SUNK"] == 1
    assert mesh.routers[2].counters["CNT_SPIKES"] == 1


def test_random_mesh_never_routes_outside_a_subtree():
    rng = random.Random(5)
    for mesh_x, mesh_y in ((8, 8), (1, 8), (8, 1), (3, 5)):
        mesh = MeshModel(mesh_x, mesh_y)
        tiles = mesh.tiles
        spikes = {}
        for tile in range(tiles):
            for neuron in range(8):
                mesh.set_neuron(tile, neuron, rng.randrange(4096), rng.randint(0, 4))
            for index in range(4096):
                mesh.set_record(tile, index, rng.getrandbits(64) & mm.mesh_mask(mesh_x, mesh_y), rng.randrange(4096))
            spikes[tile] = [rng.randrange(8) for _ in range(3)]
        result = mesh.run_step(spikes)

        assert all(router.counters["CNT_ERR_ROUTE"] == 0 for router in mesh.routers)
        assert all(router.counters["CNT_DROPPED"] == 0 for router in mesh.routers)
        delivered = sum(sum(events.values()) for events in result.events.values())
        expected = sum(bin(flit.mask).count("1") for flits in result.injected.values() for flit in flits)
        assert delivered == expected
        ejected = sum(router.counters["CNT_EVENTS_EJECTED"] for router in mesh.routers)
        assert ejected == delivered


# ============================================================================
# Ejection and the event port register
# ============================================================================
def clock_n(ejection, count, step, **levels):
    return [ejection.clock(step, **levels) for _ in range(count)]


def test_ejection_offers_events_then_consumes_the_marker():
    ejection = mm.Ejection()
    for flit in (mm.event_flit(1, 0x10, 0), mm.event_flit(2, 0x10, 0), mm.marker_flit(0x10)):
        ejection.push(flit)
    assert ejection.clock(0x10) == (None, False)
    assert ejection.beat == mm.event_beat(1, 0x10)

    # The marker waits behind a beat that is not taken
    clock_n(ejection, 3, 0x10)
    assert ejection.beat == mm.event_beat(1, 0x10)
    assert len(ejection.queue) == 2
    assert ejection.clock(0x10, ready=True) == (mm.event_beat(1, 0x10), False)
    assert ejection.beat == mm.event_beat(2, 0x10)
    assert ejection.clock(0x10, ready=True) == (mm.event_beat(2, 0x10), True)
    assert ejection.beat is None and not ejection.queue
    assert ejection.ejected == 2 and ejection.sunk == 0


def test_ejection_ignores_a_marker_not_sent_in_this_barrier():
    ejection = mm.Ejection()
    ejection.push(mm.marker_flit(0x10))
    ejection.push(mm.marker_flit(0x10))
    assert ejection.clock(0x10, issued=False) == (None, False)
    assert ejection.clock(0x10, issued=True) == (None, True)
    assert not ejection.queue


def test_ejection_sinks_around_a_waiting_beat():
    ejection = mm.Ejection()
    ejection.push(mm.event_flit(7, 3, 0))
    ejection.clock(3)
    for flit in (mm.event_flit(8, 3, 0), mm.event_flit(9, 3, 0), mm.marker_flit(3), mm.event_flit(1, 4, 0)):
        ejection.push(flit)
    assert not ejection.empty(tile_en=True)

    # TILE_EN clear: one head per cycle, the beat kept as it was
    results = clock_n(ejection, 4, 3, tile_en=False)
    assert results == [(None, False), (None, False), (None, True), (None, False)]
    assert ejection.sunk == 3
    assert ejection.beat == mm.event_beat(7, 3)
    assert ejection.evt_waiting
    assert ejection.empty(tile_en=False)
    assert not ejection.empty(tile_en=True)

    # Taken later, and counted as ejected
    assert ejection.clock(4, tile_en=False, ready=True) == (mm.event_beat(7, 3), False)
    assert ejection.ejected == 1 and not ejection.evt_waiting


def test_ejection_flush_keeps_the_waiting_beat():
    ejection = mm.Ejection()
    for flit in (mm.event_flit(5, 9, 0), mm.event_flit(6, 9, 0), mm.marker_flit(9)):
        ejection.push(flit)
    ejection.clock(9)
    results = clock_n(ejection, 3, 9, flush=True)
    assert results == [(None, False)] * 3
    assert not ejection.queue
    assert ejection.beat == mm.event_beat(5, 9)
    assert not ejection.empty(tile_en=True)
    assert ejection.clock(9, flush=True, ready=True) == (mm.event_beat(5, 9), False)
    assert ejection.empty(tile_en=True)
    assert ejection.ejected == 1 and ejection.sunk == 0


def test_ejection_marker_of_another_step_is_not_sent():
    ejection = mm.Ejection()
    ejection.push(mm.marker_flit(4))
    ejection.push(mm.marker_flit(5))
    assert clock_n(ejection, 2, 5) == [(None, False), (None, True)]


def test_ejection_queue_holds_four():
    ejection = mm.Ejection()
    for axon in range(mm.EJECT_DEPTH):
        ejection.push(mm.event_flit(axon, 0, 0))
    with pytest.raises(AssertionError):
        ejection.push(mm.marker_flit(0))


def test_router_keeps_a_waiting_beat_across_tile_en():
    router = RouterModel(0, 0, 2, 1)
    router.tile_ready = False
    assert [router.eject((axon, 6)) for axon in range(4)] == ["waiting", "behind", "behind", "behind"]
    assert router.barrier_held and router.evt_waiting
    assert not router.status_empty()

    router.set_tile_en(False)
    assert router.counters["CNT_EVENTS_SUNK"] == 3
    assert router.waiting == (0, 6)
    assert not router.barrier_held and router.status_empty()
    assert not router.status_empty(flits_held=1)
    assert router.eject((9, 7)) == "sunk"

    assert router.set_tile_ready(True) == [(0, 6)]
    assert router.counters["CNT_EVENTS_EJECTED"] == 1
    assert router.counters["CNT_EVENTS_SUNK"] == 4
    assert not router.evt_waiting


def test_router_flush_keeps_the_waiting_beat():
    router = RouterModel(0, 0, 2, 1)
    router.tile_ready = False
    for axon in range(3):
        router.eject((axon, 2))
    router.flush()
    assert router.evt_waiting and not router.behind
    assert router.set_tile_ready(True) == [(0, 2)]
    assert router.counters["CNT_EVENTS_EJECTED"] == 1
    assert router.counters["CNT_EVENTS_SUNK"] == 0


def test_router_reset_loses_the_waiting_beat():
    router = RouterModel(0, 0, 2, 1)
    router.tile_ready = False
    router.eject((1, 0))
    router.reset()
    assert not router.evt_waiting and router.status_empty()


def test_step_write_taken_only_while_empty():
    router = RouterModel(0, 0, 2, 1, step=0x40)
    assert not router.write_step(0x40, run=True)
    assert not router.write_step(0x40, busy=True)
    assert not router.write_step(0x41, empty=False)
    assert router.step == 0x40
    assert router.write_step(0x41)
    assert router.step == 0x41


def test_mesh_tile_that_takes_no_event_holds_the_barrier():
    mesh = MeshModel(2, 1, step=0x30)
    mesh.set_neuron(0, 0, 0, 3)
    for index in range(3):
        mesh.set_record(0, index, bits(1), 0x100 + index)
    mesh.set_tile_ready(1, False)
    result = mesh.run_step({0: [0]})
    assert result.held == {1}
    assert result.waiting == {1: (0x100, 0x30)}
    assert result.events[1] == Counter()
    assert result.order[(0, 1)] == [(0x100 + index, 0x30) for index in range(3)]

    # TILE_EN cleared: held events sunk, the next steps sink everything
    mesh.set_tile_en(1, False)
    result = mesh.run_step({0: [0]})
    assert not result.held and result.sunk[1] == 3
    router = mesh.routers[1]
    assert router.counters["CNT_EVENTS_SUNK"] == 5
    assert router.counters["CNT_EVENTS_EJECTED"] == 0
    assert mesh.set_tile_ready(1, True) == [(0x100, 0x30)]
    assert router.counters["CNT_EVENTS_EJECTED"] == 1


# ============================================================================
# Register map of the testbench against the C header
# ============================================================================
def test_register_map_matches_the_header():
    root = Path(__file__).resolve().parents[2]
    sys.path.insert(0, str(root))
    try:
        from dv.tb import mesh_regs
        from dv.tb.regs import RegisterHeader
    finally:
        sys.path.remove(str(root))
    header = RegisterHeader(root / "include" / "pb_mesh_regs.h").values

    for name, offset in mesh_regs.REGISTERS.items():
        assert header[f"PB_MESH_REG_{name}"] == offset, name
    for name, bit in mesh_regs.ERROR_BITS.items():
        assert header[f"PB_MESH_ERROR_{name}_MASK"] == bit, name
    for name in ("RUN", "TILE_EN", "FLUSH"):
        assert header[f"PB_MESH_CTRL_{name}_MASK"] == getattr(mesh_regs, f"CTRL_{name}")
    for name in ("ARMED", "STEP_REQ", "STEP_DONE", "BUSY", "STEP_TILE_EN", "MARKER_PENDING", "EMPTY", "EVT_WAITING"):
        assert header[f"PB_MESH_STATUS_{name}_MASK"] == getattr(mesh_regs, f"STATUS_{name}")
    for name in ("SEEN", "SENT", "LIVE"):
        assert header[f"PB_MESH_STATUS_{name}_SHIFT"] == getattr(mesh_regs, f"STATUS_{name}_SHIFT")
    assert header["PB_MESH_STATUS_RESET"] == mesh_regs.RESET_VALUES["STATUS"]
    assert header["PB_MESH_STOP_ENABLE_MASK"] == mesh_regs.STOP_ENABLE
    assert header["PB_MESH_WIN_NEURON_BASE"] == mesh_regs.NEURON_BASE
    assert header["PB_MESH_WIN_RECORD_BASE"] == mesh_regs.RECORD_BASE
    assert header["PB_MESH_WIN_RECORD_STRIDE"] == mesh_regs.RECORD_STRIDE
    assert header["PB_MESH_WIN_RECORD_AXON_OFFSET"] == mesh_regs.RECORD_AXON
    assert header["PB_MESH_CONFIG_TILE_Y_SHIFT"] == mesh_regs.CONFIG_TILE_Y_SHIFT
    assert header["PB_MESH_CONFIG_MESH_X_SHIFT"] == mesh_regs.CONFIG_MESH_X_SHIFT
    assert header["PB_MESH_CONFIG_MESH_Y_SHIFT"] == mesh_regs.CONFIG_MESH_Y_SHIFT
