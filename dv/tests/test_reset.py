# ============================================================================
# test_reset.py : block reset in mid-traffic and the first cycle after
# ============================================================================

import copy

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import dv.model.pb_model as pm
from dv.model.pb_model import Profile
from dv.tb.control import ALL, ALWAYS, QUIET, TABLES, ControlEnv
from dv.tb.control_cover import cover_reset, report
from dv.tb.coverage import cover_traffic
from dv.tb.env import wait_cycles
from dv.tb.ports import ReadBeat, handshake, level, now_cycle
from dv.tb.stimulus import SynapseSpace, random_entries

PROFILES = {0: QUIET, 1: ALWAYS, 2: Profile(4000, 200, 1, 2), 3: Profile(3500, 120, 0, 1)}
LONG_LIST = 30
SPARE_AXONS = range(4000, 4096)
RING_WINDOW = 256


# ============================================================================
# Set-up and checks
# ============================================================================
async def prepare(env):
    """Profiles, every neuron state, 25 lists (the last one long) and the
    spare axons that first-cycle writes use."""
    rng = env.random
    await env.start(profiles=PROFILES)
    states = {n: (rng.randint(-300, 300), rng.choice((0, 0, 1, 3)), rng.choice((0, 1, 2, 3, 3, 3))) for n in ALL}
    await env.load_neurons(states)
    space = SynapseSpace(rng, start=rng.randrange(1000, 20000))
    lengths = [rng.choice((16, 64, 128, 256)) for _ in range(24)]
    lists = {
        axon: (space.take(length), random_entries(rng, length, weights=(-40, 90)))
        for axon, length in enumerate(lengths)
    }
    lists[LONG_LIST] = (space.take(3000), random_entries(rng, 3000, delays=(1,)))
    await env.load_lists(lists)
    await env.load_slots("axon", dict.fromkeys(SPARE_AXONS, 0))
    return lists


def synapse_indices(lists):
    return {(base + i) % pm.NUM_SYNAPSES for base, entries in lists.values() for i in range(len(entries))}


def random_events(env, lists, count, tags=(0xFFFF, 0)):
    axons = [axon for axon in lists if axon != LONG_LIST]
    return [(env.random.choice(axons), env.random.choice(tags)) for _ in range(count)]


def phase_models(env):
    """The model before the next phase and after it."""
    after = copy.deepcopy(env.model)
    after.run_step()
    return copy.deepcopy(env.model), after


async def settle_phase(env, before, after):
    await env.settle_slots("neuron", ALL, before=before.neuron_word, after=after.neuron_word)


async def tables_kept(env, lists, neurons=True):
    await env.check_slots_kept("axon", lists)
    await env.check_slots_kept("synapse", synapse_indices(lists))
    if neurons:
        await env.check_slots_kept("neuron", ALL)


async def check_ring_swept(env):
    """A window of every slot reads zero. The event taken in the first cycle
    waits for ENABLE, so the model, which adds its charge at once, is not
    the reference here."""
    first = env.random.randrange(0, pm.NUM_NEURONS - RING_WINDOW)
    for slot in range(pm.NUM_SLOTS):
        address = env.regs.table_bases["RING"] + 2 * (pm.NUM_NEURONS * slot + first)
        data = await env.axi_read(address, 2 * RING_WINDOW)
        charged = [first + i // 2 for i in range(0, len(data), 2) if data[i] or data[i + 1]]
        env.check(not charged, f"ring slot {slot} holds charge after the sweep at neurons {charged[:8]}")


async def normal_step(env, lists):
    """Profiles again, events tagged N-1 and N, then the step that the
    request raised in reset asks for, and full checks."""
    await env.load_profiles(PROFILES)
    env.send_events(random_events(env, lists, 12))
    await env.wait_events_sent()
    status = await env.status()
    env.check(not status & env.mask("STATUS", "STEPPING"), f"STATUS {status:#x} stepping with ENABLE clear")
    await env.enable()
    await env.finish_request()
    first = env.random.randrange(0, pm.NUM_NEURONS - RING_WINDOW)
    await env.check_all(neurons=ALL, ring_neurons=range(first, first + RING_WINDOW))


# ============================================================================
# Reset with a transfer offered on every port
# ============================================================================
class FirstCycle:
    """Offers an event beat, an AXI4 write and read, an APB access and
    step_req in the first cycle after a reset, and checks that each waits
    for its ready and then completes. apb is "status" (read), "profile"
    (write of PROFILE_HI[15]) or "enable" (write of CTRL.ENABLE). With
    through set, the offers are made in reset and held through the release,
    otherwise they start at the release. Unless ENABLE is written, the AXI4
    read goes to the ring at random, where it must wait for the sweep and
    return zero."""

    def __init__(self, env, lists, apb="status", through=True):
        rng = env.random
        self.env = env
        self.apb = apb
        self.through = through
        self.axon = rng.choice([axon for axon in lists if axon != LONG_LIST])
        self.spare = rng.choice(SPARE_AXONS)
        self.spare_word = pm.pack_axon(rng.randrange(65536), rng.randrange(4096))
        self.read_axon = rng.choice(list(lists))
        self.ring_slot = rng.randrange(pm.NUM_SLOTS) if apb != "enable" and rng.random() < 0.5 else None
        self.ring_neuron = rng.randrange(pm.NUM_NEURONS)
        self.profile_high = rng.getrandbits(13)
        self.responses = []
        self.waits = {}

    def offer(self):
        env, dut, port = self.env, self.env.dut, self.env.raw_axi
        port.quiet()
        dut.s_axis_evt_tdata.value = pm.event_beat(self.axon, 0xFFFF)
        dut.s_axis_evt_tvalid.value = 1
        odd = self.spare & 1
        port.drive_aw(env.regs.table_bases["AXON"] + 4 * (self.spare & ~1), 1)
        port.drive_w(self.spare_word << 32 if odd else self.spare_word, 0xF0 if odd else 0x0F)
        if self.ring_slot is None:
            port.drive_ar(env.regs.table_bases["AXON"] + 4 * self.read_axon, 1, size=2)
        else:
            port.drive_ar(self.ring_address(), 1, size=1)
        dut.s_axi_bready.value = 1
        dut.s_axi_rready.value = 1
        if self.apb == "status":
            env.apb.setup(False, env.regs.offset("STATUS"))
        elif self.apb == "profile":
            env.apb.setup(True, env.regs.profile_hi_offsets[15], self.profile_high)
        else:
            env.apb.setup(True, env.regs.offset("CTRL"), env.mask("CTRL", "ENABLE"))
        env.raise_request()

    def ring_address(self):
        return self.env.regs.table_bases["RING"] + 2 * (pm.NUM_NEURONS * self.ring_slot + self.ring_neuron)

    async def _hold(self, name, valid, ready, limit=200):
        """Keep valid high until an edge samples ready high, and record the
        cycles waited from the first edge after the release."""
        dut = self.env.dut
        for waited in range(limit):
            await RisingEdge(dut.clk)
            if level(ready) == 1:
                valid.value = 0
                self.waits[name] = waited
                return
        valid.value = 0
        self.env.fail(f"{ready._name} not high within {limit} cycles of the reset")

    def start_holds(self):
        """Watch the responses and hold every stream and AXI4 offer from the
        release."""
        dut = self.env.dut
        self.watcher = cocotb.start_soon(self._watch())
        return [
            cocotb.start_soon(self._hold("event", dut.s_axis_evt_tvalid, dut.s_axis_evt_tready)),
            cocotb.start_soon(self._hold("aw", dut.s_axi_awvalid, dut.s_axi_awready)),
            cocotb.start_soon(self._hold("w", dut.s_axi_wvalid, dut.s_axi_wready)),
            cocotb.start_soon(self._hold("ar", dut.s_axi_arvalid, dut.s_axi_arready)),
        ]

    async def end_holds(self, holds):
        env = self.env
        for hold in holds:
            await hold
        env.log.info("cycles waited after the reset edge: %s", self.waits)
        env.check(0 not in self.waits.values(), f"transfer taken at the first edge after reset: {self.waits}")
        env.model.axon[self.spare] = self.spare_word
        env.events.assert_reset(False)

    async def reset(self, delay=0):
        """Reset between two edges, with the offers made delay cycles into
        it or at the release. Returns the cycle of the release."""
        env, dut = self.env, self.env.dut
        env.events.clear()
        env.events.assert_reset(True)
        env.raw_axi.own()
        reset = cocotb.start_soon(env.reset(cycles=env.random.randint(2 + delay, 6), wait_sweep=False))
        await FallingEdge(dut.rst_n)
        if self.through:
            for _ in range(delay):
                await RisingEdge(dut.clk)
            self.offer()
        await reset
        if not self.through:
            self.offer()
        release = now_cycle()

        # Every ready is low at the first edge, which the monitor checks
        holds = self.start_holds()

        # The setup phase is seen at the first edge and the access completes
        # at the second
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        await RisingEdge(dut.clk)
        ready, data, error = level(dut.s_apb_pready), level(dut.s_apb_prdata), level(dut.s_apb_pslverr)
        env.apb.idle()
        env.check(ready == 1 and error == 0, f"APB access after reset: PREADY {ready}, PSLVERR {error}")
        if self.apb == "status":
            env.check(data == pm.STATUS_SWEEP_BUSY, f"STATUS reads {data} in the first access after reset")
        elif self.apb == "profile":
            env.model.write_profile_hi(15, self.profile_high)
        else:
            env.model.write_ctrl(pm.CTRL_ENABLE)

        await self.end_holds(holds)
        for name in ("event", "axi_write", "axi_read", "step_req"):
            cover_reset(f"first_cycle_{name}")
        if self.ring_slot is not None:
            cover_reset("first_cycle_ring_read")
        cover_reset("first_cycle_apb_read" if self.apb == "status" else "first_cycle_apb_write")
        cover_reset("first_cycle_offer_through_reset" if self.through else "first_cycle_offer_at_release")
        return release

    async def _watch(self, limit=300, quiet=16):
        """Record every B and R beat until both have come and the channels
        have stayed quiet for a while."""
        dut = self.env.dut
        calm = 0
        for _ in range(limit):
            await RisingEdge(dut.clk)
            seen = False
            if level(dut.s_axi_bvalid) == 1 and level(dut.s_axi_bready) == 1:
                self.responses.append(("b", level(dut.s_axi_bresp)))
                seen = True
            if level(dut.s_axi_rvalid) == 1 and level(dut.s_axi_rready) == 1:
                bits = str(dut.s_axi_rdata.value)
                beat = ReadBeat(None, level(dut.s_axi_rresp), level(dut.s_axi_rlast), level(dut.s_axi_rid), bits)
                if self.ring_slot is None:
                    value = beat.field(32 * (self.read_axon & 1), 32)
                else:
                    value = beat.field(8 * (self.ring_address() & 7), 16)
                self.responses.append(("r", value, beat.resp, beat.last))
                seen = True
            calm = 0 if seen else calm + 1
            if len(self.responses) >= 2 and calm >= quiet:
                return

    async def check(self):
        """One write response and one read beat, nothing left of a burst cut
        by the reset, and the spare axon written."""
        env = self.env
        await self.watcher
        env.raw_axi.release()
        kinds = [response[0] for response in self.responses]
        env.check(kinds.count("b") == 1 and kinds.count("r") == 1, f"AXI4 responses after reset: {self.responses}")
        expected = int(env.model.axon[self.read_axon]) if self.ring_slot is None else 0
        for response in self.responses:
            if response[0] == "b":
                env.check(response[1] == pm.RESP_OKAY, f"write response {response[1]} after reset")
            else:
                seen = response[1:]
                env.check(seen == (expected, pm.RESP_OKAY, 1), f"read {seen} after reset, model {expected:#x}")
        env.check(
            len(env.accepted) > 0 and env.accepted[-1][1:3] == (self.axon, 0xFFFF),
            "event beat of the first cycle not taken",
        )
        await env.check_slots_kept("axon", [self.spare])


async def reset_with_offers(env, lists, apb="status", delay=0, through=None):
    """The reset itself, then the first-cycle checks, the sweep with no step
    in it, and the registers unless ENABLE was set in the first cycle. Tables
    are left to the caller. The offers start in reset or at the release,
    drawn at random unless through is given."""
    if through is None:
        through = env.random.random() < 0.5
    first = FirstCycle(env, lists, apb, through)
    release = await first.reset(delay)
    cover_traffic("reset_mid_traffic")
    await env.sweep_length(release, forbid=env.mask("STATUS", "STEPPING"))
    await first.check()
    if apb != "enable":
        await env.check_reset_state(status=False)
    return first


# ============================================================================
# Datapath
# ============================================================================
@cocotb.test()
async def test_reset_during_accumulation(dut):
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)
    env.backpressure(events=0.2)
    env.send_events(random_events(env, lists, 80) + [(LONG_LIST, 0)])
    await wait_cycles(env, rng.randint(100, 400))
    status = await env.status()
    env.check(not status & env.mask("STATUS", "IDLE"), f"STATUS {status:#x}: nothing in flight at the reset")

    env.backpressure()
    await reset_with_offers(env, lists)
    cover_reset("accumulation")
    await tables_kept(env, lists)
    await check_ring_swept(env)
    await normal_step(env, lists)
    await env.finish()


@cocotb.test()
async def test_reset_during_phase(dut):
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)
    env.send_events(random_events(env, lists, 30, tags=(0xFFFF,)))
    await env.wait_idle()
    before, after = phase_models(env)

    env.raise_request()
    await env.wait_status("PHASE")
    await wait_cycles(env, rng.randint(0, 500))
    await reset_with_offers(env, lists, apb="profile")
    cover_reset("phase")
    cover_reset("step_phase")
    await tables_kept(env, lists, neurons=False)
    await settle_phase(env, before, after)
    await check_ring_swept(env)
    await normal_step(env, lists)
    await env.finish()


# ============================================================================
# AXI4 bursts
# ============================================================================
async def interrupted_write(env, lists, region, first, words):
    """A write burst of words from slot first, with the reset arriving while
    a beat is offered. The host gives the burst up in reset. Returns the
    slots of the accepted beats."""
    dut = env.dut
    port = env.raw_axi
    base, slot_bytes = TABLES[region]
    per_beat = 8 // slot_bytes
    beats = [
        sum(words[per_beat * i + j] << 8 * slot_bytes * j for j in range(per_beat))
        for i in range(len(words) // per_beat)
    ]
    cut = env.random.randint(8, len(beats) - 8)

    port.own()
    port.drive_aw(env.regs.table_bases[base] + slot_bytes * first, len(beats))
    await handshake(dut, dut.s_axi_awready, 200)
    dut.s_axi_awvalid.value = 0
    for index in range(cut):
        port.drive_w(beats[index], last=False)
        await handshake(dut, dut.s_axi_wready, 200)
    port.drive_w(beats[cut], last=False)
    await reset_with_offers(env, lists, apb="profile")
    return range(first, first + per_beat * cut)


@cocotb.test()
async def test_reset_in_axi_write_burst(dut):
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)

    # Neuron states of 256 neurons in 256 beats
    first = 256 * rng.randrange(8)
    old = copy.deepcopy(env.model)
    new = {
        n: pm.pack_neuron(rng.randint(-9000, 9000), rng.randrange(6), rng.randrange(4))
        for n in range(first, first + 256)
    }
    accepted = await interrupted_write(env, lists, "neuron", first, [new[n] for n in sorted(new)])
    cover_reset("axi_write_burst")
    await tables_kept(env, lists, neurons=False)
    await env.settle_slots("neuron", new, before=old.neuron_word, after=new.get, accepted=accepted)
    await env.check_slots_kept("neuron", [n for n in ALL if n not in new])

    # Synapse entries, two in a beat, away from the lists and loaded first
    await normal_step(env, lists)
    first = 40960 + 256 * rng.randrange(16)
    await env.load_slots("synapse", {i: rng.getrandbits(24) for i in range(first - 8, first + 264)})
    old = copy.deepcopy(env.model)
    new = {i: rng.getrandbits(24) for i in range(first, first + 256)}
    accepted = await interrupted_write(env, lists, "synapse", first, [new[i] for i in sorted(new)])
    await tables_kept(env, lists)
    await env.settle_slots("synapse", new, before=lambda i: int(old.synapse[i]), after=new.get, accepted=accepted)

    # A full burst right after shows that nothing is left of the lost one
    again = range(rng.randrange(0, pm.NUM_NEURONS - 64, 2), pm.NUM_NEURONS)[:64]
    await env.load_neurons({n: (rng.randint(-50, 50), 0, rng.randrange(4)) for n in again})
    await env.check_neurons(again)
    await normal_step(env, lists)
    await env.finish()


@cocotb.test()
async def test_reset_in_axi_read_burst(dut):
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)
    port = env.raw_axi
    first = 256 * rng.randrange(8)
    cut = rng.randint(16, 200)

    port.own()
    port.drive_ar(env.regs.table_bases["NEURON"] + 8 * first, 256)
    await handshake(dut, dut.s_axi_arready, 200)
    dut.s_axi_arvalid.value = 0
    received = []
    while len(received) < cut:
        dut.s_axi_rready.value = int(rng.random() < 0.7)
        await RisingEdge(dut.clk)
        if level(dut.s_axi_rvalid) == 1 and level(dut.s_axi_rready) == 1:
            received.append((level(dut.s_axi_rdata), level(dut.s_axi_rresp)))
    dut.s_axi_rready.value = 1
    for index, (data, resp) in enumerate(received):
        expected = env.model.neuron_word(first + index)
        env.check(data == expected and resp == pm.RESP_OKAY,
                  f"read beat {index} before the reset: {data} resp {resp}, model {expected:#x}")

    # The first-cycle read must get one beat, and nothing of the lost burst
    await reset_with_offers(env, lists)
    cover_reset("axi_read_burst")
    await tables_kept(env, lists)
    await normal_step(env, lists)
    await env.finish()


# ============================================================================
# APB access
# ============================================================================
@cocotb.test()
async def test_reset_in_apb_access(dut):
    env = ControlEnv(dut)
    lists = await prepare(env)
    targets = [
        (True, env.regs.offset("STEP"), 0x4321),
        (True, env.regs.offset("CTRL"), env.mask("CTRL", "ENABLE") | env.mask("CTRL", "RING_CLEAR")),
        (True, env.regs.profile_hi_offsets[3], 0x1FFF),
        (False, env.regs.offset("CNT_ACCEPTED"), 0),
    ]

    # The host holds the access for one cycle of reset, then starts the
    # access of the first cycle
    for phase in ("apb_setup", "apb_access"):
        for write, address, value in targets:
            # The event offered at the last reset waits for ENABLE, and a STEP
            # write while it is in flight is refused
            await env.enable()
            await env.wait_idle()
            await env.write_step(0x0100)
            await RisingEdge(dut.clk)
            env.apb.setup(write, address, value)
            if phase == "apb_access":
                await RisingEdge(dut.clk)
                dut.s_apb_penable.value = 1
            await reset_with_offers(env, lists, apb="profile" if write else "status", delay=1, through=True)
            cover_reset(phase)

            # Dropping a request that was never acted on is a protocol error
            env.drop_request()
            env.step_released()
            env.model.step_protocol_error()
    await tables_kept(env, lists)
    env.raise_request()
    await normal_step(env, lists)
    await env.finish()


async def cut_access(env, write, address, value, cycles, setup_edge):
    """An APB access whose setup phase is sampled at edge setup_edge of a
    reset of cycles edges, or at the edge before the reset for setup_edge
    0, with PSEL and PENABLE then held high until PREADY."""
    dut = env.dut
    env.apb.idle()
    if setup_edge == 0:
        env.apb.setup(write, address, value)
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
    reset = cocotb.start_soon(env.reset(cycles=cycles, wait_sweep=False))
    if setup_edge > 0:
        await FallingEdge(dut.rst_n)
        for _ in range(setup_edge - 1):
            await RisingEdge(dut.clk)
        env.apb.setup(write, address, value)
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
    await reset
    return await cut_end(env)


async def cut_end(env):
    """Wait for PREADY from the release. Returns the release cycle, the
    edges from the release to the end of the access, PRDATA and PSLVERR."""
    dut = env.dut
    release = now_cycle()
    for edges in range(1, 40):
        await RisingEdge(dut.clk)
        if level(dut.s_apb_pready) == 1:
            return release, edges, level(dut.s_apb_prdata), level(dut.s_apb_pslverr)
    env.apb.idle()
    return release, None, None, None


def check_cut(env, note, write, spec_offset, edges, data, error):
    env.check(edges == 2, f"{note}: ended {edges} edges after the release, expected 2")
    expected = int(env.model.apb_error(spec_offset, setup_seen=False))
    env.check(error == expected, f"{note}: PSLVERR {error}, model {expected}")
    if not write:
        expected = env.model.read_register(spec_offset, setup_seen=False)
        env.check(data == expected, f"{note}: PRDATA {data}, model {expected:#x}")


async def read_after_cut(env, note, name, address, spec_offset):
    """A read set up in the cycle after the cut access ends."""
    access = await env.apb.access(False, address)
    expected = pm.STATUS_SWEEP_BUSY if name == "STATUS" else env.model.read_register(spec_offset)
    env.check(access.error == 0, f"read of {name} after the {note}: PSLVERR {access.error}")
    env.check(access.data == expected, f"read of {name} after the {note}: {access.data}, model {expected:#x}")
    cover_reset("apb_access_after_cut")


async def apb_held_across_reset(dut, write):
    """Each target with its setup phase at the one edge of a short reset, in
    the last cycle of a longer one, earlier in it, and before it with the
    access phase cut by it. The access must end at the second edge after the
    release with PSLVERR and no effect, and a read set up right after it
    must be normal."""
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)
    profile = rng.randrange(pm.NUM_PROFILES)
    profile_hi = pm.REG_PROFILE_BASE + 8 * profile + 4
    if write:
        targets = [
            ("STEP", env.regs.offset("STEP"), pm.REG_STEP, rng.randrange(1, 0x10000)),
            ("CTRL", env.regs.offset("CTRL"), pm.REG_CTRL, env.mask("CTRL", "ENABLE")),
            (f"PROFILE_HI[{profile}]", env.regs.profile_hi_offsets[profile], profile_hi, rng.randrange(1, 0x2000)),
        ]
    else:
        targets = [
            ("ID", env.regs.offset("ID"), pm.REG_ID, 0),
            ("STATUS", env.regs.offset("STATUS"), pm.REG_STATUS, 0),
        ]
    kind = "write" if write else "read"

    for name, address, spec_offset, value in targets:
        for placement in ("short", "last", "early", "before"):
            cycles = 1 if placement == "short" else rng.randint(2, 6)
            setup_edge = cycles
            if placement == "early":
                setup_edge = rng.randint(1, cycles - 1)
            elif placement == "before":
                setup_edge = 0
            release, edges, data, error = await cut_access(env, write, address, value, cycles, setup_edge)
            note = f"{kind} of {name} set up at reset edge {setup_edge} of {cycles}"
            check_cut(env, note, write, spec_offset, edges, data, error)
            if placement == "before":
                cover_reset(f"apb_{kind}_waiting_at_reset")
            else:
                cover_reset(f"apb_{kind}_setup_in_reset")
            if placement == "early":
                cover_reset("apb_access_phase_in_reset")
            await read_after_cut(env, note, name, address, spec_offset)

            await env.write_step(rng.randrange(0x10000))
            await env.check_reg("STEP")
            await env.sweep_length(release, forbid=env.mask("STATUS", "STEPPING"))
            await env.check_reset_state(status=False)

    await env.write_step(0)
    await tables_kept(env, lists)
    env.raise_request()
    await normal_step(env, lists)
    await env.finish()


@cocotb.test()
async def test_reset_apb_commit_held(dut):
    """A second PROFILE_HI write held by a commit pending in a phase when
    reset arrives. The write must end with PSLVERR, and neither commit may
    take effect."""
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)
    env.send_events(random_events(env, lists, 30, tags=(0xFFFF,)))
    await env.wait_idle()
    before, after = phase_models(env)
    first, second = rng.sample(range(len(PROFILES), pm.NUM_PROFILES), 2)
    words = {index: rng.getrandbits(45) | 1 << 40 | 1 for index in (first, second)}

    env.raise_request()
    await env.wait_status("PHASE")
    for index in (first, second):
        await env.write_reg_offset(env.regs.profile_lo_offsets[index], words[index] & 0xFFFFFFFF)
        env.model.write_profile_lo(index, words[index] & 0xFFFFFFFF)
        if index == first:
            await env.write_reg_offset(env.regs.profile_hi_offsets[index], words[index] >> 32)
            env.model.write_profile_hi(index, words[index] >> 32, in_phase=True)
    status = await env.status()
    env.check(status & env.mask("STATUS", "PROFILE_PENDING"), f"STATUS {status:#x} shows no pending commit")

    # The second high write waits for the commit until reset arrives
    address = env.regs.profile_hi_offsets[second]
    env.apb.setup(True, address, words[second] >> 32)
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    for _ in range(rng.randint(2, 40)):
        await RisingEdge(dut.clk)
        env.check(level(dut.s_apb_pready) == 0, "second PROFILE_HI write completed while a commit was pending")
    await env.reset(cycles=rng.randint(1, 6), wait_sweep=False)
    release, edges, data, error = await cut_end(env)
    note = f"PROFILE_HI[{second}] write held by a pending commit"
    spec_offset = pm.REG_PROFILE_BASE + 8 * second + 4
    check_cut(env, note, True, spec_offset, edges, data, error)
    cover_reset("apb_commit_held_at_reset")
    await read_after_cut(env, note, f"PROFILE_HI[{second}]", address, spec_offset)

    await env.sweep_length(release, forbid=env.mask("STATUS", "STEPPING"))
    await env.check_reset_state(status=False)
    await tables_kept(env, lists, neurons=False)
    await settle_phase(env, before, after)
    await check_ring_swept(env)
    env.raise_request()
    await normal_step(env, lists)
    await env.finish()


@cocotb.test()
async def test_reset_apb_write_held(dut):
    await apb_held_across_reset(dut, write=True)


@cocotb.test()
async def test_reset_apb_read_held(dut):
    await apb_held_across_reset(dut, write=False)


# ============================================================================
# Step handshake
# ============================================================================
async def reset_in_handshake(dut, point):
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)
    env.send_events(random_events(env, lists, 30, tags=(0xFFFF,)))
    if point == "step_drain":
        env.send_events([(LONG_LIST, 0xFFFF)])
    await env.wait_events_sent()
    before, after = phase_models(env)

    # Up to step_done the controller keeps step_req high through the reset.
    # Once it has seen step_done it lowers step_req, here in the reset, and
    # raises it again for the next step.
    env.raise_request()
    in_step = point in ("step_request", "step_drain")
    if point == "step_request":
        await RisingEdge(dut.clk)
    elif point == "step_drain":
        await wait_cycles(env, rng.randint(20, 150))
        status = await env.status()
        env.check(status & env.mask("STATUS", "STEPPING") and not status & env.mask("STATUS", "PHASE"),
                  f"STATUS {status:#x} shows no drain")
    else:
        await env.wait_done(1)
        if point == "step_done_high":
            await wait_cycles(env, rng.randint(0, 10))
        else:
            env.drop_request()
            await RisingEdge(dut.clk)
    await reset_with_offers(env, lists, apb="status" if in_step else "profile")
    cover_reset(point)

    await tables_kept(env, lists, neurons=not in_step)
    if in_step:
        await settle_phase(env, before, after)
    await check_ring_swept(env)
    await normal_step(env, lists)
    await env.finish()


@cocotb.test()
async def test_reset_step_request(dut):
    await reset_in_handshake(dut, "step_request")


@cocotb.test()
async def test_reset_step_drain(dut):
    await reset_in_handshake(dut, "step_drain")


@cocotb.test()
async def test_reset_step_done_high(dut):
    await reset_in_handshake(dut, "step_done_high")


@cocotb.test()
async def test_reset_step_req_dropped(dut):
    await reset_in_handshake(dut, "step_req_dropped")


@cocotb.test()
async def test_reset_egress_backpressured(dut):
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)
    await env.load_neurons({n: (0, 0, 1) for n in ALL})
    before, after = phase_models(env)

    env.spikes.pause = True
    env.raise_request()
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if level(dut.m_axis_spk_tvalid) == 1:
            break
    env.check(level(dut.m_axis_spk_tvalid) == 1, "no spike beat offered")
    await wait_cycles(env, rng.randint(5, 700))

    # With tready high from the first cycle, no spike beat may follow
    first = FirstCycle(env, lists, through=env.random.random() < 0.5)
    release = await first.reset()
    env.spikes.pause = False
    cover_reset("egress_backpressure")
    await env.sweep_length(release, forbid=env.mask("STATUS", "STEPPING"))
    await first.check()
    await env.check_reset_state(status=False)
    env.check(not env.spikes_this_step, f"{len(env.spikes_this_step)} spike beats sent after the reset")
    await tables_kept(env, lists, neurons=False)
    await settle_phase(env, before, after)
    await normal_step(env, lists)
    await env.finish()


# ============================================================================
# Every port in the first cycle after a reset with no traffic
# ============================================================================
@cocotb.test()
async def test_first_cycle_after_reset(dut):
    env = ControlEnv(dut)
    lists = await prepare(env)
    await reset_with_offers(env, lists, apb="status", through=True)
    await normal_step(env, lists)
    await reset_with_offers(env, lists, apb="profile", through=False)
    await tables_kept(env, lists)
    await normal_step(env, lists)

    # With ENABLE set in the first cycle, the waiting request runs on the reset
    # profiles once the sweep has ended
    await reset_with_offers(env, lists, apb="enable", through=False)
    await env.finish_request()
    await env.check_all(neurons=ALL, ring_neurons=range(RING_WINDOW))
    await env.finish()


@cocotb.test()
async def test_reset_in_first_cycle(dut):
    """A second reset arriving in the first cycle after the first, with the
    offers made at the first release and held through both. The APB write,
    whose setup phase was seen in that cycle, is then cut by the reset and
    must end with PSLVERR. Every other offer must complete normally."""
    env = ControlEnv(dut)
    rng = env.random
    lists = await prepare(env)
    first = FirstCycle(env, lists, apb="profile", through=False)
    env.events.clear()
    env.events.assert_reset(True)
    env.raw_axi.own()
    await env.reset(cycles=rng.randint(1, 6), wait_sweep=False)
    first.offer()
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await env.reset(cycles=rng.randint(1, 6), wait_sweep=False)
    holds = first.start_holds()
    release, edges, data, error = await cut_end(env)
    note = "PROFILE_HI[15] write set up in the first cycle before a second reset"
    spec_offset = pm.REG_PROFILE_BASE + 8 * 15 + 4
    check_cut(env, note, True, spec_offset, edges, data, error)
    await read_after_cut(env, note, "PROFILE_HI[15]", env.regs.profile_hi_offsets[15], spec_offset)
    await first.end_holds(holds)
    cover_reset("reset_in_first_cycle")

    await env.sweep_length(release, forbid=env.mask("STATUS", "STEPPING"))
    await first.check()
    await env.check_reset_state(status=False)
    await tables_kept(env, lists)
    await normal_step(env, lists)
    await env.finish()


# ============================================================================
# Coverage
# ============================================================================
@cocotb.test()
async def test_coverage_report(dut):
    missing = report(dut._log, "reset")
    assert not missing, f"{len(missing)} bins never hit: {', '.join(missing)}"
