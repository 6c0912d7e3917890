# ============================================================================
# test_plast_extra_clear.py : CLEAR of the plastic table and traces
# ============================================================================

import cocotb

import dv.model.pb_plast_model as plm
from dv.tb.plast_env import PlastEnv

EDGE_ROWS = 16
MIDDLE_ROWS = 64
EDGE_UNITS = 8
MIDDLE_UNITS = 48


def spread(rng, size, edge, middle):
    """Both ends of a table and a random sample between them."""
    ends = set(range(edge)) | set(range(size - edge, size))
    return sorted(ends | set(rng.sample(range(edge, size - edge), middle)))


def nonzero(rng, low, high):
    return rng.choice((rng.randrange(low, 0), rng.randrange(1, high)))


@cocotb.test()
async def clear_rows_and_traces(dut):
    """Rows and traces across the whole of each table, loaded with non-zero
    values, then CLEAR: every eligibility and trace reads zero and every row
    keeps its axon and neuron."""
    env = PlastEnv(dut)
    rng = env.random
    await env.start(count=0, enable=False, learn=False)

    ks = spread(rng, plm.NUM_PLASTIC, EDGE_ROWS, MIDDLE_ROWS)
    axons = spread(rng, plm.NUM_AXONS, EDGE_UNITS, MIDDLE_UNITS)
    neurons = spread(rng, plm.NUM_NEURONS, EDGE_UNITS, MIDDLE_UNITS)

    # Load
    rows = {k: (rng.randrange(plm.NUM_AXONS), rng.randrange(plm.NUM_NEURONS), nonzero(rng, -32768, 32768))
            for k in ks}
    await env.load_rows(rows)
    await env.load_x({axon: rng.randrange(1, 256) for axon in axons})
    await env.load_y({neuron: rng.randrange(1, 256) for neuron in neurons})
    await env.check_rows(ks)
    await env.check_traces(axons, neurons)

    # CLEAR and read back
    await env.clear()
    env.check(all(env.model.row(k) == (axon, neuron, 0) for k, (axon, neuron, _) in rows.items()),
              "stimulus: the model kept an eligibility or lost an axon or neuron across CLEAR")
    await env.check_rows(ks)
    await env.check_traces(axons, neurons)
    await env.check_errors()
    env.finish()
