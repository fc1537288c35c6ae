-- SIZES AND TIMING

const
  SLOTS: 2;                 -- rows of the node level and of the rule memory
  ACTIONS: 2;
  FORCE_WRITE: 3;           -- slots a rule row waits before issue leaves one empty
  ROW_WAIT_MAX: FORCE_WRITE + 1;   -- slots a rule row can wait
  ACCESS_WAIT_MAX: FORCE_WRITE + 1; -- slots an access can be held
  SEQ_MOD: 2;
  DEFAULTS: 1;              -- 1: the driver may change the MISS action
  FULL_LEAVES: 1;           -- 1: a leaf may fill the quota
  SPLIT_ROWS: 1;            -- 1: the last word of a row may come slots after the first

  FAULT_NONE: 0;
  FAULT_EARLY_REUSE: 1;     -- the driver reclaims old slots when COMMIT returns
  FAULT_COMMIT_PENDING: 2;  -- COMMIT does not wait for pending rows
  FAULT: FAULT_NONE;

type
  Slot: 0..SLOTS-1;
  Root: 0..SLOTS;           -- SLOTS is an empty leaf
  Val: 0..SLOTS-1;          -- rule slot of a leaf, or action
  Action: 0..ACTIONS-1;
  Ago: 0..2;                -- commits since a row was accepted, saturating
  Age: 0..2;                -- slots since issue
  Seq: 0..SEQ_MOD-1;
  Mem: enum { NODES, RULES };
  Traffic: enum { IDLE, LOOKUP, LOOKUP_FULL };
  Access: enum { NONE, STAGE, ROW, LAST_NODE, LAST_RULE, SET_ROOT, SET_MISS, COMMIT, STATUS };
  Apb: enum { APB_IDLE, WAIT_NODE, WAIT_RULE, WAIT_COMMIT };

  Row: record
    val: Val;
    ago: Ago;
  end;

  -- staged or pending row
  Staged: record
    mem: Mem;
    slot: Slot;
    val: Val;
    ago: Ago;               -- pending rows only
  end;

  Program: record
    root: Root;
    miss: Action;
  end;

  Marks: array[Mem] of array[Slot] of boolean;

  Lookup: record
    ago: Ago;               -- commits since its generation's
    prog: Program;          -- taken at issue
    full: boolean;          -- its leaf fills the quota, so every match cycle reads
    rule_slot: Slot;        -- after the node read
    action: Action;         -- after the rule read
    want: Action;           -- verdict of its program at issue
    seq: Seq;
  end;

-- STATE

var
  mem: array[Mem] of array[Slot] of Row;  -- undefined until written
  node_stage: Staged;
  rule_stage: Staged;
  node_pend: Staged;
  rule_pend: Staged;
  rule_wait: 0..ROW_WAIT_MAX;
  shadow: Program;
  live: Program;
  pipe: array[Age] of Lookup;
  apb: Apb;
  apb_wait: 0..ACCESS_WAIT_MAX;
  issue_seq: Seq;
  out_seq: Seq;

  -- driver bookkeeping
  protect: Marks;           -- reached from a root that may still be live
  reclaim: boolean;         -- a COMMIT has returned since the last reclaim

-- HELPERS

function Busy(a: Age): boolean;
begin
  return !isundefined(pipe[a].seq);
end;

function OldLive(): boolean;
begin
  for a: Age do
    if Busy(a) & pipe[a].ago > 0 then
      return true;
    end;
  end;
  return false;
end;

function IsNode(m: Mem): boolean;
begin
  return m != RULES;
end;

function Holds(p: Staged; m: Mem; s: Slot): boolean;
begin
  return !isundefined(p.mem) & p.mem = m & p.slot = s;
end;

function PendOf(m: Mem): Staged;
begin
  if IsNode(m) then
    return node_pend;
  end;
  return rule_pend;
end;

-- A row as the driver sees it, pending rows included. -1 when never written.
function DriverView(m: Mem; s: Slot): -1..SLOTS-1;
var
  p: Staged;
begin
  p := PendOf(m);
  if Holds(p, m, s) then
    return p.val;
  end;
  if isundefined(mem[m][s].val) then
    return -1;
  end;
  return mem[m][s].val;
end;

-- Rows reached from a root in the driver's view. False if one is unwritten.
function Reach(root: Root; var r: Marks): boolean;
var
  v: -1..SLOTS-1;
begin
  for m: Mem do
    for s: Slot do
      r[m][s] := false;
    end;
  end;
  if root = SLOTS then
    return true;
  end;
  r[NODES][root] := true;
  v := DriverView(NODES, root);
  if v < 0 then
    return false;
  end;
  r[RULES][v] := true;
  return DriverView(RULES, v) >= 0;
end;

-- A row of the program committed last: a pending row accepted before that
-- COMMIT, else the memory
function Committed(m: Mem; s: Slot): Val;
var
  p: Staged;
begin
  p := PendOf(m);
  if Holds(p, m, s) & p.ago > 0 then
    return p.val;
  end;
  assert !isundefined(mem[m][s].val) "a committed program reaches only written rows";
  assert mem[m][s].ago > 0 "the live program reaches no row accepted after its COMMIT";
  return mem[m][s].val;
end;

-- Verdict of the live program, a linear search of its one path
function Verdict(p: Program): Action;
var
  v: Val;
begin
  if p.root = SLOTS then
    return p.miss;
  end;
  v := Committed(NODES, p.root);
  return Committed(RULES, v);
end;

-- A lookup reads a row in memory
function Read(lk: Lookup; m: Mem; s: Slot): Val;
var
  p: Staged;
begin
  p := PendOf(m);
  if Holds(p, m, s) then
    assert p.ago <= lk.ago
      "a row accepted before a COMMIT is in memory before a lookup of the new generation reads it";
  end;
  assert !isundefined(mem[m][s].val) "a lookup reads only written rows";
  assert mem[m][s].ago > lk.ago "a lookup reads only rows of its own generation's program";
  return mem[m][s].val;
end;

procedure Land(var p: Staged);
begin
  mem[p.mem][p.slot].val := p.val;
  mem[p.mem][p.slot].ago := p.ago;
  undefine p;
end;

procedure AgeRow(var r: Row);
begin
  if !isundefined(r.ago) & r.ago < 2 then
    r.ago := r.ago + 1;
  end;
end;

procedure AgePend(var p: Staged);
begin
  if !isundefined(p.mem) & p.ago < 2 then
    p.ago := p.ago + 1;
  end;
end;

procedure Protect(root: Root; keep: boolean);
var
  r: Marks;
  complete: boolean;
begin
  complete := Reach(root, r);
  assert complete "a committed program reaches only written rows";
  for m: Mem do
    for s: Slot do
      protect[m][s] := r[m][s] | keep & protect[m][s];
    end;
  end;
end;

-- SLOT BOUNDARY

-- A COMMIT takes effect at the first slot boundary with no lookup of an
-- earlier generation in flight and both pending registers empty
procedure Boundary();
var
  pending: boolean;
begin
  if apb != WAIT_COMMIT then
    return;
  end;
  if OldLive() then
    return;
  end;
  pending := !isundefined(node_pend.mem) | !isundefined(rule_pend.mem);
  cover "COMMIT waits for a pending row" FULL_LEAVES = 0 | pending;
  if FAULT != FAULT_COMMIT_PENDING & pending then
    return;
  end;
  live := shadow;
  for m: Mem do
    for s: Slot do
      AgeRow(mem[m][s]);
    end;
  end;
  AgePend(node_pend);
  AgePend(rule_pend);
  for a: Age do
    if Busy(a) then
      pipe[a].ago := pipe[a].ago + 1;
      assert pipe[a].ago = 1 "at most two generations in flight";
      cover "COMMIT with a lookup in flight" true;
    end;
  end;

  -- COMMIT returns
  apb := APB_IDLE;
  apb_wait := 0;
  Protect(live.root, FAULT != FAULT_EARLY_REUSE);
  reclaim := FAULT != FAULT_EARLY_REUSE;
end;

-- APB ACCESSES

procedure Accept(var stage: Staged; var pend: Staged);
begin
  assert !protect[stage.mem][stage.slot] "the driver writes only slots no live root reaches";
  pend := stage;
  pend.ago := 0;
  undefine stage;
end;

-- A last word that finds its pending register full holds PREADY low
procedure LastWord(node: boolean);
begin
  if node then
    if isundefined(node_pend.mem) then
      Accept(node_stage, node_pend);
    else
      apb := WAIT_NODE;
    end;
  elsif isundefined(rule_pend.mem) then
    Accept(rule_stage, rule_pend);
  else
    apb := WAIT_RULE;
  end;
end;

procedure Bus(acc: Access; m: Mem; s: Slot; v: Val);
begin
  if apb = WAIT_NODE & isundefined(node_pend.mem) then
    Accept(node_stage, node_pend);
    apb := APB_IDLE;
    apb_wait := 0;
    return;
  end;
  if apb = WAIT_RULE & isundefined(rule_pend.mem) then
    Accept(rule_stage, rule_pend);
    apb := APB_IDLE;
    apb_wait := 0;
    return;
  end;
  if apb != APB_IDLE then
    return;
  end;

  switch acc
  case STAGE, ROW:
    if IsNode(m) then
      node_stage.mem := m;
      node_stage.slot := s;
      node_stage.val := v;
    else
      rule_stage.mem := m;
      rule_stage.slot := s;
      rule_stage.val := v;
    end;
    if acc = ROW then
      LastWord(IsNode(m));
    end;
  case LAST_NODE:
    LastWord(true);
  case LAST_RULE:
    LastWord(false);
  case SET_ROOT:
    shadow.root := (v = 0) ? s : SLOTS;
  case SET_MISS:
    shadow.miss := v;
  case COMMIT:
    apb := WAIT_COMMIT;
  case STATUS:
    if reclaim & !OldLive() then
      cover "slots reclaimed" true;
      Protect(live.root, false);
      reclaim := false;
    end;
  end;
end;

-- The driver writes the words of a row in turn, with no other access between
function Whole(): boolean;
begin
  return isundefined(node_stage.mem) & isundefined(rule_stage.mem);
end;

-- Arguments an access uses, the others at 0
function Used(acc: Access; m: Mem; s: Slot; v: Val): boolean;
begin
  switch acc
  case ROW:
    return true;
  case STAGE:
    return SPLIT_ROWS = 1;
  case LAST_NODE, LAST_RULE:
    return SPLIT_ROWS = 1 & m = NODES & s = 0 & v = 0;
  case SET_ROOT:
    return m = NODES & (v = 1 -> s = 0);
  case SET_MISS:
    return DEFAULTS = 1 & m = NODES & s = 0;
  end;
  return m = NODES & s = 0 & v = 0;
end;

-- The driver keeps its contract: it stages only slots no live root reaches,
-- finishes a row only while that still holds, and commits whole programs
function Allowed(acc: Access; m: Mem; s: Slot; v: Val): boolean;
var
  r: Marks;
begin
  switch acc
  case NONE:
    return true;
  case COMMIT, STATUS:
    return Whole() & (acc != COMMIT | Reach(shadow.root, r));
  case STAGE, ROW:
    return !protect[m][s] & Whole();
  case LAST_NODE:
    return !isundefined(node_stage.mem) & !protect[node_stage.mem][node_stage.slot];
  case LAST_RULE:
    return !isundefined(rule_stage.mem) & !protect[RULES][rule_stage.slot];
  case SET_ROOT, SET_MISS:
    return Whole();
  end;
  return false;
end;

-- LOOKUPS

-- Issue leaves a slot empty for a rule row that has waited FORCE_WRITE slots
procedure Issue(t: Traffic);
var
  forced: boolean;
begin
  undefine pipe[0];
  forced := !isundefined(rule_pend.mem) & rule_wait = FORCE_WRITE;
  cover "forced write slot" FULL_LEAVES = 0 | forced & t != IDLE;
  if t = IDLE | forced then
    return;
  end;
  alias lk: pipe[0] do
    lk.ago := 0;
    lk.prog := live;
    lk.full := t = LOOKUP_FULL & live.root != SLOTS & FULL_LEAVES = 1;
    lk.want := Verdict(live);
    lk.seq := issue_seq;
  end;
  issue_seq := (issue_seq + 1) % SEQ_MOD;
end;

function Leaf(a: Age): boolean;
begin
  return Busy(a) & pipe[a].prog.root != SLOTS;
end;

-- The node level is read at c2 and c3 (trees 0 and 1) and written in the
-- third phase. The rules are read at c4, c5 and c6, the last two only for a
-- leaf that fills the quota. Only tree 0 is modelled.
procedure Cycle(p: 0..2);
var
  free: boolean;
begin
  -- c4: first rule read
  if p = 1 & Leaf(1) then
    pipe[1].action := Read(pipe[1], RULES, pipe[1].rule_slot);
    undefine pipe[1].rule_slot;
  end;

  -- c2: node read
  if p = 2 & Leaf(0) then
    pipe[0].rule_slot := Read(pipe[0], NODES, pipe[0].prog.root);
  end;

  -- node rows in the free phase
  if p = 1 & !isundefined(node_pend.mem) then
    Land(node_pend);
  end;

  -- rule rows in a cycle the match stage leaves free
  if !isundefined(rule_pend.mem) then
    if p = 0 then
      free := !(Leaf(2) & pipe[2].full);
    elsif p = 1 then
      free := !Leaf(1);
    else
      free := !(Leaf(1) & pipe[1].full);
    end;
    if free then
      Land(rule_pend);
      rule_wait := 0;
    end;
  end;
end;

-- c6: the verdict leaves
procedure Verdicts();
var
  v: Action;
begin
  if !Busy(2) then
    return;
  end;
  alias lk: pipe[2] do
    v := (lk.prog.root = SLOTS) ? lk.prog.miss : lk.action;
    assert v = lk.want "verdict equals the program committed at its issue";
    assert lk.seq = out_seq "verdicts in issue order, none lost or repeated";
    cover "old generation verdict after a COMMIT" lk.ago = 1;
  end;
  out_seq := (out_seq + 1) % SEQ_MOD;
end;

-- Rows that no lookup of the previous generation can read need not remember
-- whether they came before or after the last COMMIT
procedure Canonical();
begin
  if OldLive() then
    return;
  end;
  for m: Mem do
    for s: Slot do
      if !isundefined(mem[m][s].ago) & mem[m][s].ago = 1 then
        mem[m][s].ago := 2;
      end;
    end;
  end;
  if !isundefined(node_pend.mem) & node_pend.ago = 1 then
    node_pend.ago := 2;
  end;
  if !isundefined(rule_pend.mem) & rule_pend.ago = 1 then
    rule_pend.ago := 2;
  end;
end;

procedure Step(t: Traffic; acc: Access; m: Mem; s: Slot; v: Val);
begin
  Boundary();

  -- an access may start in the slot in which a held one ends
  if apb = APB_IDLE & Allowed(acc, m, s, v) then
    Bus(acc, m, s, v);
  else
    Bus(NONE, NODES, 0, 0);
  end;
  pipe[2] := pipe[1];
  pipe[1] := pipe[0];
  Issue(t);
  Cycle(0);
  Cycle(1);
  Cycle(2);
  Verdicts();
  undefine pipe[2];

  -- bounded waits
  assert isundefined(node_pend.mem) "a node row lands within three cycles";
  if !isundefined(rule_pend.mem) then
    assert rule_wait < ROW_WAIT_MAX "a rule row lands within the bound";
    rule_wait := rule_wait + 1;
  end;
  if apb != APB_IDLE then
    assert apb_wait < ACCESS_WAIT_MAX "an access held with PREADY low ends within the bound";
    apb_wait := apb_wait + 1;
  end;

  -- A row in the way of a last word was accepted at least one access
  -- earlier, so the last word waits one slot less than a row can
  cover "rule row waited the longest"
    FULL_LEAVES = 0 | !isundefined(rule_pend.mem) & rule_wait = ROW_WAIT_MAX;
  cover "last word of a rule row waited the longest"
    FULL_LEAVES = 0 | apb = WAIT_RULE & apb_wait = ACCESS_WAIT_MAX - 1;
  cover "COMMIT waited the longest"
    FULL_LEAVES = 0 | apb = WAIT_COMMIT & apb_wait = ACCESS_WAIT_MAX;
  Canonical();
end;

-- RULES

ruleset t: Traffic; acc: Access; m: Mem; s: Slot; v: Val do
  rule "slot"
    Used(acc, m, s, v)
  ==>
  begin
    Step(t, acc, m, s, v);
  end;
end;

startstate
begin
  undefine mem;
  undefine node_stage;
  undefine rule_stage;
  undefine node_pend;
  undefine rule_pend;
  rule_wait := 0;
  shadow.root := SLOTS;
  shadow.miss := 0;
  live := shadow;
  undefine pipe;
  apb := APB_IDLE;
  apb_wait := 0;
  issue_seq := 0;
  out_seq := 0;
  for m: Mem do
    for s: Slot do
      protect[m][s] := false;
    end;
  end;
  reclaim := false;
end;
