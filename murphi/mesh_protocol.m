-- ============================================================================
-- mesh_protocol.m : mesh link, marker barrier and recovery
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  NUM_TILES   : 4;
  NUM_STEPS   : 3;
  DEPTH       : 2;
  EJECT_DEPTH : 2;

  -- Port numbers: the X link goes to the other column, the Y link to the
  -- other row, so router r reaches r xor 1 on X and r xor 2 on Y
  PORT_X     : 0;
  PORT_Y     : 1;
  PORT_LOCAL : 2;

  SINK_TILE    : 1;
  RESET_ROUTER : 3;

-- ============================================================================
-- Types
-- ============================================================================
type
  Tile     : 0..NUM_TILES-1;
  Step     : 0..NUM_STEPS-1;
  Port     : 0..2;
  LinkPort : 0..1;
  Slot     : 0..DEPTH-1;
  Count    : 0..DEPTH;

  Mask : array [Tile] of boolean;

  FlitKind : enum { FLIT_EVENT, FLIT_MARKER };

  -- Mask, source and pending bits are left undefined in a marker
  Flit : record
    kind    : FlitKind;
    step    : Step;
    mask    : Mask;
    source  : Tile;
    pending : array [Port] of boolean;
  end;

  Buffer : record
    count : Count;
    entry : array [Slot] of Flit;
  end;

  EjectEntry : record
    kind   : FlitKind;
    step   : Step;
    source : Tile;
  end;

  EjectQueue : record
    count : 0..EJECT_DEPTH;
    entry : array [0..EJECT_DEPTH-1] of EjectEntry;
  end;

  -- Spike of the step just run: none, to every tile, or to the other tile of
  -- its column
  Spike : enum { SPIKE_NONE, SPIKE_BROADCAST, SPIKE_COLUMN };

  Handshake : enum { HS_IDLE, HS_REQ, HS_FALL };

  TileState : enum { TILE_IDLE, TILE_SPIKE, TILE_DONE };

  Level : enum { LEVEL_RISE, LEVEL_FALL };

  Channel : record
    count   : 0..2;
    message : array [0..1] of Level;
  end;

  HostPhase : enum {
    HOST_RUNNING,
    HOST_CLEAR_RUN,
    HOST_SET_FLUSH,
    HOST_SET_RUN,
    HOST_RECOVERED
  };

  Mode : enum { MODE_PLAIN, MODE_RECOVERY };

-- ============================================================================
-- State
-- ============================================================================
var
  -- Barrier and control of each router
  step          : array [Tile] of Step;
  armed         : array [Tile] of boolean;
  run           : array [Tile] of boolean;
  tileEnable    : array [Tile] of boolean;
  flush         : array [Tile] of boolean;
  handshake     : array [Tile] of Handshake;
  doneSeen      : array [Tile] of boolean;
  markerPending : array [Tile] of boolean;
  seen          : array [Tile] of array [Port] of boolean;
  sent          : array [Tile] of array [Port] of boolean;

  -- Inputs, credits and ejection
  input        : array [Tile] of array [Port] of Buffer;
  credit       : array [Tile] of array [LinkPort] of Count;
  creditReturn : array [Tile] of array [LinkPort] of Count;
  eject        : array [Tile] of EjectQueue;

  -- Step handshake wires
  reqChannel  : array [Tile] of Channel;
  doneChannel : array [Tile] of Channel;

  -- Tiles
  tileState       : array [Tile] of TileState;
  tileStep        : array [Tile] of Step;
  tileSeenCurrent : array [Tile] of boolean;
  tileAbandoned   : array [Tile] of boolean;
  tileSpike       : array [Tile] of Spike;

  -- Host
  mode        : Mode;
  sinkTile    : boolean;
  host        : HostPhase;
  hostNext    : 0..NUM_TILES;
  routerReset : boolean;
  runToggled  : boolean;

  -- Ghost state: copies owed per source, step and destination, and the step
  -- that each link may carry next
  owed       : array [Tile] of array [Step] of array [Tile] of boolean;
  linkExpect : array [Tile] of array [LinkPort] of Step;

-- ============================================================================
-- Helpers
-- ============================================================================
function stepAdd(a : Step; b : 0..NUM_STEPS) : Step;
begin
  return (a + b) % NUM_STEPS;
end;

function stepSub(a : Step; b : 0..NUM_STEPS) : Step;
begin
  return (a + NUM_STEPS - b) % NUM_STEPS;
end;

function neighbour(r : Tile; l : LinkPort) : Tile;
begin
  if l = PORT_X then
    return (r / 2) * 2 + 1 - (r % 2);
  end;
  return (1 - r / 2) * 2 + (r % 2);
end;

-- Split regions, X first
function inRegion(r : Tile; o : Port; t : Tile) : boolean;
begin
  switch o
  case PORT_X : return t % 2 != r % 2;
  case PORT_Y : return t % 2 = r % 2 & t != r;
  else          return t = r;
  end;
end;

-- Barrier feeds, with the edge inputs left out
function feeds(o : Port; p : Port) : boolean;
begin
  switch o
  case PORT_X : return p = PORT_LOCAL;
  case PORT_Y : return p != PORT_Y;
  else          return true;
  end;
end;

-- Bits each input may carry, with the edge regions left out
function inSubtree(p : Port; o : Port) : boolean;
begin
  switch p
  case PORT_X : return o != PORT_X;
  case PORT_Y : return o = PORT_LOCAL;
  else          return true;
  end;
end;

-- Tiles 1 and 2 run the whole handshake in one move and never spike
function fastTile(r : Tile) : boolean;
begin
  return r = 1 | r = 2;
end;

function spikeAllowed(r : Tile; s : Spike) : boolean;
begin
  switch r
  case 0 : return s != SPIKE_COLUMN;
  case 3 : return s = SPIKE_NONE | (s = SPIKE_COLUMN & mode = MODE_PLAIN & !sinkTile);
  else     return s = SPIKE_NONE;
  end;
end;

function spikeMask(r : Tile; s : Spike) : Mask;
var
  m : Mask;
begin
  for t : Tile do
    m[t] := s = SPIKE_BROADCAST | t = neighbour(r, PORT_Y);
  end;
  return m;
end;

-- ============================================================================
-- Channels and buffers
-- ============================================================================
procedure send(var c : Channel; m : Level);
begin
  assert c.count < 2 "handshake wire changed twice without being sampled";
  c.message[c.count] := m;
  c.count := c.count + 1;
end;

procedure receive(var c : Channel);
begin
  if c.count = 2 then
    c.message[0] := c.message[1];
  else
    undefine c.message[0];
  end;
  undefine c.message[1];
  c.count := c.count - 1;
end;

procedure push(var b : Buffer; f : Flit);
begin
  assert b.count < DEPTH "input buffer overflow";
  b.entry[b.count] := f;
  b.count := b.count + 1;
end;

procedure pop(var b : Buffer);
begin
  for i : Slot do
    if i + 1 < b.count then
      b.entry[i] := b.entry[i + 1];
    else
      undefine b.entry[i];
    end;
  end;
  b.count := b.count - 1;
end;

procedure popEject(var q : EjectQueue);
begin
  for i := 0 to EJECT_DEPTH - 1 do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    else
      undefine q.entry[i];
    end;
  end;
  q.count := q.count - 1;
end;

-- A buffered flit still owes tile d a copy if d lies in a pending region
function holdsCopy(r : Tile; f : Flit; d : Tile) : boolean;
begin
  for o : Port do
    if f.pending[o] & f.mask[d] & inRegion(r, o, d) then
      return true;
    end;
  end;
  return false;
end;

-- Copies destroyed by FLUSH or reset are no longer owed
procedure lose(r : Tile; f : Flit);
begin
  if f.kind = FLIT_EVENT then
    for t : Tile do
      if holdsCopy(r, f, t) then
        owed[f.source][f.step][t] := false;
      end;
    end;
  end;
end;

procedure clearBuffer(r : Tile; var b : Buffer);
begin
  for i : Slot do
    if i < b.count then
      lose(r, b.entry[i]);
    end;
  end;
  b.count := 0;
  undefine b.entry;
end;

procedure clearEject(r : Tile);
begin
  for i := 0 to EJECT_DEPTH - 1 do
    if i < eject[r].count then
      if eject[r].entry[i].kind = FLIT_EVENT then
        owed[eject[r].entry[i].source][eject[r].entry[i].step][r] := false;
      end;
    end;
  end;
  eject[r].count := 0;
  undefine eject[r].entry;
end;

-- An input pops its head and returns a credit on a link
procedure popInput(r : Tile; p : Port);
begin
  pop(input[r][p]);
  if p != PORT_LOCAL then
    creditReturn[neighbour(r, p)][p] := creditReturn[neighbour(r, p)][p] + 1;
  end;
end;

-- Step numbers only matter relative to each other. Whenever no router is at
-- step 0, every stored step number moves down by one, which keeps the routers
-- at 0 and 1 in normal operation.
procedure renumber();
var
  shifted : array [Tile] of array [Step] of array [Tile] of boolean;
begin
  for r : Tile do
    step[r] := stepSub(step[r], 1);
    tileStep[r] := stepSub(tileStep[r], 1);
    for l : LinkPort do
      linkExpect[r][l] := stepSub(linkExpect[r][l], 1);
    end;
    for p : Port do
      for i : Slot do
        if i < input[r][p].count then
          input[r][p].entry[i].step := stepSub(input[r][p].entry[i].step, 1);
        end;
      end;
    end;
    for i := 0 to EJECT_DEPTH - 1 do
      if i < eject[r].count then
        eject[r].entry[i].step := stepSub(eject[r].entry[i].step, 1);
      end;
    end;
    for s : Step do
      for t : Tile do
        shifted[r][stepSub(s, 1)][t] := owed[r][s][t];
      end;
    end;
  end;
  owed := shifted;
end;

procedure normalize();
begin
  for k := 1 to NUM_STEPS - 1 do
    if forall r : Tile do step[r] != 0 end then
      renumber();
    end;
  end;
end;

-- ============================================================================
-- Conditions
-- ============================================================================
-- The marker goes into the local input at once when there is room
procedure requestMarker(r : Tile);
var
  f : Flit;
begin
  if input[r][PORT_LOCAL].count < DEPTH then
    undefine f;
    f.kind := FLIT_MARKER;
    f.step := step[r];
    push(input[r][PORT_LOCAL], f);
  else
    markerPending[r] := true;
  end;
end;

function outputReady(r : Tile; o : Port) : boolean;
begin
  if flush[r] then
    return false;
  end;
  if o = PORT_LOCAL then
    return eject[r].count < EJECT_DEPTH;
  end;
  return credit[r][o] > 0;
end;

function markerInEject(r : Tile) : boolean;
begin
  for i := 0 to EJECT_DEPTH - 1 do
    if i < eject[r].count then
      if eject[r].entry[i].kind = FLIT_MARKER then
        return true;
      end;
    end;
  end;
  return false;
end;

-- The local request also drops while its marker waits in the ejection queue,
-- because the sent flag is set only when ejection consumes the marker
function markerRequest(r : Tile; o : Port) : boolean;
begin
  if flush[r] | sent[r][o] then
    return false;
  end;
  if o = PORT_LOCAL & markerInEject(r) then
    return false;
  end;
  for p : Port do
    if feeds(o, p) & !seen[r][p] then
      return false;
    end;
  end;
  return true;
end;

function spikeOpen(r : Tile) : boolean;
begin
  return handshake[r] = HS_REQ & !doneSeen[r];
end;

function routerEmpty(r : Tile) : boolean;
begin
  if markerPending[r] | eject[r].count > 0 then
    return false;
  end;
  for p : Port do
    if input[r][p].count > 0 then
      return false;
    end;
  end;
  for l : LinkPort do
    if credit[r][l] != DEPTH then
      return false;
    end;
  end;
  return true;
end;

-- Router handshake idle (STATUS.BUSY clear), and the tile idle as well
function tileIdle(r : Tile) : boolean;
begin
  return handshake[r] = HS_IDLE & tileState[r] = TILE_IDLE
         & reqChannel[r].count = 0 & doneChannel[r].count = 0;
end;

function meshQuiet() : boolean;
begin
  for r : Tile do
    if !tileIdle(r) | markerPending[r] | eject[r].count > 0 | doneSeen[r] then
      return false;
    end;
    for p : Port do
      if input[r][p].count > 0 then
        return false;
      end;
    end;
  end;
  return true;
end;

function owedTo(d : Tile; s : Step) : boolean;
begin
  for t : Tile do
    if owed[t][s][d] then
      return true;
    end;
  end;
  return false;
end;

-- ============================================================================
-- Internal moves
-- ============================================================================
procedure sendMarker(r : Tile; o : Port);
var
  f : Flit;
begin
  if o = PORT_LOCAL then
    eject[r].entry[eject[r].count].kind := FLIT_MARKER;
    eject[r].entry[eject[r].count].step := step[r];
    eject[r].count := eject[r].count + 1;
  else
    assert step[r] = linkExpect[r][o] "marker of the wrong step on a link";
    linkExpect[r][o] := stepAdd(step[r], 1);
    undefine f;
    f.kind := FLIT_MARKER;
    f.step := step[r];
    credit[r][o] := credit[r][o] - 1;
    push(input[neighbour(r, o)][o], f);
    sent[r][o] := true;
  end;
end;

procedure completeBarrier(r : Tile);
begin
  step[r] := stepAdd(step[r], 1);
  armed[r] := true;
  for p : Port do
    seen[r][p] := false;
    sent[r][p] := false;
  end;
end;

-- Moves that no other move can disable are taken at once: the marker wave,
-- credit returns, marker consumption, barrier completion, the sink and the
-- FLUSH discard. This keeps their interleavings out of the state space.
procedure settle();
var
  changed : boolean;
begin
  changed := true;
  while changed do
    changed := false;
    for r : Tile do
      for p : Port do
        while flush[r] & input[r][p].count > 0 do
          lose(r, input[r][p].entry[0]);
          popInput(r, p);
          changed := true;
        end;

        if !flush[r] & !seen[r][p] & input[r][p].count > 0 then
          if input[r][p].entry[0].kind = FLIT_MARKER then
            if input[r][p].entry[0].step = step[r] then
              seen[r][p] := true;
            else
              -- ERROR.BARRIER_STEP
              assert routerReset | host != HOST_RUNNING "marker of another step dropped";
            end;
            popInput(r, p);
            changed := true;
          end;
        end;
      end;

      for o : Port do
        if markerRequest(r, o) & outputReady(r, o) then
          sendMarker(r, o);
          changed := true;
        end;
      end;

      while eject[r].count > 0
            & (eject[r].entry[0].kind = FLIT_MARKER | !tileEnable[r]) do
        if eject[r].entry[0].kind = FLIT_MARKER then
          assert eject[r].entry[0].step = step[r] "local marker of another step consumed";
          sent[r][PORT_LOCAL] := true;
        else
          owed[eject[r].entry[0].source][eject[r].entry[0].step][r] := false;
        end;
        popEject(eject[r]);
        changed := true;
      end;

      -- Credit returns
      for l : LinkPort do
        if creditReturn[r][l] > 0 then
          credit[r][l] := credit[r][l] + creditReturn[r][l];
          creditReturn[r][l] := 0;
          changed := true;
        end;
      end;

      if markerPending[r] & !flush[r] & input[r][PORT_LOCAL].count < DEPTH then
        markerPending[r] := false;
        requestMarker(r);
        changed := true;
      end;

      if !flush[r] & sent[r][PORT_X] & sent[r][PORT_Y] & sent[r][PORT_LOCAL] then
        completeBarrier(r);
        changed := true;
      end;
    end;
  end;
  normalize();
end;

-- ============================================================================
-- Start
-- ============================================================================
ruleset m : Mode; sink : boolean do
  startstate "reset"
  begin
    mode := m;
    sinkTile := sink;
    host := HOST_RUNNING;
    hostNext := 0;
    routerReset := false;
    runToggled := false;

    for r : Tile do
      step[r]          := 0;
      armed[r]         := true;
      run[r]           := true;
      tileEnable[r]    := !(sink & r = SINK_TILE);
      flush[r]         := false;
      handshake[r]     := HS_IDLE;
      doneSeen[r]      := false;
      markerPending[r] := false;
      for p : Port do
        seen[r][p] := false;
        sent[r][p] := false;
        input[r][p].count := 0;
        undefine input[r][p].entry;
      end;
      for l : LinkPort do
        credit[r][l]       := DEPTH;
        creditReturn[r][l] := 0;
        linkExpect[r][l]   := 0;
      end;
      eject[r].count := 0;
      undefine eject[r].entry;

      reqChannel[r].count := 0;
      undefine reqChannel[r].message;
      doneChannel[r].count := 0;
      undefine doneChannel[r].message;

      tileState[r]       := TILE_IDLE;
      tileStep[r]        := 0;
      tileSeenCurrent[r] := false;
      tileAbandoned[r]   := false;
      tileSpike[r]       := SPIKE_NONE;

      for t : Tile do
        for s : Step do
          owed[r][s][t] := false;
        end;
      end;
    end;
  end;
end;

-- ============================================================================
-- Step handshake, router side
-- ============================================================================
ruleset r : Tile do
  rule "router starts step"
    armed[r] & run[r] & !doneSeen[r] & handshake[r] = HS_IDLE
    & !(fastTile(r) & tileEnable[r])
  ==>
  begin
    armed[r] := false;
    if tileEnable[r] then
      -- First half of the tile's barrier contract
      assert !owedTo(r, stepSub(step[r], 1)) "step_req rose with an event tagged N-1 still owed to the tile";
      send(reqChannel[r], LEVEL_RISE);
      handshake[r] := HS_REQ;
    else
      requestMarker(r);
    end;
    settle();
  end;

  rule "fast tile runs a step"
    armed[r] & run[r] & !doneSeen[r] & handshake[r] = HS_IDLE
    & fastTile(r) & tileEnable[r]
  ==>
  begin
    armed[r] := false;
    assert !owedTo(r, stepSub(step[r], 1)) "step_req rose with an event tagged N-1 still owed to the tile";
    tileStep[r] := stepAdd(tileStep[r], 1);
    tileSeenCurrent[r] := false;
    requestMarker(r);
    settle();
  end;

  rule "router samples step_done"
    doneChannel[r].count > 0
  ==>
  var
    m : Level;
  begin
    m := doneChannel[r].message[0];
    receive(doneChannel[r]);
    if m = LEVEL_RISE then
      if handshake[r] = HS_REQ then
        send(reqChannel[r], LEVEL_FALL);
        requestMarker(r);
        handshake[r] := HS_FALL;
      else
        -- STEP_PROTOCOL, seen only after a router reset
        assert routerReset & r = RESET_ROUTER "step_done rose with no request outstanding";
      end;
      doneSeen[r] := true;
    else
      if handshake[r] = HS_FALL then
        handshake[r] := HS_IDLE;
      else
        assert routerReset & r = RESET_ROUTER "step_done fell while the router waits for it to rise";
      end;
      doneSeen[r] := false;
    end;
    settle();
  end;

  -- Spike port: a spike of the open step goes into the local input, any other
  -- is dropped with ERROR.SPIKE_STEP
  rule "router takes spike"
    tileState[r] = TILE_SPIKE & tileSpike[r] != SPIKE_NONE
    & (input[r][PORT_LOCAL].count < DEPTH
       | !spikeOpen(r) | step[r] != stepSub(tileStep[r], 1))
  ==>
  var
    f : Flit;
  begin
    if spikeOpen(r) & step[r] = stepSub(tileStep[r], 1) then
      f.kind   := FLIT_EVENT;
      f.step   := step[r];
      f.mask   := spikeMask(r, tileSpike[r]);
      f.source := r;
      for o : Port do
        f.pending[o] := false;
        for t : Tile do
          if f.mask[t] & inRegion(r, o, t) then
            f.pending[o] := true;
          end;
        end;
      end;
      for t : Tile do
        if f.mask[t] then
          assert !owed[r][f.step][t] "second event of one source and step";
          owed[r][f.step][t] := true;
        end;
      end;
      push(input[r][PORT_LOCAL], f);
    else
      assert routerReset & r = RESET_ROUTER "spike of the open step dropped";
    end;
    tileSpike[r] := SPIKE_NONE;
    settle();
  end;
end;

-- ============================================================================
-- Tiles
-- ============================================================================
ruleset r : Tile do
  -- The phase of step N runs at once: N increments and the spike of the step,
  -- if any, waits at the spike port
  ruleset s : Spike do
    rule "tile samples step_req"
      reqChannel[r].count > 0 & spikeAllowed(r, s)
    ==>
    var
      m : Level;
    begin
      m := reqChannel[r].message[0];
      receive(reqChannel[r]);
      if m = LEVEL_RISE & tileState[r] = TILE_IDLE then
        tileStep[r] := stepAdd(tileStep[r], 1);
        tileSeenCurrent[r] := false;
        tileSpike[r] := s;
        tileState[r] := TILE_SPIKE;
      elsif m = LEVEL_FALL & tileState[r] = TILE_DONE then
        send(doneChannel[r], LEVEL_FALL);
        tileState[r] := TILE_IDLE;
      elsif m = LEVEL_FALL & tileState[r] = TILE_SPIKE then
        -- The step still completes, and step_done is high for one cycle
        assert routerReset & r = RESET_ROUTER "step_req fell before step_done rose";
        tileAbandoned[r] := true;
      else
        error "step_req changed in a state that does not expect it";
      end;
      settle();
    end;
  end;

  rule "tile raises step_done"
    tileState[r] = TILE_SPIKE & tileSpike[r] = SPIKE_NONE
  ==>
  begin
    send(doneChannel[r], LEVEL_RISE);
    if tileAbandoned[r] then
      send(doneChannel[r], LEVEL_FALL);
      tileAbandoned[r] := false;
      tileState[r] := TILE_IDLE;
    else
      tileState[r] := TILE_DONE;
    end;
    settle();
  end;

  -- Second half of the barrier contract: tag N, or tag N-1 before any event
  -- tagged N
  rule "tile accepts event"
    eject[r].count > 0 & eject[r].entry[0].kind = FLIT_EVENT & tileEnable[r]
  ==>
  var
    e : EjectEntry;
  begin
    e := eject[r].entry[0];
    popEject(eject[r]);
    assert owed[e.source][e.step][r] "event delivered twice";
    owed[e.source][e.step][r] := false;
    if e.step = tileStep[r] then
      tileSeenCurrent[r] := true;
    elsif e.step = stepSub(tileStep[r], 1) then
      assert !tileSeenCurrent[r] "event tagged N-1 after an event tagged N";
    else
      error "event tag outside N-1 and N";
    end;
    settle();
  end;
end;

-- ============================================================================
-- Switch and credits
-- ============================================================================
ruleset r : Tile; o : Port; p : Port do
  rule "switch grants event copy"
    input[r][p].count > 0 & !seen[r][p]
    & input[r][p].entry[0].kind = FLIT_EVENT
    & input[r][p].entry[0].pending[o]
    & outputReady(r, o) & !markerRequest(r, o)
  ==>
  var
    f    : Flit;
    copy : Flit;
    n    : Tile;
    last : boolean;
  begin
    f := input[r][p].entry[0];
    copy := f;
    for t : Tile do
      copy.mask[t] := f.mask[t] & inRegion(r, o, t);
    end;

    if o = PORT_LOCAL then
      eject[r].entry[eject[r].count].kind   := FLIT_EVENT;
      eject[r].entry[eject[r].count].step   := f.step;
      eject[r].entry[eject[r].count].source := f.source;
      eject[r].count := eject[r].count + 1;
    else
      -- Marker order on the link
      assert f.step = linkExpect[r][o] "event of the wrong step on a link";
      n := neighbour(r, o);
      for q : Port do
        copy.pending[q] := false;
        for t : Tile do
          if copy.mask[t] & inRegion(n, q, t) then
            copy.pending[q] := true;
          end;
        end;
        assert !copy.pending[q] | inSubtree(o, q) "copy outside the subtree of its input";
      end;
      credit[r][o] := credit[r][o] - 1;
      push(input[n][o], copy);
    end;

    input[r][p].entry[0].pending[o] := false;
    last := true;
    for q : Port do
      if input[r][p].entry[0].pending[q] then
        last := false;
      end;
    end;
    if last then
      popInput(r, p);
    end;
    settle();
  end;
end;

ruleset r : Tile; l : LinkPort do
  rule "sender takes credit"
    creditReturn[r][l] > 0
  ==>
  begin
    creditReturn[r][l] := creditReturn[r][l] - 1;
    credit[r][l] := credit[r][l] + 1;
    settle();
  end;
end;

-- ============================================================================
-- Host
-- ============================================================================
-- RUN is cleared and set again once per run, so that a barrier that cannot
-- complete leaves the model stuck
rule "host clears RUN in router 0"
  mode = MODE_PLAIN & !sinkTile & !runToggled & run[0] & (host = HOST_RUNNING | host = HOST_RECOVERED)
==>
begin
  run[0] := false;
  settle();
end;

rule "host sets RUN in router 0"
  !run[0] & (host = HOST_RUNNING | host = HOST_RECOVERED)
==>
begin
  run[0] := true;
  runToggled := true;
  settle();
end;

-- The host writes the routers in index order. Clearing RUN, clearing FLUSH
-- and the STEP writes each take one move for the whole mesh, because no
-- traffic moves between those writes.
rule "host clears RUN everywhere"
  mode = MODE_RECOVERY & host = HOST_RUNNING
==>
begin
  for r : Tile do
    run[r] := false;
  end;
  host := HOST_CLEAR_RUN;
  settle();
end;

ruleset r : Tile do
  rule "host sets FLUSH"
    host = HOST_SET_FLUSH & hostNext = r
  ==>
  begin
    flush[r] := true;
    markerPending[r] := false;
    for p : Port do
      seen[r][p] := false;
      sent[r][p] := false;
    end;
    clearEject(r);
    hostNext := hostNext + 1;
    settle();
  end;

  rule "host sets RUN"
    host = HOST_SET_RUN & hostNext = r
  ==>
  begin
    run[r] := true;
    tileEnable[r] := !(sinkTile & r = SINK_TILE);
    hostNext := hostNext + 1;
    settle();
  end;
end;

-- Every router and tile gets the step of router 0. A STEP write to a tile
-- is refused while its step is in progress.
procedure writeStep();
var
  value : Step;
begin
  value := step[0];
  for r : Tile do
    step[r] := value;
    armed[r] := true;
    for l : LinkPort do
      linkExpect[r][l] := value;
    end;
    if tileState[r] = TILE_IDLE then
      tileStep[r] := value;
      tileSeenCurrent[r] := false;
    end;
  end;
end;

rule "host moves to the next recovery step"
  (host = HOST_CLEAR_RUN & forall r : Tile do tileIdle(r) end)
  | (host = HOST_SET_FLUSH & hostNext = NUM_TILES
     & forall r : Tile do routerEmpty(r) end)
  | (host = HOST_SET_RUN & hostNext = NUM_TILES)
==>
begin
  switch host
  case HOST_CLEAR_RUN :
    host := HOST_SET_FLUSH;
  case HOST_SET_FLUSH :
    for r : Tile do
      flush[r] := false;
    end;
    writeStep();
    host := HOST_SET_RUN;
  else
    host := HOST_RECOVERED;
  end;
  hostNext := 0;
  settle();
end;

-- ============================================================================
-- Router reset
-- ============================================================================
-- The pulse is long enough for both ends of every link to see it, so the
-- reset is one atomic event here. The host starts the recovery in the same
-- move by clearing RUN everywhere.
rule "router resets alone"
  mode = MODE_RECOVERY & host = HOST_RUNNING & !routerReset
==>
var
  r : Tile;
  n : Tile;
begin
  r := RESET_ROUTER;
  routerReset := true;

  if handshake[r] = HS_REQ then
    send(reqChannel[r], LEVEL_FALL);
  end;
  step[r]          := 0;
  armed[r]         := true;
  run[r]           := false;
  tileEnable[r]    := false;
  flush[r]         := false;
  handshake[r]     := HS_IDLE;
  markerPending[r] := false;
  for p : Port do
    seen[r][p] := false;
    sent[r][p] := false;
    clearBuffer(r, input[r][p]);
  end;
  clearEject(r);

  for l : LinkPort do
    n := neighbour(r, l);
    credit[r][l]       := DEPTH;
    creditReturn[r][l] := 0;
    linkExpect[r][l]   := 0;
    clearBuffer(n, input[n][l]);
    credit[n][l]       := DEPTH;
    creditReturn[n][l] := 0;
  end;

  for t : Tile do
    run[t] := false;
  end;
  host := HOST_CLEAR_RUN;
  settle();
end;

-- ============================================================================
-- Properties
-- ============================================================================
invariant "credit counter plus occupancy plus returning credits is the depth"
  forall r : Tile do forall l : LinkPort do
    credit[r][l] + input[neighbour(r, l)][l].count + creditReturn[r][l] = DEPTH
  end end;

invariant "a router is at most one step ahead of another"
  host != HOST_RUNNING | routerReset
  | forall a : Tile do forall b : Tile do
      step[a] = step[b] | step[a] = stepAdd(step[b], 1) | step[b] = stepAdd(step[a], 1)
    end end;

-- With every message delivered and every tile idle, the routers must have
-- reached one barrier. Together with the stuck-state check this shows that
-- the mesh always reaches the next barrier.
invariant "a quiet mesh is at one step"
  (host != HOST_RUNNING & host != HOST_RECOVERED) | !meshQuiet()
  | forall a : Tile do forall b : Tile do step[a] = step[b] end end;

-- ============================================================================
-- Cover points
-- ============================================================================
cover "head granted on some outputs and waiting for others"
  exists r : Tile do exists p : Port do
    input[r][p].count > 0 & input[r][p].entry[0].kind = FLIT_EVENT
    & (exists o : Port do input[r][p].entry[0].pending[o] end)
    & (exists o : Port do
         !input[r][p].entry[0].pending[o]
         & (exists t : Tile do input[r][p].entry[0].mask[t] & inRegion(r, o, t) end)
       end)
  end end;

cover "neighbour one step ahead"
  exists a : Tile do exists b : Tile do step[a] = stepAdd(step[b], 1) end end;

cover "held input with an event of the next step behind the marker"
  exists r : Tile do exists p : Port do
    seen[r][p] & input[r][p].count > 0 & input[r][p].entry[0].kind = FLIT_EVENT
  end end;

cover "RUN clear with the barrier in progress"
  !run[0] & !armed[0] & host = HOST_RUNNING;

cover "event tagged N-1 accepted after the tile finished step N-1"
  exists r : Tile do
    tileState[r] = TILE_IDLE & eject[r].count > 0
    & eject[r].entry[0].kind = FLIT_EVENT
    & eject[r].entry[0].step = stepSub(tileStep[r], 1)
  end;

cover "recovery completed after a router reset"
  routerReset & host = HOST_RECOVERED;
