-- ============================================================================
-- step_protocol.m : step handshake, tag window and epoch drain
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  NUM_SLOTS     : 16;
  INGRESS_DEPTH : 1;
  BANK_DEPTH    : 2;
  LIST_MAX      : 2;
  COUNT_MAX     : 8;

-- ============================================================================
-- Types
-- ============================================================================
type
  -- Step numbers are held relative to N, so N itself is always 0
  Step       : 0..NUM_SLOTS-1;
  Epoch      : 0..1;
  DueOffset  : 0..NUM_SLOTS+1;
  Count      : 0..COUNT_MAX;
  ListIndex  : 0..LIST_MAX;
  TagOffset  : 0..2;

  -- Lists: none, one delay-16 entry, two delay-1 entries
  Axon : enum { AXON_NONE, AXON_FAR, AXON_PAIR };

  Source : enum { SOURCE_SLOW, SOURCE_FAST };

  ReqMessage  : enum { REQ_RISE, REQ_FALL };
  DoneMessage : enum { DONE_RISE, DONE_FALL };

  ControllerState : enum {
    CTRL_IDLE,
    CTRL_WAIT,
    CTRL_HIGH,
    CTRL_RETURN,
    CTRL_EARLY
  };

  TileState : enum {
    TILE_IDLE,
    TILE_DRAIN,
    TILE_PHASE,
    TILE_EGRESS,
    TILE_DONE
  };

  -- Event on its way to the port, ahead when tagged above the barrier step
  Event : record
    axon  : Axon;
    tag   : Step;
    ahead : boolean;
  end;

  Accepted : record
    axon  : Axon;
    tag   : Step;
    epoch : Epoch;
  end;

  -- Contribution as the fetch encodes it, plus its due step relative to N
  Contribution : record
    slot  : Step;
    wrap  : boolean;
    epoch : Epoch;
    due   : DueOffset;
  end;

  ReqChannel : record
    count   : 0..2;
    message : array [0..1] of ReqMessage;
  end;

  DoneChannel : record
    count   : 0..2;
    message : array [0..1] of DoneMessage;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  -- Barrier controller
  controller  : ControllerState;
  barrierStep : Step;
  reqChannel  : ReqChannel;
  doneChannel : DoneChannel;

  -- Event sources
  slowLagging : boolean;
  sourceEvent : array [Source] of Event;

  -- Tile sequencer
  tile            : TileState;
  parity          : Epoch;
  drained         : boolean;
  seenCurrent     : boolean;
  cleared         : boolean;
  inflight        : array [Epoch] of Count;
  aheadSinceChange: boolean;

  -- Ingress queue
  ingressCount : 0..INGRESS_DEPTH;
  ingress      : array [0..INGRESS_DEPTH-1] of Accepted;

  -- Fetch, one list at a time
  fetchValid : boolean;
  fetchEvent : Accepted;
  fetchNext  : ListIndex;

  -- Bank queue and the ring
  bankCount  : 0..BANK_DEPTH;
  bank       : array [0..BANK_DEPTH-1] of Contribution;
  stageHolds : boolean;

  -- Egress
  spikePending : boolean;
  spikeStep    : Step;

-- ============================================================================
-- Helpers
-- ============================================================================
function stepAdd(a : Step; b : 0..NUM_SLOTS+1) : Step;
begin
  return (a + b) % NUM_SLOTS;
end;

function stepSub(a : Step; b : Step) : Step;
begin
  return (a + NUM_SLOTS - b) % NUM_SLOTS;
end;

function listLength(a : Axon) : ListIndex;
begin
  switch a
  case AXON_NONE : return 0;
  case AXON_FAR  : return 1;
  else return 2;
  end;
end;

function entryDelay(a : Axon) : DueOffset;
begin
  if a = AXON_FAR then
    return 16;
  end;
  return 1;
end;

-- Step at which the ring next reads slot s, relative to N
function slotReadOffset(s : Step) : DueOffset;
var
  r : Step;
begin
  r := s;
  if r = 0 & cleared then
    return NUM_SLOTS;
  end;
  return r;
end;

procedure sendReq(m : ReqMessage);
begin
  assert reqChannel.count < 2 "step_req channel overflow";
  reqChannel.message[reqChannel.count] := m;
  reqChannel.count := reqChannel.count + 1;
end;

procedure sendDone(m : DoneMessage);
begin
  assert doneChannel.count < 2 "step_done channel overflow";
  doneChannel.message[doneChannel.count] := m;
  doneChannel.count := doneChannel.count + 1;
end;

procedure popReq();
begin
  if reqChannel.count = 2 then
    reqChannel.message[0] := reqChannel.message[1];
  else
    undefine reqChannel.message[0];
  end;
  undefine reqChannel.message[1];
  reqChannel.count := reqChannel.count - 1;
end;

procedure popDone();
begin
  if doneChannel.count = 2 then
    doneChannel.message[0] := doneChannel.message[1];
  else
    undefine doneChannel.message[0];
  end;
  undefine doneChannel.message[1];
  doneChannel.count := doneChannel.count - 1;
end;

procedure popBank(k : 1..2);
begin
  for i := 0 to BANK_DEPTH - 1 do
    if i + k < bankCount then
      bank[i] := bank[i + k];
    else
      undefine bank[i];
    end;
  end;
  bankCount := bankCount - k;
end;

procedure retire(e : Epoch; k : 1..2);
begin
  assert inflight[e] >= k "in-flight counter underflow at retirement";
  inflight[e] := inflight[e] - k;
end;

-- Number of contributions of epoch e that are accepted and not yet written
function pendingOfEpoch(e : Epoch) : Count;
var
  n : Count;
begin
  n := 0;
  for i := 0 to INGRESS_DEPTH - 1 do
    if i < ingressCount then
      if ingress[i].epoch = e then
        n := n + 1;
      end;
    end;
  end;
  if fetchValid then
    if fetchEvent.epoch = e then
      n := n + listLength(fetchEvent.axon) - fetchNext;
    end;
  end;
  for i := 0 to BANK_DEPTH - 1 do
    if i < bankCount then
      if bank[i].epoch = e then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Accepted event or contribution tagged N-1 anywhere between port and ring
function olderTagPending() : boolean;
var
  previous : Step;
begin
  previous := NUM_SLOTS - 1;
  for i := 0 to INGRESS_DEPTH - 1 do
    if i < ingressCount then
      if ingress[i].tag = previous then
        return true;
      end;
    end;
  end;
  if fetchValid then
    if fetchEvent.tag = previous & fetchNext < listLength(fetchEvent.axon) then
      return true;
    end;
  end;
  for i := 0 to BANK_DEPTH - 1 do
    if i < bankCount then
      if bank[i].due = 0 | bank[i].epoch != parity then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Ring write of a contribution group, with the stage-or-slot rule
procedure writeRing(c : Contribution; k : 1..2);
begin
  assert c.slot = c.due % NUM_SLOTS "contribution not in slot of its due step";
  if c.wrap & c.epoch = parity & !cleared then
    assert c.due = NUM_SLOTS "stage written with charge not due at N+16";
    stageHolds := true;
  else
    assert slotReadOffset(c.slot) = c.due "slot next read at a step other than the due step";
  end;
  retire(c.epoch, k);
end;

-- N increments: every stored step number moves down by one
procedure renumber();
begin
  barrierStep := stepSub(barrierStep, 1);
  for s : Source do
    if !isundefined(sourceEvent[s].tag) then
      sourceEvent[s].tag := stepSub(sourceEvent[s].tag, 1);
    end;
  end;
  for i := 0 to INGRESS_DEPTH - 1 do
    if i < ingressCount then
      ingress[i].tag := stepSub(ingress[i].tag, 1);
    end;
  end;
  if fetchValid then
    fetchEvent.tag := stepSub(fetchEvent.tag, 1);
  end;
  if spikePending then
    spikeStep := stepSub(spikeStep, 1);
  end;
  for i := 0 to BANK_DEPTH - 1 do
    if i < bankCount then
      assert bank[i].due > 0 "contribution still in flight after its due step";
      bank[i].due  := bank[i].due - 1;
      bank[i].slot := stepSub(bank[i].slot, 1);
    end;
  end;
end;

-- ============================================================================
-- Start
-- ============================================================================
startstate "reset"
begin
  controller  := CTRL_IDLE;
  barrierStep := NUM_SLOTS - 1;
  reqChannel.count := 0;
  undefine reqChannel.message;
  doneChannel.count := 0;
  undefine doneChannel.message;

  slowLagging := false;
  undefine sourceEvent;

  tile             := TILE_IDLE;
  parity           := 0;
  drained          := false;
  seenCurrent      := false;
  cleared          := false;
  inflight[0]      := 0;
  inflight[1]      := 0;
  aheadSinceChange := false;

  ingressCount := 0;
  undefine ingress;
  fetchValid := false;
  undefine fetchEvent;
  undefine fetchNext;
  bankCount := 0;
  undefine bank;
  stageHolds := false;

  spikePending := false;
  undefine spikeStep;
end;

-- ============================================================================
-- Barrier controller
-- ============================================================================
-- Every event tagged with the barrier step must have reached the ingress
function contractHolds() : boolean;
begin
  for s : Source do
    if !isundefined(sourceEvent[s].tag) then
      if sourceEvent[s].tag = barrierStep then
        return false;
      end;
    end;
  end;
  return true;
end;

rule "controller raises step_req"
  controller = CTRL_IDLE & contractHolds()
==>
begin
  barrierStep := stepAdd(barrierStep, 1);
  slowLagging := true;
  sendReq(REQ_RISE);
  controller := CTRL_WAIT;
end;

rule "controller drops step_req"
  controller = CTRL_HIGH
==>
begin
  sendReq(REQ_FALL);
  controller := CTRL_RETURN;
end;

-- Error case: step_req raised again while step_done is still high
rule "controller raises step_req early"
  controller = CTRL_RETURN & contractHolds()
==>
begin
  barrierStep := stepAdd(barrierStep, 1);
  slowLagging := true;
  sendReq(REQ_RISE);
  controller := CTRL_EARLY;
end;

rule "controller receives step_done"
  doneChannel.count > 0
==>
var
  m : DoneMessage;
begin
  m := doneChannel.message[0];
  popDone();
  switch controller
  case CTRL_WAIT :
    if m = DONE_RISE then
      assert barrierStep = NUM_SLOTS - 1 "step_done before the step completed";
      controller := CTRL_HIGH;
    else
      error "step_done fell while the controller waits for it to rise";
    end;
  case CTRL_RETURN :
    if m = DONE_FALL then
      controller := CTRL_IDLE;
    else
      error "step_done rose while the controller waits for it to fall";
    end;
  case CTRL_EARLY :
    if m = DONE_FALL then
      controller := CTRL_WAIT;
    else
      error "step_done rose before the previous handshake returned";
    end;
  else
    error "step_done changed while the controller expects nothing";
  end;
end;

-- ============================================================================
-- Event sources
-- ============================================================================
rule "slow source sees step_req"
  slowLagging
==>
begin
  slowLagging := false;
end;

-- A source emits view-1, view or view+1, as far as the barrier contract allows
function sourceTag(s : Source; offset : TagOffset) : Step;
var
  view : Step;
begin
  view := barrierStep;
  if s = SOURCE_SLOW & slowLagging then
    view := stepSub(barrierStep, 1);
  end;
  return stepSub(stepAdd(view, offset), 1);
end;

function contractAllows(tag : Step) : boolean;
begin
  return tag = barrierStep | tag = stepAdd(barrierStep, 1);
end;

ruleset s : Source; offset : TagOffset; a : Axon do
  rule "source emits event"
    isundefined(sourceEvent[s].tag) & contractAllows(sourceTag(s, offset))
  ==>
  begin
    sourceEvent[s].axon  := a;
    sourceEvent[s].tag   := sourceTag(s, offset);
    sourceEvent[s].ahead := sourceTag(s, offset) != barrierStep;
  end;
end;

-- ============================================================================
-- Ingress port and tag window
-- ============================================================================
ruleset s : Source do
  rule "ingress port takes event"
    !isundefined(sourceEvent[s].tag) & ingressCount < INGRESS_DEPTH
  ==>
  var
    e      : Event;
    offset : Step;
  begin
    e := sourceEvent[s];
    undefine sourceEvent[s];
    offset := e.tag;

    if offset = 0 then
      ingress[ingressCount].axon  := e.axon;
      ingress[ingressCount].tag   := e.tag;
      ingress[ingressCount].epoch := parity;
      ingressCount := ingressCount + 1;
      inflight[parity] := inflight[parity] + 1;
      seenCurrent := true;
      if e.ahead then
        aheadSinceChange := true;
      end;
    elsif offset = NUM_SLOTS - 1 & !drained & !seenCurrent then
      ingress[ingressCount].axon  := e.axon;
      ingress[ingressCount].tag   := e.tag;
      ingress[ingressCount].epoch := 1 - parity;
      ingressCount := ingressCount + 1;
      inflight[1 - parity] := inflight[1 - parity] + 1;
    else
      -- Late or out of window: dropped and counted. An event tagged above the
      -- barrier closes the window for tag N-1, so only then may a compliant
      -- event be late.
      assert e.ahead | aheadSinceChange "event within the barrier contract dropped";
    end;
  end;
end;

-- ============================================================================
-- Axon lookup and synapse fetch
-- ============================================================================
rule "axon lookup"
  ingressCount > 0 & !fetchValid
==>
var
  e : Accepted;
begin
  e := ingress[0];
  for i := 0 to INGRESS_DEPTH - 1 do
    if i + 1 < ingressCount then
      ingress[i] := ingress[i + 1];
    else
      undefine ingress[i];
    end;
  end;
  ingressCount := ingressCount - 1;

  -- Replace the event by its list length
  assert inflight[e.epoch] >= 1 "in-flight counter underflow at lookup";
  inflight[e.epoch] := inflight[e.epoch] - 1 + listLength(e.axon);

  if listLength(e.axon) > 0 then
    fetchValid := true;
    fetchEvent := e;
    fetchNext  := 0;
  end;
end;

rule "fetch dispatches contribution"
  fetchValid & bankCount < BANK_DEPTH
==>
var
  c      : Contribution;
  d      : DueOffset;
  offset : Step;
begin
  d := entryDelay(fetchEvent.axon);
  offset := fetchEvent.tag;
  assert offset = 0 | offset = NUM_SLOTS - 1 "fetch holds a tag outside the window";

  c.slot  := stepAdd(fetchEvent.tag, d);
  c.wrap  := d = NUM_SLOTS;
  c.epoch := fetchEvent.epoch;
  if offset = 0 then
    c.due := d;
  else
    c.due := d - 1;
  end;
  bank[bankCount] := c;
  bankCount := bankCount + 1;

  fetchNext := fetchNext + 1;
  if fetchNext = listLength(fetchEvent.axon) then
    fetchValid := false;
    undefine fetchEvent;
    undefine fetchNext;
  end;
end;

-- ============================================================================
-- Ring write and retirement
-- ============================================================================
rule "bank writes one contribution"
  bankCount > 0
==>
begin
  writeRing(bank[0], 1);
  popBank(1);
end;

-- Combining needs the same slot and epoch, hence the same due step
rule "bank writes combined pair"
  bankCount > 1
  & bank[0].slot = bank[1].slot
  & bank[0].epoch = bank[1].epoch
==>
begin
  assert bank[0].due = bank[1].due "combined contributions differ in due step";
  writeRing(bank[0], 2);
  popBank(2);
end;

-- ============================================================================
-- Tile sequencer
-- ============================================================================
rule "tile receives step_req"
  reqChannel.count > 0
==>
var
  m : ReqMessage;
begin
  m := reqChannel.message[0];
  popReq();
  if tile = TILE_IDLE & m = REQ_RISE then
    tile := TILE_DRAIN;
  elsif tile = TILE_DONE & m = REQ_FALL then
    sendDone(DONE_FALL);
    tile := TILE_IDLE;
  else
    error "step_req changed in a state that does not expect it";
  end;
end;

rule "drain completes"
  tile = TILE_DRAIN & inflight[1 - parity] = 0
==>
begin
  drained := true;
  tile := TILE_PHASE;
end;

-- The one modelled word: read slot N mod 16 and fold the stage into it
rule "phase clears slot word"
  tile = TILE_PHASE & !cleared
==>
begin
  assert !olderTagPending() "slot read before its contributions drained";
  cleared := true;
  stageHolds := false;
end;

ruleset fired : boolean do
  rule "phase ends and N increments"
    tile = TILE_PHASE & cleared
  ==>
  begin
    assert !stageHolds "stage not empty when N increments";
    spikePending := fired;
    if fired then
      spikeStep := 0;
    end;
    renumber();
    parity := 1 - parity;
    drained := false;
    seenCurrent := false;
    cleared := false;
    aheadSinceChange := false;
    tile := TILE_EGRESS;
  end;
end;

rule "mesh takes spike"
  spikePending
==>
begin
  assert spikeStep = NUM_SLOTS - 1 "spike carries the wrong step";
  spikePending := false;
  undefine spikeStep;
end;

rule "egress empty, step_done rises"
  tile = TILE_EGRESS & !spikePending
==>
begin
  sendDone(DONE_RISE);
  tile := TILE_DONE;
end;

-- ============================================================================
-- Properties
-- ============================================================================
invariant "in-flight counters match the contributions in flight"
  forall e : Epoch do inflight[e] = pendingOfEpoch(e) end;

invariant "at most one step is between request and completion"
  barrierStep = 0 | barrierStep = NUM_SLOTS - 1;

-- From every state the controller can again see step_done high, so the
-- current step completes and the barrier can raise the next one
liveness "steps keep completing"
  controller = CTRL_HIGH;

-- ============================================================================
-- Cover points
-- ============================================================================
cover "step_req raised again before step_done fell"
  controller = CTRL_EARLY & doneChannel.count = 0;

cover "drain waits for an older-epoch contribution"
  tile = TILE_DRAIN & inflight[1 - parity] > 0 & bankCount > 0;

cover "combinable pair at the bank queue head"
  bankCount > 1 & bank[0].slot = bank[1].slot & bank[0].epoch = bank[1].epoch;

cover "delay-16 charge waiting in the stage"
  stageHolds & tile = TILE_PHASE;

cover "tag N-1 at the port after the window closed"
  exists s : Source do
    !isundefined(sourceEvent[s].tag) & sourceEvent[s].tag = NUM_SLOTS - 1
    & (drained | seenCurrent)
  end;

cover "tag N+1 at the port"
  exists s : Source do
    !isundefined(sourceEvent[s].tag) & sourceEvent[s].tag = 1
  end;
