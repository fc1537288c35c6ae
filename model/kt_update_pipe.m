-- SIZES AND TIMING

const
  WAYS: 2;
  FLOWS: 3;
  SLOT: 3;                  -- cycles per issue slot
  LOOKUP_CYCLE: 2;
  ALU_IN_CYCLE: 13;         -- stats taken from the forwarding source
  ALU_OUT_CYCLE: 15;
  WB_CYCLE: 16;
  FWD_MAX: 5;
  WINDOW: 5;                -- slot age of an op at its writeback
  KEEP_SLOTS: 10;           -- results are kept up to this slot age
  COUNT_MOD: 2;
  UPDATE_MOD: 2;
  IDLE_MAX: 2;              -- idle time saturates here
  IDLE_TIMEOUT: 1;
  VRD_DEPTH: 6;
  EXP_DEPTH: 2;
  FORCE_SCAN: 2;            -- packet slots before a walking flush is owed one
  VRD_STALLS: 0;            -- 1: the verdict consumer may hold off
  EXP_STALLS: 0;

  FAULT_NONE: 0;
  FAULT_FREE_AT_WB: 1;
  FAULT_EXPORT_FROM_RAM: 2;
  FAULT_RUN_RESTARTS: 3;
  FAULT: FAULT_NONE;

type
  Way: 0..WAYS-1;
  Flow: scalarset(FLOWS);
  Count: 0..COUNT_MOD-1;
  Idle: 0..IDLE_MAX;
  InFlight: 0..WINDOW;
  Kept: WINDOW+1..KEEP_SLOTS;
  SlotAge: 0..KEEP_SLOTS;
  Fwd: 0..FWD_MAX;
  Phase: 0..SLOT-1;
  CycleNum: 0..SLOT*KEEP_SLOTS+SLOT-1;
  VrdRank: 0..VRD_DEPTH;
  ExpRank: 0..EXP_DEPTH;
  OpKind: enum { PKT, AGING, FLUSH };
  Action: enum { HIT, INSERT, EVICT, PASS, SKIP };

  Stats: record
    owner: Flow;
    updates: 0..UPDATE_MOD-1;
  end;

  Entry: record
    valid: boolean;
    tag: Flow;
    count: Count;
    idle: Idle;
    stats: Stats;
  end;

  Table: array[Way] of Entry;

  Op: record
    kind: OpKind;
    flow: Flow;             -- packet ops
    way: Way;               -- scanner ops at issue, packet ops at lookup
    act: Action;
    fwd: Fwd;               -- slots back to the forwarding source, 0 for the RAM
    exports: boolean;
    tag_valid: boolean;     -- entry written, known at lookup
    tag: Flow;
    count: Count;
    idle: Idle;
    ram_stats: Stats;
    stats_in: Stats;
    stats_out: Stats;
    written: boolean;
    vrd_rank: VrdRank;      -- verdicts owed ahead of this one
    exp_rank: ExpRank;
    want_way: Way;          -- serial model, filled at issue
    want_act: Action;
    want_exports: boolean;
    want: Entry;
    victim: Entry;
  end;

-- STATE

var
  phase: Phase;
  pipe: array[InFlight] of Op;
  kept: array[Kept] of Stats;
  ram: Table;
  ram_q: Table;             -- read data, c0 to c2 of the newest op
  serial_q: Table;          -- serial set before the newest op
  head: Flow;               -- metadata FIFO head, undefined when empty
  age_next: Way;
  flush_busy: boolean;
  flush_next: 0..WAYS;
  pkt_run: 0..FORCE_SCAN;
  vrd_credit: 0..VRD_DEPTH;
  exp_credit: 0..EXP_DEPTH;
  vrd_fifo: array[0..VRD_DEPTH-1] of VrdRank;
  vrd_level: 0..VRD_DEPTH;
  exp_fifo: array[0..EXP_DEPTH-1] of ExpRank;
  exp_level: 0..EXP_DEPTH;

  serial: Table;
  vrd_out: VrdRank;
  exp_out: ExpRank;
  pkt_blocked: 0..1;
  flush_wait: 0..FORCE_SCAN;

-- HELPERS

function Cycle(a: SlotAge): CycleNum;
begin
  return SLOT * a + phase;
end;

function Busy(a: InFlight): boolean;
begin
  return !isundefined(pipe[a].kind);
end;

function Writes(a: InFlight): boolean;
begin
  return Busy(a) & !isundefined(pipe[a].act) & pipe[a].act != SKIP;
end;

function Known(s: Stats): boolean;
begin
  return !isundefined(s.owner);
end;

function StatsEq(x: Stats; y: Stats): boolean;
begin
  return Known(x) & Known(y) & x.owner = y.owner & x.updates = y.updates;
end;

function EntryEq(x: Entry; y: Entry): boolean;
begin
  if x.valid != y.valid then
    return false;
  end;
  if !x.valid then
    return true;
  end;
  return x.tag = y.tag & x.count = y.count & x.idle = y.idle & StatsEq(x.stats, y.stats);
end;

function Stays(act: Action): boolean;
begin
  return act = HIT | act = INSERT | act = PASS;
end;

function NeedsStats(act: Action; exports: boolean): boolean;
begin
  return act = HIT | act = PASS | exports;
end;

function Result(a: SlotAge): Stats;
begin
  if a <= WINDOW then
    return pipe[a].stats_out;
  end;
  return kept[a];
end;

-- An entry freed at its own writeback drops out of lookups and exports,
-- which is the fault of the first review finding.
function Visible(a: SlotAge): boolean;
begin
  if FAULT = FAULT_FREE_AT_WB then
    return Cycle(a) < WB_CYCLE;
  end;
  return true;
end;

function Walking(): boolean;
begin
  return flush_busy & flush_next < WAYS;
end;

function Referenced(a: Kept): boolean;
var
  b: InFlight;
begin
  for d := 1 to FWD_MAX do
    if a - d <= WINDOW then
      b := a - d;
      if Busy(b) & !isundefined(pipe[b].fwd) then
        if pipe[b].fwd = d
           & (Cycle(b) < ALU_IN_CYCLE | (pipe[b].exports & Cycle(b) < WB_CYCLE)) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

procedure Invalidate(var e: Entry);
begin
  undefine e;
  e.valid := false;
end;

procedure Age(var e: Entry);
begin
  if e.valid & e.idle < IDLE_MAX then
    e.idle := e.idle + 1;
  end;
end;

-- DECISION RULE

-- A packet hits on a matching tag. A miss takes the lowest invalid way,
-- else the way idle longest, ties to the lowest.
procedure DecidePacket(view: Table; flow: Flow; var way: Way; var act: Action);
var
  hit: boolean;
  found: boolean;
begin
  hit := false;
  for w: Way do
    if view[w].valid & view[w].tag = flow then
      assert !hit "a flow occupies at most one way (lookup view)";
      hit := true;
      way := w;
    end;
  end;
  if hit then
    act := HIT;
    return;
  end;

  act := INSERT;
  found := false;
  for w: Way do
    if !found & !view[w].valid then
      found := true;
      way := w;
    end;
  end;
  if !found then
    way := 0;
    for w: Way do
      if view[w].idle > view[way].idle then
        way := w;
      end;
    end;
  end;
end;

procedure DecideScan(view: Table; kind: OpKind; way: Way; var act: Action);
begin
  if !view[way].valid then
    act := SKIP;
  elsif kind = FLUSH | view[way].idle > IDLE_TIMEOUT then
    act := EVICT;
  else
    act := PASS;
  end;
end;

procedure Decide(view: Table; a: InFlight; var way: Way; var act: Action);
begin
  if pipe[a].kind = PKT then
    DecidePacket(view, pipe[a].flow, way, act);
  else
    way := pipe[a].way;
    DecideScan(view, pipe[a].kind, way, act);
  end;
end;

-- SERIAL MODEL

procedure Serial(a: InFlight);
var
  way: Way;
  act: Action;
begin
  Decide(serial, a, way, act);
  alias op: pipe[a]; e: serial[way] do
    op.want_way := way;
    op.want_act := act;
    op.want_exports := act = EVICT | (act = INSERT & e.valid);
    op.victim := e;

    if act = HIT then
      e.count := (e.count + 1) % COUNT_MOD;
      e.idle := 0;
      e.stats.updates := (e.stats.updates + 1) % UPDATE_MOD;
    elsif act = INSERT then
      e.valid := true;
      e.tag := op.flow;
      e.count := 1;
      e.idle := 0;
      e.stats.owner := op.flow;
      e.stats.updates := 0;
    elsif act = EVICT then
      Invalidate(e);
    end;
    op.want := e;

    if op.want_exports then
      assert exp_out < EXP_DEPTH "more exports owed than export credits";
      op.exp_rank := exp_out;
      exp_out := exp_out + 1;
    end;
  end;
end;

-- ISSUE

procedure Issue(timer: boolean);
var
  owed: boolean;
  walking: boolean;
  waiting: boolean;
  credits: boolean;
  issued: boolean;
begin
  walking := Walking();
  owed := walking & pkt_run = FORCE_SCAN;
  waiting := !isundefined(head);
  credits := vrd_credit > 0 & exp_credit > 0;
  issued := true;

  alias op: pipe[0] do
    undefine op;
    if waiting & credits & !owed then
      op.kind := PKT;
      op.flow := head;
      undefine head;
    elsif walking & exp_credit > 0 then
      op.kind := FLUSH;
      op.way := flush_next;
      flush_next := flush_next + 1;
    elsif timer & !flush_busy & exp_credit > 0 then
      op.kind := AGING;
      op.way := age_next;
      age_next := (age_next + 1) % WAYS;
    else
      issued := false;
    end;

    cover "packet waits for credits" waiting & !credits;
    -- not reachable with no more verdict credits than FORCE_SCAN
    cover "flush takes a forced slot from a waiting packet"
      VRD_DEPTH <= FORCE_SCAN | (owed & waiting & credits);

    -- bounded waits
    if waiting & credits & !(issued & op.kind = PKT) then
      assert pkt_blocked < 1 "a waiting packet with credits issues within one slot";
      pkt_blocked := pkt_blocked + 1;
    else
      pkt_blocked := 0;
    end;
    if !walking | (issued & op.kind = FLUSH) then
      flush_wait := 0;
    elsif issued & op.kind = PKT then
      assert flush_wait < FORCE_SCAN "no more than FORCE_SCAN packets pass a walking flush";
      flush_wait := flush_wait + 1;
    end;

    -- forced scanner slot
    -- An empty slot does not restart the count. Under export backpressure
    -- the owed slot is often empty, and the packet would win the next one.
    if !walking | (issued & op.kind = FLUSH) then
      pkt_run := 0;
    elsif issued & op.kind = PKT then
      if pkt_run < FORCE_SCAN then
        pkt_run := pkt_run + 1;
      end;
    elsif FAULT = FAULT_RUN_RESTARTS then
      pkt_run := 0;
    end;

    if !issued then
      return;
    end;

    -- time moves one unit per issued op
    for w: Way do
      Age(ram[w]);
      Age(serial[w]);
    end;
    for b := 1 to WINDOW do
      if Writes(b) then
        if pipe[b].tag_valid & pipe[b].idle < IDLE_MAX then
          pipe[b].idle := pipe[b].idle + 1;
        end;
      end;
    end;

    -- credits reserved
    exp_credit := exp_credit - 1;
    if op.kind = PKT then
      vrd_credit := vrd_credit - 1;
      assert vrd_out < VRD_DEPTH "more verdicts owed than verdict credits";
      op.vrd_rank := vrd_out;
      vrd_out := vrd_out + 1;
    end;

    op.written := false;
    ram_q := ram;
    serial_q := serial;
  end;
  Serial(0);
end;

-- LOOKUP AND SET BYPASS

procedure Lookup(a: InFlight);
var
  view: Table;
  src: array[Way] of Fwd;
  way: Way;
  act: Action;
  w: Way;
begin
  -- overlay older ops, newest last
  view := ram_q;
  for x: Way do
    src[x] := 0;
  end;
  for d := FWD_MAX to 1 by -1 do
    if Writes(a + d) & Visible(a + d) then
      w := pipe[a + d].way;
      Invalidate(view[w]);
      src[w] := 0;
      if pipe[a + d].tag_valid then
        view[w].valid := true;
        view[w].tag := pipe[a + d].tag;
        view[w].count := pipe[a + d].count;
        view[w].idle := pipe[a + d].idle;
        src[w] := d;
      end;
    end;
  end;

  for x: Way do
    assert view[x].valid = serial_q[x].valid
           & (view[x].valid -> view[x].tag = serial_q[x].tag & view[x].count = serial_q[x].count
                               & view[x].idle = serial_q[x].idle)
           "bypassed set view equals the serial set";
  end;
  undefine serial_q;

  Decide(view, a, way, act);
  alias op: pipe[a]; v: view[way] do
    op.way := way;
    op.act := act;
    op.exports := act = EVICT | (act = INSERT & v.valid);
    op.fwd := src[way];
    if NeedsStats(op.act, op.exports) & ram_q[way].valid & (op.fwd = 0 | FAULT != FAULT_NONE) then
      op.ram_stats := ram_q[way].stats;
    end;

    -- entry to write
    if act = HIT then
      op.tag_valid := true;
      op.tag := op.flow;
      op.count := (v.count + 1) % COUNT_MOD;
      op.idle := 0;
    elsif act = INSERT then
      op.tag_valid := true;
      op.tag := op.flow;
      op.count := 1;
      op.idle := 0;
    elsif act = PASS then
      op.tag_valid := true;
      op.tag := v.tag;
      op.count := v.count;
      op.idle := v.idle;
    elsif act = EVICT then
      op.tag_valid := false;
    end;

    -- against the serial model
    assert op.way = op.want_way & op.act = op.want_act "lookup takes the serial way and action";
    assert op.exports = op.want_exports "export decided as in serial order";
    if op.exports then
      assert v.tag = op.victim.tag & v.count = op.victim.count & v.idle = op.victim.idle
             "victim tag, count and last arrival as in serial order";
    end;
    if Stays(op.act) then
      assert op.tag = op.want.tag & op.count = op.want.count & op.idle = op.want.idle
             "count and last arrival after the op as in serial order";
    end;

    -- races the run must reach
    cover "stats forwarded from one slot back" op.fwd = 1;
    cover "lookup sees an op five slots back" op.fwd = FWD_MAX;
    cover "second packet of a new flow hits in flight" act = HIT & !ram_q[way].valid;
    cover "lookup sees an in-flight eviction" op.kind = PKT & act = INSERT & ram_q[way].valid & !v.valid;
    cover "aging spares a flow touched in flight" act = PASS & ram_q[way].valid
                                                & ram_q[way].idle > IDLE_TIMEOUT;
    cover "aging evicts a flow with an update in flight" op.kind = AGING & act = EVICT & op.fwd > 0;
    cover "flush evicts right behind an update" op.kind = FLUSH & act = EVICT & op.fwd = 1;
    cover "miss evicts a victim with an update in flight" act = INSERT & op.exports & op.fwd > 0;
    cover "victim chosen by idle time" act = INSERT & view[0].valid & view[1].valid & way != 0;
    cover "victim tie goes to way 0" act = INSERT & view[0].valid & view[1].valid
                                     & view[0].idle = view[1].idle;

    if !op.exports then
      assert exp_credit < EXP_DEPTH "export credit returned twice";
      exp_credit := exp_credit + 1;
    end;

    undefine op.want_way;
    undefine op.want_act;
    undefine op.want_exports;
    if Stays(op.act) then
      undefine op.want.valid;
      undefine op.want.tag;
      undefine op.want.count;
      undefine op.want.idle;
    else
      undefine op.want;
    end;
    if op.exports then
      undefine op.victim.valid;
      undefine op.victim.tag;
      undefine op.victim.count;
      undefine op.victim.idle;
    else
      undefine op.victim;
    end;
  end;
  undefine ram_q;
end;

-- ALU

procedure AluIn(a: InFlight);
begin
  alias op: pipe[a] do
    if NeedsStats(op.act, op.exports) then
      if op.fwd > 0 then
        assert Known(Result(a + op.fwd)) "forwarded stats ready and kept";
        op.stats_in := Result(a + op.fwd);
      else
        assert Known(op.ram_stats) "stats read from the RAM";
        op.stats_in := op.ram_stats;
      end;
    end;
    if !op.exports then
      undefine op.fwd;
      undefine op.ram_stats;
    end;
  end;
end;

procedure AluOut(a: InFlight);
begin
  alias op: pipe[a] do
    if op.act = HIT then
      op.stats_out.owner := op.stats_in.owner;
      op.stats_out.updates := (op.stats_in.updates + 1) % UPDATE_MOD;
    elsif op.act = INSERT then
      op.stats_out.owner := op.flow;
      op.stats_out.updates := 0;
    elsif op.act = PASS then
      op.stats_out := op.stats_in;
    end;
    if Stays(op.act) then
      assert StatsEq(op.stats_out, op.want.stats) "per-flow stats equal serial application";
    end;
    undefine op.want;
    undefine op.stats_in;
  end;
end;

-- WRITEBACK AND RECORDS

procedure Writeback(a: InFlight);
var
  exported: Stats;
begin
  assert phase != 0 "no RAM write in phase 0";
  alias op: pipe[a] do
    if Stays(op.act) then
      ram[op.way].valid := true;
      ram[op.way].tag := op.tag;
      ram[op.way].count := op.count;
      ram[op.way].idle := op.idle;
      ram[op.way].stats := op.stats_out;
    elsif op.act = EVICT then
      Invalidate(ram[op.way]);
    end;

    -- export from the forwarding source
    if op.exports then
      if FAULT = FAULT_EXPORT_FROM_RAM | op.fwd = 0 then
        exported := op.ram_stats;
      elsif !Visible(a + op.fwd) then
        exported := op.ram_stats;
      else
        exported := Result(a + op.fwd);
      end;
      assert StatsEq(exported, op.victim.stats) "export carries the victim's newest stats";
      cover "export formed from a result five slots back" op.fwd = FWD_MAX;
      assert exp_level < EXP_DEPTH "export FIFO overflow";
      exp_fifo[exp_level] := op.exp_rank;
      exp_level := exp_level + 1;
    end;

    if op.kind = PKT then
      assert vrd_level < VRD_DEPTH "verdict FIFO overflow";
      vrd_fifo[vrd_level] := op.vrd_rank;
      vrd_level := vrd_level + 1;
    end;

    if op.kind = FLUSH & op.way = WAYS - 1 then
      flush_busy := false;
      flush_next := 0;
    end;

    op.written := true;
    undefine op.victim;
    undefine op.ram_stats;
    undefine op.vrd_rank;
    undefine op.exp_rank;
    undefine op.fwd;
    undefine op.exports;
  end;
end;

-- CONSUMERS

procedure PopVerdict();
begin
  assert vrd_fifo[0] = 0 "verdicts leave in issue order, none lost or repeated";
  vrd_level := vrd_level - 1;
  vrd_out := vrd_out - 1;
  for i := 0 to VRD_DEPTH - 1 do
    if i < vrd_level then
      assert vrd_fifo[i + 1] > 0 "verdict repeated";
      vrd_fifo[i] := vrd_fifo[i + 1] - 1;
    else
      undefine vrd_fifo[i];
    end;
  end;
  for a: InFlight do
    if Busy(a) & !isundefined(pipe[a].vrd_rank) then
      assert pipe[a].vrd_rank > 0 "verdict left before its op wrote back";
      pipe[a].vrd_rank := pipe[a].vrd_rank - 1;
    end;
  end;
end;

procedure PopExport();
begin
  assert exp_fifo[0] = 0 "exports leave in issue order, none lost or repeated";
  exp_level := exp_level - 1;
  exp_out := exp_out - 1;
  for i := 0 to EXP_DEPTH - 1 do
    if i < exp_level then
      assert exp_fifo[i + 1] > 0 "export repeated";
      exp_fifo[i] := exp_fifo[i + 1] - 1;
    else
      undefine exp_fifo[i];
    end;
  end;
  for a: InFlight do
    if Busy(a) & !isundefined(pipe[a].exp_rank) then
      assert pipe[a].exp_rank > 0 "export left before its op wrote back";
      pipe[a].exp_rank := pipe[a].exp_rank - 1;
    end;
  end;
end;

-- ONE CYCLE

procedure Shift();
var
  result: Stats;
begin
  for a := KEEP_SLOTS to WINDOW + 2 by -1 do
    kept[a] := kept[a - 1];
  end;
  alias op: pipe[WINDOW] do
    undefine result;
    if Busy(WINDOW) then
      assert op.written "every op writes back at c16";
      if Stays(op.act) then
        result := op.stats_out;
      end;
    end;
    kept[WINDOW + 1] := result;
  end;
  for a := WINDOW to 1 by -1 do
    pipe[a] := pipe[a - 1];
  end;
  undefine pipe[0];
end;

procedure Step(timer: boolean; vrd_pop: boolean; exp_pop: boolean);
begin
  -- records leave at the start of the cycle
  if vrd_pop then
    PopVerdict();
  end;
  if exp_pop then
    PopExport();
  end;

  if phase = 0 then
    Issue(timer);
  end;

  -- stages in this phase
  if phase = WB_CYCLE % SLOT & Busy(WB_CYCLE / SLOT) then
    Writeback(WB_CYCLE / SLOT);
  end;
  if phase = ALU_OUT_CYCLE % SLOT & Busy(ALU_OUT_CYCLE / SLOT) then
    AluOut(ALU_OUT_CYCLE / SLOT);
  end;
  if phase = ALU_IN_CYCLE % SLOT & Busy(ALU_IN_CYCLE / SLOT) then
    AluIn(ALU_IN_CYCLE / SLOT);
  end;
  if phase = LOOKUP_CYCLE % SLOT & Busy(LOOKUP_CYCLE / SLOT) then
    Lookup(LOOKUP_CYCLE / SLOT);
  end;

  -- credits from records that left
  if vrd_pop then
    vrd_credit := vrd_credit + 1;
  end;
  if exp_pop then
    exp_credit := exp_credit + 1;
  end;

  if phase = SLOT - 1 then
    -- results nobody reads again
    for a: Kept do
      if Known(kept[a]) & !Referenced(a) then
        undefine kept[a];
      end;
    end;
    Shift();
  end;

  phase := (phase + 1) % SLOT;
end;

-- ENVIRONMENT

-- A transition covers one slot and evaluates its three cycles in turn. The
-- arrival, aging timer and flush request are taken at c0. Each consumer takes
-- at most one record per slot, in its last cycle, because credits are only
-- spent at issue and so no issue timing is lost.
function Consumers(vrd_pop: boolean; exp_pop: boolean): boolean;
begin
  if VRD_STALLS = 0 & vrd_pop != (vrd_level > 0) then
    return false;
  end;
  if EXP_STALLS = 0 & exp_pop != (exp_level > 0) then
    return false;
  end;
  return (vrd_pop -> vrd_level > 0) & (exp_pop -> exp_level > 0);
end;

procedure Slot(timer: boolean; flush: boolean; vrd_pop: boolean; exp_pop: boolean);
begin
  if flush then
    flush_busy := true;
    flush_next := 0;
  end;
  Step(timer & !flush, false, false);
  Step(false, false, false);
  Step(false, vrd_pop, exp_pop);
end;

ruleset timer: boolean; flush: boolean; vrd_pop: boolean; exp_pop: boolean do

  rule "slot"
    (timer -> !flush_busy) & (flush -> !flush_busy)
    & Consumers(vrd_pop, exp_pop)
  ==>
  begin
    Slot(timer, flush, vrd_pop, exp_pop);
  end;

  ruleset f: Flow do
    rule "slot, packet arrives"
      isundefined(head) & (timer -> !flush_busy) & (flush -> !flush_busy)
      & Consumers(vrd_pop, exp_pop)
    ==>
    begin
      head := f;
      Slot(timer, flush, vrd_pop, exp_pop);
    end;
  end;

end;

startstate
begin
  phase := 0;
  undefine pipe;
  undefine kept;
  for w: Way do
    Invalidate(ram[w]);
    Invalidate(serial[w]);
  end;
  undefine ram_q;
  undefine serial_q;
  undefine head;
  age_next := 0;
  flush_busy := false;
  flush_next := 0;
  pkt_run := 0;
  vrd_credit := VRD_DEPTH;
  exp_credit := EXP_DEPTH;
  undefine vrd_fifo;
  vrd_level := 0;
  undefine exp_fifo;
  exp_level := 0;
  vrd_out := 0;
  exp_out := 0;
  pkt_blocked := 0;
  flush_wait := 0;
end;

-- PROPERTIES

function Drained(): boolean;
begin
  for a: InFlight do
    if Busy(a) & !pipe[a].written then
      return false;
    end;
  end;
  return true;
end;

function ExportHolders(): 0..WINDOW+1;
var
  n: 0..WINDOW+1;
begin
  n := 0;
  for a: InFlight do
    if Busy(a) & !pipe[a].written then
      if isundefined(pipe[a].act) | pipe[a].exports then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function ExportsOwed(): 0..WINDOW+1;
var
  n: 0..WINDOW+1;
begin
  n := 0;
  for a: InFlight do
    if Busy(a) & !isundefined(pipe[a].exp_rank) then
      n := n + 1;
    end;
  end;
  return n;
end;

cover "verdict FIFO full" VRD_STALLS = 0 | vrd_level = VRD_DEPTH;
cover "export FIFO full" EXP_STALLS = 0 | exp_level = EXP_DEPTH;

invariant "a flow occupies at most one way"
  forall x: Way do forall y: Way do
    (x < y & ram[x].valid & ram[y].valid) -> ram[x].tag != ram[y].tag
  end end;

invariant "drained RAM equals the serial model"
  Drained() -> forall w: Way do EntryEq(ram[w], serial[w]) end;

invariant "verdict credits conserved"
  vrd_credit + vrd_out = VRD_DEPTH;

invariant "export credits conserved"
  exp_credit + ExportHolders() + exp_level = EXP_DEPTH;

invariant "export records owed match the serial model"
  exp_out = ExportsOwed() + exp_level;
