# ============================================================================
# stimulus.py : synapse lists, axon tables and event streams
# ============================================================================

from dv.model.pb_model import NUM_BANKS, NUM_NEURONS, NUM_SYNAPSES, STEP_MASK


def random_entries(rng, length, delays=range(1, 17), weights=(-128, 127), neurons=None):
    pool = neurons if neurons is not None else range(NUM_NEURONS)
    return [(rng.choice(pool), rng.choice(delays), rng.randint(*weights)) for _ in range(length)]


def striped_entries(rng, length, delays=range(1, 17), weights=(-128, 127)):
    """Entry i targets a neuron of bank i mod 4."""
    entries = []
    for i in range(length):
        neuron = NUM_BANKS * rng.randrange(NUM_NEURONS // NUM_BANKS) + i % NUM_BANKS
        entries.append((neuron, rng.choice(delays), rng.randint(*weights)))
    return entries


def hot_entries(rng, length, neuron, delays=(1,), weights=(-128, 127)):
    return [(neuron, rng.choice(delays), rng.randint(*weights)) for _ in range(length)]


class SynapseSpace:
    """Hands out list bases at any alignment without overlap."""

    def __init__(self, rng, start=0):
        self.rng = rng
        self.next = start
        self.used = set()

    def take(self, length, alignment=None, at=None):
        if at is None:
            base = self.next + self.rng.randrange(1, 6)
            if alignment is not None:
                base += (alignment - base) % 4
        else:
            base = at
        indices = {(base + i) % NUM_SYNAPSES for i in range(length)}
        if indices & self.used:
            raise ValueError(f"list at {base} of length {length} overlaps another")
        self.used |= indices
        if at is None:
            self.next = base + length
        return base % NUM_SYNAPSES


def tag_offset(step, offset):
    return (step + offset) & STEP_MASK


def out_of_window_tag(rng, step):
    """A tag that is outside N-1 and N, and stays outside once N increments."""
    return (step + rng.choice([2, 3, 100, 0x8000, -2, -3, -50])) & STEP_MASK
