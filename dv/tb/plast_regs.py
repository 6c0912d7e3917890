# ============================================================================
# plast_regs.py : plasticity engine register map and fields
# ============================================================================

from dv.model.pb_plast_model import ERRORS, ID_VALUE, NUM_AXONS, NUM_NEURONS, NUM_PLASTIC

# ============================================================================
# Registers
# ============================================================================
ID            = 0x000
CTRL          = 0x004
STATUS        = 0x008
ERROR         = 0x00C
STEP          = 0x010
STEP_CYCLES   = 0x014
MODULATOR     = 0x018
RULE_TRACE    = 0x020
RULE_ELIG     = 0x024
RULE_WEIGHT   = 0x028
PLASTIC_BASE  = 0x030
PLASTIC_COUNT = 0x034
SYN_ADDR      = 0x038

COUNTERS = {
    "CNT_PRE":     0x040,
    "CNT_POST":    0x044,
    "CNT_UPDATES": 0x048,
    "CNT_WRITES":  0x04C,
    "CNT_STEPS":   0x050,
}

ERROR_COUNTER_BASE = 0x060
ERROR_COUNTERS = {f"CNT_ERR_{name}": ERROR_COUNTER_BASE + 4 * bit for bit, name in enumerate(ERRORS)}

REGISTERS = {
    "ID":            ID,
    "CTRL":          CTRL,
    "STATUS":        STATUS,
    "ERROR":         ERROR,
    "STEP":          STEP,
    "STEP_CYCLES":   STEP_CYCLES,
    "MODULATOR":     MODULATOR,
    "RULE_TRACE":    RULE_TRACE,
    "RULE_ELIG":     RULE_ELIG,
    "RULE_WEIGHT":   RULE_WEIGHT,
    "PLASTIC_BASE":  PLASTIC_BASE,
    "PLASTIC_COUNT": PLASTIC_COUNT,
    "SYN_ADDR":      SYN_ADDR,
    **COUNTERS,
    **ERROR_COUNTERS,
}
NAMES = {offset: name for name, offset in REGISTERS.items()}

RESET_VALUES = {name: 0 for name in REGISTERS}
RESET_VALUES["ID"] = ID_VALUE
RESET_VALUES["STATUS"] = 0x1
RESET_VALUES["RULE_WEIGHT"] = 0x007F8000

READ_ONLY = ("ID", "STATUS", "STEP_CYCLES", *COUNTERS, *ERROR_COUNTERS)

# Writes of these are refused while a step or CLEAR runs, and hold requests
GUARDED = ("STEP", "RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT", "PLASTIC_BASE", "PLASTIC_COUNT", "SYN_ADDR")

# Also refused while the writer is busy
GUARDED_BUSY = ("RULE_TRACE", "RULE_ELIG", "RULE_WEIGHT", "PLASTIC_BASE", "PLASTIC_COUNT", "SYN_ADDR")

# ============================================================================
# Fields
# ============================================================================
CTRL_ENABLE        = 1 << 0
CTRL_LEARN         = 1 << 1
CTRL_CLEAR         = 1 << 2
CTRL_COUNTER_CLEAR = 1 << 3

STATUS_IDLE        = 1 << 0
STATUS_STEPPING    = 1 << 1
STATUS_CLEARING    = 1 << 2
STATUS_WB_BUSY     = 1 << 3
STATUS_PHASE_SHIFT = 4
STATUS_PHASE       = 0x7 << STATUS_PHASE_SHIFT

PHASE_IDLE  = 0
PHASE_DRAIN = 1
PHASE_SWEEP = 2
PHASE_TRACE = 3
PHASE_DONE  = 4
PHASE_CLEAR = 5

ERROR_BITS = {name: 1 << bit for bit, name in enumerate(ERRORS)}
ERROR_ALL = 0xFF

STEP_MASK           = 0xFFFF
MODULATOR_MASK      = 0xFF
PLASTIC_BASE_MASK   = 0xFFFF
PLASTIC_COUNT_MASK  = 0x7FFF
PLASTIC_COUNT_MAX   = NUM_PLASTIC
SYN_ADDR_MASK       = 0xFFFFFFFC

# ============================================================================
# Table windows
# ============================================================================
X_BASE      = 0x10000
Y_BASE      = 0x18000
PTAB_BASE   = 0x20000
TRACE_MASK  = 0xFF
ROW_AXON    = 0xFFF
ROW_NEURON_SHIFT = 12
ROW_NEURON  = 0x7FF << ROW_NEURON_SHIFT
ELIG_MASK   = 0xFFFF

WINDOWS = (
    (X_BASE, X_BASE + 4 * NUM_AXONS),
    (Y_BASE, Y_BASE + 4 * NUM_NEURONS),
    (PTAB_BASE, PTAB_BASE + 8 * NUM_PLASTIC),
)

# Unmapped addresses, gaps of the map and ends of the windows
UNMAPPED = (0x01C, 0x02C, 0x03C, 0x054, 0x05C, 0x080, 0x0FC, 0x100, 0x0FFFC,
            0x14000, 0x17FFC, 0x1A000, 0x1FFFC, 0x40000, 0xFFFFC)


def x_address(axon):
    return X_BASE + 4 * axon


def y_address(neuron):
    return Y_BASE + 4 * neuron


def row_address(k):
    return PTAB_BASE + 8 * k


def elig_address(k):
    return PTAB_BASE + 8 * k + 4


def pack_row(axon, neuron):
    return (axon & ROW_AXON) | (neuron & 0x7FF) << ROW_NEURON_SHIFT


def unpack_row(word):
    return word & ROW_AXON, (word >> ROW_NEURON_SHIFT) & 0x7FF


def is_window(address):
    address &= 0xFFFFC
    return any(low <= address < high for low, high in WINDOWS)


def holds_requests(write, address):
    """Whether an access in setup or access phase keeps a request from being
    taken: table windows, and writes of CTRL and the guarded registers."""
    address &= 0xFFFFC
    if is_window(address):
        return True
    return bool(write) and NAMES.get(address) in ("CTRL", *GUARDED)


def phase(status):
    return (status & STATUS_PHASE) >> STATUS_PHASE_SHIFT
