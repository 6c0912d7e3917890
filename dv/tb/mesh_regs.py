# ============================================================================
# mesh_regs.py : mesh router register map and APB helpers
# ============================================================================

from cocotb.triggers import Lock

# ============================================================================
# Registers
# ============================================================================
CTRL = 0x00000
STEP = 0x00004
STOP = 0x00008
STATUS = 0x0000C
ERROR = 0x00010
CONFIG = 0x00014

COUNTERS = {
    "CNT_SPIKES":           0x00020,
    "CNT_FLITS_INJECTED":   0x00024,
    "CNT_EVENTS_EJECTED":   0x00028,
    "CNT_EVENTS_SUNK":      0x0002C,
    "CNT_FLITS_N":          0x00030,
    "CNT_FLITS_E":          0x00034,
    "CNT_FLITS_S":          0x00038,
    "CNT_FLITS_W":          0x0003C,
    "CNT_MARKERS":          0x00040,
    "CNT_DROPPED":          0x00044,
    "CNT_BARRIERS":         0x00048,
    "CNT_BARRIER_CYCLES":   0x0004C,
}

ERRORS = ("ROUTE", "MASK_RANGE", "BARRIER_STEP", "STEP_PROTOCOL", "SPIKE_STEP", "EMPTY_MASK", "ZERO_COUNT")
ERROR_COUNTER_BASE = 0x00060
ERROR_COUNTERS = {f"CNT_ERR_{name}": ERROR_COUNTER_BASE + 4 * bit for bit, name in enumerate(ERRORS)}

REGISTERS = {
    "CTRL":   CTRL,
    "STEP":   STEP,
    "STOP":   STOP,
    "STATUS": STATUS,
    "ERROR":  ERROR,
    "CONFIG": CONFIG,
    **COUNTERS,
    **ERROR_COUNTERS,
}

# Reset values, STATUS without its edge bits
RESET_VALUES = {name: 0 for name in REGISTERS}
RESET_VALUES["STATUS"] = 0x41
del RESET_VALUES["CONFIG"]

# ============================================================================
# Fields
# ============================================================================
CTRL_RUN = 1 << 0
CTRL_TILE_EN = 1 << 1
CTRL_FLUSH = 1 << 2
CTRL_MASK = 0x7

STEP_MASK = 0xFFFF
STOP_STEP_MASK = 0xFFFF
STOP_ENABLE = 1 << 31

STATUS_ARMED = 1 << 0
STATUS_STEP_REQ = 1 << 1
STATUS_STEP_DONE = 1 << 2
STATUS_BUSY = 1 << 3
STATUS_STEP_TILE_EN = 1 << 4
STATUS_MARKER_PENDING = 1 << 5
STATUS_EMPTY = 1 << 6
STATUS_SEEN_SHIFT = 7
STATUS_SENT_SHIFT = 12
STATUS_LIVE_SHIFT = 17
STATUS_EVT_WAITING = 1 << 21
STATUS_SEEN = 0x1F << STATUS_SEEN_SHIFT
STATUS_SENT = 0x1F << STATUS_SENT_SHIFT
STATUS_LIVE = 0xF << STATUS_LIVE_SHIFT

ERROR_BITS = {name: 1 << bit for bit, name in enumerate(ERRORS)}
ERROR_ALL = 0x7F

CONFIG_TILE_X_SHIFT = 0
CONFIG_TILE_Y_SHIFT = 4
CONFIG_MESH_X_SHIFT = 8
CONFIG_MESH_Y_SHIFT = 12

# ============================================================================
# Table windows
# ============================================================================
NEURON_BASE = 0x08000
NEURON_STRIDE = 4
NEURON_ENTRY_MASK = 0xFFFFF
RECORD_BASE = 0x10000
RECORD_STRIDE = 16
RECORD_MASK_LO = 0x0
RECORD_MASK_HI = 0x4
RECORD_AXON = 0x8
NUM_NEURONS = 2048
NUM_RECORDS = 4096

# Unmapped addresses named by the register map
UNMAPPED = (0x00018, 0x0001C, 0x00050, 0x0005C, 0x0007C, 0x07FFC, 0x0A000, 0x0FFFC, 0x1000C, 0x1FFFC)


def neuron_address(neuron):
    return NEURON_BASE + NEURON_STRIDE * neuron


def record_address(index, word=RECORD_MASK_LO):
    return RECORD_BASE + RECORD_STRIDE * index + word


def config_value(tile_x, tile_y, mesh_x, mesh_y):
    return (
        tile_x << CONFIG_TILE_X_SHIFT
        | tile_y << CONFIG_TILE_Y_SHIFT
        | mesh_x << CONFIG_MESH_X_SHIFT
        | mesh_y << CONFIG_MESH_Y_SHIFT
    )


def port_bits(ports):
    return sum(1 << port for port in ports)


def status_reset(edges):
    """STATUS from the second cycle after reset, edge outputs counting as sent."""
    return RESET_VALUES["STATUS"] | port_bits(edges) << STATUS_SENT_SHIFT


def status_field(value, shift, width=5):
    return (value >> shift) & ((1 << width) - 1)


# ============================================================================
# APB helpers on a cocotbext-apb ApbMaster
# ============================================================================
class SerialApb:
    """An ApbMaster shared by several coroutines, one access at a time.

    The master's read can hand its result to another coroutine's read that
    runs at the same time, and then waits for ever without advancing time,
    so every access goes through a lock."""

    def __init__(self, master):
        self.master = master
        self.lock = Lock()

    async def read(self, address, error_expected=False):
        async with self.lock:
            return await self.master.read(address, error_expected=error_expected)

    async def write(self, address, value, error_expected=False):
        async with self.lock:
            await self.master.write(address, value, error_expected=error_expected)


def as_int(data):
    return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)


async def read(apb, address, error=False):
    return as_int(await apb.read(address, error_expected=error))


async def write(apb, address, value, error=False):
    await apb.write(address, value & 0xFFFFFFFF, error_expected=error)


async def read_reg(apb, name, error=False):
    return await read(apb, REGISTERS[name], error)


async def write_reg(apb, name, value, error=False):
    await write(apb, REGISTERS[name], value, error)


async def write_neuron(apb, neuron, base, count):
    await write(apb, neuron_address(neuron), (count & 0xFF) << 12 | (base & 0xFFF))


async def read_neuron(apb, neuron):
    """(base, count) of a neuron entry"""
    word = await read(apb, neuron_address(neuron))
    return word & 0xFFF, (word >> 12) & 0xFF


async def write_record(apb, index, mask, axon):
    """Stage the mask and commit it with the axon, in that order."""
    await write(apb, record_address(index, RECORD_MASK_LO), mask & 0xFFFFFFFF)
    await write(apb, record_address(index, RECORD_MASK_HI), (mask >> 32) & 0xFFFFFFFF)
    await write(apb, record_address(index, RECORD_AXON), axon & 0xFFF)


async def read_record(apb, index):
    """(mask, axon) of a committed record"""
    low = await read(apb, record_address(index, RECORD_MASK_LO))
    high = await read(apb, record_address(index, RECORD_MASK_HI))
    axon = await read(apb, record_address(index, RECORD_AXON))
    return high << 32 | low, axon & 0xFFF
