# ============================================================================
# barrier.py : timestep barrier controller model
# ============================================================================

from cocotb.triggers import RisingEdge

from dv.tb.coverage import cover_error

STEP_TIMEOUT_CYCLES = 40000


class BarrierError(Exception):
    pass


class Barrier:
    """Drives step_req. Delays are drawn from (low, high) cycle ranges."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.rise_delay = (0, 0)
        self.drop_delay = (0, 0)
        self.requests = 0
        self.dut.step_req.value = 0

    def set_timing(self, rise=(0, 0), drop=(0, 0)):
        self.rise_delay = rise
        self.drop_delay = drop

    async def _cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def _delay(self, bounds):
        await self._cycles(self.env.random.randint(*bounds))

    async def _wait_done(self, level, limit=STEP_TIMEOUT_CYCLES):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if int(self.dut.step_done.value) == level:
                return
        raise BarrierError(f"step_done did not go to {level} within {limit} cycles")

    async def _raise(self):
        # Barrier contract: every event tagged N-1 is offered before step_req
        while self.env.previous_tag_queued():
            await RisingEdge(self.dut.clk)
        if int(self.dut.step_done.value):
            raise BarrierError("step_done still high before step_req rises")
        self.dut.step_req.value = 1
        self.env.step_requested()
        self.requests += 1

    async def _drop_and_check(self):
        """Drop step_req and check that step_done follows within two cycles."""
        self.dut.step_req.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
            if not int(self.dut.step_done.value):
                self.env.step_released()
                return
        raise BarrierError("step_done stayed high after step_req fell")

    # ------------------------------------------------------------------------
    # Normal handshake
    # ------------------------------------------------------------------------
    async def step(self, limit=STEP_TIMEOUT_CYCLES):
        await self._delay(self.rise_delay)
        await self._raise()
        await self._wait_done(1, limit)
        await self._delay(self.drop_delay)
        await self._drop_and_check()

    # ------------------------------------------------------------------------
    # Protocol misuse
    # ------------------------------------------------------------------------
    async def step_early_drop(self, hold_cycles, limit=STEP_TIMEOUT_CYCLES):
        """step_req falls before step_done rises. The step still completes and
        step_done is high for one cycle."""
        await self._raise()
        await self._cycles(hold_cycles)
        if int(self.dut.step_done.value):
            raise BarrierError("step finished before the early drop")
        self.dut.step_req.value = 0
        self.env.model.step_protocol_error()
        cover_error("step_req_early_drop")
        await self._wait_done(1, limit)
        await RisingEdge(self.dut.clk)
        high = 1
        while int(self.dut.step_done.value):
            high += 1
            await RisingEdge(self.dut.clk)
        self.env.step_released()
        if high != 1:
            self.env.fail(f"step_done high for {high} cycles after an early drop, expected 1")

    async def step_rise_while_done(self, hold_cycles, limit=STEP_TIMEOUT_CYCLES):
        """Early drop, then step_req rises again while step_done is high. The
        request still high once step_done has fallen starts a second step."""
        await self._raise()
        await self._cycles(hold_cycles)
        self.dut.step_req.value = 0
        self.env.model.step_protocol_error()
        await self._wait_done(1, limit)
        self.dut.step_req.value = 1
        self.requests += 1
        cover_error("step_req_while_done")
        await self._wait_done(0, 4)
        self.env.step_released()
        self.env.step_requested()
        await self._wait_done(1, limit)
        await self._delay(self.drop_delay)
        await self._drop_and_check()
