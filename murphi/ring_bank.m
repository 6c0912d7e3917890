-- ============================================================================
-- ring_bank.m : one ring bank pipeline, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  NUM_SLOTS   : 16;
  STAGE       : 16;
  NUM_WORDS   : 2;
  NUM_LANES   : 2;
  CHARGE_MIN  : -2;
  CHARGE_MAX  : 2;
  QUEUE_DEPTH : 3;
  COMBINE_MAX : 2;
  BUDGET      : 3;
  STEPS       : 1;
  LAST        : 6;

-- ============================================================================
-- Types
-- ============================================================================
type
  Slot     : 0..NUM_SLOTS-1;
  Macro    : 0..NUM_SLOTS;
  Word     : 0..NUM_WORDS-1;
  Lane     : 0..NUM_LANES-1;

  -- Stimulus neurons: both lanes of word 0, lane 0 of word 1
  Neuron   : 0..2;

  Pointer  : 0..NUM_WORDS;
  StepNum  : 0..STEPS;
  Epoch    : 0..1;
  Charge   : CHARGE_MIN..CHARGE_MAX;
  Weight   : -2..1;
  Sum      : -4..2;
  Applied  : 0..BUDGET;
  Members  : 1..COMBINE_MAX;
  Position : 1..LAST;

  -- Contribution kinds relative to N: tag N-1 delay 1, tag N delay 16
  Kind : enum { KIND_DUE_NOW, KIND_WRAP };

  -- Stimulus per cycle: nothing, one contribution, or two to one neuron
  Choice : record
    count  : 0..2;
    word   : Word;
    lane   : Lane;
    kind   : array [0..1] of Kind;
    weight : array [0..1] of Weight;
  end;

  -- Charge and, as a check only, the number of contributions applied
  Cell : record
    charge  : Charge;
    applied : Applied;
  end;

  WordData : array [Lane] of Cell;

  Entry : record
    slot   : Slot;
    wrap   : boolean;
    epoch  : Epoch;
    word   : Word;
    lane   : Lane;
    weight : Weight;
  end;

  -- Accumulate: one clamp triple on one lane of one word
  AccOp : record
    valid   : boolean;
    macro   : Macro;
    word    : Word;
    lane    : Lane;
    sum     : Sum;
    low     : Charge;
    high    : Charge;
    members : Members;
    data    : WordData;
    result  : WordData;
  end;

  -- Clear: slot word out to the lane, stage word into the slot
  ClearOp : record
    valid     : boolean;
    slot      : Slot;
    word      : Word;
    slotData  : WordData;
    stageData : WordData;
    moved     : WordData;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  -- Macros: slots 0 to 15 and the wrap stage
  ring : array [Macro] of array [Word] of WordData;

  -- Abstract ring: charge due at the step of each slot in N to N+15, and
  -- the charge due at N+16 apart
  abstract     : array [Slot] of array [Word] of WordData;
  abstractWrap : array [Word] of WordData;

  -- Sequencer view
  stepNumber   : StepNum;
  clearPointer : Pointer;

  -- Router queue
  queueCount : 0..QUEUE_DEPTH;
  queue      : array [0..QUEUE_DEPTH-1] of Entry;
  dispatched : 0..BUDGET;

  -- Pipelines by age: 1 macro read, 2 read data, 3 modify, 4 macro write,
  -- 5 and 6 written one and two cycles ago
  accs   : array [Position] of AccOp;
  clears : array [Position] of ClearOp;

-- ============================================================================
-- Helpers
-- ============================================================================
function clamp(x : -8..8; low : Charge; high : Charge) : Charge;
begin
  if x < low then
    return low;
  elsif x > high then
    return high;
  end;
  return x;
end;

function saturate(c : Cell; w : Weight) : Cell;
var
  r : Cell;
begin
  r.charge  := clamp(c.charge + w, CHARGE_MIN, CHARGE_MAX);
  r.applied := c.applied + 1;
  return r;
end;

function currentSlot() : Slot;
begin
  return stepNumber % NUM_SLOTS;
end;

function currentEpoch() : Epoch;
begin
  return stepNumber % 2;
end;

function entryFor(k : Kind; w : Word; l : Lane; weight : Weight) : Entry;
var
  e : Entry;
begin
  e.word   := w;
  e.lane   := l;
  e.weight := weight;
  switch k
  case KIND_DUE_NOW :
    e.slot  := currentSlot();
    e.wrap  := false;
    e.epoch := 1 - currentEpoch();
  else
    e.slot  := currentSlot();
    e.wrap  := true;
    e.epoch := currentEpoch();
  end;
  return e;
end;

function sameGroup(a : Entry; b : Entry) : boolean;
begin
  return a.slot = b.slot & a.epoch = b.epoch & a.word = b.word & a.lane = b.lane;
end;

function zeroWord() : WordData;
var
  d : WordData;
begin
  for l : Lane do
    d[l].charge  := 0;
    d[l].applied := 0;
  end;
  return d;
end;

-- Contribution of the older epoch still queued or not yet written
function olderEpochPending() : boolean;
begin
  for i := 0 to QUEUE_DEPTH - 1 do
    if i < queueCount then
      if queue[i].epoch != currentEpoch() then
        return true;
      end;
    end;
  end;
  for p := 1 to 3 do
    if accs[p].valid then
      if accs[p].macro = currentSlot() then
        return true;
      end;
    end;
  end;
  return false;
end;

function clearInFlight() : boolean;
begin
  for p := 1 to 4 do
    if clears[p].valid then
      return true;
    end;
  end;
  return false;
end;

function quiescent() : boolean;
begin
  if queueCount > 0 | clearInFlight() then
    return false;
  end;
  for p := 1 to 4 do
    if accs[p].valid then
      return false;
    end;
  end;
  return true;
end;

function stimulusValid(count : 0..2; k0 : Kind; k1 : Kind; advance : boolean) : boolean;
var
  started : boolean;
begin
  if count > 0 & dispatched + count > BUDGET then
    return false;
  end;
  if count > 0 & queueCount + count > QUEUE_DEPTH then
    return false;
  end;

  -- Tag N-1 is drained before the phase begins and late after that
  started := clearPointer > 0 | (advance & stepNumber < STEPS);
  if count > 0 & k0 = KIND_DUE_NOW & started then
    return false;
  end;
  if count > 1 & k1 = KIND_DUE_NOW & started then
    return false;
  end;
  return true;
end;

-- ============================================================================
-- Forwarding
-- ============================================================================
-- Word that the reader at position 3 must use: the newest write to the same
-- macro and word by positions 4, 5 and 6, else the macro read data. A Clear
-- forwards as a writer of the slot word only.
function forward(m : Macro; w : Word; readData : WordData) : WordData;
begin
  for p := 4 to LAST do
    if accs[p].valid then
      if accs[p].macro = m & accs[p].word = w then
        return accs[p].result;
      end;
    end;
    if clears[p].valid then
      if clears[p].slot = m & clears[p].word = w then
        return clears[p].moved;
      end;
    end;
  end;
  return readData;
end;

function forwardHit(m : Macro; w : Word) : boolean;
begin
  for p := 4 to LAST do
    if accs[p].valid then
      if accs[p].macro = m & accs[p].word = w then
        return true;
      end;
    end;
    if clears[p].valid then
      if clears[p].slot = m & clears[p].word = w then
        return true;
      end;
    end;
  end;
  return false;
end;

-- ============================================================================
-- Pipeline stages
-- ============================================================================
procedure macroReads();
begin
  if accs[1].valid & clears[1].valid then
    assert accs[1].macro != clears[1].slot & accs[1].macro != STAGE
      "two reads of one macro in one cycle";
  end;
  if accs[1].valid then
    accs[1].data := ring[accs[1].macro][accs[1].word];
  end;
  if clears[1].valid then
    clears[1].slotData  := ring[clears[1].slot][clears[1].word];
    clears[1].stageData := ring[STAGE][clears[1].word];
  end;
end;

procedure modify();
var
  old    : WordData;
  handed : WordData;
begin
  if accs[3].valid then
    old := forward(accs[3].macro, accs[3].word, accs[3].data);
    accs[3].result := old;
    accs[3].result[accs[3].lane].charge :=
      clamp(old[accs[3].lane].charge + accs[3].sum, accs[3].low, accs[3].high);
    accs[3].result[accs[3].lane].applied :=
      old[accs[3].lane].applied + accs[3].members;
    undefine accs[3].data;
  end;

  if clears[3].valid then
    assert !forwardHit(clears[3].slot, clears[3].word)
      "Clear found a write to its slot word still in flight";
    handed := clears[3].slotData;
    clears[3].moved := forward(STAGE, clears[3].word, clears[3].stageData);

    -- The lane must receive exactly the charge due at step N
    for l : Lane do
      assert handed[l].charge = abstract[clears[3].slot][clears[3].word][l].charge
        & handed[l].applied = abstract[clears[3].slot][clears[3].word][l].applied
        "Clear handed the lane a charge other than the one due at step N";
    end;
    undefine clears[3].slotData;
    undefine clears[3].stageData;
  end;
end;

procedure macroWrites();
begin
  if accs[4].valid & clears[4].valid then
    assert accs[4].macro != clears[4].slot & accs[4].macro != STAGE
      "two writes to one macro in one cycle";
  end;
  if accs[4].valid then
    ring[accs[4].macro][accs[4].word] := accs[4].result;
  end;
  if clears[4].valid then
    ring[clears[4].slot][clears[4].word] := clears[4].moved;
    ring[STAGE][clears[4].word] := zeroWord();
  end;
end;

procedure shift();
begin
  for p := LAST to 2 by -1 do
    accs[p]   := accs[p - 1];
    clears[p] := clears[p - 1];
  end;
  accs[1].valid := false;
  clears[1].valid := false;
  undefine accs[1].macro;
  undefine accs[1].word;
  undefine accs[1].lane;
  undefine accs[1].sum;
  undefine accs[1].low;
  undefine accs[1].high;
  undefine accs[1].members;
  undefine accs[1].data;
  undefine accs[1].result;
  undefine clears[1].slot;
  undefine clears[1].word;
  undefine clears[1].slotData;
  undefine clears[1].stageData;
  undefine clears[1].moved;

  -- Only the written word is kept for forwarding after the modify
  if accs[4].valid then
    undefine accs[4].lane;
    undefine accs[4].sum;
    undefine accs[4].low;
    undefine accs[4].high;
    undefine accs[4].members;
  end;
end;

-- ============================================================================
-- Issue
-- ============================================================================
-- Target of a queue entry: the stage for early delay-16 charge, else its slot
function target(e : Entry) : Macro;
begin
  if e.wrap & e.epoch = currentEpoch() & clearPointer <= e.word then
    return STAGE;
  end;
  return e.slot;
end;

procedure popQueue(k : Members);
begin
  for i := 0 to QUEUE_DEPTH - 1 do
    if i + k < queueCount then
      queue[i] := queue[i + k];
    else
      undefine queue[i];
    end;
  end;
  queueCount := queueCount - k;
end;

procedure issueAccumulate(clearIssued : boolean);
var
  head    : Entry;
  m       : Macro;
  members : Members;
  sum     : Sum;
  low     : Charge;
  high    : Charge;
begin
  if queueCount = 0 then
    return;
  end;
  head := queue[0];
  m := target(head);

  -- Same cycle and macro as a Clear: the accumulate waits one cycle
  if clearIssued & (m = STAGE | m = currentSlot()) then
    return;
  end;

  -- Clamp triple of the group, built ahead of the read
  sum := head.weight;
  low := CHARGE_MIN;
  high := CHARGE_MAX;
  members := 1;
  if queueCount > 1 then
    if sameGroup(head, queue[1]) then
      sum  := sum + queue[1].weight;
      low  := clamp(low + queue[1].weight, CHARGE_MIN, CHARGE_MAX);
      high := clamp(high + queue[1].weight, CHARGE_MIN, CHARGE_MAX);
      members := 2;
    end;
  end;

  accs[1].valid   := true;
  accs[1].macro   := m;
  accs[1].word    := head.word;
  accs[1].lane    := head.lane;
  accs[1].sum     := sum;
  accs[1].low     := low;
  accs[1].high    := high;
  accs[1].members := members;
  popQueue(members);
end;

-- ============================================================================
-- Dispatch into the router queue and the abstract ring
-- ============================================================================
procedure dispatch(c : Choice);
var
  e : Entry;
begin
  for i := 0 to 1 do
    if i < c.count then
      e := entryFor(c.kind[i], c.word, c.lane, c.weight[i]);
      queue[queueCount] := e;
      queueCount := queueCount + 1;
      dispatched := dispatched + 1;
      switch c.kind[i]
      case KIND_WRAP :
        abstractWrap[c.word][c.lane] := saturate(abstractWrap[c.word][c.lane], c.weight[i]);
      else
        abstract[e.slot][c.word][c.lane] := saturate(abstract[e.slot][c.word][c.lane], c.weight[i]);
      end;
    end;
  end;
end;

-- ============================================================================
-- Start: ring swept to zero
-- ============================================================================
startstate "after sweep"
begin
  for m : Macro do
    for w : Word do
      ring[m][w] := zeroWord();
    end;
  end;
  for s : Slot do
    for w : Word do
      abstract[s][w] := zeroWord();
    end;
  end;
  for w : Word do
    abstractWrap[w] := zeroWord();
  end;

  stepNumber   := 0;
  clearPointer := 0;
  queueCount   := 0;
  undefine queue;
  dispatched   := 0;

  undefine accs;
  undefine clears;
  for p : Position do
    accs[p].valid := false;
    clears[p].valid := false;
  end;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================
-- advance: the phase issues its next Clear, or, with every word cleared and
-- written, N increments
ruleset count : 0..2; n : Neuron; k0 : Kind; k1 : Kind;
        w0 : 0..1; w1 : 0..1; advance : boolean do
  rule "clock"
    (count = 0 -> (n = 0 & k0 = KIND_DUE_NOW & w0 = 0))
    & (count < 2 -> (k1 = KIND_DUE_NOW & w1 = 0))
    & stimulusValid(count, k0, k1, advance)
    & (advance ->
        (clearPointer < NUM_WORDS & stepNumber < STEPS
          & (clearPointer > 0 | !olderEpochPending()))
        | (clearPointer = NUM_WORDS & !clearInFlight()))
  ==>
  var
    c           : Choice;
    clearIssued : boolean;
  begin
    c.count     := count;
    c.word      := n / NUM_LANES;
    c.lane      := n % NUM_LANES;
    c.kind[0]   := k0;
    c.kind[1]   := k1;
    c.weight[0] := (w0 = 0) ? 1 : -2;
    c.weight[1] := (w1 = 0) ? 1 : -2;

    macroReads();
    modify();
    macroWrites();
    shift();

    -- Phase: Clear issue or N increment
    clearIssued := false;
    if advance & clearPointer < NUM_WORDS then
      clears[1].valid := true;
      clears[1].slot  := currentSlot();
      clears[1].word  := clearPointer;
      clearPointer    := clearPointer + 1;
      clearIssued     := true;
    elsif advance then
      for x : Word do
        for y : Lane do
          assert ring[STAGE][x][y].charge = 0 & ring[STAGE][x][y].applied = 0
            "stage not zero when N increments";
        end;
      end;
      abstract[currentSlot()] := abstractWrap;
      for x : Word do
        abstractWrap[x] := zeroWord();
      end;
      stepNumber := stepNumber + 1;
      clearPointer := 0;
    end;

    issueAccumulate(clearIssued);
    dispatch(c);
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================
-- With nothing in flight every slot and the stage hold the abstract charge
invariant "ring equals the abstract ring when idle"
  quiescent() ->
  forall s : Slot do forall w : Word do forall l : Lane do
    (s != stepNumber % NUM_SLOTS
      -> ring[s][w][l].charge = abstract[s][w][l].charge
         & ring[s][w][l].applied = abstract[s][w][l].applied)
    & (s = stepNumber % NUM_SLOTS & clearPointer <= w
      -> ring[s][w][l].charge = abstract[s][w][l].charge
         & ring[s][w][l].applied = abstract[s][w][l].applied
         & ring[STAGE][w][l].charge = abstractWrap[w][l].charge
         & ring[STAGE][w][l].applied = abstractWrap[w][l].applied)
    & (s = stepNumber % NUM_SLOTS & clearPointer > w
      -> ring[s][w][l].charge = abstractWrap[w][l].charge
         & ring[s][w][l].applied = abstractWrap[w][l].applied
         & ring[STAGE][w][l].charge = 0
         & ring[STAGE][w][l].applied = 0)
  end end end;

-- From every state the bank can write everything dispatched and finish
-- its phases
liveness "no deadlock"
  quiescent() & stepNumber = STEPS;

-- ============================================================================
-- Cover points
-- ============================================================================
cover "two contributions combined"
  accs[1].valid & accs[1].members = 2;

cover "modify forwards from position 4"
  accs[3].valid & accs[4].valid & accs[4].macro = accs[3].macro & accs[4].word = accs[3].word;

cover "modify forwards from position 5"
  accs[3].valid & accs[5].valid & accs[5].macro = accs[3].macro & accs[5].word = accs[3].word;

cover "modify forwards from position 6"
  accs[3].valid & accs[6].valid & accs[6].macro = accs[3].macro & accs[6].word = accs[3].word;

cover "Clear takes the stage word from an accumulate"
  clears[3].valid
  & exists p : Position do
      p >= 4 & accs[p].valid & accs[p].macro = STAGE & accs[p].word = clears[3].word
    end;

cover "accumulate takes the slot word from a Clear"
  accs[3].valid
  & exists p : Position do
      p >= 4 & clears[p].valid & clears[p].slot = accs[3].macro & clears[p].word = accs[3].word
    end;

cover "accumulate waits for a Clear"
  clears[1].valid & queueCount > 0 & !accs[1].valid;

cover "delay-16 charge in the stage at a Clear"
  clears[1].valid & ring[STAGE][clears[1].word][0].applied > 0;

cover "saturated at the upper rail"
  exists w : Word do exists l : Lane do
    abstractWrap[w][l].charge = CHARGE_MAX & abstractWrap[w][l].applied = 3
  end end;

cover "saturated at the lower rail"
  exists w : Word do exists l : Lane do
    abstract[0][w][l].charge = CHARGE_MIN & abstract[0][w][l].applied >= 2
  end end;
