# ============================================================================
# plast_memory.py : AXI4 slave memory of 32-bit synapse slots
# ============================================================================

from collections import deque
from dataclasses import dataclass

RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3
CHANNELS = ("ar", "r", "aw", "w", "b")
ADDRESS_MASK = 0xFFFFFFFF


def mix(seed, address):
    """Fixed pseudo-random 32-bit word for an address."""
    value = (address * 0x9E3779B97F4A7C15 + seed * 0xBF58476D1CE4E5B9) & (1 << 64) - 1
    value ^= value >> 31
    value = value * 0x94D049BB133111EB & (1 << 64) - 1
    value ^= value >> 29
    return value & 0xFFFFFFFF


def stalls(rng, probability, longest=8):
    """Stall pattern: runs of 1 to longest stalled cycles."""
    while True:
        if probability and rng.random() < probability:
            for _ in range(rng.randint(1, longest)):
                yield True
        else:
            yield False


@dataclass
class ReadRecord:
    address: int
    ar_cycle: int
    ready_cycle: int
    resp: int
    data: int
    r_cycle: int = None
    stray: bool = False


@dataclass
class WriteRecord:
    address: int
    aw_cycle: int
    w_cycle: int
    data: int
    strobe: int
    resp: int
    committed: bool
    ready_cycle: int = 0
    b_cycle: int = None
    stray: bool = False


class AxiMemory:
    """Memory side of the engine's AXI4 master port, driven cycle by cycle.

    The env calls edge() once per rising edge with the sampled port values;
    edge() then drives the slave's outputs for the next cycle. Slots are
    32-bit words at multiples of 4, two to a 64-bit beat."""

    def __init__(self, dut, rng, initial=None, seed=1):
        self.dut = dut
        self.rng = rng
        self.seed = seed
        self.initial = initial or (lambda address: mix(seed, address))
        self.written = {}
        self.read_latency = (2, 2)
        self.write_latency = (1, 1)
        self.stall_probability = dict.fromkeys(CHANNELS, 0.0)
        self.stall_patterns = {channel: stalls(rng, 0.0) for channel in CHANNELS}
        self.read_errors = {}
        self.write_errors = {}
        self.read_error_rate = 0.0
        self.write_error_rate = 0.0
        self.hold_b = False
        self.joint_write = False
        self.held_cycles = 0
        self.reads = []
        self.writes = []
        self.strays = []
        self.observers = []
        self.handles = {name: getattr(dut, f"m_axi_{name}") for name in
                        ("arready", "awready", "wready", "rvalid", "bvalid", "rdata", "rresp", "rlast", "rid",
                         "bresp", "bid")}
        self.driven = {}
        self._reset_channels()
        self.ar_ready = self.aw_ready = self.w_ready = 0
        self.drive_idle()

    # ------------------------------------------------------------------------
    # Contents
    # ------------------------------------------------------------------------
    def initial_slot(self, address):
        return self.initial(address & ADDRESS_MASK & ~3) & 0xFFFFFFFF

    def slot(self, address):
        address &= ADDRESS_MASK & ~3
        if address in self.written:
            return self.written[address]
        return self.initial_slot(address)

    def set_slot(self, address, value):
        self.written[address & ADDRESS_MASK & ~3] = value & 0xFFFFFFFF

    def word(self, address):
        low = address & ADDRESS_MASK & ~7
        return self.slot(low) | self.slot(low + 4) << 32

    def _store(self, address, data, strobe):
        low = address & ADDRESS_MASK & ~7
        for half in range(2):
            lanes = strobe >> (4 * half) & 0xF
            if not lanes:
                continue
            slot_address = (low + 4 * half) & ADDRESS_MASK
            value = self.slot(slot_address)
            part = data >> (32 * half) & 0xFFFFFFFF
            for lane in range(4):
                if lanes >> lane & 1:
                    mask = 0xFF << (8 * lane)
                    value = value & ~mask | part & mask
            self.set_slot(slot_address, value)

    # ------------------------------------------------------------------------
    # Settings
    # ------------------------------------------------------------------------
    def configure(self, read_latency=None, write_latency=None, stall=None, longest=8, joint_write=None):
        """joint_write makes WREADY follow AWREADY, so that the address and
        data of a write are taken together whenever both are offered."""
        if joint_write is not None:
            self.joint_write = joint_write
        if read_latency is not None:
            self.read_latency = (read_latency, read_latency) if isinstance(read_latency, int) else read_latency
        if write_latency is not None:
            self.write_latency = (write_latency, write_latency) if isinstance(write_latency, int) else write_latency
        if stall is not None:
            values = stall if isinstance(stall, dict) else dict.fromkeys(CHANNELS, stall)
            for channel, probability in values.items():
                self.stall_probability[channel] = probability
                self.stall_patterns[channel] = stalls(self.rng, probability, longest)

    def send_stray(self, kind, resp=RESP_OKAY):
        """One R or B beat for nothing outstanding, sent once the memory has
        nothing outstanding on that channel."""
        assert kind in ("r", "b")
        self.stray_queue.append((kind, resp))

    @property
    def reads_outstanding(self):
        return len(self.read_queue) + int(self.r_valid and not self.r_current.stray)

    @property
    def writes_outstanding(self):
        return len(self.aw_queue) + len(self.b_queue) + int(self.b_valid and not self.b_current.stray)

    @property
    def idle(self):
        return not (self.reads_outstanding or self.writes_outstanding or self.w_queue or self.stray_queue)

    # ------------------------------------------------------------------------
    # Channel state
    # ------------------------------------------------------------------------
    def _reset_channels(self):
        self.read_queue = deque()
        self.aw_queue = deque()
        self.w_queue = deque()
        self.b_queue = deque()
        self.stray_queue = deque()
        self.r_valid = 0
        self.r_current = None
        self.b_valid = 0
        self.b_current = None

    def _set(self, name, value):
        """Drive a slave output, only when it changes."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            self.handles[name].value = value

    def drive_idle(self):
        for name in ("arready", "awready", "wready", "rvalid", "bvalid", "rdata", "rresp", "rlast", "rid",
                     "bresp", "bid"):
            self._set(name, 0)

    def port_reset(self):
        """axi_rst_n low: the memory side loses every transfer in flight."""
        self._reset_channels()
        self.ar_ready = self.aw_ready = self.w_ready = 0
        self.drive_idle()

    def _stalled(self, channel):
        return next(self.stall_patterns[channel])

    def _latency(self, bounds):
        return self.rng.randint(*bounds)

    def _read_resp(self, address):
        if address in self.read_errors:
            return self.read_errors[address]
        if self.read_error_rate and self.rng.random() < self.read_error_rate:
            return self.rng.choice((RESP_SLVERR, RESP_DECERR))
        return RESP_OKAY

    def _write_resp(self, address):
        if address in self.write_errors:
            return self.write_errors[address]
        if self.write_error_rate and self.rng.random() < self.write_error_rate:
            return self.rng.choice((RESP_SLVERR, RESP_DECERR))
        return RESP_OKAY

    # ------------------------------------------------------------------------
    # One edge
    # ------------------------------------------------------------------------
    def edge(self, cycle, port):
        """port holds the master's sampled outputs of this cycle:
        arvalid, araddr, rready, awvalid, awaddr, wvalid, wdata, wstrb, bready."""

        # Read address and data
        if port.arvalid and self.ar_ready:
            address = port.araddr & ADDRESS_MASK & ~3
            resp = self._read_resp(address)
            data = self.word(address) if resp == RESP_OKAY else self.rng.getrandbits(64)
            record = ReadRecord(address, cycle, cycle + self._latency(self.read_latency), resp, data)
            if self.read_queue:
                record.ready_cycle = max(record.ready_cycle, self.read_queue[-1].ready_cycle)
            self.read_queue.append(record)
            self.reads.append(record)
        if self.r_valid and port.rready:
            self.r_current.r_cycle = cycle
            if self.r_current.stray:
                self.strays.append(("r", cycle))
            for observer in self.observers:
                observer("r", self.r_current)
            self.r_valid = 0
            self.r_current = None

        # Write address, data and response
        if port.awvalid and self.aw_ready:
            self.aw_queue.append((port.awaddr & ADDRESS_MASK, cycle))
        if port.wvalid and self.w_ready:
            self.w_queue.append((port.wdata, port.wstrb, cycle))
        while self.aw_queue and self.w_queue:
            address, aw_cycle = self.aw_queue.popleft()
            data, strobe, w_cycle = self.w_queue.popleft()
            slot_address = address & ADDRESS_MASK & ~3
            resp = self._write_resp(slot_address)
            if resp == RESP_OKAY:
                self._store(address, data, strobe)
            record = WriteRecord(slot_address, aw_cycle, w_cycle, data, strobe, resp, resp == RESP_OKAY)
            record.ready_cycle = max(aw_cycle, w_cycle) + self._latency(self.write_latency)
            if self.b_queue:
                record.ready_cycle = max(record.ready_cycle, self.b_queue[-1].ready_cycle)
            self.b_queue.append(record)
            self.writes.append(record)
        if self.b_valid and port.bready:
            self.b_current.b_cycle = cycle
            if self.b_current.stray:
                self.strays.append(("b", cycle))
            for observer in self.observers:
                observer("b", self.b_current)
            self.b_valid = 0
            self.b_current = None

        self._drive(cycle + 1)

    def _drive(self, next_cycle):
        stray_r = bool(self.r_valid and self.r_current.stray)
        stray_b = bool(self.b_valid and self.b_current.stray)

        # Read data, in order, or a stray beat with nothing outstanding
        if not self.r_valid:
            head = self.read_queue[0] if self.read_queue else None
            if self.stray_queue and self.stray_queue[0][0] == "r" and not self.read_queue and not self.ar_ready:
                _, resp = self.stray_queue.popleft()
                self.r_current = ReadRecord(None, None, next_cycle, resp, self.rng.getrandbits(64), stray=True)
                self.r_valid = 1
                stray_r = True
            elif head is not None and head.ready_cycle <= next_cycle and not self._stalled("r"):
                self.r_current = self.read_queue.popleft()
                self.r_valid = 1
            if self.r_valid:
                self._set("rdata", self.r_current.data)
                self._set("rresp", self.r_current.resp)
                self._set("rlast", 1)
            self._set("rvalid", self.r_valid)

        # Write responses, in order, unless held back
        if not self.b_valid:
            head = self.b_queue[0] if self.b_queue else None
            nothing_out = not self.b_queue and not self.aw_queue and not self.w_queue
            if self.stray_queue and self.stray_queue[0][0] == "b" and nothing_out and not self.aw_ready:
                _, resp = self.stray_queue.popleft()
                self.b_current = WriteRecord(None, None, None, 0, 0, resp, False, next_cycle, stray=True)
                self.b_valid = 1
                stray_b = True
            elif head is not None and head.ready_cycle <= next_cycle and self.hold_b:
                self.held_cycles += 1
            elif head is not None and head.ready_cycle <= next_cycle and not self._stalled("b"):
                self.b_current = self.b_queue.popleft()
                self.b_valid = 1
            if self.b_valid:
                self._set("bresp", self.b_current.resp)
            self._set("bvalid", self.b_valid)

        # Readies. A stray waits for a cycle with the address channel closed,
        # and keeps it closed while it is out, so that it can never meet an
        # address handshake of the same cycle.
        wants_stray_r = bool(self.stray_queue) and self.stray_queue[0][0] == "r" and not self.read_queue
        wants_stray_b = bool(self.stray_queue) and self.stray_queue[0][0] == "b"
        self.ar_ready = int(not (stray_r or wants_stray_r) and not self._stalled("ar"))
        self.aw_ready = int(not (stray_b or wants_stray_b) and not self._stalled("aw"))
        self.w_ready = int(not (stray_b or wants_stray_b) and not self._stalled("w"))
        if self.joint_write:
            self.w_ready = self.aw_ready
        self._set("arready", self.ar_ready)
        self._set("awready", self.aw_ready)
        self._set("wready", self.w_ready)
