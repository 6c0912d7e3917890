# ============================================================================
# test_plast_review.py : directed corner cases of the plasticity engine
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from dv.model.pb_plast_model import Rule
from dv.tb import plast_regs as regs
from dv.tb.plast_checks import (
    activity,
    apb_drive_setup,
    apb_finish,
    prepare,
    taps_idle,
    wait_until,
)
from dv.tb.plast_env import PlastEnv
from dv.tb.ports import level

# Every row learns: large eligibility, M large, no rate shift
RULE = Rule(dx=200, xi=40, dy=200, yi=40, de=4095, ap=100, am=90, lr_shift=0, wmin=-128, wmax=127)

# Limits of the datasheet, Synapse memory port, Order and limits
HELD_MAX = 32


class ChannelCount:
    """Rises of ARVALID, AWVALID and WVALID seen at the pins, one per
    transfer, and the largest number of updates held between them."""

    def __init__(self, dut):
        self.dut = dut
        self.ar = 0
        self.aw = 0
        self.w = 0
        self.held_max = 0
        self.last = {"ar": 0, "aw": 0, "w": 0}
        self.waiting = {"ar": False, "aw": False, "w": False}
        self.task = cocotb.start_soon(self.run())

    def _rise(self, channel):
        valid = level(getattr(self.dut, f"m_axi_{channel}valid")) == 1
        ready = level(getattr(self.dut, f"m_axi_{channel}ready")) == 1
        risen = valid and not self.waiting[channel]
        self.waiting[channel] = valid and not ready
        return int(risen)

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.ar += self._rise("ar")
            self.aw += self._rise("aw")
            self.w += self._rise("w")
            held = self.ar - max(self.aw, self.w)
            self.held_max = max(self.held_max, held)

    def stop(self):
        self.task.cancel()


# ============================================================================
# Held updates with write responses held back
# ============================================================================
@cocotb.test()
async def held_updates_b_held(dut):
    """An update is held from the rise of its ARVALID until the first of its
    AWVALID and WVALID rises, and at most 32 are held. Write responses are
    held back, so AW stops at 16 writes awaiting B while W may go on."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=200, modulator=100)
    await env.load_rows(pool.rows(env.random, 200, elig=(12000, 20000)))
    env.memory.configure(read_latency=1, write_latency=1, stall=0.0)
    activity(env, pool, beats=20)
    await taps_idle(env)

    count = ChannelCount(dut)
    env.memory.hold_b = True
    step = cocotb.start_soon(env.step())
    await wait_until(env, lambda: count.ar >= 40, "40 reads issued")
    await env.wait_cycles(400)
    env.log.info("with B held: %d AR, %d AW, %d W rises, at most %d updates held", count.ar, count.aw, count.w,
                 count.held_max)
    env.check(count.held_max <= HELD_MAX,
              f"{count.held_max} updates held with B held back ({count.ar} AR, {count.aw} AW, {count.w} W "
              f"rises), the limit is {HELD_MAX}")

    env.memory.hold_b = False
    await step
    await env.wait_writer_idle()
    count.stop()
    env.check(count.held_max <= HELD_MAX, f"{count.held_max} updates held over the whole step")
    await env.check_state()
    await env.check_counters()
    env.finish()


# ============================================================================
# STATUS in the first cycle after an engine reset
# ============================================================================
@cocotb.test()
async def status_first_cycle_after_engine_reset(dut):
    """rst_n alone with reads outstanding at the port. A STATUS read whose
    setup phase is the first cycle after reset is seen by the block, and
    WB_BUSY covers the stale reads still outstanding, so IDLE is clear."""
    env = PlastEnv(dut)
    pool = await prepare(env, RULE, count=300, modulator=100)
    env.memory.configure(read_latency=(60, 80), write_latency=(1, 4), stall=0.0)
    memory = env.memory
    activity(env, pool, beats=40)
    await taps_idle(env)

    env.barrier.raise_request()
    await wait_until(env, lambda: memory.reads_outstanding >= 8, "reads outstanding")
    await RisingEdge(dut.clk)
    env.assert_engine_reset()
    await env.wait_cycles(3)
    await RisingEdge(dut.clk)
    env.release_engine_reset()
    await apb_drive_setup(dut, False, regs.STATUS)
    outstanding = memory.reads_outstanding
    await RisingEdge(dut.clk)
    waits, error, status = await apb_finish(dut)
    env.log.info("STATUS %#x in the first cycle after reset, %d reads outstanding", status, outstanding)
    env.check(waits == 0 and error == 0, f"STATUS read: {waits} wait states, PSLVERR {error}")
    env.check(outstanding > 0, "no read outstanding at the reset")
    env.check(status & regs.STATUS_WB_BUSY and not status & regs.STATUS_IDLE,
              f"STATUS reads {status:#x} with {outstanding} stale reads outstanding, WB_BUSY set and IDLE clear "
              f"expected")

    await env.wait_writer_idle()
    later = await env.read_reg("STATUS")
    env.check(later & regs.STATUS_IDLE, f"STATUS {later:#x} once the stale reads are back")
    env.finish()
