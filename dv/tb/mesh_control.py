# ============================================================================
# mesh_control.py : router testbench for registers and error handling
# ============================================================================

from cocotb.triggers import FallingEdge, RisingEdge

import dv.model.pb_mesh_model as mm
from dv.model.pb_mesh_model import LINKS, PORT_NAMES
from dv.tb import mesh_regs as regs
from dv.tb.mesh_router_env import MeshRouterEnv
from dv.tb.ports import ApbPort, level

APB_ADDRESS_MASK = (1 << 17) - 1

# Wait states allowed by the register map
REGISTER_WAITS = 0
WINDOW_WAITS = 3


class RouterApb(ApbPort):
    """Cycle-exact APB host on the router's 17-bit address."""

    def setup(self, write, address, data=0):
        super().setup(write, address, data)
        self.dut.s_apb_paddr.value = address & APB_ADDRESS_MASK


def access_kind(address):
    """Register, table word or unmapped, as the register map decodes it."""
    word = address & APB_ADDRESS_MASK & ~3
    if word in regs.REGISTERS.values():
        return "register"
    if regs.NEURON_BASE <= word < regs.NEURON_BASE + regs.NEURON_STRIDE * regs.NUM_NEURONS:
        return "neuron"
    if word >= regs.RECORD_BASE:
        return {regs.RECORD_MASK_LO: "mask_lo", regs.RECORD_MASK_HI: "mask_hi", regs.RECORD_AXON: "axon"}.get(
            (word - regs.RECORD_BASE) % regs.RECORD_STRIDE, "unmapped")
    return "unmapped"


def mesh_size(dut):
    return int(dut.MESH_X.value), int(dut.MESH_Y.value)


def live_ports(x, y, mesh_x, mesh_y):
    return [port for port in LINKS if port not in mm.edge_ports(x, y, mesh_x, mesh_y)]


def position_with(mesh_x, mesh_y, ports=()):
    """The tile nearest the middle whose given link ports face neighbours."""
    middle = ((mesh_x - 1) / 2, (mesh_y - 1) / 2)
    tiles = [(x, y) for y in range(mesh_y) for x in range(mesh_x)]
    tiles = [tile for tile in tiles if set(ports) <= set(live_ports(*tile, mesh_x, mesh_y))]
    if not tiles:
        raise AssertionError(f"no tile of a {mesh_x} by {mesh_y} mesh has links {[PORT_NAMES[p] for p in ports]}")
    return min(tiles, key=lambda tile: (abs(tile[0] - middle[0]) + abs(tile[1] - middle[1]), tile))


class MeshControlEnv(MeshRouterEnv):
    """The one-router testbench with a cycle-exact APB host."""

    def __init__(self, dut, ports=(), position=None, seed=None):
        mesh_x, mesh_y = mesh_size(dut)
        x, y = position if position is not None else position_with(mesh_x, mesh_y, ports)
        super().__init__(dut, x, y, mesh_x, mesh_y, seed)
        self.apb = RouterApb(dut, self.fail)
        self.access_kinds = {}
        self.apb.observers.append(self._wait_states)

    @property
    def tiles(self):
        return self.model.mesh_x * self.model.mesh_y

    @property
    def local_bit(self):
        return 1 << self.model.tile

    def region(self, port):
        return self.model.regions[port]

    def subtree(self, port):
        return mm.subtree_mask(self.model.x, self.model.y, self.model.mesh_x, self.model.mesh_y, port)

    # ========================================================================
    # APB wait states
    # ========================================================================
    def _wait_states(self, access):
        """Registers answer with no wait state, table windows within 3."""
        kind = access_kind(access.address)
        limit = REGISTER_WAITS if kind == "register" else WINDOW_WAITS
        key = (kind, "write" if access.write else "read")
        self.access_kinds[key] = max(self.access_kinds.get(key, 0), access.waits)
        if access.waits > limit:
            self.fail(f"APB {key[1]} at {access.address:#07x} ({kind}) took {access.waits} wait states, limit {limit}")

    # ========================================================================
    # Registers
    # ========================================================================
    async def read_address(self, address, error=False):
        return await regs.read(self.apb, address, error)

    async def write_address(self, address, value, error=False):
        await regs.write(self.apb, address, value, error)
        self.last_write_cycle = self.cycle

    async def expect_reg(self, name, expected, note):
        value = await self.read_reg(name)
        self.check(value == expected, f"{note}: {name} reads {value:#x}, expected {expected:#x}")
        return value

    async def expect_error(self, note):
        """ERROR against the model, then every error counter."""
        await self.expect_reg("ERROR", self.model.error_flags, note)
        for name in mm.ERRORS:
            counter = f"CNT_ERR_{name}"
            await self.expect_reg(counter, self.model.read_counter(counter), note)

    async def clear_error(self, name, note):
        """ERROR.name is sticky against zeros and other ones, and clears on its own one."""
        bit = regs.ERROR_BITS[name]
        flags = await self.read_reg("ERROR")
        self.check(flags & bit, f"{note}: ERROR {flags:#x} lacks {name} before the clear")
        await self.write_reg("ERROR", 0)
        await self.expect_reg("ERROR", flags, f"{note}, after writing 0 to ERROR")
        others = regs.ERROR_ALL & ~flags
        if others:
            await self.write_reg("ERROR", others)
            await self.expect_reg("ERROR", flags, f"{note}, after writing ones to the clear bits")
        await self.write_reg("ERROR", bit | 0xFFFFFF80)
        self.model.clear_errors(bit)
        await self.expect_reg("ERROR", flags & ~bit, f"{note}, after writing one to {name}")
        counter = f"CNT_ERR_{name}"
        await self.expect_reg(counter, self.model.read_counter(counter), f"{note}, counter after the clear")

    async def wait_signal(self, signal, value, limit=2000):
        """Wait for the edge that samples signal at value. Returns the cycle."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if level(signal) == value:
                return self.cycle
        raise AssertionError(f"{signal._name} not {value} within {limit} cycles")

    async def settle(self, cycles=40):
        await self.wait_cycles(cycles)

    # ========================================================================
    # Tile handshake by hand
    # ========================================================================
    def manual_tile(self):
        self.tile_active = False

    async def set_done(self, value):
        """Returns at the falling edge of the first cycle with step_done at value."""
        self.step_done = value
        await FallingEdge(self.dut.clk)
        while level(self.dut.step_done) != value:
            await FallingEdge(self.dut.clk)

    async def raise_done(self):
        await self.set_done(1)

    async def drop_done(self):
        await self.set_done(0)

    async def finish_handshake(self, hold=3):
        """step_done up until step_req falls, then down."""
        await self.raise_done()
        await self.wait_signal(self.dut.step_req, 0)
        await self.wait_cycles(hold)
        await self.drop_done()

    # ========================================================================
    # Steps
    # ========================================================================
    def link_flit_sent(self, port, flit):
        # Under FLUSH the input discards every flit that reaches it
        if self.flush:
            self.model.count("CNT_DROPPED")
            return
        super().link_flit_sent(port, flit)

    async def write_step(self, step):
        # A taken STEP write drops the wave in progress, so the next step_req
        # follows no barrier
        await super().write_step(step)
        self.steps_started = 0

    async def stop_at(self, step):
        await self.write_reg("STOP", regs.STOP_ENABLE | (step & regs.STOP_STEP_MASK))

    def send_markers(self, step=None, ports=None):
        step = self.model.step if step is None else step
        for link in self.live_links:
            if ports is None or link.port in ports:
                link.send(mm.marker_flit(step))

    async def run_one_step(self, spikes=(), link_events=None):
        """Step S with the tile's spikes and the neighbours' events, to S + 1."""
        step = self.model.step
        self.plan(step, list(spikes))
        for link in self.live_links:
            link.send(*(link_events or {}).get(link.port, []))
        self.send_markers(step)
        await self.stop_at(step + 1)
        await self.write_ctrl(run=True, tile_en=self.model.tile_en)
        await self.run_to_step(step + 1)
        await self.drain()

