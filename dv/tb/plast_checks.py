# ============================================================================
# plast_checks.py : control-suite helpers and cover points, plasticity engine
# ============================================================================

import copy

import cocotb
from cocotb.triggers import RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db

import dv.model.pb_plast_model as plm
from dv.tb import plast_regs as regs
from dv.tb.plast_env import cover_export
from dv.tb.ports import level, now_cycle

# ============================================================================
# Cover points
# ============================================================================
CONTROL_BINS = {
    "plast.error_case": (
        "late_pre",
        "late_post",
        "late_both_taps",
        "late_after_drain",
        "p_in_request_cycle",
        "old_p_after_done",
        "out_of_window_ahead",
        "out_of_window_behind",
        "out_of_window_far",
        "out_of_window_while_idle",
        "ignored_while_disabled",
        "reserved_bits_ignored",
        "protocol_drop_in_drain",
        "protocol_drop_in_sweep",
        "protocol_drop_in_trace",
        "protocol_drop_disabled",
        "protocol_drop_waiting_clear",
        "protocol_drop_waiting_apb",
        "protocol_rise_while_done",
        "axi_read_slverr",
        "axi_read_decerr",
        "axi_read_random",
        "axi_write_slverr",
        "axi_write_decerr",
        "stray_r_idle",
        "stray_b_idle",
        "stray_in_traffic",
        "bus_reset_drop",
        "bus_reset_queue_kept",
        "apb_unmapped_read",
        "apb_unmapped_write",
        "apb_window_in_step",
        "apb_window_in_clear",
        "apb_guarded_in_step",
        "apb_guarded_in_clear",
        "apb_guarded_wb_busy",
        "apb_clear_in_step",
        "apb_clear_in_clear",
        "apb_count_above_max",
        "apb_taken_in_step",
        "apb_taken_wb_busy",
    ),
    "plast.mode": (
        "enable_stale_flags",
        "disabled_step_at_once",
        "beats_while_disabled",
        "step_write_both_banks",
        "step_write_beat_in_access",
        "learn_off_traffic",
        "learn_on_again",
        "clear_between_steps",
        "clear_holds_request",
        "clear_refused_in_step",
        "clear_beat_in_access",
        "modulator_sign_change",
        "modulator_extremes",
        "modulator_written_in_step",
        "step_done_writes_outstanding",
        "first_read_after_last_b",
        "enable_cleared_in_step",
    ),
    "plast.reset": (
        "engine_reads_outstanding",
        "engine_aw_before_w",
        "engine_w_before_aw",
        "engine_arvalid_held",
        "engine_stale_r",
        "engine_stale_b",
        "port_mid_step",
        "port_queue_full",
        "both_mid_step",
        "first_cycle_apb_setup_in_reset",
        "first_cycle_apb_setup",
        "first_cycle_beats",
        "first_cycle_step_req",
        "first_cycle_axi",
        "random_traffic",
        "random_start",
    ),
    "plast.register": (
        "reset_values",
        "rw_fields",
        "reserved_bits",
        "read_only_ignored",
        "w1_reads_zero",
        "w1c_error",
        "w1c_zero_keeps",
        "address_low_bits",
        "x_window",
        "y_window",
        "row_staging",
        "row_commit",
        "row_write_alone",
        "staging_after_reset",
        "window_wait_states",
        "counters_after_run",
        "counter_clear",
        "status_idle",
        "status_stepping",
        "status_clearing",
        "status_wb_busy",
        "status_phase_drain",
        "status_phase_sweep",
        "status_phase_trace",
        "status_phase_done",
        "status_phase_clear",
        "step_cycles",
        "header",
    ),
}


def _control_point(name, bins):
    @CoverPoint(name, xf=lambda value: value, bins=list(bins))
    def sample(value):
        pass

    return sample


CONTROL_SAMPLERS = {name: _control_point(name, bins) for name, bins in CONTROL_BINS.items()}


def hit(point, name):
    assert name in CONTROL_BINS[point], f"no bin {name} in {point}"
    CONTROL_SAMPLERS[point](name)


def report(env, points):
    """Log the control cover points of a suite, then end the test."""
    cover_export()
    for name in points:
        point = coverage_db[name]
        missing = [str(bin_name) for bin_name, hits in point.detailed_coverage.items() if hits == 0]
        env.log.info("cover %s: %d of %d bins, missing: %s", name, point.coverage, point.size,
                     ", ".join(missing) or "none")
    env.finish()


# ============================================================================
# Set-up
# ============================================================================
SYN_ADDR = 0x00040000


class Pool:
    """Axons and neurons that the plastic rows of a test use."""

    def __init__(self, rng, axons=48, neurons=40):
        self.axons = sorted(rng.sample(range(plm.NUM_AXONS), axons))
        self.neurons = sorted(rng.sample(range(plm.NUM_NEURONS), neurons))

    def rows(self, rng, count, elig=(-6000, 6000)):
        return {k: (rng.choice(self.axons), rng.choice(self.neurons), rng.randint(*elig)) for k in range(count)}


async def prepare(env, rule, count, base=None, modulator=0, learn=True, pool=None, syn_addr=SYN_ADDR):
    """Reset, CLEAR, rows below count from a pool, traces of the pool."""
    rng = env.random
    base = rng.randrange(plm.NUM_SYNAPSES) if base is None else base
    await env.start(rule=rule, base=base, count=count, syn_addr=syn_addr, enable=True, learn=learn, clear=True)
    pool = pool or Pool(rng)
    await env.load_rows(pool.rows(rng, count))
    await env.load_x({axon: rng.randrange(256) for axon in pool.axons})
    await env.load_y({neuron: rng.randrange(256) for neuron in pool.neurons})
    if modulator:
        await env.set_modulator(modulator)
    return pool


def activity(env, pool, beats=24, kinds=("N",)):
    """Random beats of the pool on both taps."""
    rng = env.random
    env.pre.send_kind([(rng.choice(pool.axons), rng.choice(kinds)) for _ in range(beats)])
    env.post.send_kind([(rng.choice(pool.neurons), rng.choice(kinds)) for _ in range(beats)])


async def taps_idle(env):
    await env.pre.wait_idle()
    await env.post.wait_idle()


def shadow_model(model):
    """A copy of the model's state that can run a step on its own. The slot
    defaults reach the simulator, so they are shared, not copied."""
    shadow = copy.copy(model)
    for name in ("axon", "neuron", "elig", "x", "y"):
        setattr(shadow, name, getattr(model, name).copy())
    shadow.flags = {tag: (pre.copy(), post.copy()) for tag, (pre, post) in model.flags.items()}
    shadow.counters = dict(model.counters)
    shadow.slots = dict(model.slots)
    shadow.events = set()
    return shadow


def predicted_updates(env):
    """Updates the next step would queue if its request were taken now."""
    return shadow_model(env.model).take_request().updates


async def wait_until(env, predicate, note, limit=20000):
    start = env.cycle
    while not predicate():
        await RisingEdge(env.dut.clk)
        if env.cycle - start > limit:
            raise AssertionError(f"no {note} within {limit} cycles")


async def wait_phase(env, wanted, limit=4000):
    """Poll STATUS until PHASE is wanted. Returns STATUS."""
    start = env.cycle
    while True:
        status = await env.read_reg("STATUS")
        if regs.phase(status) == wanted:
            return status
        if env.cycle - start > limit:
            raise AssertionError(f"STATUS.PHASE not {wanted} within {limit} cycles, last STATUS {status:#x}")


async def expect_reg(env, name, expected, note):
    value = await env.read_reg(name)
    env.check(value == expected, f"{note}: {name} reads {value:#x}, expected {expected:#x}")
    return value


async def conservation(env, note):
    """With the writer idle, each queued update ended in one way only."""
    counts = {name: await env.read_reg(name) for name in ("CNT_UPDATES", "CNT_WRITES", "CNT_ERR_AXI_WRITE",
                                                           "CNT_ERR_AXI_READ", "CNT_ERR_BUS_RESET")}
    ended = sum(value for name, value in counts.items() if name != "CNT_UPDATES")
    env.check(counts["CNT_UPDATES"] == ended, f"{note}: CNT_UPDATES {counts['CNT_UPDATES']}, but writes and drops "
                                              f"add up to {ended} ({counts})")
    return counts


# ============================================================================
# Independent beat classification
# ============================================================================
def expected_outcome(tag, step, record, cycle, enable=True):
    """Outcome of a beat from the handshake table, with N = step before the
    request of record."""
    if not enable:
        return plm.IGNORED
    if record.done_cycle is not None and cycle >= record.done_cycle:
        step = (step + 1) & plm.STEP_MASK
        closed = False
    else:
        closed = record.taken_cycle is not None and cycle > record.taken_cycle
    if tag == step:
        return plm.RECORDED
    if tag == (step - 1) & plm.STEP_MASK:
        return plm.LATE if closed else plm.RECORDED
    return plm.OUT_OF_WINDOW


def tally(beats):
    counts = {plm.RECORDED: 0, plm.LATE: 0, plm.OUT_OF_WINDOW: 0, plm.IGNORED: 0}
    for outcome in beats:
        counts[outcome] += 1
    return counts


# ============================================================================
# Raw pin access
# ============================================================================
async def apb_drive_setup(dut, write, address, data=0):
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = int(write)
    dut.s_apb_paddr.value = address & 0xFFFFF
    dut.s_apb_pwdata.value = data & 0xFFFFFFFF


def apb_release(dut):
    for name in ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata"):
        getattr(dut, name).value = 0


async def apb_finish(dut, limit=40):
    """Access phase from the next edge on. Returns (waits, PSLVERR, PRDATA)."""
    dut.s_apb_penable.value = 1
    waits = 0
    while True:
        await RisingEdge(dut.clk)
        if level(dut.s_apb_pready) == 1:
            break
        waits += 1
        if waits > limit:
            break
    result = (waits, level(dut.s_apb_pslverr), level(dut.s_apb_prdata))
    apb_release(dut)
    return result


class DoneWatch:
    """Cycles with step_done high, and the first cycle step_req is seen high
    while step_done is high."""

    def __init__(self, env):
        self.env = env
        self.high = []
        self.rise_while_high = []
        self.running = True
        self.request = level(env.dut.step_req) or 0

    async def run(self):
        dut = self.env.dut
        while self.running:
            await RisingEdge(dut.clk)
            done = level(dut.step_done)
            request = level(dut.step_req) or 0
            if done:
                self.high.append(now_cycle())
                if request and not self.request:
                    self.rise_while_high.append(now_cycle())
            self.request = request


# ============================================================================
# Stimulus in a chosen cycle
# ============================================================================
def offer_at(tap, unit, tag, cycle):
    """One beat on an idle tap, offered in the given cycle and no other."""

    def beat(offered, step):
        if offered != cycle:
            return None
        tap.generator = None
        return unit, tag

    tap.generator = beat


async def write_holding_request(env, name, value, beats=()):
    """A register write driven on the pins with step_req raised in its setup
    phase. A write that holds requests then has the request taken in the
    cycle after its access phase. beats holds (tap, unit, tag, offset), each
    offered in the access cycle plus offset. Returns the access cycle."""
    dut = env.dut
    await RisingEdge(dut.clk)
    access = now_cycle() + 2
    for tap, unit, tag, offset in beats:
        offer_at(tap, unit, tag, access + offset)
    await apb_drive_setup(dut, True, regs.REGISTERS[name], value)
    env.barrier.raise_request()
    await RisingEdge(dut.clk)
    waits, error, _ = await apb_finish(dut)
    env.check(now_cycle() == access and waits == 0 and error == 0,
              f"{name} write ended in cycle {now_cycle()} with {waits} wait states and PSLVERR {error}, "
              f"access phase in cycle {access} expected")
    access = now_cycle()
    env.last_write_cycle = access
    env.effects.append((access + 1, lambda: env.model.write_register(name, value)))
    return access


async def write_until_taken(env, name, value, limit=20000):
    """A guarded register written again and again until the block takes it.
    Returns the refused accesses and the one taken."""
    offset = regs.REGISTERS[name]
    refused = []
    start = env.cycle
    while True:
        access = await env.apb.access(True, offset, value)
        env.last_write_cycle = access.end_cycle
        if access.error is None:
            env.fail(f"{name} write: PSLVERR unknown")
        if not access.error:
            break
        env.model.error("APB")
        refused.append(access)
        if env.cycle - start > limit:
            raise AssertionError(f"{name} write refused for {limit} cycles")
    env.effects.append((access.end_cycle + 1, lambda: env.model.write_register(name, value)))
    await env.wait_cycles(1)
    return refused, access


# ============================================================================
# Transfers seen at the pins
# ============================================================================
class ValidRises:
    """Cycle and address of each rise of ARVALID and AWVALID for a new
    transfer, and cycle of each rise of WVALID."""

    CHANNELS = ("ar", "aw", "w")

    def __init__(self, env):
        self.dut = env.dut
        self.rises = {channel: [] for channel in self.CHANNELS}
        self.waiting = dict.fromkeys(self.CHANNELS, False)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = now_cycle()
            for channel in self.CHANNELS:
                valid = level(getattr(dut, f"m_axi_{channel}valid")) == 1
                ready = level(getattr(dut, f"m_axi_{channel}ready")) == 1
                if valid and not self.waiting[channel]:
                    address = level(dut.m_axi_araddr if channel == "ar" else dut.m_axi_awaddr)
                    self.rises[channel].append((cycle, address if channel != "w" else None))
                self.waiting[channel] = valid and not ready

    def since(self, channel, cycle):
        return [rise for rise in self.rises[channel] if rise[0] >= cycle]

    def stop(self):
        self.task.cancel()


# ============================================================================
# Slots after a reset
# ============================================================================
def old_slots(env, updates):
    return {update.address: env.memory.slot(update.address) for update in updates}


def new_slot(old, update):
    return plm.new_slot(old[update.address], update.delta, update.wmin, update.wmax)


def check_cut_slots(env, updates, old, exact, note):
    """Slots of updates in exact hold their new value, the others their old
    or their new value, whole."""
    bad = 0
    for update in updates:
        seen = env.memory.slot(update.address)
        new = new_slot(old, update)
        allowed = (new,) if update.address in exact else (old[update.address], new)
        if seen not in allowed:
            bad += 1
            if bad <= 6:
                env.fail(f"{note}: slot {update.address:#010x} (index {update.index}, delta {update.delta}) holds "
                         f"{seen:#010x}, allowed {', '.join(f'{value:#010x}' for value in allowed)}")
    return bad


# At a port reset the specification's limit is two updates waiting between
# the queue and the AR channel, behind a read whose ARVALID may have risen
# without a handshake. Three updates can therefore go without a read, and the
# allowance is kept at four. The count of drops is still checked to the update.
PORT_RESET_SLACK = 4


def loosen_queue_head(env):
    for entry in list(env.expected_updates)[:PORT_RESET_SLACK]:
        entry.optional = True


async def reset_port(env, cycles):
    """axi_rst_n alone for cycles edges, with the head of the update queue
    allowed to go as dropped."""
    await RisingEdge(env.dut.clk)
    env.assert_port_reset()
    await env.wait_cycles(cycles)
    loosen_queue_head(env)
    env.release_port_reset()
    await env.wait_cycles(2)


async def check_port_reset(env, updates, old, reads_before, reset_cycle, note, counted_before=0, writes_before=0):
    """Updates of one step cut by a port reset whose first low cycle was
    reset_cycle: none is read twice, the count of drops matches the updates
    that were neither finished before the reset nor served after it, and
    the slots are old or new where the spec allows. Returns the drops."""
    release_cycle = env.port_release_cycle
    addresses = {update.address for update in updates}
    reads = env.memory.reads[reads_before:]
    read_before = {read.address for read in reads if read.ar_cycle < reset_cycle}
    read_after = {read.address for read in reads if read.ar_cycle >= release_cycle} & addresses
    done_before = {write.address for write in env.memory.writes[writes_before:] if write.b_cycle is not None
                   and write.b_cycle < reset_cycle and write.address in addresses}
    retried = read_before & read_after
    env.check(not retried, f"{note}: {len(retried)} slots read again after the port reset, first "
                           f"{[hex(address) for address in sorted(retried)[:4]]}")

    dropped = await env.read_reg("CNT_ERR_BUS_RESET") - counted_before
    expected = len(updates) - len(done_before) - len(read_after)
    env.check(dropped == expected, f"{note}: CNT_ERR_BUS_RESET {dropped}, but {len(updates)} updates less "
                                   f"{len(done_before)} finished before the reset and {len(read_after)} served after "
                                   f"leave {expected}")
    lower = len(read_before - done_before)
    env.check(dropped >= lower, f"{note}: CNT_ERR_BUS_RESET {dropped}, {lower} reads were issued and not finished")
    model_dropped, uncertain = env.port_reset_drops
    env.log.info("%s: %d dropped, scoreboard %d with %d uncertain, %d served after", note, dropped, model_dropped,
                 uncertain, len(read_after))
    extra = dropped + counted_before - env.model.counters["CNT_ERR_BUS_RESET"]
    if 0 < extra <= PORT_RESET_SLACK + 1:
        env.model.count_event("CNT_ERR_BUS_RESET", extra)
    check_cut_slots(env, updates, old, read_after | done_before, note)
    return dropped, read_after
