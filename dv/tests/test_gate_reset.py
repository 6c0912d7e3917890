# ============================================================================
# test_gate_reset.py : control outputs known after a reset from X
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import dv.model.pb_model as pm
from dv.tb.env import CLOCK_NS, QUIET_IN_RESET
from dv.tb.regs import RegisterMap

RESET_CYCLES = 8

# Outputs are sampled this long after the falling edge at which inputs change
SETTLE_NS = 0.5

# Long enough for the 128-cycle ring sweep and one transfer on each port
KNOWN_CYCLES = 400

READIES = ("s_axis_evt_tready", "s_axi_awready", "s_axi_wready", "s_axi_arready", "s_apb_pready")
CONTROL_OUTPUTS = QUIET_IN_RESET + ("s_apb_pslverr",)
RESPONSE_FIELDS = {
    "s_axi_bvalid": ("s_axi_bid", "s_axi_bresp"),
    "s_axi_rvalid": ("s_axi_rid", "s_axi_rresp", "s_axi_rlast"),
    "s_apb_pready": ("s_apb_prdata",),
}

IDLE_INPUTS = {
    "step_req": 0,
    "s_axis_evt_tvalid": 0,
    "s_axis_evt_tdata": 0,
    "m_axis_spk_tready": 1,
    "s_axi_awid": 0,
    "s_axi_awaddr": 0,
    "s_axi_awlen": 0,
    "s_axi_awsize": 0,
    "s_axi_awburst": 0,
    "s_axi_awvalid": 0,
    "s_axi_wdata": 0,
    "s_axi_wstrb": 0,
    "s_axi_wlast": 0,
    "s_axi_wvalid": 0,
    "s_axi_bready": 1,
    "s_axi_arid": 0,
    "s_axi_araddr": 0,
    "s_axi_arlen": 0,
    "s_axi_arsize": 0,
    "s_axi_arburst": 0,
    "s_axi_arvalid": 0,
    "s_axi_rready": 1,
    "s_apb_psel": 0,
    "s_apb_penable": 0,
    "s_apb_pwrite": 0,
    "s_apb_paddr": 0,
    "s_apb_pwdata": 0,
}

# Transfers after reset, by the cycle in which they are first offered
AXI_WRITE_CYCLE = 20
AXI_READ_CYCLE = 60
EVENT_CYCLE = 100
AXON = 4095
AXON_WORD = 0x0ABCDEF
AXI_ID = 5


def known(signal):
    return str(signal.value) in ("0", "1") if len(signal) == 1 else signal.value.is_resolvable


class Checker:
    def __init__(self, dut):
        self.dut = dut
        self.failures = []

    def check(self, condition, message):
        if not condition:
            if len(self.failures) < 40:
                self.dut._log.error(message)
            self.failures.append(message)

    def low(self, names, when):
        for name in names:
            value = str(getattr(self.dut, name).value)
            self.check(value == "0", f"{when}: {name} is {value}, expected 0")

    def all_known(self, cycle):
        for name in CONTROL_OUTPUTS:
            signal = getattr(self.dut, name)
            self.check(known(signal), f"cycle {cycle} after reset: {name} is {signal.value}")
        for valid, fields in RESPONSE_FIELDS.items():
            if str(getattr(self.dut, valid).value) != "1":
                continue
            for name in fields:
                signal = getattr(self.dut, name)
                self.check(known(signal), f"cycle {cycle} after reset: {name} is {signal.value} with {valid} high")


class Transfer:
    """One valid held until its handshake, then dropped."""

    def __init__(self, dut, valid, ready, fields):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.fields = fields
        self.done = False

    def offer(self):
        for name, value in self.fields.items():
            getattr(self.dut, name).value = value
        self.valid.value = 1

    def drive(self):
        if self.done:
            self.valid.value = 0

    def sample(self):
        if str(self.valid.value) == "1" and str(self.ready.value) == "1":
            self.done = True


@cocotb.test()
async def reset_from_x(dut):
    checker = Checker(dut)
    regs = RegisterMap()

    # Reset from the first instant, every input idle
    dut.rst_n.value = 0
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    Clock(dut.clk, CLOCK_NS, unit="ns").start()

    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        checker.low(QUIET_IN_RESET, f"reset cycle {cycle}")

    # Release at a falling edge with an APB read of ID set up. The first
    # cycle after reset ends at the next rising edge.
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_apb_psel.value = 1
    dut.s_apb_paddr.value = regs.offset("ID")
    await Timer(SETTLE_NS, unit="ns")
    checker.low(READIES, "first cycle after reset")
    checker.all_known(1)

    # The other transfers
    axon_address = regs.table_bases["AXON"] + 4 * AXON
    lane_shift = 8 * (axon_address % 8)
    aw = Transfer(
        dut,
        "s_axi_awvalid",
        "s_axi_awready",
        {"s_axi_awid": AXI_ID, "s_axi_awaddr": axon_address, "s_axi_awsize": 2, "s_axi_awburst": 1},
    )
    w = Transfer(
        dut,
        "s_axi_wvalid",
        "s_axi_wready",
        {"s_axi_wdata": AXON_WORD << lane_shift, "s_axi_wstrb": 0xF << lane_shift // 8, "s_axi_wlast": 1},
    )
    ar = Transfer(
        dut,
        "s_axi_arvalid",
        "s_axi_arready",
        {"s_axi_arid": AXI_ID, "s_axi_araddr": axon_address, "s_axi_arsize": 2, "s_axi_arburst": 1},
    )
    event = Transfer(dut, "s_axis_evt_tvalid", "s_axis_evt_tready", {"s_axis_evt_tdata": pm.event_beat(7, 0)})
    transfers = (aw, w, ar, event)

    # Outputs are sampled after the inputs of the cycle settle, so a ready
    # that follows its valid is seen too
    apb_cycle = None
    write_responses = []
    read_beats = []
    for cycle in range(2, KNOWN_CYCLES + 1):
        await FallingEdge(dut.clk)
        for transfer in transfers:
            transfer.drive()
        if cycle == AXI_WRITE_CYCLE:
            aw.offer()
            w.offer()
        elif cycle == AXI_READ_CYCLE:
            ar.offer()
        elif cycle == EVENT_CYCLE:
            event.offer()
        if cycle == 2:
            dut.s_apb_penable.value = 1
        elif apb_cycle is not None:
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0

        await Timer(SETTLE_NS, unit="ns")
        checker.all_known(cycle)
        for transfer in transfers:
            transfer.sample()

        # APB read of ID
        if apb_cycle is None and int(dut.s_apb_penable.value) and str(dut.s_apb_pready.value) == "1":
            apb_cycle = cycle
            checker.check(
                str(dut.s_apb_pslverr.value) == "0", f"ID read answered with PSLVERR {dut.s_apb_pslverr.value}"
            )
            prdata = dut.s_apb_prdata.value
            checker.check(
                prdata.is_resolvable and prdata.to_unsigned() == pm.ID_VALUE,
                f"ID reads {prdata}, expected {pm.ID_VALUE:#010x}",
            )

        # AXI responses
        if str(dut.s_axi_bvalid.value) == "1":
            write_responses.append((dut.s_axi_bid.value, dut.s_axi_bresp.value))
        if str(dut.s_axi_rvalid.value) == "1":
            read_beats.append((dut.s_axi_rid.value, dut.s_axi_rresp.value, dut.s_axi_rlast.value, dut.s_axi_rdata.value))

    # Every transfer completed
    checker.check(apb_cycle == 2, f"ID read completed in cycle {apb_cycle} after reset, expected 2")
    for name, transfer in (("AW", aw), ("W", w), ("AR", ar), ("event", event)):
        checker.check(transfer.done, f"{name} not accepted within {KNOWN_CYCLES} cycles")
    checker.check(len(write_responses) == 1, f"{len(write_responses)} write responses, expected 1")
    for bid, bresp in write_responses[:1]:
        checker.check(str(bid) == f"{AXI_ID:04b}" and str(bresp) == "00", f"write answered with ID {bid}, BRESP {bresp}")
    checker.check(len(read_beats) == 1, f"{len(read_beats)} read beats, expected 1")
    for rid, rresp, rlast, rdata in read_beats[:1]:
        checker.check(
            str(rid) == f"{AXI_ID:04b}" and str(rresp) == "00" and str(rlast) == "1",
            f"read answered with ID {rid}, RRESP {rresp}, RLAST {rlast}",
        )
        word = rdata[lane_shift + 31 : lane_shift]
        checker.check(
            word.is_resolvable and word.to_unsigned() == AXON_WORD,
            f"axon {AXON} reads {word}, written {AXON_WORD:#x}",
        )

    assert not checker.failures, f"{len(checker.failures)} failures, first: {checker.failures[0]}"
