# ============================================================================
# test_plast_protocol.py : protocol model counterexamples as directed tests
# ============================================================================

import cocotb

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import Rule
from dv.tb import plast_regs as regs
from dv.tb.plast_checks import (
    SYN_ADDR,
    ValidRises,
    check_port_reset,
    conservation,
    expect_reg,
    expected_outcome,
    new_slot,
    old_slots,
    predicted_updates,
    prepare,
    reset_port,
    wait_until,
    write_holding_request,
    write_until_taken,
)
from dv.tb.plast_env import PlastEnv
from dv.tb.ports import level, now_cycle

# DE 4095 keeps e' close to e, so d is about e' / 4 with M 64
RULE = Rule(dx=200, xi=60, dy=190, yi=50, de=4095, ap=100, am=100, lr_shift=8, wmin=-128, wmax=127)
MODULATOR = 64
MASK = plm.STEP_MASK


async def check_all(env, note, rows=None, full_traces=False):
    await env.wait_writer_idle()
    await env.check_counters()
    await env.check_errors()
    await env.check_state(rows, full_traces=full_traces)
    env.log.info("%s: checked at cycle %d", note, env.cycle)


def slot_with_weight(env, weight):
    return plm.with_weight(env.random.getrandbits(32), weight)


def lane(write):
    """The slot a write carries, from the half its address names."""
    return write.data >> (32 * (write.address >> 2 & 1)) & 0xFFFFFFFF


def first_rise(rises, address):
    return next((cycle for cycle, seen in rises if seen == address), None)


async def finish_request(env):
    await env.barrier.wait_done(1)
    env.barrier.drop_request()
    await env.barrier.wait_done(0, 8)


def rows_on_axon(env, pool, axon, count):
    """Every other row on axon, the rest on other axons of the pool."""
    rng = env.random
    others = [unit for unit in pool.axons if unit != axon]
    return {k: (axon if k % 2 == 0 else rng.choice(others), rng.choice(pool.neurons), rng.randint(-3000, 3000))
            for k in range(count)}


# ============================================================================
# L-1: write pending across an engine reset
# ============================================================================
@cocotb.test()
async def write_pending_across_engine_reset(dut):
    """A write whose AWVALID and WVALID are up, with AWREADY and WREADY held
    low, meets an engine reset. The port finishes it whole. Software sets
    the block up again, retrying each guarded write until it is taken, and
    runs a step that updates the same slot. Its read must not rise before
    the old write's B, and the slot ends with both updates applied."""
    env = PlastEnv(dut)
    rng = env.random
    base = rng.randrange(plm.NUM_SYNAPSES)
    pool = await prepare(env, RULE, count=1, base=base, modulator=MODULATOR)
    row = {0: (pool.axons[0], pool.neurons[0], 100)}
    await env.load_rows(row)
    address = plm.slot_address(SYN_ADDR, base)
    env.set_slot(address, slot_with_weight(env, -100))
    memory = env.memory
    memory.configure(read_latency=2, write_latency=1, stall={"aw": 1.0, "w": 1.0})
    rises = ValidRises(env)

    # First update, its write built and held at AW and W
    first = predicted_updates(env)
    env.check(len(first) == 1 and first[0].address == address, f"first step queues {first}")
    old = old_slots(env, first)
    writes_before = len(memory.writes)
    await env.step()
    await wait_until(env, lambda: level(dut.m_axi_awvalid) == 1 and level(dut.m_axi_wvalid) == 1,
                     "AWVALID and WVALID of the first update", limit=2000)
    built = now_cycle()

    # Engine reset, then AW and W released and B held a while longer
    await env.reset_engine(cycles=4)
    reset_end = env.release_cycle

    async def release_write():
        await env.wait_cycles(200)
        env.check(level(dut.m_axi_awvalid) == 1 and level(dut.m_axi_wvalid) == 1,
                  "AWVALID or WVALID fell while the write was held across the engine reset")
        memory.hold_b = True
        memory.configure(stall={"aw": 0.0, "w": 0.0})
        await wait_until(env, lambda: memory.b_queue, "the held write taken on AW and W", limit=200)
        await env.wait_cycles(150)
        memory.hold_b = False

    release = cocotb.start_soon(release_write())

    # Set-up again while the write waits. Every guarded write is refused
    # until the old write has had its B.
    await env.load_rows(row)
    guarded = [*zip(("RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT"), RULE.pack()), ("PLASTIC_BASE", base),
               ("PLASTIC_COUNT", 1), ("SYN_ADDR", SYN_ADDR)]
    refused = []
    taken = []
    for name, value in guarded:
        attempts, access = await write_until_taken(env, name, value)
        refused += attempts
        taken.append(access)
    await env.set_ctrl(enable=True, learn=True)
    await env.set_modulator(MODULATOR)
    await release

    second = predicted_updates(env)
    env.check(len(second) == 1 and second[0].address == address, f"second step queues {second}")
    await env.step()
    await env.wait_writer_idle()
    rises.stop()

    # The old write finished whole with its own data
    writes = [write for write in memory.writes[writes_before:] if write.address == address]
    env.check(len(writes) == 2, f"{len(writes)} writes of slot {address:#010x}, 2 expected")
    old_write = writes[0]
    slot_one = new_slot(old, first[0])
    env.check(old_write.committed and lane(old_write) == slot_one,
              f"held write carries {lane(old_write):#010x}, built as {slot_one:#010x}")
    env.check(old_write.aw_cycle > reset_end and old_write.w_cycle > reset_end,
              f"held write taken in cycles {old_write.aw_cycle} and {old_write.w_cycle}, reset ended {reset_end}")
    last_b = old_write.b_cycle
    read_rise = first_rise(rises.since("ar", reset_end), address)
    env.log.info("write built in cycle %d, reset ended %d, old B in %d, new read raised in %d, %d guarded writes "
                 "refused", built, reset_end, last_b, read_rise, len(refused))

    # No guarded write taken and no read raised before the old B
    early = [access for access in taken if access.end_cycle < last_b]
    env.check(not early, f"{len(early)} guarded writes taken before the old write's B in cycle {last_b}")
    env.check(refused and refused[0].end_cycle < last_b, "no guarded write was tried while the old write waited")
    env.check(read_rise is not None and read_rise > last_b,
              f"read of the second update raised in cycle {read_rise}, old write's B in cycle {last_b}")

    # Both updates in the slot
    both = plm.new_slot(slot_one, second[0].delta, second[0].wmin, second[0].wmax)
    alone = new_slot(old, second[0])
    env.check(both != alone, "the two updates cannot be told from the second alone")
    env.check(memory.slot(address) == both,
              f"slot {address:#010x} holds {memory.slot(address):#010x}, both updates give {both:#010x}")
    await expect_reg(env, "CNT_WRITES", 1, "after the engine reset")
    await check_all(env, "write pending across an engine reset", rows=[0])
    env.finish()


# ============================================================================
# L-3: request in the cycle after a STEP write
# ============================================================================
@cocotb.test()
async def request_after_step_write(dut):
    """A STEP write holds a request raised in its setup phase, so the request
    is taken in the cycle after the access phase. A pre beat tagged P is
    offered in exactly that cycle. It is classified against the new N and
    recorded, and the step's sweep and trace pass use it."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=48, modulator=MODULATOR)
    axon = pool.axons[0]
    await env.load_rows(rows_on_axon(env, pool, axon, 48))
    new_step = 0x4321
    tag = (new_step - 1) & MASK

    access = await write_holding_request(env, "STEP", new_step, beats=[(env.pre, axon, tag, 1)])
    record = env.barrier.current
    await finish_request(env)

    env.check(record.taken_cycle == access + 1,
              f"request taken in cycle {record.taken_cycle}, STEP write's access phase in {access}")
    beats = [beat for beat in env.pre.log if beat.cycle > access - 4]
    env.check(len(beats) == 1 and beats[0].cycle == access + 1 and beats[0].tag == tag,
              f"pre beats {[(beat.cycle, beat.unit, beat.tag) for beat in beats]}, one tagged {tag:#06x} in "
              f"cycle {access + 1} expected")
    want = expected_outcome(tag, new_step, record, access + 1)
    env.check(want == plm.RECORDED and beats[:1] and beats[0].outcome == want,
              f"beat in the request cycle judged {beats[0].outcome if beats else None}, {want} expected")
    result = env.results[-1]
    env.check(result.step == new_step and result.pre == [axon] and not result.post,
              f"model step {result.step:#06x} saw pre {result.pre}, post {result.post}")
    await expect_reg(env, "CNT_PRE", 1, "beat in the request cycle")
    await check_all(env, "request after a STEP write", full_traces=True)
    env.finish()


# ============================================================================
# L-4: disabled step after a beat in the CTRL write's access cycle
# ============================================================================
@cocotb.test()
async def disabled_step_clears_access_beat(dut):
    """A CTRL write clears ENABLE with a pre beat tagged P in its access
    cycle, which is classified with the old ENABLE and recorded. The request
    is taken in the next cycle with ENABLE clear, and that step clears the
    beat's flag. ENABLE is set and two steps run. The second shares the
    beat's bank and must not see it."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=48, modulator=MODULATOR)
    axon = pool.axons[0]
    await env.load_rows(rows_on_axon(env, pool, axon, 48))
    start = 0x0200
    await env.write_step(start)
    tag = (start - 1) & MASK

    access = await write_holding_request(env, "CTRL", regs.CTRL_LEARN, beats=[(env.pre, axon, tag, 0)])
    record = env.barrier.current
    await finish_request(env)

    env.check(record.taken_cycle == access + 1 and record.enabled is False,
              f"request taken in cycle {record.taken_cycle} with ENABLE {record.enabled}, CTRL write's access "
              f"phase in {access}")
    beats = [beat for beat in env.pre.log if beat.cycle > access - 4]
    env.check(len(beats) == 1 and beats[0].cycle == access and beats[0].tag == tag,
              f"pre beats {[(beat.cycle, beat.unit, beat.tag) for beat in beats]}, one tagged {tag:#06x} in "
              f"cycle {access} expected")
    want = expected_outcome(tag, start, record, access, enable=True)
    env.check(want == plm.RECORDED and beats[:1] and beats[0].outcome == want,
              f"beat in the CTRL write's access cycle judged {beats[0].outcome if beats else None}, {want} expected")
    await expect_reg(env, "CNT_PRE", 1, "beat in the CTRL write's access cycle")
    await expect_reg(env, "STEP", (start + 1) & MASK, "after the disabled step")

    await env.set_ctrl(enable=True, learn=True)
    for offset in (1, 2):
        await env.run_step()
        result = env.results[-1]
        env.check(result.step == (start + offset) & MASK and not result.pre and not result.post,
                  f"model step {result.step:#06x} saw pre {result.pre}, post {result.post}")
        await check_all(env, f"step N + {offset}", full_traces=offset == 2)
    env.finish()


# ============================================================================
# L-5: one-cycle port reset with updates queued
# ============================================================================
def port_reset_rounds(env):
    """Stalls of each round and the moment of its pulse."""
    memory = env.memory
    return (
        ("reads outstanding", {"ar": 0.0},
         lambda: memory.reads_outstanding >= 4 and memory.writes_outstanding >= 1),
        ("ARVALID waiting", {"ar": 0.5},
         lambda: memory.reads_outstanding >= 2 and level(env.dut.m_axi_arvalid) == 1 and not memory.ar_ready),
        ("writes waiting on W", {"ar": 0.0, "w": 1.0}, lambda: len(memory.aw_queue) >= 2),
    )


@cocotb.test()
async def port_reset_one_cycle(dut):
    """axi_rst_n low for one edge, with the memory, while updates wait in the
    queue and others are in flight. Every update past the queue is dropped
    and counted, at most three of them without a read (one on the AR channel
    and two behind it). The queued ones are served once each. No stray beat and no transfer of a dropped update
    follows, and each slot holds what its update's progress allows."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=800, modulator=MODULATOR)
    await env.load_rows(pool.rows(env.random, 800, elig=(-6000, 6000)))
    memory = env.memory

    for note, stall, ready in port_reset_rounds(env):
        memory.configure(read_latency=(20, 40), write_latency=(2, 10), stall={"aw": 0.0, "w": 0.0, **stall})
        updates = predicted_updates(env)
        env.check(len(updates) >= 300, f"{note}: only {len(updates)} updates")
        old = old_slots(env, updates)
        reads_before = len(memory.reads)
        writes_before = len(memory.writes)
        counted_before = env.model.counters["CNT_ERR_BUS_RESET"]
        updates_before = env.model.counters["CNT_UPDATES"]
        step = cocotb.start_soon(env.step())
        await wait_until(env, lambda: len(memory.reads) - reads_before >= 30 and ready(), note)

        # CNT_UPDATES is read beside the pulse. Every update it counts was
        # queued before the pulse, so those not yet past the queue waited in it.
        count_read = cocotb.start_soon(env.read_reg("CNT_UPDATES"))
        reset_cycle = now_cycle() + 2
        await reset_port(env, 1)
        release = env.port_release_cycle
        memory.configure(stall={"ar": 0.0, "w": 0.0})
        env.check(release == reset_cycle + 1, f"{note}: axi_rst_n low from {reset_cycle}, back in {release}")
        counted = await count_read - updates_before
        await step
        await env.wait_writer_idle()

        dropped, read_after = await check_port_reset(env, updates, old, reads_before, reset_cycle, note,
                                                     counted_before, writes_before)
        reads = memory.reads[reads_before:]
        writes = memory.writes[writes_before:]
        read_before = {read.address for read in reads if read.ar_cycle < reset_cycle}
        done_before = {write.address for write in writes if write.b_cycle is not None and write.b_cycle < reset_cycle}
        returned = {read.address for read in reads if read.r_cycle is not None and read.r_cycle < reset_cycle}
        unfinished = len(read_before - done_before)
        waiting = counted - len(read_before) - 3
        env.log.info("%s: pulse in cycle %d, at least %d updates in the queue, %d dropped, %d issued and unfinished, "
                     "%d served after", note, reset_cycle, waiting, dropped, unfinished, len(read_after))
        env.check(waiting >= 8, f"{note}: CNT_UPDATES {counted} with {len(read_before)} reads issued leaves fewer "
                                f"than 8 updates surely in the queue")
        # One read may have raised ARVALID at the last edge before the pulse
        # without a handshake, and two more may wait behind it
        env.check(dropped <= unfinished + 3, f"{note}: {dropped} dropped, {unfinished} had been issued, so at "
                                             f"most {unfinished + 3}")
        env.check(read_after, f"{note}: no queued update served after the pulse")

        # Transfers after the pulse belong to queued updates, once each
        late_writes = [write.address for write in writes if write.aw_cycle >= release]
        foreign = [address for address in late_writes if address not in read_after]
        env.check(not foreign, f"{note}: writes after the pulse of slots not read after it, first {foreign[:4]}")
        env.check(len(late_writes) == len(set(late_writes)) == len(read_after),
                  f"{note}: {len(late_writes)} writes after the pulse for {len(read_after)} reads")

        # A dropped update with no data back cannot have written its slot
        cut = [update for update in updates if update.address not in read_after | done_before
               and update.address not in returned]
        moved = [update for update in cut if memory.slot(update.address) != old[update.address]]
        env.check(not moved, f"{note}: {len(moved)} slots changed although their read never returned")

        await expect_reg(env, "CNT_ERR_STRAY", 0, note)
        await check_all(env, note)
        await conservation(env, note)
    env.finish()


# ============================================================================
# L-6: read error in a step whose writes are held
# ============================================================================
@cocotb.test()
async def read_error_before_next_step(dut):
    """Two steps update slots 0 and 1 of the window. The first step's read of
    one slot is answered with SLVERR and its write responses are held back.
    No read of the second step may rise before the first step's last B, and
    the slots end as the model says. Run with the error on the first and on
    the second update."""
    env = PlastEnv(dut)
    rng = env.random
    base = rng.randrange(plm.NUM_SYNAPSES)
    pool = await prepare(env, RULE, count=2, base=base, modulator=MODULATOR)
    memory = env.memory
    memory.configure(read_latency=(2, 6), write_latency=1)
    rises = ValidRises(env)

    for failing in (0, 1):
        note = f"read error on update {failing}"
        await env.load_rows({0: (pool.axons[0], pool.neurons[0], 120), 1: (pool.axons[1], pool.neurons[1], -160)})
        for index in (base, base + 1):
            env.set_slot(plm.slot_address(SYN_ADDR, index), slot_with_weight(env, rng.randint(-20, 20)))
        first = predicted_updates(env)
        env.check(len(first) == 2, f"{note}: first step queues {len(first)} updates")
        old = old_slots(env, first)
        failed = first[failing].address
        other = first[1 - failing].address
        reads_before = len(memory.reads)
        writes_before = len(memory.writes)

        # First step: one read error, the other write held at B
        memory.read_errors[failed] = plm.RESP_SLVERR
        memory.hold_b = True
        await env.step()
        await wait_until(env, lambda: any(read.address == failed and read.r_cycle is not None
                                          for read in memory.reads[reads_before:]), f"{note}: error response")
        await wait_until(env, lambda: memory.b_queue, f"{note}: write held at B")
        del memory.read_errors[failed]

        # Second step while the B waits
        second = predicted_updates(env)
        env.check(len(second) == 2, f"{note}: second step queues {len(second)} updates")
        reads_mark = len(memory.reads)
        steps_before = len(env.barrier.records)
        task = cocotb.start_soon(env.step())
        await wait_until(env, lambda: len(env.barrier.records) > steps_before
                         and env.barrier.records[-1].taken_cycle is not None, f"{note}: second request")
        taken = env.barrier.records[-1].taken_cycle
        await env.wait_cycles(300)
        env.check(len(memory.reads) == reads_mark,
                  f"{note}: {len(memory.reads) - reads_mark} reads of the second step with a B held")
        memory.hold_b = False
        await task
        await env.wait_writer_idle()

        held = [write for write in memory.writes[writes_before:] if write.address == other]
        last_b = held[0].b_cycle if held else None
        second_rises = [cycle for cycle, _ in rises.since("ar", taken)]
        env.log.info("%s: second request taken in cycle %d, last B of the first step in %s, first read of the "
                     "second in %s", note, taken, last_b, second_rises[:1])
        env.check(last_b is not None and second_rises and second_rises[0] > last_b,
                  f"{note}: first read of the second step raised in cycle {second_rises[:1]}, last B of the first "
                  f"step in {last_b}")
        by_address = {update.address: update for update in second}
        want_failed = new_slot(old, by_address[failed])
        want_other = plm.new_slot(new_slot(old, first[1 - failing]), by_address[other].delta,
                                  by_address[other].wmin, by_address[other].wmax)
        for address, want in ((failed, want_failed), (other, want_other)):
            env.check(memory.slot(address) == want,
                      f"{note}: slot {address:#010x} holds {memory.slot(address):#010x}, expected {want:#010x}")
        await check_all(env, note, rows=[0, 1])
        await conservation(env, note)
    await expect_reg(env, "CNT_ERR_AXI_READ", 2, "two read errors")
    rises.stop()
    env.finish()
