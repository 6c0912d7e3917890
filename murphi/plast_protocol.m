-- ============================================================================
-- plast_protocol.m : plasticity steps, flag banks and weight writer
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
const
  NUM_STEPS    : 4;
  NUM_BANKS    : 2;
  NUM_SLOTS    : 3;
  NUM_GENS     : 4;
  UPDATES_MIN  : 2;
  UPDATES_MAX  : 3;
  QUEUE_DEPTH  : 2;
  READS_MAX    : 2;
  WRITES_MAX   : 2;
  HELD_MAX     : 3;
  CLEAR_CYCLES : 2;

-- ============================================================================
-- Types
-- ============================================================================
type
  Step    : 0..NUM_STEPS-1;
  Bank    : 0..NUM_BANKS-1;
  Slot    : 0..NUM_SLOTS-1;
  Gen     : 0..NUM_GENS-1;
  Version : 0..1;

  -- The tap mode drives beats, ENABLE, STEP, CLEAR and the engine reset
  -- with no weight updates. The writer mode runs learning steps against the
  -- memory with both resets and no beats.
  Mode : enum { MODE_TAP, MODE_WRITER };

  Controller : enum { CTRL_IDLE, CTRL_REQ, CTRL_RELEASE };

  Phase : enum {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_SWEEP,
    SEQ_TRACE,
    SEQ_FLAG_CLEAR,
    SEQ_QUICK,
    SEQ_DONE
  };

  -- Tag of a beat relative to N in its handshake cycle
  Beat : enum { BEAT_NONE, BEAT_P, BEAT_N, BEAT_NEXT };

  Access   : enum { ACC_NONE, ACC_ENABLE_SET, ACC_ENABLE_CLEAR, ACC_STEP, ACC_CLEAR };
  ApbPhase : enum { APB_IDLE, APB_SETUP, APB_ACCESS };

  -- Beat between its handshake and its flag, with its step and epoch as
  -- ghost fields
  Pipe : record
    valid : boolean;
    bank  : Bank;
    step  : Step;
    epoch : boolean;
  end;

  Update : record
    gen   : Gen;
    slot  : Slot;
    first : boolean;
  end;

  -- An update past the queue, as the engine sees it
  Held : enum { HELD_READ, HELD_DATA, HELD_WRITE };

  Flight : record
    update  : Update;
    state   : Held;
    version : Version;
  end;

  Ghost : enum {
    G_NONE,
    G_QUEUED,
    G_READ,
    G_DATA,
    G_WRITE,
    G_LOST_READ,
    G_LOST_WRITE
  };

  Id : record
    gen  : Gen;
    slot : Slot;
  end;

  WriteData : record
    id      : Id;
    version : Version;
  end;

  Response : record
    id : Id;
    ok : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  mode : Mode;

  -- Barrier controller and handshake
  controller : Controller;
  stepReq    : boolean;
  stepDone   : boolean;

  -- Sequencer and registers
  phase        : Phase;
  stepN        : Step;
  enable       : boolean;
  clearing     : 0..CLEAR_CYCLES;
  pendingClear : boolean;
  readyLow     : boolean;
  sweepCycles  : 0..1;
  apb          : ApbPhase;
  apbAccess    : Access;
  apbValue     : Step;

  -- Taps and flags, with ghost owner step and epoch of every flag
  pipe      : Pipe;
  flag      : array [Bank] of boolean;
  flagStep  : array [Bank] of Step;
  flagEpoch : array [Bank] of boolean;

  -- Ghost: beats recorded for the step a bank holds, and the epoch that
  -- STEP writes, CLEAR and resets advance
  owed     : array [Bank] of boolean;
  owedStep : array [Bank] of Step;
  epoch    : boolean;

  -- Sweep and update queue
  sweepTarget : 0..UPDATES_MAX;
  sweepPushed : 0..UPDATES_MAX;
  sweepGen    : Gen;
  queue       : array [0..QUEUE_DEPTH-1] of Update;
  queueCount  : 0..QUEUE_DEPTH;

  -- Updates past the queue, oldest first
  flight      : array [0..UPDATES_MAX-1] of Flight;
  flightCount : 0..UPDATES_MAX;

  -- Port, on axi_rst_n
  arValid     : boolean;
  arId        : Id;
  awValid     : boolean;
  awId        : Id;
  wValid      : boolean;
  wData       : WriteData;
  readsOut    : 0..READS_MAX;
  writesOut   : 0..WRITES_MAX;
  staleReads  : 0..READS_MAX;
  staleWrites : 0..WRITES_MAX;
  portDown    : boolean;

  -- Engine view of the port reset through the synchronizer
  portResetUnseen : boolean;
  engineSeesDown  : boolean;

  -- Memory, reset with the port except its array
  arQueue : array [0..READS_MAX-1] of Id;
  arCount : 0..READS_MAX;
  awQueue : array [0..WRITES_MAX-1] of Id;
  awCount : 0..WRITES_MAX;
  wQueue  : array [0..WRITES_MAX] of WriteData;
  wCount  : 0..WRITES_MAX+1;
  bQueue  : array [0..WRITES_MAX-1] of Response;
  bCount  : 0..WRITES_MAX;
  mem     : array [Slot] of Version;

  -- Ghost: the life of every update, and what each run has used up
  ghost            : array [Gen] of array [Slot] of Ghost;
  engineResetUsed  : boolean;
  portResetUsed    : boolean;
  readErrorUsed    : boolean;
  writeErrorUsed   : boolean;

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

function stepping() : boolean;
begin
  return phase != SEQ_IDLE;
end;

function closed() : boolean;
begin
  return phase = SEQ_DRAIN | phase = SEQ_SWEEP | phase = SEQ_TRACE
         | phase = SEQ_FLAG_CLEAR | phase = SEQ_QUICK;
end;

function idOf(u : Update) : Id;
var
  i : Id;
begin
  i.gen := u.gen;
  i.slot := u.slot;
  return i;
end;

function sameId(a : Id; b : Id) : boolean;
begin
  return a.gen = b.gen & a.slot = b.slot;
end;

-- Updates held for their write: read issued or data returned
function heldCount() : 0..UPDATES_MAX;
var
  n : 0..UPDATES_MAX;
begin
  n := 0;
  for i := 0 to UPDATES_MAX - 1 do
    if i < flightCount then
      if flight[i].state != HELD_WRITE then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- A write is pending from the rise of its valids to its B. Counting only
-- AW handshakes lets a read pass a write whose address is still waiting.
function writePending() : boolean;
begin
  return awValid | wValid | writesOut > 0;
end;

-- Any write of another step still in the port or the memory
function otherWriteInFlight(g : Gen) : boolean;
begin
  if awValid & awId.gen != g then
    return true;
  end;
  if wValid & wData.id.gen != g then
    return true;
  end;
  for i := 0 to WRITES_MAX - 1 do
    if i < awCount then
      if awQueue[i].gen != g then
        return true;
      end;
    end;
    if i < bCount then
      if bQueue[i].id.gen != g then
        return true;
      end;
    end;
  end;
  for i := 0 to WRITES_MAX do
    if i < wCount then
      if wQueue[i].id.gen != g then
        return true;
      end;
    end;
  end;
  return false;
end;

function readInPort(i : Id) : boolean;
begin
  if arValid & sameId(arId, i) then
    return true;
  end;
  for k := 0 to READS_MAX - 1 do
    if k < arCount then
      if sameId(arQueue[k], i) then
        return true;
      end;
    end;
  end;
  return false;
end;

function writeInPort(i : Id) : boolean;
begin
  if (awValid & sameId(awId, i)) | (wValid & sameId(wData.id, i)) then
    return true;
  end;
  for k := 0 to WRITES_MAX - 1 do
    if k < awCount then
      if sameId(awQueue[k], i) then
        return true;
      end;
    end;
    if k < bCount then
      if sameId(bQueue[k].id, i) then
        return true;
      end;
    end;
  end;
  return false;
end;

function firstIndexOf(s : Held) : 0..UPDATES_MAX;
begin
  for i := 0 to UPDATES_MAX - 1 do
    if i < flightCount then
      if flight[i].state = s then
        return i;
      end;
    end;
  end;
  return UPDATES_MAX;
end;

procedure removeFlight(k : 0..UPDATES_MAX-1);
begin
  for i := 0 to UPDATES_MAX - 1 do
    if i >= k & i + 1 < flightCount then
      flight[i] := flight[i + 1];
    end;
  end;
  flightCount := flightCount - 1;
  undefine flight[flightCount];
end;

procedure popQueue();
begin
  for i := 0 to QUEUE_DEPTH - 1 do
    if i + 1 < queueCount then
      queue[i] := queue[i + 1];
    end;
  end;
  queueCount := queueCount - 1;
  undefine queue[queueCount];
end;

procedure popAr();
begin
  for i := 0 to READS_MAX - 1 do
    if i + 1 < arCount then
      arQueue[i] := arQueue[i + 1];
    end;
  end;
  arCount := arCount - 1;
  undefine arQueue[arCount];
end;

procedure popAw();
begin
  for i := 0 to WRITES_MAX - 1 do
    if i + 1 < awCount then
      awQueue[i] := awQueue[i + 1];
    end;
  end;
  awCount := awCount - 1;
  undefine awQueue[awCount];
end;

procedure popW();
begin
  for i := 0 to WRITES_MAX do
    if i + 1 < wCount then
      wQueue[i] := wQueue[i + 1];
    end;
  end;
  wCount := wCount - 1;
  undefine wQueue[wCount];
end;

procedure popB();
begin
  for i := 0 to WRITES_MAX - 1 do
    if i + 1 < bCount then
      bQueue[i] := bQueue[i + 1];
    end;
  end;
  bCount := bCount - 1;
  undefine bQueue[bCount];
end;

procedure clearFlags();
begin
  for b : Bank do
    flag[b] := false;
    undefine flagStep[b];
    undefine flagEpoch[b];
    owed[b] := false;
    undefine owedStep[b];
  end;
end;

-- Steps are told apart by the lowest number that no live update uses, which
-- keeps the numbering canonical
function freeGen() : Gen;
begin
  for g : Gen do
    if forall s : Slot do ghost[g][s] = G_NONE end then
      return g;
    end;
  end;
  error "no free step number for the writer's updates";
  return 0;
end;

function writerIdle() : boolean;
begin
  return queueCount = 0 & flightCount = 0 & !arValid & !awValid & !wValid
         & readsOut = 0 & writesOut = 0 & arCount = 0 & awCount = 0
         & wCount = 0 & bCount = 0 & !portDown & !engineSeesDown
         & !portResetUnseen;
end;

function ghostsSettled() : boolean;
begin
  for g : Gen do
    for s : Slot do
      if ghost[g][s] != G_NONE then
        return false;
      end;
    end;
  end;
  return true;
end;

-- ============================================================================
-- Start
-- ============================================================================
ruleset m : Mode do
  startstate "reset"
  begin
    mode := m;

    controller := CTRL_IDLE;
    stepReq := false;
    stepDone := false;

    phase := SEQ_IDLE;
    stepN := 0;
    enable := true;
    clearing := 0;
    pendingClear := false;
    readyLow := false;
    sweepCycles := 0;
    apb := APB_IDLE;
    undefine apbAccess;
    undefine apbValue;

    pipe.valid := false;
    undefine pipe.bank;
    undefine pipe.step;
    undefine pipe.epoch;
    clearFlags();
    epoch := false;

    sweepTarget := 0;
    sweepPushed := 0;
    undefine sweepGen;
    queueCount := 0;
    undefine queue;
    flightCount := 0;
    undefine flight;

    arValid := false;
    undefine arId;
    awValid := false;
    undefine awId;
    wValid := false;
    undefine wData;
    readsOut := 0;
    writesOut := 0;
    staleReads := 0;
    staleWrites := 0;
    portDown := false;
    portResetUnseen := false;
    engineSeesDown := false;

    arCount := 0;
    undefine arQueue;
    awCount := 0;
    undefine awQueue;
    wCount := 0;
    undefine wQueue;
    bCount := 0;
    undefine bQueue;
    for s : Slot do
      mem[s] := 0;
    end;

    for g : Gen do
      for s : Slot do
        ghost[g][s] := G_NONE;
      end;
    end;
    engineResetUsed := false;
    portResetUsed := false;
    readErrorUsed := false;
    writeErrorUsed := false;
  end;
end;

-- ============================================================================
-- Clock cycle: controller, taps, sequencer, sweep and APB
-- ============================================================================
-- One firing is one cycle. Everything read below is the value during the
-- cycle, and every assignment is the value after its closing edge.
ruleset beat : Beat; access : Access; value : Step; raise : boolean;
        sweepLong : boolean do
  rule "clock"
    mode = MODE_TAP
    & (access = ACC_NONE | apb = APB_IDLE)
    & (access = ACC_STEP | value = 0)
  ==>
  var
    stepP      : Step;
    readBank   : Bank;
    wasClosed  : boolean;
    take       : boolean;
    recorded   : boolean;
    recStep    : Step;
    recBank    : Bank;
    clearBank  : array [Bank] of boolean;
    drained    : boolean;
    accessNow  : Access;
    accessTaken: boolean;
    nextPending: boolean;
    doneNow    : boolean;
  begin
    stepP := stepSub(stepN, 1);
    readBank := stepP % NUM_BANKS;
    wasClosed := closed();
    doneNow := stepDone;

    -- Handshake as the controller drives it
    if closed() & !stepReq then
      error "step_req fell before step_done rose";
    end;
    if stepDone & controller = CTRL_IDLE then
      error "step_done high with no request";
    end;

    -- Classification at the handshake, against N, ENABLE and the request
    recorded := false;
    if beat != BEAT_NONE & !readyLow & enable then
      switch beat
      case BEAT_P :
        if !wasClosed then
          recorded := true;
          recStep := stepP;
        end;
      case BEAT_N :
        recorded := true;
        recStep := stepN;
      else
      end;
    end;

    -- The sweep and the trace pass read bank P mod 2 in these cycles
    if phase = SEQ_SWEEP | phase = SEQ_TRACE then
      assert !(pipe.valid & pipe.bank = readBank) "bank read with a beat of step P still on its way";
      assert flag[readBank] = owed[readBank] "flags of step P differ from the beats recorded for it";
      if owed[readBank] then
        assert owedStep[readBank] = stepP "bank P mod 2 holds another step";
      end;
    end;

    -- STEP, CLEAR and CTRL writes act at the end of their access phase
    accessNow := ACC_NONE;
    accessTaken := false;
    if apb = APB_ACCESS then
      accessNow := apbAccess;
      if accessNow = ACC_STEP | accessNow = ACC_CLEAR then
        accessTaken := !stepping() & clearing = 0;
      else
        accessTaken := true;
      end;
    end;

    -- Flag clears of this cycle win over the flag sets
    for b : Bank do
      clearBank[b] := pendingClear;
    end;
    if phase = SEQ_FLAG_CLEAR | phase = SEQ_QUICK then
      clearBank[readBank] := true;
    end;

    for b : Bank do
      if clearBank[b] then
        flag[b] := false;
        undefine flagStep[b];
        undefine flagEpoch[b];
      elsif pipe.valid & pipe.bank = b then
        flag[b] := true;
        flagStep[b] := pipe.step;
        flagEpoch[b] := pipe.epoch;
      end;
    end;

    -- A step's own clear ends the activity it owes
    if phase = SEQ_FLAG_CLEAR | phase = SEQ_QUICK then
      owed[readBank] := false;
      undefine owedStep[readBank];
    end;

    drained := !(pipe.valid & pipe.bank = readBank);

    -- Every flag is set at the end of the cycle after its handshake, so the
    -- clear in the cycle after a STEP write removes exactly the beats that
    -- were classified against the old N
    if recorded then
      recBank := recStep % NUM_BANKS;
      assert !owed[recBank] | owedStep[recBank] = recStep "one bank holds two steps";
      owed[recBank] := true;
      owedStep[recBank] := recStep;
      pipe.valid := true;
      pipe.bank := recBank;
      pipe.step := recStep;
      pipe.epoch := epoch;
    else
      pipe.valid := false;
      undefine pipe.bank;
      undefine pipe.step;
      undefine pipe.epoch;
    end;

    -- Sequencer
    take := stepReq & !stepDone & phase = SEQ_IDLE & clearing = 0 & apb = APB_IDLE;
    switch phase
    case SEQ_IDLE :
      if take then
        if enable then
          phase := SEQ_DRAIN;
        else
          phase := SEQ_QUICK;
        end;
      end;
    case SEQ_DRAIN :
      if drained then
        phase := SEQ_SWEEP;
        sweepCycles := 0;
      end;
    case SEQ_SWEEP :
      if sweepLong & sweepCycles = 0 then
        sweepCycles := 1;
      else
        phase := SEQ_TRACE;
      end;
    case SEQ_TRACE :
      phase := SEQ_FLAG_CLEAR;
    case SEQ_FLAG_CLEAR, SEQ_QUICK :
      phase := SEQ_DONE;
      stepDone := true;
      stepN := stepAdd(stepN, 1);
    case SEQ_DONE :
      if !stepReq then
        phase := SEQ_IDLE;
        stepDone := false;
      end;
    end;

    -- APB: setup, access, effect from the next cycle
    nextPending := false;
    if clearing > 0 then
      clearing := clearing - 1;
    end;
    switch apb
    case APB_IDLE :
      if access != ACC_NONE then
        apb := APB_SETUP;
        apbAccess := access;
        apbValue := value;
      end;
    case APB_SETUP :
      apb := APB_ACCESS;
    case APB_ACCESS :
      if accessTaken then
        switch accessNow
        case ACC_ENABLE_SET :
          enable := true;
        case ACC_ENABLE_CLEAR :
          enable := false;
        case ACC_STEP, ACC_CLEAR :
          if accessNow = ACC_STEP then
            stepN := apbValue;
          else
            clearing := CLEAR_CYCLES;
          end;
          epoch := !epoch;
          for b : Bank do
            owed[b] := false;
            undefine owedStep[b];
          end;
          nextPending := true;
        else
        end;
      end;
      apb := APB_IDLE;
      undefine apbAccess;
      undefine apbValue;
    end;
    pendingClear := nextPending;
    readyLow := false;

    -- Controller, registered
    switch controller
    case CTRL_IDLE :
      if raise & !doneNow then
        stepReq := true;
        controller := CTRL_REQ;
      end;
    case CTRL_REQ :
      if doneNow then
        stepReq := false;
        controller := CTRL_RELEASE;
      end;
    case CTRL_RELEASE :
      if !doneNow then
        controller := CTRL_IDLE;
      end;
    end;
  end;
end;

-- ============================================================================
-- Sweep, writer mode
-- ============================================================================
-- Only the sweep meets the writer, so the rest of a step (drain, trace pass,
-- flag clear and the handshake) is folded into the sweep's start and end.
-- step_done does not wait for the writer.
ruleset updates : UPDATES_MIN..UPDATES_MAX do
  rule "learning step starts"
    mode = MODE_WRITER & phase = SEQ_IDLE
  ==>
  begin
    phase := SEQ_SWEEP;
    sweepTarget := updates;
    sweepPushed := 0;
    sweepGen := freeGen();
  end;
end;

rule "sweep queues an update"
  mode = MODE_WRITER & phase = SEQ_SWEEP & queueCount < QUEUE_DEPTH
==>
begin
  assert ghost[sweepGen][sweepPushed] = G_NONE "update queued while an older one of its id lives";
  ghost[sweepGen][sweepPushed] := G_QUEUED;
  queue[queueCount].gen := sweepGen;
  queue[queueCount].slot := sweepPushed;
  queue[queueCount].first := sweepPushed = 0;
  queueCount := queueCount + 1;
  sweepPushed := sweepPushed + 1;
  if sweepPushed = sweepTarget then
    phase := SEQ_IDLE;
    sweepTarget := 0;
    sweepPushed := 0;
    undefine sweepGen;
  end;
end;

-- ============================================================================
-- Writer, engine side
-- ============================================================================
rule "engine issues read"
  mode = MODE_WRITER & queueCount > 0 & !arValid & !portDown & !engineSeesDown
  & readsOut < READS_MAX & heldCount() < HELD_MAX
  & (!queue[0].first | (flightCount = 0 & !writePending()))
==>
var
  u : Update;
begin
  u := queue[0];
  popQueue();
  assert ghost[u.gen][u.slot] = G_QUEUED "second read of one update";
  assert !otherWriteInFlight(u.gen) "read leaves while a write of an earlier step awaits its response";
  ghost[u.gen][u.slot] := G_READ;
  flight[flightCount].update := u;
  flight[flightCount].state := HELD_READ;
  undefine flight[flightCount].version;
  flightCount := flightCount + 1;
  arValid := true;
  arId := idOf(u);
end;

rule "engine issues write"
  mode = MODE_WRITER & firstIndexOf(HELD_DATA) < UPDATES_MAX
  & !awValid & !wValid & !portDown & !engineSeesDown & writesOut < WRITES_MAX
==>
var
  k : 0..UPDATES_MAX-1;
  i : Id;
begin
  k := firstIndexOf(HELD_DATA);
  i := idOf(flight[k].update);
  assert ghost[i.gen][i.slot] = G_DATA "second write of one update";
  ghost[i.gen][i.slot] := G_WRITE;
  flight[k].state := HELD_WRITE;
  awValid := true;
  awId := i;
  wValid := true;
  wData.id := i;
  wData.version := (flight[k].version + 1) % 2;
  undefine flight[k].version;
end;

-- ============================================================================
-- Memory and its channels
-- ============================================================================
rule "memory takes AR"
  arValid & arCount < READS_MAX
==>
begin
  assert readsOut < READS_MAX "more reads outstanding than allowed";
  arQueue[arCount] := arId;
  arCount := arCount + 1;
  readsOut := readsOut + 1;
  arValid := false;
  undefine arId;
end;

rule "memory takes AW"
  awValid & awCount + bCount < WRITES_MAX
==>
begin
  assert writesOut < WRITES_MAX "more writes awaiting a response than allowed";
  awQueue[awCount] := awId;
  awCount := awCount + 1;
  writesOut := writesOut + 1;
  awValid := false;
  undefine awId;
end;

rule "memory takes W"
  wValid & wCount <= WRITES_MAX
==>
begin
  wQueue[wCount] := wData;
  wCount := wCount + 1;
  wValid := false;
  undefine wData;
end;

ruleset ok : boolean do
  rule "memory returns R"
    arCount > 0 & !portDown & (ok | !readErrorUsed)
  ==>
  var
    i : Id;
    v : Version;
    k : 0..UPDATES_MAX;
  begin
    i := arQueue[0];
    v := mem[i.slot];
    popAr();
    if !ok then
      readErrorUsed := true;
    end;

    assert readsOut > 0 "R beat with no read outstanding";
    readsOut := readsOut - 1;
    if staleReads > 0 then
      staleReads := staleReads - 1;
      assert ghost[i.gen][i.slot] = G_LOST_READ "stale R taken for a live update";
      ghost[i.gen][i.slot] := G_NONE;
    else
      k := firstIndexOf(HELD_READ);
      if k = UPDATES_MAX then
        error "R beat while the engine waits for no read";
      end;
      assert sameId(idOf(flight[k].update), i) "R data taken for another update";
      if ok then
        ghost[i.gen][i.slot] := G_DATA;
        flight[k].state := HELD_DATA;
        flight[k].version := v;
      else
        -- ERROR.AXI_READ, the update is dropped
        ghost[i.gen][i.slot] := G_NONE;
        removeFlight(k);
      end;
    end;
  end;

  rule "memory performs write"
    awCount > 0 & wCount > 0 & (ok | !writeErrorUsed)
  ==>
  var
    i : Id;
  begin
    i := awQueue[0];
    assert sameId(i, wQueue[0].id) "W paired with the address of another write";
    assert ghost[i.gen][i.slot] = G_WRITE | ghost[i.gen][i.slot] = G_LOST_WRITE "write of an update that is not writing";
    if ok then
      assert wQueue[0].version = (mem[i.slot] + 1) % 2 "write not based on the latest content of its slot";
      mem[i.slot] := wQueue[0].version;
    else
      writeErrorUsed := true;
    end;
    popAw();
    popW();
    bQueue[bCount].id := i;
    bQueue[bCount].ok := ok;
    bCount := bCount + 1;
  end;
end;

rule "memory returns B"
  bCount > 0 & !portDown
==>
var
  i : Id;
begin
  i := bQueue[0].id;
  popB();

  assert writesOut > 0 "B beat with no write awaiting it";
  writesOut := writesOut - 1;
  if staleWrites > 0 then
    staleWrites := staleWrites - 1;
    assert ghost[i.gen][i.slot] = G_LOST_WRITE "stale B taken for a live update";
  else
    if flightCount = 0 then
      error "B beat while the engine waits for no write";
    end;
    if flight[0].state != HELD_WRITE then
      error "B beat while the engine waits for no write";
    end;
    assert sameId(idOf(flight[0].update), i) "B taken for another update";
    removeFlight(0);
  end;
  -- CNT_WRITES or ERROR.AXI_WRITE
  ghost[i.gen][i.slot] := G_NONE;
end;

-- ============================================================================
-- Resets
-- ============================================================================
-- rst_n alone: the engine forgets its updates, the port finishes what it
-- has started and discards the answers
rule "engine reset"
  !engineResetUsed
==>
var
  keepAr : boolean;
  keepAw : boolean;
  keepW  : boolean;
  i      : Id;
begin
  engineResetUsed := true;
  keepAr := arValid;
  keepAw := awValid;
  keepW := wValid;

  for k := 0 to QUEUE_DEPTH - 1 do
    if k < queueCount then
      ghost[queue[k].gen][queue[k].slot] := G_NONE;
    end;
  end;
  queueCount := 0;
  undefine queue;

  -- An update lives on only in the transfers that the port still holds
  for k := 0 to UPDATES_MAX - 1 do
    if k < flightCount then
      i := idOf(flight[k].update);
      if flight[k].state = HELD_READ & readInPort(i) then
        ghost[i.gen][i.slot] := G_LOST_READ;
      elsif flight[k].state = HELD_WRITE & writeInPort(i) then
        ghost[i.gen][i.slot] := G_LOST_WRITE;
      else
        ghost[i.gen][i.slot] := G_NONE;
      end;
    end;
  end;
  flightCount := 0;
  undefine flight;

  staleReads := readsOut;
  if arValid then
    staleReads := staleReads + 1;
  end;
  staleWrites := writesOut;
  if awValid then
    staleWrites := staleWrites + 1;
  end;

  phase := SEQ_IDLE;
  stepDone := false;
  stepN := 0;
  enable := false;
  clearing := 0;
  pendingClear := false;
  readyLow := true;
  sweepCycles := 0;
  apb := APB_IDLE;
  undefine apbAccess;
  undefine apbValue;
  sweepTarget := 0;
  sweepPushed := 0;
  undefine sweepGen;
  pipe.valid := false;
  undefine pipe.bank;
  undefine pipe.step;
  undefine pipe.epoch;
  clearFlags();
  epoch := !epoch;

  assert (!keepAr | arValid) & (!keepAw | awValid) & (!keepW | wValid) "AXI4 valid fell in a reset of the engine alone";
end;

-- axi_rst_n alone, with the memory: every transfer and queued response is
-- gone, and the array keeps what was written
rule "port reset"
  mode = MODE_WRITER & !portResetUsed
==>
begin
  portResetUsed := true;
  portDown := true;
  portResetUnseen := true;

  arValid := false;
  undefine arId;
  awValid := false;
  undefine awId;
  wValid := false;
  undefine wData;
  readsOut := 0;
  writesOut := 0;
  staleReads := 0;
  staleWrites := 0;
  arCount := 0;
  undefine arQueue;
  awCount := 0;
  undefine awQueue;
  wCount := 0;
  undefine wQueue;
  bCount := 0;
  undefine bQueue;

  for g : Gen do
    for s : Slot do
      if ghost[g][s] = G_LOST_READ | ghost[g][s] = G_LOST_WRITE then
        ghost[g][s] := G_NONE;
      end;
    end;
  end;
end;

-- The drop is counted in CNT_ERR_BUS_RESET, one per update
rule "engine sees port reset"
  portResetUnseen
==>
var
  i : Id;
begin
  portResetUnseen := false;
  engineSeesDown := true;
  for k := 0 to UPDATES_MAX - 1 do
    if k < flightCount then
      i := idOf(flight[k].update);
      ghost[i.gen][i.slot] := G_NONE;
    end;
  end;
  flightCount := 0;
  undefine flight;
end;

-- The synchronizer asserts with axi_rst_n, so the engine has seen the reset
-- before the port can take work again
rule "port leaves reset"
  portDown & !portResetUnseen
==>
begin
  portDown := false;
end;

rule "engine sees port back"
  engineSeesDown & !portDown
==>
begin
  engineSeesDown := false;
end;

-- ============================================================================
-- Properties
-- ============================================================================
-- A STEP write or CLEAR leaves the old flags for one cycle, in which they are
-- cleared
invariant "no flag outlives its step"
  forall b : Bank do
    (flag[b] & !pendingClear) ->
      (flagStep[b] % NUM_BANKS = b
       & (flagStep[b] = stepN | flagStep[b] = stepSub(stepN, 1))
       & flagEpoch[b] = epoch & owed[b] & owedStep[b] = flagStep[b])
  end;

invariant "counts of the port match its transfers"
  readsOut = arCount & writesOut = awCount + bCount
  & staleReads <= readsOut + (arValid ? 1 : 0)
  & staleWrites <= writesOut + (awValid ? 1 : 0);

invariant "updates in flight belong to one step"
  forall i : 0..UPDATES_MAX-1 do
    i < flightCount -> flight[i].update.gen = flight[0].update.gen
  end;

invariant "an idle writer has settled every update"
  !writerIdle() | ghostsSettled();

-- From every state a step can again complete in the tap mode, and the writer
-- can settle every update it holds in the writer mode
liveness "steps complete and the writer settles"
  (mode = MODE_TAP & stepDone) | (mode = MODE_WRITER & writerIdle() & ghostsSettled());

-- ============================================================================
-- Cover points
-- ============================================================================
cover "beat tagged P recorded in the request cycle's drain"
  phase = SEQ_DRAIN & pipe.valid & pipe.bank = stepSub(stepN, 1) % NUM_BANKS;

cover "sweep reads a recorded flag of step P"
  phase = SEQ_SWEEP & flag[stepSub(stepN, 1) % NUM_BANKS];

cover "STEP write with a beat in its access cycle"
  pendingClear & pipe.valid;

cover "disabled step clears a flag of step P"
  phase = SEQ_QUICK & flag[stepSub(stepN, 1) % NUM_BANKS];

cover "request waits for CLEAR"
  stepReq & !stepDone & phase = SEQ_IDLE & clearing > 0;

cover "step starts with writes of the previous step in flight"
  phase = SEQ_SWEEP & sweepPushed = 0 & (awValid | wValid | writesOut > 0);

cover "first read waits for the previous step's write response"
  queueCount > 0 & queue[0].first & flightCount > 0;

cover "sweep stalled on a full queue"
  phase = SEQ_SWEEP & queueCount = QUEUE_DEPTH;

cover "stale R discarded after an engine reset"
  staleReads > 0 & arCount > 0;

cover "stale write completes after an engine reset"
  staleWrites > 0 & (awValid | wValid);

cover "updates wait in the queue during a port reset"
  portDown & queueCount > 0;

cover "reads outstanding at the limit"
  readsOut = READS_MAX;

cover "writes awaiting a response at the limit"
  writesOut = WRITES_MAX;

cover "read error drops an update"
  readErrorUsed & flightCount > 0;
