# ============================================================================
# test_gate_mesh_reset.py : router control outputs known after a reset from X
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import dv.model.pb_mesh_model as mm
from dv.tb import mesh_regs as regs
from dv.tb.mesh_router_env import QUIET_IN_RESET, MeshRouterEnv, flit_of, level
from dv.tests.test_mesh_router import CENTRE, finish, link_events, random_tables

RESET_CYCLES = 8

# Outputs are sampled this long after the falling edge
SETTLE_NS = 0.5

CONTROL_OUTPUTS = QUIET_IN_RESET + ("s_apb_pslverr",)

# Inputs that the testbench leaves alone until its first transfer
IDLE_INPUTS = {
    "s_axis_spk_tvalid": 0,
    "s_axis_spk_tdata": 0,
    "s_apb_psel": 0,
    "s_apb_penable": 0,
    "s_apb_pwrite": 0,
    "s_apb_paddr": 0,
    "s_apb_pwdata": 0,
}

STEPS = 3
NEURONS = 16


def known(signal):
    return signal.value.is_resolvable


class Watch:
    """Control outputs after every falling edge, by the phase of the reset."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.cycles_known = 0
        self.running = True

    def low(self, names, when):
        for name in names:
            signal = getattr(self.dut, name)
            self.env.check(level(signal) == 0, f"{name} is {signal.value} {when}, expected 0")

    def all_known(self, cycle):
        dut, env = self.dut, self.env
        for name in CONTROL_OUTPUTS:
            signal = getattr(dut, name)
            env.check(known(signal), f"{name} is {signal.value} in cycle {cycle} after reset")
        for valid, field in (("m_axis_evt_tvalid", "m_axis_evt_tdata"), ("s_apb_pready", "s_apb_prdata")):
            if level(getattr(dut, valid)):
                env.check(known(getattr(dut, field)), f"{field} is unknown with {valid} high in cycle {cycle}")
        valid = level(dut.link_tx_valid) or 0
        flits = dut.link_tx_flit.value
        for port in mm.LINKS:
            if valid >> port & 1:
                env.check(flit_of(flits, port) is not None, f"link {port} flit is unknown while valid in cycle {cycle}")

    async def run(self):
        env = self.env
        while self.running:
            await FallingEdge(self.dut.clk)
            await Timer(SETTLE_NS, unit="ns")
            if env.in_reset:
                self.low(CONTROL_OUTPUTS + ("s_apb_prdata",), "in reset")
                continue
            cycle = env.cycle + 2 - env.release_cycle
            if cycle == 1:
                self.low(CONTROL_OUTPUTS, "in the first cycle after reset")
            else:
                self.cycles_known += 1
                self.all_known(cycle)


@cocotb.test()
async def mesh_reset_from_x(dut):
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    env = MeshRouterEnv(dut, *CENTRE)
    rng = env.random
    watch = Watch(env)
    watcher = cocotb.start_soon(watch.run())

    # Reset from the first instant, released with the setup phase of a
    # CONFIG read in the first cycle after it
    def first_cycle():
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = regs.CONFIG

    await env.reset(cycles=RESET_CYCLES, first_cycle=first_cycle)
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await RisingEdge(dut.clk)
    ready, error, data = level(dut.s_apb_pready), level(dut.s_apb_pslverr), level(dut.s_apb_prdata)
    expected = regs.config_value(*CENTRE, 8, 8)
    env.check(
        ready == 1 and error == 0 and data == expected,
        f"CONFIG read set up in the first cycle: PREADY {ready}, PSLVERR {error}, PRDATA {data}, "
        f"expected 1, 0, {expected:#x}",
    )
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0

    # Traffic through every port, so each control output moves
    await env.write_ctrl(tile_en=True)
    entries, records = random_tables(rng, env.model, range(NEURONS))
    await env.load_tables(entries, records)
    for k in range(STEPS):
        env.plan((env.model.step + k) & mm.STEP_MASK, [rng.randrange(NEURONS) for _ in range(rng.randint(4, 12))])
    await env.run_steps(STEPS, lambda link, step: link_events(rng, env, link, step, rng.randint(1, 6)))

    watch.running = False
    await watcher
    env.check(watch.cycles_known > 0, "no cycle after reset was checked")
    await finish(env)
