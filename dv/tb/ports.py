# ============================================================================
# ports.py : cycle-exact APB host and raw AXI4 host
# ============================================================================

from dataclasses import dataclass, field

from cocotb.triggers import Lock, RisingEdge
from cocotb.utils import get_sim_time

CLOCK_PS = 2500


def now_cycle():
    return int(get_sim_time("ps")) // CLOCK_PS


def level(signal):
    """Integer value of a signal, or None while any bit is X or Z."""
    try:
        return int(signal.value)
    except ValueError:
        return None


async def handshake(dut, ready, limit):
    """Wait for the edge that samples ready high. Returns the cycles waited."""
    for waited in range(limit):
        await RisingEdge(dut.clk)
        if level(ready) == 1:
            return waited
    raise AssertionError(f"{ready._name} not high within {limit} cycles")


# ============================================================================
# APB
# ============================================================================
@dataclass
class ApbAccess:
    write: bool
    address: int
    data: int
    error: int
    waits: int
    setup_cycle: int
    end_cycle: int


class ApbPort:
    """APB3 host with the read and write calls of the cocotbext host.

    Every access is recorded with its wait states. report(message) is called
    for a PSLVERR that was not expected, or one that was missing."""

    def __init__(self, dut, report, limit=20000):
        self.dut = dut
        self.report = report
        self.limit = limit
        self.lock = Lock()
        self.last = None
        self.observers = []
        self.idle()

    def idle(self):
        self.dut.s_apb_psel.value = 0
        self.dut.s_apb_penable.value = 0
        self.dut.s_apb_pwrite.value = 0
        self.dut.s_apb_paddr.value = 0
        self.dut.s_apb_pwdata.value = 0

    def setup(self, write, address, data=0):
        self.dut.s_apb_psel.value = 1
        self.dut.s_apb_penable.value = 0
        self.dut.s_apb_pwrite.value = int(write)
        self.dut.s_apb_paddr.value = address & 0xFFF
        self.dut.s_apb_pwdata.value = data & 0xFFFFFFFF

    async def access(self, write, address, data=0):
        async with self.lock:

            # The block does not see a setup phase in reset
            while level(self.dut.rst_n) != 1:
                await RisingEdge(self.dut.rst_n)

            self.setup(write, address, data)
            await RisingEdge(self.dut.clk)
            setup_cycle = now_cycle()
            self.dut.s_apb_penable.value = 1
            waits = 0
            while True:
                await RisingEdge(self.dut.clk)
                if level(self.dut.s_apb_pready) == 1:
                    break
                waits += 1
                if waits >= self.limit:
                    self.idle()
                    raise AssertionError(f"APB access at {address:#05x} held for {waits} cycles")

            read = level(self.dut.s_apb_prdata)
            error = level(self.dut.s_apb_pslverr)
            self.idle()
            result = ApbAccess(write, address, data if write else read, error, waits, setup_cycle, now_cycle())
            self.last = result
            for observer in self.observers:
                observer(result)
            return result

    def _check_error(self, result, expected):
        kind = "write" if result.write else "read"
        if result.error is None:
            self.report(f"APB {kind} at {result.address:#05x}: PSLVERR unknown")
        elif bool(result.error) != expected:
            state = "set" if result.error else "clear"
            self.report(f"APB {kind} at {result.address:#05x}: PSLVERR {state}")

    async def read(self, address, error_expected=False):
        result = await self.access(False, address)
        self._check_error(result, error_expected)
        if result.data is None:
            self.report(f"APB read at {address:#05x}: PRDATA unknown")
            return 0
        return result.data

    async def write(self, address, data, error_expected=False):
        result = await self.access(True, address, data)
        self._check_error(result, error_expected)


# ============================================================================
# AXI4
# ============================================================================
@dataclass
class ReadBeat:
    data: int
    resp: int
    last: int
    rid: int
    bits: str

    def field(self, low, width):
        """Bits [low + width - 1:low] of the data, or None if any is unknown."""
        text = self.bits[len(self.bits) - low - width : len(self.bits) - low]
        return int(text, 2) if set(text) <= {"0", "1"} else None


@dataclass
class WriteResult:
    resp: int
    bid: int
    cycles: int


@dataclass
class AxiPort:
    """AXI4 host for bursts that the cocotbext master refuses to build.

    own() takes the five channels from the master by holding their drivers in
    reset, and release() hands them back."""

    dut: object
    master: object
    limit: int = 4000
    owned: bool = field(default=False)

    def channels(self):
        write, read = self.master.write_if, self.master.read_if
        return (write.aw_channel, write.w_channel, write.b_channel, read.ar_channel, read.r_channel)

    def quiet(self):
        dut = self.dut
        dut.s_axi_awvalid.value = 0
        dut.s_axi_wvalid.value = 0
        dut.s_axi_arvalid.value = 0
        dut.s_axi_bready.value = 0
        dut.s_axi_rready.value = 0

    def own(self):
        if not self.owned:
            for channel in self.channels():
                channel.assert_reset(True)
            self.owned = True
            self.quiet()

    def release(self):
        self.quiet()
        if self.owned:
            for channel in self.channels():
                channel.assert_reset(False)
            self.owned = False

    def drive_aw(self, address, length, size=3, burst=1, awid=0):
        dut = self.dut
        dut.s_axi_awid.value = awid
        dut.s_axi_awaddr.value = address & 0xFFFFF
        dut.s_axi_awlen.value = length - 1
        dut.s_axi_awsize.value = size
        dut.s_axi_awburst.value = burst
        dut.s_axi_awvalid.value = 1

    def drive_w(self, data, strobe=0xFF, last=True):
        dut = self.dut
        dut.s_axi_wdata.value = data & (1 << 64) - 1
        dut.s_axi_wstrb.value = strobe
        dut.s_axi_wlast.value = int(last)
        dut.s_axi_wvalid.value = 1

    def drive_ar(self, address, length, size=3, burst=1, arid=0):
        dut = self.dut
        dut.s_axi_arid.value = arid
        dut.s_axi_araddr.value = address & 0xFFFFF
        dut.s_axi_arlen.value = length - 1
        dut.s_axi_arsize.value = size
        dut.s_axi_arburst.value = burst
        dut.s_axi_arvalid.value = 1

    async def write(self, address, beats, size=3, burst=1, strobes=None, awid=0):
        """One write burst of len(beats) beats. Returns its response."""
        dut = self.dut
        start = now_cycle()
        self.drive_aw(address, len(beats), size, burst, awid)
        await handshake(dut, dut.s_axi_awready, self.limit)
        dut.s_axi_awvalid.value = 0

        for index, data in enumerate(beats):
            strobe = strobes[index] if strobes else 0xFF
            self.drive_w(data, strobe, index == len(beats) - 1)
            await handshake(dut, dut.s_axi_wready, self.limit)
        dut.s_axi_wvalid.value = 0
        dut.s_axi_wlast.value = 0

        dut.s_axi_bready.value = 1
        await handshake(dut, dut.s_axi_bvalid, self.limit)
        result = WriteResult(level(dut.s_axi_bresp), level(dut.s_axi_bid), now_cycle() - start)
        dut.s_axi_bready.value = 0
        return result

    async def read(self, address, length, size=3, burst=1, arid=0):
        """One read burst. Returns its beats, up to and including rlast."""
        dut = self.dut
        self.drive_ar(address, length, size, burst, arid)
        await handshake(dut, dut.s_axi_arready, self.limit)
        dut.s_axi_arvalid.value = 0

        dut.s_axi_rready.value = 1
        beats = []
        while True:
            await handshake(dut, dut.s_axi_rvalid, self.limit)
            beat = ReadBeat(
                level(dut.s_axi_rdata),
                level(dut.s_axi_rresp),
                level(dut.s_axi_rlast),
                level(dut.s_axi_rid),
                str(dut.s_axi_rdata.value),
            )
            beats.append(beat)
            if beat.last or len(beats) > length:
                break
        dut.s_axi_rready.value = 0
        return beats
