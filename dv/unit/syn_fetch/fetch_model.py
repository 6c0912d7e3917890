# ============================================================================
# fetch_model.py : synapse fetch reference behaviour
# ============================================================================

from dataclasses import dataclass

NUM_SYNAPSES = 65536
ROW_ENTRIES = 4
NUM_SLOTS = 16
ENTRY_BITS = 24

NEURON_MASK = 0x7FF
DELAY_SHIFT = 11
WEIGHT_SHIFT = 15
EOL_BIT = 1 << 23


@dataclass(frozen=True)
class Contribution:
    neuron: int
    weight: int
    slot: int
    delay16: bool
    epoch: int


@dataclass(frozen=True)
class Descriptor:
    base: int
    length: int
    tag: int
    epoch: int


# ============================================================================
# Synapse entries
# ============================================================================
def make_entry(neuron, delay, weight, eol):
    assert 1 <= delay <= 16 and -128 <= weight <= 127
    return (neuron & NEURON_MASK) | ((delay - 1) << DELAY_SHIFT) | ((weight & 0xFF) << WEIGHT_SHIFT) | (EOL_BIT if eol else 0)


def entry_eol(entry):
    return bool(entry & EOL_BIT)


def contribution(entry, tag, epoch):
    delay = ((entry >> DELAY_SHIFT) & 0xF) + 1
    weight = (entry >> WEIGHT_SHIFT) & 0xFF
    if weight >= 128:
        weight -= 256
    return Contribution(
        neuron=entry & NEURON_MASK,
        weight=weight,
        slot=(tag + delay) % NUM_SLOTS,
        delay16=delay == 16,
        epoch=epoch,
    )


def pack_row(entries):
    return sum(entry << (ENTRY_BITS * position) for position, entry in enumerate(entries))


def unpack_row(word):
    return [(word >> (ENTRY_BITS * position)) & ((1 << ENTRY_BITS) - 1) for position in range(ROW_ENTRIES)]


# ============================================================================
# Lists
# ============================================================================
def list_indexes(desc):
    return [(desc.base + offset) % NUM_SYNAPSES for offset in range(desc.length)]


def list_error(entries):
    """A list is faulty when eol is missing on its last entry or set on an earlier one."""
    last = len(entries) - 1
    return any(entry_eol(entry) != (position == last) for position, entry in enumerate(entries))


def row_chunks(desc):
    """Splits a list into (row, first list position, entry count) in list order."""
    chunks = []
    position = 0
    while position < desc.length:
        index = (desc.base + position) % NUM_SYNAPSES
        count = min(ROW_ENTRIES - index % ROW_ENTRIES, desc.length - position)
        chunks.append((index // ROW_ENTRIES, position, count))
        position += count
    return chunks


class RowHistory:
    """Every version of every row, with the cycle in which it was written."""

    def __init__(self):
        self.versions = {}

    def write(self, row, word, cycle):
        self.versions.setdefault(row, []).append((cycle, word))

    def current(self, row):
        return self.versions[row][-1][1]

    def loaded(self, row):
        return row in self.versions

    def candidates(self, row, first_cycle, last_cycle):
        """Versions that were current at some cycle from first_cycle to last_cycle."""
        history = self.versions[row]
        result = []
        for number, (cycle, word) in enumerate(history):
            replaced = history[number + 1][0] if number + 1 < len(history) else None
            if cycle <= last_cycle and (replaced is None or replaced > first_cycle):
                result.append(word)
        return result


def expected_chunk(word, desc, row_position, count):
    first = (desc.base + row_position) % ROW_ENTRIES
    entries = unpack_row(word)[first : first + count]
    return [contribution(entry, desc.tag, desc.epoch) for entry in entries]
