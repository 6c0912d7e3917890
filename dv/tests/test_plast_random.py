# ============================================================================
# test_plast_random.py : plasticity engine random activity over many steps
# ============================================================================

import cocotb

import dv.model.pb_plast_model as plm
from dv.model.pb_plast_model import Rule
from dv.tb.plast_env import PlastEnv, cover_report

ACTIVE_AXONS = 192
ACTIVE_NEURONS = 96


def random_rule(rng):
    wmin, wmax = sorted((rng.randint(-128, 127), rng.randint(-128, 127)))
    if rng.random() < 0.15:
        wmin, wmax = wmax, wmin
    return Rule(
        dx=rng.choice((rng.randint(100, 255), 255, 128)),
        xi=rng.randint(0, 120),
        dy=rng.choice((rng.randint(100, 255), 255, 128)),
        yi=rng.randint(0, 120),
        de=rng.choice((rng.randint(2500, 4095), 4095, 2048, 0)),
        ap=rng.randint(0, 255),
        am=rng.randint(0, 255),
        lr_shift=rng.randint(0, 10),
        wmin=wmin,
        wmax=wmax,
    )


def random_modulator(rng, previous):
    kind = rng.random()
    if kind < 0.1:
        return 0
    if kind < 0.2:
        return rng.choice((127, -128))
    value = rng.randint(1, 90)
    # mostly the other sign from the last step
    sign = -1 if (previous or 1) > 0 else 1
    return value * (sign if rng.random() < 0.7 else -sign)


def activity(rng, units, limit, rate):
    """Beat source for one tap: a beat in most cycles, tagged N or P, with a
    few tagged N + 1 or anything else, on a small set of busy units. rate is
    a one-entry list, so that the test can raise it around a request."""

    def generate(cycle, step):
        if rng.random() >= rate[0]:
            return None
        kind = rng.random()
        if kind < 0.46:
            tag = step
        elif kind < 0.92:
            tag = step - 1
        elif kind < 0.96:
            tag = step + 1
        else:
            tag = rng.getrandbits(16)
        unit = rng.choice(units) if rng.random() < 0.85 else rng.randrange(limit)
        return unit, tag & plm.STEP_MASK

    return generate


def random_rows(rng, count, share):
    """Rows rewired onto the busy units, eligibility anywhere or at a rail."""
    rows = {}
    for k in rng.sample(range(count), int(count * share)):
        elig = rng.choice((rng.randint(-32768, 32767), rng.randint(-600, 600), 32767, -32768, 32700, -32700))
        rows[k] = (rng.randrange(ACTIVE_AXONS), rng.randrange(ACTIVE_NEURONS), elig)
    return rows


async def hold_responses(env, after, cycles):
    await env.wait_cycles(after)
    env.memory.hold_b = True
    await env.wait_cycles(cycles)
    env.memory.hold_b = False


async def random_run(dut, steps, count, stall, joint_write, read_errors=0.0, write_errors=0.0, overlap=0.0):
    env = PlastEnv(dut)
    rng = env.random
    env.memory.configure(read_latency=(1, 30), write_latency=(1, 12), stall=stall, joint_write=joint_write)
    env.memory.read_error_rate = read_errors
    env.memory.write_error_rate = write_errors
    base = rng.choice((rng.randrange(plm.NUM_SYNAPSES), plm.NUM_SYNAPSES - count // 2))
    syn_addr = rng.randrange(1 << 30) * 4
    await env.start(rule=random_rule(rng), base=base, count=count, syn_addr=syn_addr, enable=True, learn=True)

    # Random start state, taken into the model, then part of it rewired
    await env.sync_model(rows=range(count))
    await env.load_rows(random_rows(rng, count, 0.6))
    env.log.info("window base %d count %d, SYN_ADDR %#010x, rule %s", base, count, syn_addr, env.model.rule)

    pre_rate, post_rate = [0.7], [0.6]
    env.pre.generator = activity(rng, range(ACTIVE_AXONS), plm.NUM_AXONS, pre_rate)
    env.post.generator = activity(rng, range(ACTIVE_NEURONS), plm.NUM_NEURONS, post_rate)
    modulator = 0
    checked = True
    for index in range(steps):
        if index and index % 9 == 0 and checked:
            await env.set_rule(random_rule(rng))
        if index == steps // 2:
            await env.write_step(0xFFFE)
        modulator = random_modulator(rng, modulator)
        await env.set_modulator(modulator)
        enable = rng.random() > 0.08
        learn = rng.random() > 0.1
        await env.set_ctrl(enable, learn)
        await env.wait_cycles(rng.randint(10, 150))

        # A step left with its writes in flight makes the next step's first
        # read wait for them. Write responses are held from late in such a
        # step until after the next request, so that some are still due.
        checked = rng.random() >= overlap or index == steps - 1
        if not checked:
            cocotb.start_soon(hold_responses(env, count + rng.randint(50, 300), rng.randint(700, 1200)))

        # A beat on both taps in every cycle from before the request until
        # step_done falls
        pre_rate[0] = post_rate[0] = 1.0
        await env.step(rise=rng.randint(4, 8), drop=rng.randint(0, 5))
        pre_rate[0], post_rate[0] = 0.7, 0.6
        if checked:
            await env.wait_writer_idle()
            await env.check_state(sample=16)
        record = env.barrier.records[-1]
        env.log.info("step %#06x: enable %d learn %d M %d, %d updates, %d cycles", record.step, record.enabled,
                     record.learn, record.modulator, len(record.result.updates) if record.result else 0,
                     record.cycles)
        if env.failures:
            break

    # Quiet taps, then every trace, row, slot, counter and flag
    env.pre.generator = env.post.generator = None
    await env.pre.wait_idle()
    await env.post.wait_idle()
    await env.wait_writer_idle()
    await env.check_state(full_traces=True)
    await env.check_counters()
    await env.check_errors()
    env.finish()


@cocotb.test()
async def random_steps_joint_writes(dut):
    """30 steps with beats in most cycles, tagged N and P around every
    request, random latency and stalls with AWREADY and WREADY stalled
    together, and 2% error responses on both channels. About one step in
    three is followed at once by the next, its writes still in flight. Rows
    below PLASTIC_COUNT and the memory are compared whenever the writer has
    drained (after the other steps and the last), with the traces of 64
    random rows' units, 16 units that fired and 16 others, and every trace at
    the end, because a full trace dump every step takes too long for this
    suite."""
    await random_run(dut, steps=30, count=384, stall=0.25, joint_write=True, read_errors=0.02, write_errors=0.02,
                     overlap=0.35)


@cocotb.test()
async def random_steps_all_channels(dut):
    """30 steps as above with every channel stalled on its own, no error
    responses, and the rows, sampled traces and memory compared after every
    step."""
    await random_run(dut, steps=30, count=512, stall=0.3, joint_write=False)


@cocotb.test()
async def random_steps_held_responses(dut):
    """12 steps in which the memory holds every write response back for a
    while, and a stray R and B beat arrive while the port is idle. Rows and
    memory are compared after every step, counters and errors at the end."""
    env = PlastEnv(dut)
    rng = env.random
    env.memory.configure(read_latency=(1, 8), write_latency=(1, 4), stall=0.1)
    count = 256
    await env.start(rule=random_rule(rng), base=rng.randrange(plm.NUM_SYNAPSES), count=count,
                    syn_addr=rng.randrange(1 << 30) * 4)
    await env.sync_model(rows=range(count))
    await env.load_rows(random_rows(rng, count, 1.0))
    env.pre.generator = activity(rng, range(ACTIVE_AXONS), plm.NUM_AXONS, [0.5])
    env.post.generator = activity(rng, range(ACTIVE_NEURONS), plm.NUM_NEURONS, [0.5])
    modulator = 0
    for index in range(12):
        modulator = random_modulator(rng, modulator) or 1
        await env.set_modulator(modulator)
        # The sweep waits once the writer's limits fill the queue, so the
        # responses are let go while the step runs
        env.memory.hold_b = True
        step = cocotb.start_soon(env.step())
        await env.wait_cycles(rng.randint(50, 400))
        env.memory.hold_b = False
        await step
        await env.wait_writer_idle()
        if index % 4 == 3:
            env.memory.send_stray(rng.choice("rb"), rng.choice((0, 2)))
            await env.wait_cycles(20)
        await env.check_state(sample=16)

    env.pre.generator = env.post.generator = None
    await env.pre.wait_idle()
    await env.post.wait_idle()
    await env.wait_writer_idle()
    env.check(len(env.memory.strays) == 3, f"{len(env.memory.strays)} stray beats sent, 3 wanted")
    await env.check_state(full_traces=True)
    await env.check_counters()
    await env.check_errors()
    env.finish()


# Resets and CLEAR belong to other suites
NOT_HERE = ("plast.step.engine_reset", "plast.step.port_reset", "plast.step.clear")


@cocotb.test()
async def random_cover_report(dut):
    missing = [name for name in cover_report(dut._log)
               if name.startswith(("plast.beat.", "plast.axi.", "plast.step.")) and name not in NOT_HERE]
    assert not missing, f"{len(missing)} bins never hit: {', '.join(missing)}"
