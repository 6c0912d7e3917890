# ============================================================================
# pb_mesh_model.py : transaction model of the mesh spike router
# ============================================================================

from collections import Counter, deque
from dataclasses import dataclass, field

# ============================================================================
# Sizes and formats
# ============================================================================
MESH_MAX_DIM = 8
MESH_TILES = MESH_MAX_DIM * MESH_MAX_DIM
NUM_NEURONS = 2048
NUM_RECORDS = 4096
MAX_COUNT = 255

STEP_MASK = 0xFFFF
AXON_MASK = 0xFFF
MASK_ALL = (1 << MESH_TILES) - 1
COUNTER_MASK = 0xFFFFFFFF

LINK_DEPTH = 8
LOCAL_DEPTH = 4
EJECT_DEPTH = 4
CREDIT_LOOP_CYCLES = 6
MIN_RESET_CYCLES = 4

# Ports, in the order of the port index
NORTH, EAST, SOUTH, WEST, LOCAL = range(5)
LINKS = (NORTH, EAST, SOUTH, WEST)
PORTS = LINKS + (LOCAL,)
PORT_NAMES = ("N", "E", "S", "W", "L")
OPPOSITE = {NORTH: SOUTH, SOUTH: NORTH, EAST: WEST, WEST: EAST}
STEP_XY = {NORTH: (0, 1), EAST: (1, 0), SOUTH: (0, -1), WEST: (-1, 0)}

# Outputs a flit may request, by the input it arrived on
SUBTREE = {
    WEST: (EAST, NORTH, SOUTH, LOCAL),
    EAST: (WEST, NORTH, SOUTH, LOCAL),
    SOUTH: (NORTH, LOCAL),
    NORTH: (SOUTH, LOCAL),
    LOCAL: PORTS,
}

# Inputs whose marker an output waits for
MARKER_FEEDS = {
    EAST: (WEST, LOCAL),
    WEST: (EAST, LOCAL),
    NORTH: (SOUTH, EAST, WEST, LOCAL),
    SOUTH: (NORTH, EAST, WEST, LOCAL),
    LOCAL: PORTS,
}

# ERROR bits, by bit number
ERRORS = ("ROUTE", "MASK_RANGE", "BARRIER_STEP", "STEP_PROTOCOL", "SPIKE_STEP", "EMPTY_MASK", "ZERO_COUNT")
ERROR_BIT = {name: 1 << index for index, name in enumerate(ERRORS)}

COUNTERS = (
    "CNT_SPIKES",
    "CNT_FLITS_INJECTED",
    "CNT_EVENTS_EJECTED",
    "CNT_EVENTS_SUNK",
    "CNT_FLITS_N",
    "CNT_FLITS_E",
    "CNT_FLITS_S",
    "CNT_FLITS_W",
    "CNT_MARKERS",
    "CNT_DROPPED",
    "CNT_BARRIERS",
) + tuple(f"CNT_ERR_{name}" for name in ERRORS)
LINK_COUNTER = {port: f"CNT_FLITS_{PORT_NAMES[port]}" for port in LINKS}

# Flit fields
FLIT_WIDTH = 93
KIND_EVENT, KIND_MARKER = 0, 1


@dataclass(frozen=True)
class Flit:
    kind: int
    step: int
    axon: int = 0
    mask: int = 0

    @property
    def marker(self):
        return self.kind == KIND_MARKER

    def pack(self):
        return (self.mask & MASK_ALL) << 29 | (self.axon & AXON_MASK) << 17 | (self.step & STEP_MASK) << 1 | self.kind

    @classmethod
    def unpack(cls, word):
        return cls(word & 1, (word >> 1) & STEP_MASK, (word >> 17) & AXON_MASK, (word >> 29) & MASK_ALL)

    def cut(self, mask):
        return Flit(self.kind, self.step, self.axon, mask)


def event_flit(axon, step, mask):
    return Flit(KIND_EVENT, step & STEP_MASK, axon & AXON_MASK, mask & MASK_ALL)


def marker_flit(step):
    return Flit(KIND_MARKER, step & STEP_MASK)


def spike_beat(neuron, step):
    return (step & STEP_MASK) << 16 | (neuron & (NUM_NEURONS - 1))


def event_beat(axon, step):
    return (step & STEP_MASK) << 16 | (axon & AXON_MASK)


def unpack_event_beat(beat):
    """(axon, step, reserved bits [15:12])"""
    return beat & AXON_MASK, (beat >> 16) & STEP_MASK, (beat >> 12) & 0xF


def pack_neuron_entry(base, count):
    return (count & 0xFF) << 12 | (base & 0xFFF)


def unpack_neuron_entry(word):
    return word & 0xFFF, (word >> 12) & 0xFF


def pack_record(mask, axon):
    return (axon & AXON_MASK) << 64 | (mask & MASK_ALL)


def unpack_record(word):
    return word & MASK_ALL, (word >> 64) & AXON_MASK


# ============================================================================
# Geometry
# ============================================================================
def tile_index(x, y, mesh_x):
    return y * mesh_x + x


def tile_xy(tile, mesh_x):
    return tile % mesh_x, tile // mesh_x


def tile_bit(x, y, mesh_x):
    return 1 << tile_index(x, y, mesh_x)


def mesh_mask(mesh_x, mesh_y):
    """Mask bits of every tile of the mesh."""
    return (1 << mesh_x * mesh_y) - 1


def region_masks(x, y, mesh_x, mesh_y):
    """Region mask of each output port at router (x, y), indexed by port."""
    regions = [0] * len(PORTS)
    for ty in range(mesh_y):
        for tx in range(mesh_x):
            if tx > x:
                port = EAST
            elif tx < x:
                port = WEST
            elif ty > y:
                port = NORTH
            elif ty < y:
                port = SOUTH
            else:
                port = LOCAL
            regions[port] |= tile_bit(tx, ty, mesh_x)
    return regions


def subtree_mask(x, y, mesh_x, mesh_y, source):
    regions = region_masks(x, y, mesh_x, mesh_y)
    mask = 0
    for port in SUBTREE[source]:
        mask |= regions[port]
    return mask


def edge_ports(x, y, mesh_x, mesh_y):
    """Link ports of router (x, y) that face the mesh edge."""
    edges = set()
    if y == mesh_y - 1:
        edges.add(NORTH)
    if x == mesh_x - 1:
        edges.add(EAST)
    if y == 0:
        edges.add(SOUTH)
    if x == 0:
        edges.add(WEST)
    return edges


def neighbour(x, y, port):
    dx, dy = STEP_XY[port]
    return x + dx, y + dy


@dataclass
class Split:
    copies: dict
    cleared: int

    @property
    def outputs(self):
        return set(self.copies)

    @property
    def route_error(self):
        return self.cleared != 0

    @property
    def dropped(self):
        return not self.copies


def split(mask, x, y, mesh_x, mesh_y, source=LOCAL):
    """Copies of a mask at router (x, y) for a flit from input source.

    copies maps each output with a request to the mask that output carries.
    cleared holds the bits outside the input's subtree."""
    regions = region_masks(x, y, mesh_x, mesh_y)
    allowed = subtree_mask(x, y, mesh_x, mesh_y, source)
    kept = mask & allowed
    copies = {port: kept & regions[port] for port in PORTS if kept & regions[port]}
    return Split(copies, mask & ~allowed & MASK_ALL)


def path(source_tile, destination_tile, mesh_x):
    """Routers and outputs of the X-first path, as (tile, output) pairs."""
    x, y = tile_xy(source_tile, mesh_x)
    tx, ty = tile_xy(destination_tile, mesh_x)
    hops = []
    while (x, y) != (tx, ty):
        port = EAST if tx > x else WEST if tx < x else NORTH if ty > y else SOUTH
        hops.append((tile_index(x, y, mesh_x), port))
        x, y = neighbour(x, y, port)
    hops.append((tile_index(x, y, mesh_x), LOCAL))
    return hops


# ============================================================================
# Tables and injection
# ============================================================================
@dataclass
class Injection:
    """What one spike puts into the local input."""

    flits: list = field(default_factory=list)
    records: list = field(default_factory=list)
    mask_range: int = 0
    empty_mask: int = 0
    zero_count: int = 0


def expand_spike(neurons, records, neuron, step, mesh_x, mesh_y):
    """Flits of one spike taken for injection, from its record list.

    neurons maps a neuron to (base, count) and records maps an index to
    (mask, axon). Entries that were never written read as 0."""
    base, count = neurons.get(neuron, (0, 0))
    result = Injection()
    if count == 0:
        result.zero_count = 1
        return result
    in_range = mesh_mask(mesh_x, mesh_y)
    for offset in range(count):
        index = (base + offset) % NUM_RECORDS
        mask, axon = records.get(index, (0, 0))
        result.records.append(index)
        if mask & ~in_range:
            result.mask_range += 1
        mask &= in_range
        if not mask:
            result.empty_mask += 1
            continue
        result.flits.append(event_flit(axon, step, mask))
    return result


# ============================================================================
# Ejection, cycle by cycle
# ============================================================================
class Ejection:
    """Ejection queue and event port register of one router."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.queue = deque()
        self.beat = None
        self.ejected = 0
        self.sunk = 0

    @property
    def full(self):
        return len(self.queue) >= EJECT_DEPTH

    @property
    def evt_waiting(self):
        return self.beat is not None

    def push(self, flit):
        """A local copy or marker from the switch."""
        assert not self.full, "ejection queue overflow"
        self.queue.append(flit)

    def empty(self, tile_en):
        """The ejection part of STATUS.EMPTY."""
        return not self.queue and (self.beat is None or not tile_en)

    def clock(self, step, tile_en=True, flush=False, ready=False, issued=True):
        """One clock edge with m_axis_evt_tready at ready. Returns the beat
        taken, or None, and whether marker(step) was consumed. A marker counts
        only when issued says that the local output has sent marker(step)
        since the last completion, STEP write or FLUSH."""
        taken = None
        if self.beat is not None and ready:
            taken, self.beat = self.beat, None
            self.ejected += 1
        if flush:
            self.queue.clear()
            return taken, False
        if not self.queue:
            return taken, False

        # One head per cycle, around a waiting beat only with TILE_EN clear
        head = self.queue[0]
        if tile_en and self.beat is not None:
            return taken, False
        self.queue.popleft()
        if head.marker:
            return taken, issued and head.step == step & STEP_MASK
        if tile_en:
            self.beat = event_beat(head.axon, head.step)
        else:
            self.sunk += 1
        return taken, False


# ============================================================================
# One router
# ============================================================================
class RouterModel:
    """Counters, error flags and copies of one router at (x, y)."""

    def __init__(self, x, y, mesh_x=MESH_MAX_DIM, mesh_y=MESH_MAX_DIM, step=0):
        self.x, self.y = x, y
        self.mesh_x, self.mesh_y = mesh_x, mesh_y
        self.tile = tile_index(x, y, mesh_x)
        self.regions = region_masks(x, y, mesh_x, mesh_y)
        self.edges = edge_ports(x, y, mesh_x, mesh_y)
        self.neurons = {}
        self.records = {}
        self.tile_ready = True
        self.reset(step)
        self.tile_en = True

    def reset(self, step=0):
        """Register state after rst_n, CTRL.TILE_EN clear. The tables keep
        their contents, and a waiting event beat is lost."""
        self.step = step & STEP_MASK
        self.tile_en = False
        self.counters = Counter({name: 0 for name in COUNTERS})
        self.markers = Counter({port: 0 for port in LINKS})
        self.error_flags = 0
        self.waiting = None
        self.behind = []

    def set_tile_en(self, enabled):
        """CTRL.TILE_EN. Cleared, the events held behind a waiting beat are
        sunk, and the beat itself stays offered."""
        self.tile_en = bool(enabled)
        if not self.tile_en:
            self.count("CNT_EVENTS_SUNK", len(self.behind))
            self.behind = []

    # ------------------------------------------------------------------------
    # Tables
    # ------------------------------------------------------------------------
    def set_neuron(self, neuron, base, count):
        self.neurons[neuron] = (base % NUM_RECORDS, count & 0xFF)

    def set_record(self, index, mask, axon):
        self.records[index % NUM_RECORDS] = (mask & MASK_ALL, axon & AXON_MASK)

    @property
    def live_links(self):
        return [port for port in LINKS if port not in self.edges]

    # ------------------------------------------------------------------------
    # Counting
    # ------------------------------------------------------------------------
    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & COUNTER_MASK

    def error(self, name, amount=1):
        if amount:
            self.error_flags |= ERROR_BIT[name]
            self.count(f"CNT_ERR_{name}", amount)

    def clear_counter(self, name):
        self.counters[name] = 0

    def clear_errors(self, bits):
        self.error_flags &= ~bits

    # ------------------------------------------------------------------------
    # Spike port
    # ------------------------------------------------------------------------
    def spike(self, neuron, step, open_window=True, flush=False):
        """One accepted spike beat. Returns the flits it injects, in order.

        open_window is whether the step's tile handshake was open when the
        beat was taken, and flush whether CTRL.FLUSH was set."""
        self.count("CNT_SPIKES")
        if not open_window or step & STEP_MASK != self.step:
            self.error("SPIKE_STEP")
            return []
        if flush:
            return []
        result = expand_spike(self.neurons, self.records, neuron & (NUM_NEURONS - 1), self.step, self.mesh_x,
                              self.mesh_y)
        self.error("MASK_RANGE", result.mask_range)
        self.error("EMPTY_MASK", result.empty_mask)
        self.error("ZERO_COUNT", result.zero_count)
        self.count("CNT_FLITS_INJECTED", len(result.flits))
        return result.flits

    # ------------------------------------------------------------------------
    # Switch
    # ------------------------------------------------------------------------
    def split(self, mask, source=LOCAL):
        return split(mask, self.x, self.y, self.mesh_x, self.mesh_y, source)

    def route(self, flit, source=LOCAL, eject=True):
        """Copies of an event flit from input source, as {output: flit}.

        Link copies count on their output. With eject, the local copy counts
        as ejected or sunk, as a tile that takes every event would see it
        with its TILE_EN. Without, the caller passes it to eject()."""
        result = self.split(flit.mask, source)
        if result.route_error:
            self.error("ROUTE")
        if result.dropped:
            self.count("CNT_DROPPED")
        copies = {port: flit.cut(mask) for port, mask in result.copies.items()}
        for port in copies:
            if port != LOCAL:
                self.count(LINK_COUNTER[port])
            elif eject:
                self.count("CNT_EVENTS_EJECTED" if self.tile_en else "CNT_EVENTS_SUNK")
        return copies

    # ------------------------------------------------------------------------
    # Event port
    # ------------------------------------------------------------------------
    def eject(self, event):
        """One event (axon, step) for the tile, in arrival order. Returns
        "taken", "sunk", "waiting" (now in the event port register, which
        the tile does not take) or "behind" (held behind that beat).

        tile_ready says whether the tile takes events at all."""
        if not self.tile_en:
            self.count("CNT_EVENTS_SUNK")
            return "sunk"
        if self.waiting is None and self.tile_ready:
            self.count("CNT_EVENTS_EJECTED")
            return "taken"
        if self.waiting is None:
            self.waiting = event
            return "waiting"
        self.behind.append(event)
        return "behind"

    def set_tile_ready(self, ready):
        """The tile starts or stops taking events. Returns the events it
        takes at once: the waiting beat, then with TILE_EN set those held
        behind it."""
        self.tile_ready = bool(ready)
        taken = []
        if self.tile_ready and self.waiting is not None:
            taken = [self.waiting] + self.behind
            self.count("CNT_EVENTS_EJECTED", len(taken))
            self.waiting = None
            self.behind = []
        return taken

    def flush(self):
        """CTRL.FLUSH empties the ejection queue without counting, and a
        waiting beat stays offered."""
        self.behind = []

    @property
    def barrier_held(self):
        """A marker behind a beat the tile does not take stays in the
        ejection queue while TILE_EN is set."""
        return self.tile_en and self.waiting is not None

    @property
    def evt_waiting(self):
        return self.waiting is not None

    def status_empty(self, flits_held=0):
        """STATUS.EMPTY, flits_held being the flits anywhere but the event
        port register."""
        return flits_held == 0 and not (self.tile_en and self.waiting is not None)

    def write_step(self, step, run=False, busy=False, empty=True):
        """A STEP write. Returns whether it is taken, PSLVERR otherwise."""
        if run or busy or not empty:
            return False
        self.step = step & STEP_MASK
        return True

    # ------------------------------------------------------------------------
    # Barrier
    # ------------------------------------------------------------------------
    def marker(self, step, source):
        """A marker popped by input source. Returns whether it is seen."""
        if step & STEP_MASK == self.step:
            return True
        self.error("BARRIER_STEP")
        self.count("CNT_DROPPED")
        return False

    def complete_barrier(self):
        """Markers sent on every live link output and S moved on."""
        self.count("CNT_MARKERS", len(self.live_links))
        for port in self.live_links:
            self.markers[port] += 1
        self.count("CNT_BARRIERS")
        self.step = (self.step + 1) & STEP_MASK

    def read_counter(self, name):
        return self.counters[name] & COUNTER_MASK


# ============================================================================
# Mesh
# ============================================================================
@dataclass
class StepResult:
    """What one step of the mesh must deliver.

    events: {destination tile: Counter of (axon, step)} for tiles with
    TILE_EN set. sunk: {destination tile: events discarded}. order:
    {(source tile, destination tile): [(axon, step), ...]} in injection
    order. injected: {source tile: [Flit, ...]} into each local input.
    link_flits: {(tile, output): event flits sent}. waiting: {destination
    tile: (axon, step)} for a beat left in the event port register of a
    tile that does not take events. held: tiles whose barrier waits for
    such a beat while TILE_EN is set."""

    step: int
    events: dict = field(default_factory=dict)
    sunk: Counter = field(default_factory=Counter)
    order: dict = field(default_factory=dict)
    injected: dict = field(default_factory=dict)
    link_flits: Counter = field(default_factory=Counter)
    waiting: dict = field(default_factory=dict)
    held: set = field(default_factory=set)


class MeshModel:
    """MESH_X by MESH_Y routers stepping in lockstep from the same S."""

    def __init__(self, mesh_x=MESH_MAX_DIM, mesh_y=MESH_MAX_DIM, step=0):
        assert 1 <= mesh_x <= MESH_MAX_DIM and 1 <= mesh_y <= MESH_MAX_DIM
        self.mesh_x, self.mesh_y = mesh_x, mesh_y
        self.routers = [
            RouterModel(x, y, mesh_x, mesh_y, step) for y in range(mesh_y) for x in range(mesh_x)
        ]

    @property
    def tiles(self):
        return len(self.routers)

    @property
    def step(self):
        return self.routers[0].step

    def router(self, x, y):
        return self.routers[tile_index(x, y, self.mesh_x)]

    def set_neuron(self, tile, neuron, base, count):
        self.routers[tile].set_neuron(neuron, base, count)

    def set_record(self, tile, index, mask, axon):
        self.routers[tile].set_record(index, mask, axon)

    def set_tile_en(self, tile, enabled):
        self.routers[tile].set_tile_en(enabled)

    def set_tile_ready(self, tile, ready):
        return self.routers[tile].set_tile_ready(ready)

    def deliver(self, source_tile, flit):
        """Walk one injected flit down its X-first tree.

        Returns [(destination tile, flit copy)] and counts every router on
        the way."""
        delivered = []
        pending = [(source_tile, LOCAL, flit)]
        while pending:
            tile, source, copy = pending.pop()
            router = self.routers[tile]
            for port, cut in sorted(router.route(copy, source, eject=False).items()):
                if port == LOCAL:
                    delivered.append((tile, cut))
                else:
                    x, y = neighbour(router.x, router.y, port)
                    pending.append((tile_index(x, y, self.mesh_x), OPPOSITE[port], cut))
        return delivered

    def run_step(self, spikes):
        """One step of every router, then the barrier.

        spikes maps a tile to its spike beats of the step in port order,
        each a neuron or a (neuron, step) pair. A tile with TILE_EN clear
        opens no window, so its beats count as SPIKE_STEP. Every router
        moves on, even one in result.held, whose barrier in fact waits
        until its TILE_EN is cleared or its tile takes the waiting beat."""
        step = self.step
        result = StepResult(step)
        for router in self.routers:
            if router.tile_en:
                result.events[router.tile] = Counter()
        before = {(router.tile, port): router.counters[LINK_COUNTER[port]] for router in self.routers
                  for port in LINKS}

        for tile in sorted(spikes):
            router = self.routers[tile]
            flits = []
            for beat in spikes[tile]:
                neuron, beat_step = beat if isinstance(beat, tuple) else (beat, step)
                flits += router.spike(neuron, beat_step, open_window=router.tile_en)
            result.injected[tile] = flits
            for flit in flits:
                for destination, copy in self.deliver(tile, flit):
                    event = (copy.axon, copy.step)
                    result.order.setdefault((tile, destination), []).append(event)
                    where = self.routers[destination].eject(event)
                    if where == "taken":
                        result.events[destination][event] += 1
                    elif where == "sunk":
                        result.sunk[destination] += 1
                    elif where == "waiting":
                        result.waiting[destination] = event

        for router in self.routers:
            for port in LINKS:
                sent = (router.counters[LINK_COUNTER[port]] - before[(router.tile, port)]) & COUNTER_MASK
                if sent:
                    result.link_flits[(router.tile, port)] = sent
            if router.barrier_held:
                result.held.add(router.tile)
            router.complete_barrier()
        return result
