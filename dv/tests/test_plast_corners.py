# ============================================================================
# test_plast_corners.py : plasticity engine directed corners
# ============================================================================

import cocotb

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import Rule
from dv.tb.plast_env import PlastEnv, cover_report

SYN_ADDR = 0x40000

# With DE 0 and AP = AM = 16, a row's e' is x[a] when its neuron fired and
# -y[n] when its axon fired, so traces set e' and, with M 1, the weight change
UNIT_RULE = Rule(dx=0, xi=0, dy=0, yi=0, de=0, ap=16, am=16, lr_shift=0)


async def start(dut, rule=UNIT_RULE, count=0, base=0, syn_addr=SYN_ADDR, learn=True):
    env = PlastEnv(dut)
    env.memory.configure(read_latency=(1, 12), write_latency=(1, 6), stall=0.2)
    await env.start(rule=rule, base=base, count=count, syn_addr=syn_addr, enable=True, learn=learn, clear=True)
    return env


async def fire(env, pre=(), post=()):
    """Beats tagged P before the request, which the coming step learns from."""
    env.pre.send_kind([(axon, "P") for axon in pre])
    env.post.send_kind([(neuron, "P") for neuron in post])
    await env.pre.wait_idle()
    await env.post.wait_idle()


async def load_case(env, rows, rule, modulator, x=None, y=None, count=None):
    """rows: {k: (a, n, e)}; x, y: {unit: trace}."""
    await env.set_rule(rule)
    await env.set_window(count=len(rows) if count is None else count)
    await env.set_modulator(modulator)
    await env.load_rows(rows)
    await env.load_x(x or {})
    await env.load_y(y or {})


async def finish(env, rows=None):
    await env.check_state(rows)
    await env.check_counters()
    await env.check_errors()
    env.finish()


def unit_rows(cases, first_axon=0, first_neuron=0):
    """Rows and traces for e' values under UNIT_RULE: a positive e' fires the
    neuron with x[a] = e', a negative one fires the axon with y[n] = -e'."""
    rows, x, y, pre, post = {}, {}, {}, [], []
    for k, value in enumerate(cases):
        axon, neuron = first_axon + k, first_neuron + k
        rows[k] = (axon, neuron, 0)
        if value > 0:
            x[axon] = value
            post.append(neuron)
        elif value < 0:
            y[neuron] = -value
            pre.append(axon)
    return rows, x, y, pre, post


# ============================================================================
# Worked examples of the datasheet
# ============================================================================
# e, DE, post, AP, x, pre, AM, y, e'
ELIG_EXAMPLES = [
    (1, 2048, False, 0, 0, False, 0, 0, 1),
    (-1, 2048, False, 0, 0, False, 0, 0, 0),
    (3, 2048, False, 0, 0, False, 0, 0, 2),
    (-3, 2048, False, 0, 0, False, 0, 0, -1),
    (-1000, 4000, False, 0, 0, False, 0, 0, -977),
    (0, 4095, True, 200, 100, False, 0, 0, 1250),
    (100, 4095, False, 0, 0, True, 255, 255, -3964),
    (-20, 2048, True, 16, 31, True, 16, 17, 4),
    (32767, 4095, True, 255, 255, False, 0, 0, 32767),
    (-32768, 4095, False, 0, 0, True, 255, 255, -32768),
    (500, 0, True, 1, 15, False, 0, 0, 0),
]

# M, e', LR_SHIFT, d
DELTA_EXAMPLES = [
    (1, 3, 1, 2),
    (1, -3, 1, -1),
    (1, -1, 1, 0),
    (-1, 24, 4, -1),
    (127, 1000, 0, 255),
    (-128, 32767, 4, -255),
    (-128, -32768, 15, 128),
    (2, 5, 15, 0),
]

# slot read, d, WMIN, WMAX, slot written
SLOT_EXAMPLES = [
    (0x003C0123, 20, -128, 127, 0x003F8123),
    (0x00C40456, -20, -128, 127, 0x00C00456),
    (0x00012345, -3, -128, 127, 0x007FA345),
    (0x008007FF, 50, -10, 10, 0x008507FF),
    (0x007F8000, 1, 20, 10, 0x00050000),
]


@cocotb.test()
async def corner_worked_elig(dut):
    """Each eligibility example of the datasheet, one row and one step each."""
    env = await start(dut)
    for index, (elig, decay, post, ap, x, pre, am, y, expected) in enumerate(ELIG_EXAMPLES):
        axon, neuron = 100 + index, 200 + index
        await load_case(env, {0: (axon, neuron, elig)}, Rule(de=decay, ap=ap, am=am), 0, {axon: x}, {neuron: y})
        await fire(env, [axon] if pre else [], [neuron] if post else [])
        await env.run_step(rows=[0])
        env.check(env.model.row(0)[2] == expected, f"stimulus: model e' {env.model.row(0)[2]}, example {expected}")
    await finish(env)


def delta_row(elig_next, k):
    """A row, its rule fields and traces that give e' = elig_next."""
    axon, neuron = 300 + k, 400 + k
    if elig_next == 32767:
        return (axon, neuron, 32767), dict(de=4095, ap=255), {axon: 255}, {}, [], [neuron]
    if elig_next == -32768:
        return (axon, neuron, -32768), dict(de=4095, am=255), {}, {neuron: 255}, [axon], []
    if elig_next == 1000:
        return (axon, neuron, 0), dict(ap=160), {axon: 100}, {}, [], [neuron]
    if elig_next > 0:
        return (axon, neuron, 0), dict(ap=16), {axon: elig_next}, {}, [], [neuron]
    return (axon, neuron, 0), dict(am=16), {}, {neuron: -elig_next}, [axon], []


@cocotb.test()
async def corner_worked_delta(dut):
    """Weight changes of the datasheet, grouped into one step per M and
    LR_SHIFT, and written to slots whose weight stays inside the limits."""
    env = await start(dut)
    groups = {}
    for modulator, elig_next, shift, delta in DELTA_EXAMPLES:
        groups.setdefault((modulator, shift), []).append((elig_next, delta))
    for (modulator, shift), cases in groups.items():
        rows, fields, x, y, pre, post = {}, dict(de=0, lr_shift=shift), {}, {}, [], []
        for k, (elig_next, _) in enumerate(cases):
            row, row_fields, row_x, row_y, row_pre, row_post = delta_row(elig_next, k)
            rows[k] = row
            fields.update(row_fields)
            x.update(row_x)
            y.update(row_y)
            pre += row_pre
            post += row_post
        for k in rows:
            env.set_slot(plm.slot_address(SYN_ADDR, k), 0)
        await load_case(env, rows, Rule(**fields), modulator, x, y)
        await fire(env, pre, post)
        record = await env.run_step()
        wanted = [(k, delta) for k, (_, delta) in enumerate(cases) if delta]
        seen = [(update.k, update.delta) for update in record.result.updates]
        env.check(seen == wanted, f"stimulus: M {modulator} LR_SHIFT {shift} gives {seen}, examples {wanted}")
    await finish(env)


@cocotb.test()
async def corner_worked_slot(dut):
    """New slots of the datasheet, one step per pair of weight limits."""
    env = await start(dut)
    groups = {}
    for slot, delta, wmin, wmax, written in SLOT_EXAMPLES:
        groups.setdefault((wmin, wmax), []).append((slot, delta, written))
    for (wmin, wmax), cases in groups.items():
        rows, x, y, pre, post = unit_rows([delta for _, delta, _ in cases], 500, 600)
        for k, (slot, _, _) in enumerate(cases):
            env.set_slot(plm.slot_address(SYN_ADDR, k), slot)
        await load_case(env, rows, UNIT_RULE.replace(wmin=wmin, wmax=wmax), 1, x, y)
        await fire(env, pre, post)
        await env.run_step()
        for k, (slot, delta, written) in enumerate(cases):
            seen = env.memory.slot(plm.slot_address(SYN_ADDR, k))
            env.check(seen == written, f"slot {slot:#010x} with d {delta} in [{wmin}, {wmax}] became {seen:#010x}, "
                                       f"datasheet {written:#010x}")
    await finish(env)


# ============================================================================
# Eligibility at both rails
# ============================================================================
@cocotb.test()
async def corner_elig_rails(dut):
    """Rows pushed past both rails, rows resting on them, and rows that fall
    back from them over three steps, with M at both extremes."""
    env = await start(dut)
    rule = Rule(dx=255, xi=255, dy=255, yi=255, de=4095, ap=255, am=255, lr_shift=7)
    rows = {}
    for k in range(64):
        elig = (32767, -32768, 32000, -32000, 30000, -30000, 0, 1)[k % 8]
        rows[k] = (k, k, elig)
    pre = [k for k in range(64) if k % 8 in (1, 3, 5)]
    post = [k for k in range(64) if k % 8 in (0, 2, 4, 7)]
    await load_case(env, rows, rule, 127, {k: 255 for k in range(64)}, {k: 255 for k in range(64)})
    for modulator in (127, -128, 64):
        await env.set_modulator(modulator)
        await fire(env, pre, post)
        await env.run_step()
    events = set().union(*(result.events for result in env.results))
    env.check({"elig_rail_high", "elig_rail_low"} <= events, f"rails not reached: {sorted(events)}")
    await finish(env)


# ============================================================================
# Weight clamps
# ============================================================================
@cocotb.test()
async def corner_weight_clamps(dut):
    """Weights driven into WMIN and WMAX from both sides, narrow limits, equal
    limits and WMIN above WMAX, with other slot bits random."""
    env = await start(dut)
    rng = env.random
    for wmin, wmax in ((-128, 127), (-5, 5), (0, 0), (-100, -90), (90, 100), (20, 10)):
        changes = [rng.choice((255, -255, 1, -1, rng.randint(1, 200), -rng.randint(1, 200))) for _ in range(48)]
        rows, x, y, pre, post = unit_rows(changes, 1000, 1000)
        for k, delta in enumerate(changes):
            weight = rng.choice((wmin, wmax, wmin - 1, wmax + 1, -128, 127, 0, rng.randint(-128, 127)))
            weight = max(-128, min(127, weight))
            slot = plm.with_weight(rng.getrandbits(32), weight)
            env.set_slot(plm.slot_address(SYN_ADDR, k), slot)
        await load_case(env, rows, UNIT_RULE.replace(wmin=wmin, wmax=wmax), 1, x, y)
        await fire(env, pre, post)
        await env.run_step()
    await finish(env)


# ============================================================================
# Rounding at one half
# ============================================================================
@cocotb.test()
async def corner_rounding_half(dut):
    """Decay and weight change exactly at one half, in both signs, for every
    LR_SHIFT from 1 to 15, and the decay at DE 1024."""
    env = await start(dut)
    for shift in range(1, 16):
        # e = 2v - 1 at DE 2048 decays to v - 1/2, which rounds to v, and
        # M * v = (2j + 1) * 2^(shift - 1) puts q at a half as well
        scale = max(0, shift - 14)
        modulator = (1 << scale) * (1 if shift % 2 else -1)
        rows = {}
        for j in range(4):
            magnitude = (2 * j + 1) << (shift - 1 - scale)
            if magnitude > 16383:
                continue
            for sign in (1, -1):
                k = len(rows)
                rows[k] = (2000 + k, 1000 + k, 2 * sign * magnitude - 1)
        await load_case(env, rows, Rule(de=2048, lr_shift=shift), modulator)
        await env.run_step()
    rows = {k: (k, k, elig) for k, elig in enumerate((2, -2, 6, -6, 10, -10, 32766, -32766))}
    await load_case(env, rows, Rule(de=1024, lr_shift=0), 1)
    await env.run_step()
    events = set().union(*(result.events for result in env.results))
    wanted = {"elig_half_positive", "elig_half_negative", "delta_half_positive", "delta_half_negative"}
    env.check(wanted <= events, f"stimulus: halves missed: {sorted(wanted - events)}")
    await finish(env)


# ============================================================================
# Pre and post at one step
# ============================================================================
@cocotb.test()
async def corner_pre_post_same_step(dut):
    """Rows whose axon and neuron both fired at P, beside rows with one or
    none, over four steps with traces that build up."""
    env = await start(dut)
    rule = Rule(dx=200, xi=60, dy=180, yi=70, de=3800, ap=90, am=110, lr_shift=4, wmin=-120, wmax=120)
    rows = {k: (k % 32, k % 16, env.random.randint(-3000, 3000)) for k in range(128)}
    await load_case(env, rows, rule, 9)
    for modulator in (9, -9, 50, -3):
        await env.set_modulator(modulator)
        axons = env.random.sample(range(32), 20)
        neurons = env.random.sample(range(16), 10)
        await fire(env, axons + axons[:5], neurons + neurons[:3])
        await env.run_step()
    env.check(any("pre_post_same_row" in result.events for result in env.results), "no row saw pre and post")
    await finish(env)


# ============================================================================
# PLASTIC_COUNT 0, 1 and 16,384
# ============================================================================
@cocotb.test()
async def corner_count_zero(dut):
    """No row and no update with M and LEARN set, while the traces still run."""
    env = await start(dut, rule=Rule(dx=128, xi=40, dy=100, yi=50, de=4095, ap=255, am=255))
    rows = {k: (k, k, 20000) for k in range(8)}
    await load_case(env, rows, env.model.rule, 127, {k: 200 for k in range(8)}, {k: 200 for k in range(8)}, count=0)
    for _ in range(2):
        await fire(env, range(8), range(8))
        await env.run_step(rows=range(8))
    env.check(not env.memory.reads, f"{len(env.memory.reads)} reads with PLASTIC_COUNT 0")
    await finish(env, rows=range(8))


@cocotb.test()
async def corner_count_one(dut):
    """Row 0 alone, at a base index in the middle of the array; row 1 keeps
    its contents."""
    env = await start(dut, base=31000)
    rows = {0: (7, 9, 0), 1: (7, 9, 1234)}
    await load_case(env, rows, UNIT_RULE.replace(dx=255, dy=255, xi=30, yi=20), 1, {7: 77}, {9: 55}, count=1)
    for pre, post in (([], [9]), ([7], []), ([7], [9])):
        await fire(env, pre, post)
        await env.run_step(rows=[0, 1])
    env.check(len(env.memory.writes) == 3, f"{len(env.memory.writes)} writes for three steps of one row")
    await finish(env, rows=[0, 1])


# ============================================================================
# Window that wraps
# ============================================================================
@cocotb.test()
async def corner_window_wraps(dut):
    """A window that wraps at index 65,536, then slot addresses that wrap at
    2^32, with rows in both lanes of the 64-bit data."""
    env = await start(dut)
    changes = [env.random.choice((1, -1)) * env.random.randint(1, 100) for _ in range(40)]
    rows, x, y, pre, post = unit_rows(changes, 3000, 1500)
    await env.set_window(base=65536 - 19)
    await load_case(env, rows, UNIT_RULE, 1, x, y)
    await fire(env, pre, post)
    await env.run_step()
    indices = [update.index for update in env.results[-1].updates]
    env.check(0 in indices and 65535 in indices, "stimulus: window does not cross index 0")

    await env.set_window(base=40, syn_addr=0xFFFFFF00)
    await load_case(env, rows, UNIT_RULE, -1, x, y)
    await fire(env, pre, post)
    await env.run_step()
    addresses = [update.address for update in env.results[-1].updates]
    env.check(min(addresses) < 0x100 and max(addresses) >= 0xFFFFFF00, "stimulus: addresses do not wrap")
    await finish(env)


# ============================================================================
# Modulator changing every step
# ============================================================================
@cocotb.test()
async def corner_modulator_every_step(dut):
    """M changes at every step, through both signs, zero and both extremes,
    with the same rows learning throughout."""
    env = await start(dut)
    rule = Rule(dx=230, xi=40, dy=230, yi=40, de=4000, ap=120, am=120, lr_shift=5, wmin=-110, wmax=110)
    rows = {k: (k % 48, k % 24, env.random.randint(-5000, 5000)) for k in range(96)}
    await load_case(env, rows, rule, 0)
    for modulator in (5, -5, 127, -128, 0, 1, -1, 100, -100, 0, 33, -77):
        await env.set_modulator(modulator)
        await fire(env, env.random.sample(range(48), 12), env.random.sample(range(24), 8))
        await env.run_step()
    await finish(env)


# ============================================================================
# Whole table
# ============================================================================
@cocotb.test(timeout_time=600, timeout_unit="ms")
async def corner_count_full(dut):
    """All 16,384 rows, loaded through the window in runs that share their
    axon and neuron, so that most rows take one ELIG write. A full dump of
    the table takes too long for this suite: every row's e' is checked
    through its weight change, because M 1 and LR_SHIFT 0 make d equal to a
    non-zero e' within +-255, and the dump compares a random sample of 1,024
    rows plus the first and last 64."""
    env = await start(dut, base=0x8000)
    rng = env.random
    rule = Rule(dx=255, xi=12, dy=255, yi=12, de=4095, ap=16, am=16, lr_shift=0)
    rows = {}
    for k in range(plm.NUM_PLASTIC):
        run = k // 64
        rows[k] = (run * 13 % 4096, run * 7 % 2048, rng.randint(-200, 200))
    axons = sorted({row[0] for row in rows.values()})
    neurons = sorted({row[1] for row in rows.values()})
    await load_case(env, rows, rule, 1, {a: rng.randint(0, 40) for a in axons},
                    {n: rng.randint(0, 40) for n in neurons}, count=plm.NUM_PLASTIC)
    await fire(env, axons[::3], neurons[::2])
    sample = sorted(set(rng.sample(range(plm.NUM_PLASTIC), 1024)) | set(range(64))
                    | set(range(plm.NUM_PLASTIC - 64, plm.NUM_PLASTIC)))
    await env.run_step(rows=sample)
    result = env.results[-1]
    env.check(len(result.updates) > 15000, f"only {len(result.updates)} updates")
    env.check(all(abs(int(value)) <= 255 for value in result.elig_after), "stimulus: e' outside +-255")
    await finish(env, rows=sample)


# ============================================================================
# Cover points
# ============================================================================
@cocotb.test()
async def corner_cover_report(dut):
    missing = [name for name in cover_report(dut._log) if name.startswith("plast.corner.")]
    assert not missing, f"{len(missing)} bins never hit: {', '.join(missing)}"

