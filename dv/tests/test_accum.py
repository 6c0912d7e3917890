# ============================================================================
# test_accum.py : top-level accumulation tests
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiResp

import dv.model.pb_model as pm
from dv.tb.coverage import cover_error, cover_traffic
from dv.tb.env import PbEnv, wait_cycles
from dv.tb.stimulus import SynapseSpace, hot_entries, out_of_window_tag, random_entries, tag_offset

# Neurons 0 to 511 cover every bank and keep ring read-back short
POOL = range(512)


def random_tag(env, step, weights=(3, 5, 2)):
    kind = env.random.choices(("previous", "current", "outside"), weights)[0]
    if kind == "previous":
        return tag_offset(step, -1)
    if kind == "current":
        return step
    return out_of_window_tag(env.random, step)


# ============================================================================
# Random tags in and outside the window
# ============================================================================
@cocotb.test()
async def accum_random_window(dut):
    env = PbEnv(dut)
    await env.start()
    env.backpressure(events=0.3, spikes=0.3, axi=0.3, apb=0.3)

    # Lists at random alignments, one of them past index 65,535
    space = SynapseSpace(env.random, start=1000)
    lengths = [0, 1, 2, 3, 4, 5, 6, 7, 9, 13, 17, 31, 40, 64]
    lists = {}
    for axon in range(40):
        length = env.random.choice(lengths)
        lists[axon] = (space.take(length), random_entries(env.random, length, neurons=POOL))
    lists[4000] = (space.take(37, at=65530), random_entries(env.random, 37, neurons=POOL))
    lists[4095] = (space.take(30, at=65500), random_entries(env.random, 30, neurons=POOL))
    await env.load_lists(lists)

    for window_start in (0xFFF9, 0x1234):
        await env.write_step(window_start)
        step = env.model.step
        axons = list(lists)
        events = [(env.random.choice(axons), random_tag(env, step)) for _ in range(250)]
        env.send_events(events)
        await env.check_all(ring_neurons=POOL, neurons=[])

    await env.write_ctrl(True, counter_clear=True)
    await env.check_counters()

    env.log.info("event outcomes %s", env.outcomes)
    assert env.outcomes[pm.LATE] and env.outcomes[pm.OUT_OF_WINDOW] and env.outcomes[pm.ACCEPTED]
    await env.finish()


# ============================================================================
# List shapes and end-of-list errors
# ============================================================================
@cocotb.test()
async def accum_list_shapes(dut):
    env = PbEnv(dut)
    await env.start()
    env.backpressure(events=0.2, axi=0.2)
    await env.write_step(500)

    space = SynapseSpace(env.random, start=3000)
    lists = {7: (space.take(0), [])}
    axon = 10
    for alignment in range(4):
        for length in range(1, 10):
            lists[axon] = (space.take(length, alignment=alignment), random_entries(env.random, length, neurons=POOL))
            axon += 1

    # Longest list, wrapping past the last synapse index
    lists[100] = (space.take(4095, at=65536 - 1500), random_entries(env.random, 4095, neurons=POOL))

    # End-of-list bit missing on the last entry, set early, and both
    missing = random_entries(env.random, 6, neurons=POOL)
    lists[200] = (space.take(6), [entry + (0,) for entry in missing])
    early = random_entries(env.random, 6, neurons=POOL)
    lists[201] = (space.take(6), [entry + (int(i in (2, 5)),) for i, entry in enumerate(early)])
    both = random_entries(env.random, 5, neurons=POOL)
    lists[202] = (space.take(5), [entry + (int(i == 0),) for i, entry in enumerate(both)])
    single = random_entries(env.random, 1, neurons=POOL)
    lists[203] = (space.take(1), [single[0] + (0,)])
    await env.load_lists(lists)

    events = [(axon, 500) for axon in lists] + [(7, 499), (100, 500), (200, 500), (202, 500)]
    env.random.shuffle(events)
    env.send_events(events)
    await env.check_all(ring_neurons=POOL, neurons=[])
    assert env.model.counters["list_errors"] == 6

    # Sticky flag clears on a write of one
    await env.clear_errors(pm.ERROR_LIST_ERROR)
    await env.check_reg("ERROR")

    # Ring writes and unmapped addresses are refused without effect
    await env.axi_write(pm.RING_BASE + 2 * (pm.NUM_NEURONS * 3 + 8), b"\x11\x22\x33\x44", expect=AxiResp.SLVERR)
    await env.axi_write(0x04000, bytes(8), expect=AxiResp.DECERR)
    data = await env.axi_read(0x34000, 16, expect=AxiResp.DECERR)
    env.check(data == bytes(16), f"unmapped read returned {data.hex()}")
    cover_error("axi_ring_write")
    cover_error("axi_unmapped")
    await env.check_ring(slots=[3], neurons=range(0, 16))

    # Ring clear is refused while enabled, and acts once disabled and idle
    await env.write_ctrl(True, ring_clear=True)
    await env.check_reg("ERROR")
    await env.write_ctrl(False, ring_clear=True)
    await env.wait_sweep()
    await env.check_all(ring_neurons=POOL, neurons=[])
    await env.finish()


# ============================================================================
# Back-to-back hits on one neuron and saturation at both rails
# ============================================================================
@cocotb.test()
async def accum_hot_neuron_saturation(dut):
    env = PbEnv(dut)
    await env.start()
    await env.write_step(40)
    rng = env.random
    space = SynapseSpace(rng, start=3000)

    lists = {
        # One neuron and one slot, then neighbours in the same and next ring word
        1: (space.take(64), hot_entries(rng, 64, 5, delays=(3,))),
        2: (space.take(64), [(5 + 4 * (i % 2), 3, rng.randint(-128, 127)) for i in range(64)]),
        3: (space.take(64), [(5 + 16 * (i % 3), 3 + i % 2, rng.randint(-128, 127)) for i in range(64)]),
        4: (space.take(32), [(rng.choice((5, 6, 7, 4)), 3, rng.randint(-128, 127)) for _ in range(32)]),
        # Rails: up to 32767, down from it, down to -32768 and up from it
        10: (space.take(300), [(100, 2, 127)] * 300),
        11: (space.take(5), [(100, 2, -128)] * 5),
        12: (space.take(300), [(101, 2, -128)] * 300),
        13: (space.take(3), [(101, 2, 127)] * 3),
        # Inside one list, and mixed with a second neuron of the same bank
        14: (space.take(400), [(102, 7, 127)] * 270 + [(102, 7, -128)] * 10 + [(106, 7, -1)] * 120),
        15: (space.take(260), [(103, 16, -128)] * 258 + [(103, 16, 100)] * 2),
    }
    await env.load_lists(lists)

    for pattern in ([1, 1, 2, 3, 4, 1], [10, 11, 12, 13, 14, 15, 10, 11]):
        env.send_events([(axon, 40) for axon in pattern])
        await env.check_all(ring_neurons=range(0, 160), neurons=[])

    # Same lists again with every port stalling
    env.backpressure(events=0.4, axi=0.4, apb=0.4)
    env.send_events([(axon, 40) for axon in (4, 3, 2, 1, 15, 14, 13, 12)])
    await env.check_all(ring_neurons=range(0, 160), neurons=[])
    await env.finish()


# ============================================================================
# Tag N-1 delay 1 next to tag N delay 16 on one neuron
# ============================================================================
@cocotb.test()
async def accum_epoch_pair_backlog(dut):
    env = PbEnv(dut)
    await env.start(profiles={p: pm.Profile(0, pm.MEMBRANE_MAX, 0, 0) for p in range(16)})
    await env.load_neurons({n: (0, 0, 0) for n in range(pm.NUM_NEURONS)})
    step = 0x0123
    await env.write_step(step)
    rng = env.random
    space = SynapseSpace(rng, start=9000)

    # Backlog: long lists into bank 0 only, so its queue fills
    backlog = [(4 * rng.randrange(512), 5, rng.randint(-20, 20)) for _ in range(256)]
    lists = {0: (space.take(256), backlog), 1: (space.take(256), list(reversed(backlog)))}

    # Pairs on bank-0 neurons, one to four entries each so combining is tempted
    pairs = []
    for index, neuron in enumerate((8, 12, 400, 2044)):
        count = 1 + index
        early = (space.take(count), [(neuron, 1, rng.randint(-128, 127)) for _ in range(count)])
        late = (space.take(count), [(neuron, 16, rng.randint(-128, 127)) for _ in range(count)])
        lists[10 + index] = early
        lists[20 + index] = late
        pairs.append((10 + index, 20 + index))
    await env.load_lists(lists)

    events = [(0, step - 1), (1, step - 1), (0, step - 1)]
    for early, _ in pairs:
        events.append((early, step - 1))
    for _, late in pairs:
        events.append((late, step))
    events += [(10, step - 1), (20, step)]
    env.send_events(events)
    await env.check_all(ring_neurons=range(pm.NUM_NEURONS), neurons=[], slots=[step % 16, (step + 4) % 16])
    late_count = env.outcomes[pm.LATE]
    assert late_count == 1, f"{late_count} late events, expected the last tag N-1 only"

    # The step must see only the tag N-1 charge, and leave the delay-16 charge
    await env.barrier.step()
    await env.check_all(neurons=range(pm.NUM_NEURONS), ring_neurons=range(pm.NUM_NEURONS), slots=[step % 16])

    # Adjacent pairs again, under stalls, without a backlog
    env.backpressure(events=0.3, axi=0.3)
    step = env.model.step
    env.send_events([(pair[0], step - 1) for pair in pairs] + [(pair[1], step) for pair in pairs])
    await env.barrier.step()
    await env.check_all(neurons=range(pm.NUM_NEURONS), ring_neurons=range(pm.NUM_NEURONS))
    await env.finish()


# ============================================================================
# Reset in mid-traffic
# ============================================================================
@cocotb.test()
async def accum_reset_mid_traffic(dut):
    env = PbEnv(dut)
    await env.start()
    rng = env.random
    space = SynapseSpace(rng, start=20000)
    lists = {axon: (space.take(64), random_entries(rng, 64, neurons=POOL)) for axon in range(8)}
    await env.load_lists(lists)
    axon_words = {axon: int(env.model.axon[axon]) for axon in lists}

    env.backpressure(events=0.2)
    env.send_events([(rng.randrange(8), 0) for _ in range(200)])
    await wait_cycles(env, rng.randint(150, 300))
    cover_traffic("reset_mid_traffic")

    # Queue an event during reset so it is offered in the first cycle after
    reset = cocotb.start_soon(env.reset(cycles=6, wait_sweep=False))
    while not env.in_reset:
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    env.send_events([(3, 0), (4, 0), (5, 0xFFFF)])
    await reset
    await env.wait_sweep()

    # Events still offered by the mesh are queued but wait for ENABLE
    for name in ("STEP", "CNT_STEPS", "CNT_LATE", "ERROR"):
        await env.check_reg(name)
    retired = await env.read_reg("CNT_RETIRED")
    env.check(retired == 0, f"CNT_RETIRED {retired} with ENABLE clear after reset")
    data = await env.axi_read(pm.AXON_BASE, 4 * 8)
    for axon, word in axon_words.items():
        value = int.from_bytes(data[4 * axon : 4 * axon + 4], "little")
        env.check(value == word, f"axon {axon} reads {value:#x} after reset, written {word:#x}")

    # Queued events wait for ENABLE, then run on a swept ring
    await env.enable()
    env.send_events([(rng.randrange(8), rng.choice((0, 0xFFFF))) for _ in range(40)])
    await env.check_all(ring_neurons=POOL, neurons=[])
    await env.finish()


# ============================================================================
# Ring bank model case R-5, two writes to one word a few cycles apart
# ============================================================================
@cocotb.test()
async def accum_case_r5_spacing(dut):
    env = PbEnv(dut)
    await env.start()
    await env.load_lists({
        0: (64, [(0, 1, 1)]),
        1: (70, [(4, 1, -2)]),
        2: (80, [(1, 2, 1), (2, 2, 1), (3, 2, 1)]),
        3: (90, [(5, 2, 1)]),
    })

    # Fillers go to the other banks, so the bank 0 operations are k apart
    for gap in range(8):
        events = [(0, 0)] + [(2 if index % 2 else 3, 0) for index in range(gap)] + [(0, 0), (1, 0)]
        env.send_events(events * 2)
    await env.check_all(neurons=[], ring_neurons=range(8))
    await env.finish()


# ============================================================================
# Readies in the first cycle after reset
# ============================================================================
@cocotb.test()
async def accum_ready_after_reset(dut):
    env = PbEnv(dut)
    await env.start()
    await env.load_lists({0: (8, [(1, 1, 1)] * 40)})
    env.send_events([(0, 0)] * 30)
    await wait_cycles(env, 25)
    await env.reset(cycles=3)
    await env.finish()
