# ============================================================================
# test_errors.py : every row of the error table, directed
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamFrame

import dv.model.pb_model as pm
from dv.tb.control import ALL, ALWAYS, QUIET, ControlEnv
from dv.tb.control_cover import cover_case, report
from dv.tb.coverage import cover_error
from dv.tb.env import wait_cycles
from dv.tb.ports import level
from dv.tb.stimulus import SynapseSpace, random_entries

POOL = range(512)
STEP = 0x0100
ERROR_BITS = ("LATE", "OUT_OF_WINDOW", "LIST_ERROR", "RING_CLEAR", "STEP_WRITE", "STEP_PROTOCOL")


async def start(env, firing=()):
    await env.start(profiles={0: QUIET, 1: ALWAYS, **{index: QUIET for index in range(2, pm.NUM_PROFILES)}})
    states = {neuron: (0, 0, 0) for neuron in ALL}
    states.update({neuron: (0, 0, 1) for neuron in firing})
    await env.load_neurons(states)


def header_error(env, spec):
    return sum(env.mask("ERROR", name) for index, name in enumerate(ERROR_BITS) if spec >> index & 1)


async def check_error(env, note):
    value = await env.read_reg("ERROR")
    expected = header_error(env, env.model.errors)
    env.check(value == expected, f"{note}: ERROR reads {value:#x}, model {expected:#x}")


async def clear_error(env):
    await env.write_reg("ERROR", header_error(env, 0x3F))
    env.model.write_error(0x3F)


async def check_counts(env, note, ring_neurons=POOL):
    await env.wait_idle()
    await check_error(env, note)
    await env.check_counters()
    await env.check_ring(neurons=ring_neurons)


# ============================================================================
# Event window
# ============================================================================
@cocotb.test()
async def test_late_events(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    space = SynapseSpace(rng, start=100)
    lists = {axon: (space.take(8), random_entries(rng, 8, delays=(1, 2, 3), neurons=POOL)) for axon in range(4)}
    await env.load_lists(lists)
    await env.write_step(STEP)

    # Tag N-1 is late once an event tagged N has been accepted
    env.send_events([(0, STEP - 1), (1, STEP), (2, STEP - 1), (3, STEP - 1), (0, STEP)])
    await check_counts(env, "after tag N-1 behind tag N")
    cover_case("late_after_tag_n")

    # A STEP write, even of the same N, opens the window again
    await env.write_step(STEP)
    env.send_events([(2, STEP - 1), (3, STEP), (0, STEP - 1)])
    await check_counts(env, "after a STEP write of the same N")
    cover_case("late_window_reopened")
    await clear_error(env)

    # Tag N-1 is late once the drain of step N has completed
    handshake = cocotb.start_soon(env.barrier.step())
    await env.wait_status("PHASE")
    env.mark_drain_done()
    env.send_events([(1, STEP - 1), (2, STEP - 1)])
    await env.wait_events_sent()
    await handshake
    await check_counts(env, "after tag N-1 behind the drain")
    cover_case("late_after_drain")

    # The old N is N-1 of the next step, and accepted again
    step = env.model.step
    env.send_events([(3, step - 1), (0, step)])
    await check_counts(env, "after the step")
    await env.finish()


@cocotb.test()
async def test_out_of_window_events(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    space = SynapseSpace(rng, start=700)
    lists = {axon: (space.take(6), random_entries(rng, 6, delays=(1, 16), neurons=POOL)) for axon in range(4)}
    await env.load_lists(lists)

    for step in (0x0000, 0xFFFF, 0x8000, 0x7FF0):
        await env.write_step(step)
        outside = [step + offset for offset in (1, 2, 15, 16, 0x8000, -2, -3, -16, -0x7FFF)]
        rng.shuffle(outside)
        tags = [step - 1] + outside + [step]

        # Reserved bits [15:12] of the beat are set on every second event
        for index, tag in enumerate(tags):
            beat = pm.event_beat(rng.randrange(4), tag) | (rng.randrange(1, 16) << 12 if index % 2 else 0)
            env.events.send_nowait(AxiStreamFrame(beat.to_bytes(4, "little")))
        await check_counts(env, f"at N = {step:#06x}")
        await clear_error(env)
    cover_case("out_of_window_ahead")
    cover_case("out_of_window_behind")
    await env.finish()


# ============================================================================
# Lists
# ============================================================================
@cocotb.test()
async def test_list_length_zero(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    space = SynapseSpace(rng, start=1500)
    base = space.take(12)
    await env.load_lists({1: (base, random_entries(rng, 12, neurons=POOL))})

    # Length 0 on top of entries that a wrong fetch would use
    env.model.set_axon(0, base, 0)
    await env.axi_write(env.regs.table_bases["AXON"], pm.pack_axon(base, 0).to_bytes(4, "little"))
    step = env.model.step
    env.send_events([(0, step)] * 6 + [(1, step), (0, step), (0, step - 1), (1, step - 1), (0, step)])
    await check_counts(env, "after events on an empty list")
    cover_case("list_length_zero")

    # A drain behind empty lists alone must still end
    env.send_events([(0, step - 1)] * 3)
    await env.barrier.step()
    await check_counts(env, "after a step behind empty lists")
    await env.finish()


@cocotb.test()
async def test_end_of_list_errors(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    space = SynapseSpace(rng, start=5000)

    def entries(length, marks):
        return [entry + (index in marks,) for index, entry in enumerate(random_entries(rng, length, neurons=POOL))]

    shapes = {
        "good": lambda n: set([n - 1]),
        "missing": lambda n: set(),
        "early": lambda n: {rng.randrange(n - 1), n - 1},
        "both": lambda n: {rng.randrange(n - 1)},
        "every": lambda n: set(range(n)),
    }
    lists = {}
    kinds = {}
    axon = 0
    for alignment in range(4):
        for kind, marks in shapes.items():
            length = rng.randint(2, 11)
            lists[axon] = (space.take(length, alignment=alignment), entries(length, marks(length)))
            kinds[axon] = kind
            axon += 1
    lists[axon] = (space.take(1), entries(1, set()))
    kinds[axon] = "missing"
    await env.load_lists(lists)

    # Lists sharing entries, each ended by its length
    shared_base = space.take(12)
    await env.load_lists({60: (shared_base, entries(12, {11}))})
    for shared_axon, offset, length in ((61, 0, 4), (62, 2, 10), (63, 5, 3)):
        env.model.set_axon(shared_axon, shared_base + offset, length)
        word = pm.pack_axon(shared_base + offset, length)
        await env.axi_write(env.regs.table_bases["AXON"] + 4 * shared_axon, word.to_bytes(4, "little"))
    kinds.update({60: "good", 61: "missing", 62: "good", 63: "missing"})

    step = env.model.step
    previous = (step - 1) & pm.STEP_MASK
    events = [(rng.choice(list(kinds)), rng.choice((step, previous))) for _ in range(120)]
    events.sort(key=lambda event: event[1] != previous)
    env.send_events(events)
    await check_counts(env, "after lists with end-of-list errors")
    for kind in ("missing", "early", "both", "every"):
        if any(kinds[axon] == kind for axon, _ in events):
            cover_case({"missing": "eol_missing", "early": "eol_early", "both": "eol_missing_and_early",
                        "every": "eol_early"}[kind])
    await env.finish()


@cocotb.test()
async def test_list_wraps(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    for base, length in ((65530, 20), (65532, 5), (65533, 6), (65534, 7), (65535, 9), (65535, 1), (65500, 400)):
        await env.load_lists({7: (base, random_entries(rng, length, neurons=POOL))})
        step = env.model.step
        env.send_events([(7, step - 1), (7, step), (7, step)])
        await check_counts(env, f"after a list of {length} from {base}")
        cover_case("list_wraps")
    await env.finish()


# ============================================================================
# Step handshake
# ============================================================================
async def early_drop(env, wait_point, after_drop=None):
    """Raise step_req, drop it at a point before step_done, and see the step
    complete with step_done high for exactly one cycle."""
    dut = env.dut
    env.raise_request()
    await wait_point()
    env.check(level(dut.step_done) == 0, "step_done already high at the early drop")
    env.drop_request()
    env.model.step_protocol_error()
    cover_error("step_req_early_drop")
    if after_drop:
        after_drop()
    await env.wait_done(1)
    high = 1
    await RisingEdge(dut.clk)
    while level(dut.step_done):
        high += 1
        await RisingEdge(dut.clk)
    env.step_released()
    env.check(high == 1, f"step_done high for {high} cycles after an early drop")


@cocotb.test()
async def test_step_req_early_drop(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, firing=rng.sample(range(pm.NUM_NEURONS), 400))
    space = SynapseSpace(rng, start=9000)
    await env.load_lists({0: (space.take(3000), random_entries(rng, 3000, delays=(1,))),
                          1: (space.take(40), random_entries(rng, 40))})
    stepping, phase = env.mask("STATUS", "STEPPING"), env.mask("STATUS", "PHASE")

    # A request dropped before it is acted on starts no step
    await env.enable(False)
    steps = env.model.counters["steps"]
    env.raise_request()
    await wait_cycles(env, 20)
    env.drop_request()
    env.step_released()
    env.model.step_protocol_error()
    for _ in range(200):
        await RisingEdge(dut.clk)
        env.check(level(dut.step_done) == 0, "step_done rose for a request that was never acted on")
    await env.check_counters()
    env.check(env.model.counters["steps"] == steps, "model counted a step")
    cover_case("step_req_drop_unacted")
    await clear_error(env)
    await env.enable()

    # During the drain
    async def in_drain():
        await wait_cycles(env, 20)
        status = await env.status()
        env.check(status & stepping and not status & phase, f"STATUS {status:#x} shows no drain")

    env.send_events([(0, env.model.step - 1), (1, env.model.step)])
    await env.wait_events_sent()
    await early_drop(env, in_drain)
    await check_counts(env, "after a drop in the drain")
    cover_case("step_req_drop_drain")
    await clear_error(env)

    # During the phase
    async def in_phase():
        await env.wait_status("PHASE")
        await wait_cycles(env, rng.randint(0, 300))

    await early_drop(env, in_phase)
    await check_counts(env, "after a drop in the phase")
    cover_case("step_req_drop_phase")
    await clear_error(env)

    # While the egress is held off after the phase
    async def in_egress():
        env.spikes.pause = True
        await env.wait_status("PHASE")
        await env.wait_status("PHASE", False)
        status = await env.status()
        env.check(status & stepping, f"STATUS {status:#x} not stepping while spikes wait")

    def release_egress():
        env.spikes.pause = False

    await early_drop(env, in_egress, release_egress)
    await check_counts(env, "after a drop while the egress waits")
    cover_case("step_req_drop_egress")
    await env.check_all(neurons=ALL, ring_neurons=POOL)
    await env.finish()


@cocotb.test()
async def test_step_req_rise_while_done(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, firing=rng.sample(range(pm.NUM_NEURONS), 100))

    # step_req low for one edge only. step_done must fall in the cycle after
    # that edge, so the new request is no error and runs a second step.
    for _ in range(2):
        env.raise_request()
        await env.wait_done(1)
        env.drop_request()
        await RisingEdge(dut.clk)
        env.dut.step_req.value = 1
        await RisingEdge(dut.clk)
        env.check(level(dut.step_done) == 0, "step_done still high in the cycle after step_req was sampled low")
        env.step_released()
        env.step_requested()
        await env.finish_request()
        await check_error(env, "after a request one cycle after the last")
        await env.check_counters()

    # Early drop, then a rise in the one cycle that step_done is high
    for hold in (6, 40):
        await env.barrier.step_rise_while_done(hold_cycles=hold)
        cover_case("step_req_rise_while_done")
        await check_error(env, "after a rise in the single step_done cycle")
        await env.check_counters()
        await clear_error(env)
    await env.check_all(neurons=ALL, ring_neurons=POOL)
    await env.finish()


# ============================================================================
# Ring clear and STEP writes while busy
# ============================================================================
async def refused_ring_clear(env, enable, note):
    await env.write_ctrl(enable, ring_clear=True, ring_clear_allowed=False)
    await env.read_settled("ERROR", header_error(env, env.model.errors), note)
    for _ in range(4):
        status = await env.status()
        env.check(not status & env.mask("STATUS", "SWEEP_BUSY"), f"{note}: STATUS {status:#x} shows a sweep")
    await env.check_reg("CTRL")
    await clear_error(env)


@cocotb.test()
async def test_ring_clear_refused(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, firing=rng.sample(range(pm.NUM_NEURONS), 300))
    space = SynapseSpace(rng, start=20000)
    lists = {axon: (space.take(64), random_entries(rng, 64, weights=(-30, 90))) for axon in range(8)}
    lists[9] = (space.take(3000), random_entries(rng, 3000, weights=(-30, 90)))
    await env.load_lists(lists)
    ring = range(0, 2048, 3)

    # Enabled and idle
    step = env.model.step
    env.send_events([(rng.randrange(8), rng.choice((step, step - 1))) for _ in range(30)])
    await env.wait_idle()
    await refused_ring_clear(env, True, "ring clear while enabled")
    cover_case("ring_clear_enabled")
    await env.check_ring(neurons=ring)

    # In a phase, with ENABLE cleared by the same write
    handshake = cocotb.start_soon(env.barrier.step())
    await env.wait_status("PHASE")
    await refused_ring_clear(env, False, "ring clear in a phase")
    await handshake
    cover_case("ring_clear_stepping")
    await env.enable()
    await env.check_ring(neurons=ring)

    # Events queued behind ENABLE
    step = env.model.step
    await env.enable(False)
    env.send_events([(rng.randrange(8), step) for _ in range(10)])
    await env.wait_events_sent()
    await refused_ring_clear(env, False, "ring clear with events queued")
    cover_case("ring_clear_queued")
    await env.enable()
    await env.wait_idle()
    await env.check_ring(neurons=ring)

    # Contributions in the pipeline
    env.send_events([(9, step), (rng.randrange(8), step)])
    await env.wait_events_sent()
    await wait_cycles(env, 40)
    await refused_ring_clear(env, False, "ring clear with contributions in flight")
    cover_case("ring_clear_pipeline")
    await env.enable()
    await env.wait_idle()
    await env.check_ring(neurons=ring)

    # A normal step after all that, then an allowed clear
    step = env.model.step
    env.send_events([(rng.randrange(8), step - 1) for _ in range(6)])
    await env.barrier.step()
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.enable(False)
    await env.write_ctrl(False, ring_clear=True)
    await env.wait_status("SWEEP_BUSY", False)
    await check_error(env, "after an allowed ring clear")
    await env.check_ring(neurons=ring)
    await env.finish()


@cocotb.test()
async def test_step_write_while_stepping(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, firing=rng.sample(range(pm.NUM_NEURONS), 200))
    space = SynapseSpace(rng, start=26000)
    await env.load_lists({0: (space.take(3000), random_entries(rng, 3000, delays=(1,), neurons=POOL)),
                          1: (space.take(20), random_entries(rng, 20, neurons=POOL))})
    await env.write_step(0x2222)
    stepping, phase = env.mask("STATUS", "STEPPING"), env.mask("STATUS", "PHASE")

    for point in ("step_write_drain", "step_write_phase", "step_write_done"):
        step = env.model.step
        if point == "step_write_drain":
            env.send_events([(0, step - 1)])
            await env.wait_events_sent()
        env.raise_request()
        if point == "step_write_drain":
            await wait_cycles(env, 10)
            status = await env.status()
            env.check(status & stepping and not status & phase, f"STATUS {status:#x} shows no drain")
        elif point == "step_write_phase":
            await env.wait_status("PHASE")
        else:
            await env.wait_done(1)
        await env.write_step(step + 5, stepping=True)
        await env.check_reg("STEP")
        await env.finish_request()
        cover_case(point)
        await check_error(env, f"after {point}")
        await clear_error(env)

        # The window follows the N that the step left
        step = env.model.step
        env.send_events([(1, step - 1), (1, step), (1, step + 4), (1, step - 6)])
        await check_counts(env, f"after {point}")
    await env.check_all(neurons=ALL, ring_neurons=POOL)
    await env.finish()


# ============================================================================
# STEP writes with traffic in flight
# ============================================================================
# Neither a bank nor the fetch can retire a 4,095-entry list within this many
# cycles of its event, so a write this soon finds it in flight.
LONG_LIST_CYCLES = 100


def bank_neurons(bank, count=None):
    neurons = range(bank, pm.NUM_NEURONS, pm.NUM_BANKS)
    return neurons if count is None else neurons[:count]


def long_bank_list(rng, bank, delays=(1,)):
    return random_entries(rng, 4095, delays=delays, weights=(-3, 3), neurons=bank_neurons(bank))


async def send_and_accept(env, events):
    """Send events and return the cycle the first one was accepted in."""
    count = len(env.accepted)
    env.send_events(events)
    while len(env.accepted) < count + len(events):
        await RisingEdge(env.dut.clk)
    return env.accepted[count][0]


async def refused_step_write(env, value, accepted_cycle, note):
    """STEP write a few cycles after a long list was accepted, then STEP read
    in the next transfer."""
    old_step = env.model.step
    await env.apb.write(env.regs.offset("STEP"), value)
    written = env.apb.last.end_cycle
    env.check(env.cycle - accepted_cycle < LONG_LIST_CYCLES, f"{note}: STEP write too late to find the list in flight")
    seen = await env.apb.read(env.regs.offset("STEP"))
    env.check(env.apb.last.setup_cycle == written + 1, f"{note}: STEP read did not follow the write at once")
    env.check(seen == old_step, f"{note}: STEP reads {seen:#x} right after a refused write, N is {old_step:#x}")
    env.model.write_step(value, in_flight=True)
    cover_error("step_write_in_flight")
    await env.check_reg("STEP")
    await check_error(env, note)


async def event_in_cycle(env, cycle, events):
    """Offer events so that the first is on the port in the given cycle after
    the access phase of the next STEP write."""
    dut = env.dut
    step_word = env.regs.offset("STEP") >> 2
    while True:
        await FallingEdge(dut.clk)
        access = level(dut.s_apb_psel) == 1 and level(dut.s_apb_penable) == 1 and level(dut.s_apb_pwrite) == 1
        if access and level(dut.s_apb_paddr) >> 2 == step_word:
            break
    await wait_cycles(env, cycle - 1)
    env.send_events(events)


@cocotb.test()
async def test_step_write_delay16_in_flight(dut):
    env = ControlEnv(dut)
    rng = env.random
    fire = pm.Profile(0, 40, 0, 0)
    await env.start(profiles={0: QUIET, 1: fire, **{index: QUIET for index in range(2, pm.NUM_PROFILES)}})
    targets = list(bank_neurons(2, 512)[-24:])
    states = {neuron: (0, 0, 0) for neuron in ALL}
    states.update({neuron: (0, 0, 1) for neuron in targets})
    await env.load_neurons(states)
    space = SynapseSpace(rng, start=2000)
    lists = {
        0: (space.take(4095), long_bank_list(rng, 2)),
        1: (space.take(len(targets)), [(neuron, 16, rng.randint(40, 127)) for neuron in targets]),
    }
    await env.load_lists(lists)
    step = 0x0230
    await env.write_step(step)

    # The delay-16 list queues behind the long list in bank 2
    accepted = await send_and_accept(env, [(0, step), (1, step)])
    await refused_step_write(env, step + 2, accepted, "STEP write of N+2 over a delay-16 weight")
    cover_case("step_write_in_flight_list")

    # Every weight lands at step N+16 and fires there
    await env.wait_idle()
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    for _ in range(17):
        await env.barrier.step()
    fired = {step: neurons for step, neurons in env.model.spikes}
    env.check(fired.get(step + 16) == sorted(targets), "model: the delay-16 weights do not fire at step N+16")
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


@cocotb.test()
async def test_step_write_event_and_queue(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    space = SynapseSpace(rng, start=12000)
    lists = {
        0: (space.take(4095), long_bank_list(rng, 1, delays=range(1, 17))),
        1: (space.take(6), random_entries(rng, 6, neurons=POOL)),
    }
    await env.load_lists(lists)
    step = 0x4000
    await env.write_step(step)

    # Contributions queued in bank 1
    accepted = await send_and_accept(env, [(0, step), (0, step - 1)])
    await refused_step_write(env, step + 3, accepted, "STEP write with bank 1 queued")
    cover_case("step_write_in_flight_queue")
    await check_counts(env, "after a STEP write with bank 1 queued", ring_neurons=ALL)
    await clear_error(env)

    # An event accepted in the cycle after the access phase, from idle
    await env.wait_idle()
    count = len(env.accepted)
    offer = cocotb.start_soon(event_in_cycle(env, 1, [(1, step)]))
    taken = await env.write_step(step + 5)
    await offer
    await env.wait_events_sent()
    env.check(not taken, "event not accepted in the cycle after the STEP write")
    env.check(len(env.accepted) == count + 1, "event accepted before the STEP write")
    cover_case("step_write_in_flight_event")
    await env.check_reg("STEP")
    await check_counts(env, "after a STEP write with an event just accepted", ring_neurons=ALL)

    # The window is still the old one
    env.send_events([(1, step), (1, step + 3), (1, step + 5), (1, step - 1)])
    await check_counts(env, "after events behind the refused write", ring_neurons=ALL)
    await env.barrier.step()
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


@cocotb.test()
async def test_step_write_idle(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env, firing=rng.sample(range(pm.NUM_NEURONS), 30))
    space = SynapseSpace(rng, start=30000)
    lists = {axon: (space.take(8), random_entries(rng, 8, neurons=POOL)) for axon in range(3)}
    await env.load_lists(lists)
    step = 0x0FFE
    await env.write_step(step)
    env.send_events([(0, step), (1, step - 1)])
    await env.wait_idle()
    status = await env.status()
    env.check(status & env.mask("STATUS", "IDLE"), f"STATUS {status:#x} shows no idle before the write")

    # Beats from the second cycle after the access phase see the new N
    new_step = step + 7
    events = [(2, new_step), (1, step), (0, new_step - 1), (2, new_step)]
    count = len(env.accepted)
    offer = cocotb.start_soon(event_in_cycle(env, 2, events))
    taken = await env.write_step(new_step)
    await offer
    await env.wait_events_sent()
    first = env.accepted[count][0] - env.step_write_first_cycle + 1 if len(env.accepted) > count else None
    env.check(taken and first == 2, f"first event accepted in cycle {first} after the STEP write, not in cycle 2")
    await env.check_reg("STEP")
    await check_counts(env, "after a STEP write while idle", ring_neurons=ALL)
    env.check(env.model.counters["out_of_window"] == 1, "model: the old tag is not out of the new window")
    await env.barrier.step()
    await env.check_all(neurons=ALL, ring_neurons=ALL)
    await env.finish()


# ============================================================================
# AXI4 responses
# ============================================================================
def beat_lanes(address, size):
    """Byte addresses of one beat."""
    width = 1 << size
    start = address - address % width
    return [byte for byte in range(start, start + width) if byte >= address]


async def error_write(env, address, length, size, burst, expected, note):
    port = env.raw_axi
    beats = [env.random.getrandbits(64) for _ in range(length)]
    result = await port.write(address, beats, size=size, burst=burst)
    env.check(result.resp == expected, f"{note}: write at {address:#07x} answered {result.resp}, expected {expected}")


async def error_read(env, address, length, size, burst, expected, note):
    beats = await env.raw_axi.read(address, length, size=size, burst=burst)
    env.check(len(beats) == length, f"{note}: read of {length} beats at {address:#07x} gave {len(beats)}")
    for index, beat in enumerate(beats):
        env.check(beat.resp == expected and beat.data == 0,
                  f"{note}: read beat {index} at {address:#07x} is {beat.data} resp {beat.resp}")
        env.check(beat.last == (index == length - 1), f"{note}: rlast {beat.last} on beat {index} of {length}")


@cocotb.test()
async def test_axi_slverr(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    space = SynapseSpace(rng, start=33000)
    await env.load_lists({0: (space.take(64), random_entries(rng, 64, neurons=POOL))})
    env.send_events([(0, env.model.step)] * 3)
    await env.wait_idle()
    ring = env.regs.table_bases["RING"]
    neuron = env.regs.table_bases["NEURON"]
    slverr = pm.RESP_SLVERR

    env.raw_axi.own()
    # Writes to the ring, every size, single beats and bursts
    for size in (0, 1, 2, 3):
        address = ring + 2 * (pm.NUM_NEURONS * rng.randrange(16) + rng.randrange(0, 256, 4))
        await error_write(env, address, 1, size, 1, slverr, "ring write")
    await error_write(env, ring + 0x200, 16, 3, 1, slverr, "ring write burst")
    await error_write(env, ring + 0x1000, 4, 3, 2, slverr, "ring wrap burst")
    cover_case("axi_ring_write")
    cover_error("axi_ring_write")

    # Malformed WRAP bursts
    for length in (3, 5, 32):
        await error_write(env, neuron + 0x100, length, 3, 2, slverr, f"wrap of {length}")
        await error_read(env, neuron + 0x100, length, 3, 2, slverr, f"wrap of {length}")
    cover_case("axi_wrap_length")
    for address, size in ((neuron + 0x104, 3), (neuron + 0x102, 2), (neuron + 0x101, 1)):
        await error_write(env, address, 4, size, 2, slverr, "unaligned wrap")
        await error_read(env, address, 4, size, 2, slverr, "unaligned wrap")
    cover_case("axi_wrap_unaligned")

    # Reserved burst type, and sizes above the 8-byte bus
    await error_write(env, neuron + 0x200, 4, 3, 3, slverr, "reserved burst type")
    await error_read(env, neuron + 0x200, 4, 3, 3, slverr, "reserved burst type")
    cover_case("axi_reserved_burst")
    for size in (4, 5, 7):
        await error_write(env, neuron + 0x300, 2, size, 1, slverr, f"size {1 << size}")
        await error_read(env, neuron + 0x300, 2, size, 1, slverr, f"size {1 << size}")
    cover_case("axi_size_above_bus")

    # A good WRAP burst, four beats from the third
    data = [pm.pack_neuron(rng.randint(-999, 999), rng.randrange(9), rng.randrange(16)) for _ in range(4)]
    result = await env.raw_axi.write(neuron + 0x410, data, size=3, burst=2)
    env.check(result.resp == pm.RESP_OKAY, f"good wrap write answered {result.resp}")
    addresses = pm.burst_addresses(neuron + 0x410, 4, 3, pm.BURST_WRAP)
    for address, word in zip(addresses, data):
        index = (address - neuron) // 8
        env.model.set_neuron(index, *pm.unpack_neuron(word))
    env.raw_axi.release()

    # No error beat changed the neuron states or the ring
    await env.check_neurons(range(0, 0x600 // 8))
    await env.check_ring(neurons=POOL)
    await env.finish()


GAPS = ((0x04000, 0x10000), (0x14000, 0x20000), (0x30000, 0x40000), (0x80000, 0x100000))


@cocotb.test()
async def test_axi_decerr(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    decerr = pm.RESP_DECERR
    targets = []
    for low, high in GAPS:
        targets += [(low, high), (low, high), (high - 32, high), ((low + high) // 2 & ~7, high)]

    # Slots that an aliased decode would reach hold known values
    aliases = {"axon": set(), "neuron": set(), "synapse": set()}
    for address, _ in targets:
        for offset in range(0, 32, 4):
            aliases["axon"].add(((address + offset) & 0x3FFF) // 4)
            aliases["neuron"].add(((address + offset) & 0x3FFF) // 8)
            aliases["synapse"].add(((address + offset) & 0x3FFFF) // 4)
    await env.load_neurons({n: (rng.randint(-99, 99), 0, 0) for n in aliases["neuron"]})
    await env.load_slots("axon", {a: pm.pack_axon(rng.randrange(65536), rng.randrange(4096)) for a in aliases["axon"]})
    await env.load_slots("synapse", {i: rng.getrandbits(24) for i in aliases["synapse"]})

    env.raw_axi.own()
    for index, (address, high) in enumerate(targets):
        low = next(gap[0] for gap in GAPS if gap[1] == high)
        note = f"gap {low:#07x}"
        size = (3, 2, 3, 0)[index % 4]
        length = (1, 4, 4, 2)[index % 4]
        await error_read(env, address, length, size, 1, decerr, note)
        await error_write(env, address, length, size, 1, decerr, note)
        cover_case(f"axi_decerr_gap_{low:#07x}")
    cover_error("axi_unmapped")
    env.raw_axi.release()

    for region, indices in aliases.items():
        await env.check_slots_kept(region, indices)
    await env.finish()


# ============================================================================
# APB
# ============================================================================
@cocotb.test()
async def test_apb_pslverr(dut):
    env = ControlEnv(dut)
    rng = env.random
    await start(env)
    await env.load_lists({0: (10, [(1, 1, 1), (2, 2, 2)])})
    await env.write_step(0x0505)
    env.send_events([(0, 0x0505), (0, 0x0504), (0, 0x0599)])
    await env.wait_idle()
    for index in range(pm.NUM_PROFILES):
        await env.write_profile(index, pm.Profile(rng.randrange(4096), rng.randint(-999, 999), 1, rng.randrange(256)))

    for address in (0x018, 0x01A, 0x01C, 0x03C, 0x040, 0x0FC, 0x180, 0x184, 0x7FC, 0x804, 0xFFC):
        seen = await env.apb.read(address, error_expected=True)
        env.check(seen == 0, f"unmapped read at {address:#05x} returned {seen:#x}")
        await env.apb.write(address, 0xFFFFFFFF, error_expected=True)
        await env.check_model_registers()
    cover_case("apb_unmapped_read")
    cover_case("apb_unmapped_write")
    cover_error("apb_unmapped")
    await env.finish()


# ============================================================================
# Coverage
# ============================================================================
@cocotb.test()
async def test_coverage_report(dut):
    missing = report(dut._log, "errors")
    assert not missing, f"{len(missing)} bins never hit: {', '.join(missing)}"
