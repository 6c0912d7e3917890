# ============================================================================
# measure.py : accumulation rates from CNT_RETIRED samples
# ============================================================================

from dataclasses import dataclass


@dataclass
class Rate:
    contributions: int
    cycles: int
    ingress_busy: bool = True

    @property
    def value(self):
        return self.contributions / self.cycles if self.cycles else 0.0


async def retired_rate(env, total, base, initial=None, limit=400000):
    """Rate of total contributions counted from CNT_RETIRED = base.

    The window runs from the last sample still at base to the first sample at
    base + total. It can only be longer than the true window, so the figure
    errs low. initial is a (cycle, 0) sample known to precede the traffic."""
    samples = [initial] if initial else []
    start = env.cycle
    while True:
        count = (await env.read_reg("CNT_RETIRED") - base) & 0xFFFFFFFF
        samples.append((env.cycle, count))
        if count >= total:
            break
        if env.cycle - start > limit:
            raise AssertionError(f"only {count} of {total} contributions retired after {limit} cycles")
    first = next(i for i, (_, count) in enumerate(samples) if count > 0)
    if first == 0:
        raise AssertionError("contributions retired before the first sample, window unknown")
    cycles = samples[-1][0] - samples[first - 1][0]
    return Rate(samples[-1][1], cycles)


async def phase_rate(env, limit=5000):
    """Rate over the part of a running phase bracketed by PHASE samples.

    Call it once STATUS.PHASE has been seen set. Every counter sample used is
    followed by a STATUS read that still shows the phase. ingress_busy tells
    whether events were still being offered when the phase ended."""
    phase = env.regs.field("STATUS", "PHASE")
    samples = []
    start = env.cycle
    while env.cycle - start < limit:
        count = await env.read_reg("CNT_RETIRED")
        cycle = env.cycle
        if not (await env.read_reg("STATUS")) & phase:
            ingress_busy = not env.events.idle()
            break
        samples.append((cycle, count))
    else:
        raise AssertionError(f"phase still running after {limit} cycles")
    if len(samples) < 2:
        raise AssertionError("phase ended before two counter samples")
    (first_cycle, first_count), (last_cycle, last_count) = samples[0], samples[-1]
    return Rate((last_count - first_count) & 0xFFFFFFFF, last_cycle - first_cycle, ingress_busy)


def figure(env, name, value):
    """One line per measured figure, quoted by the documentation."""
    line = f"FIGURE {name} {value:.3f}" if isinstance(value, float) else f"FIGURE {name} {value}"
    print(line, flush=True)
    env.log.info(line)
