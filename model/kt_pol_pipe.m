-- SIZES AND TIMING

const
  SUBS: 2;
  SETS: 2;                  -- sets of each sub-table
  WAYS: 2;
  FLOWS: 3;                 -- candidate sets in CandSet
  FLOOR: -1;                -- TAT offsets saturate here
  TOP: 2;
  TOL: 0;                   -- policer tolerance
  MARGIN: 1;                -- largest tolerance, below t_ref for the scrub
  HORIZON: 1;
  INC: 1;
  OUT_DEPTH: 3;
  FORCE_SCRUB: 2;           -- packet slots before a scrub is forced
  SEQ_MOD: 2;
  PACER: 0;                 -- 1: meter B paces, 0: meter B is not applied
  RED_DROP: 0;              -- 1: red packets are dropped
  POP_STALLS: 0;            -- 1: the output queue may hold its head
  STEPS: 1;                 -- 1: time steps may sweep the table
  OTHERS: 0;                -- 1: packets that are not keyed or not metered arrive
  SCRUB_ANY: 1;             -- 1: a scrub visits any way, 0: the ways in turn

  FAULT_NONE: 0;
  FAULT_NO_TAT_BYPASS: 1;   -- S1 takes the RAM TATs
  FAULT_NO_TAG_BYPASS: 2;   -- the view takes the RAM valid bit and tag
  FAULT_SCRUB_RAM: 3;       -- a scrub visit judges the RAM TATs
  FAULT_NO_PAIR_BYPASS: 4;  -- the pair is read at c1 without the older op's write
  FAULT_BOTH_SETS: 5;       -- a packet bypasses an older packet only if both candidate sets match
  FAULT_SWEEP_SUB0: 6;      -- the sweep clears sub-table 0 only
  FAULT_IDLE_HIT: 7;        -- an idle way with the tag is a hit
  FAULT: FAULT_NONE;

type
  Sub: 0..SUBS-1;
  Set: 0..SETS-1;
  Way: 0..WAYS-1;
  Flow: 0..FLOWS-1;
  Tat: FLOOR..TOP;
  Age: 0..1;
  Phase: 0..2;
  Seq: 0..SEQ_MOD-1;
  Level: 0..OUT_DEPTH;
  Run: 0..FORCE_SCRUB;
  Pair: 0..SUBS*SETS*WAYS-1;
  Count: 0..WAYS;
  Kind: enum { PKT, UNMETERED, SCRUB };
  Colour: enum { GREEN, RED };
  Cause: enum { NONE, DROP_RED, DROP_PACE };
  Arrival: enum { NO_PACKET, KEYED, NOT_KEYED, UNMETERED_PKT };

  Ctx: record
    valid: boolean;
    tag: Flow;
    ta: Tat;
    tb: Tat;
  end;

  SetView: array[Way] of Ctx;
  Cands: array[Sub] of SetView;       -- one candidate set of each sub-table
  Table: array[Sub] of array[Set] of SetView;

  Outcome: record
    shared: boolean;
    colour: Colour;
    cause: Cause;
    delay: 0..HORIZON;
    ta: Tat;
    tb: Tat;
  end;

  Op: record
    kind: Kind;
    keyed: boolean;
    flow: Flow;
    cand: array[Sub] of Set;  -- a scrub has only its visited set
    sub: Sub;                 -- visited or chosen way
    way: Way;
    now: Tat;
    seq: Seq;
    ram: Cands;               -- read data, c1
    byp: array[Sub] of array[Way] of boolean;
    view: Cands;              -- valid and tag at c1, TATs at c2
    pair: Ctx;                -- valid at c1, TATs at c2
    pair_byp: boolean;
    use_pair: boolean;        -- c3
    ctx: Ctx;
    wr_way: boolean;
    wr_way_valid: boolean;
    wr_pair: boolean;
    wr_pair_valid: boolean;
    res: Outcome;             -- c4
    want: Outcome;            -- serial model at issue
  end;

  Head: record
    kind: Kind;
    keyed: boolean;
    flow: Flow;
  end;

-- STATE

var
  phase: Phase;
  pipe: array[Age] of Op;
  ram: Table;
  pair: Ctx;
  head: Head;               -- issue head, undefined when empty
  head_waits: 0..1;
  scrub_ptr: Pair;
  pkt_run: Run;
  out_level: Level;
  reserved: Level;
  issue_seq: Seq;
  push_seq: Seq;

  serial: Table;
  serial_pair: Ctx;

-- HELPERS

-- Flows 0 and 1 share both candidate sets. With two sets, flow 2 shares
-- only set 0 of sub-table 0 with them.
function CandSet(f: Flow; s: Sub): Set;
begin
  if SETS = 1 | s = 0 then
    return 0;
  end;
  return (f = 2) ? 1 : 0;
end;

function Other(s: Sub): Sub;
begin
  return 1 - s;
end;

function Sat(x: -8..8): Tat;
begin
  if x < FLOOR then
    return FLOOR;
  end;
  assert x <= TOP "TAT offset above the modelled range";
  return x;
end;

function Max(x: Tat; y: Tat): Tat;
begin
  return (x > y) ? x : y;
end;

function Busy(a: Age): boolean;
begin
  return !isundefined(pipe[a].kind);
end;

function Reads(op: Op; s: Sub): boolean;
begin
  return op.kind = PKT & op.keyed | op.kind = SCRUB & op.sub = s;
end;

function Idle(c: Ctx; t: Tat): boolean;
begin
  return c.ta <= t & (PACER = 0 | c.tb <= t);
end;

-- Metering of one context, both models
procedure Meter(c: Ctx; now: Tat; shared: boolean; var o: Outcome);
var
  r: Tat;
begin
  o.shared := shared;
  o.delay := 0;
  o.cause := NONE;
  o.colour := (c.ta - now <= TOL) ? GREEN : RED;
  o.ta := Max(c.ta, now);
  if PACER = 1 then
    o.tb := Max(c.tb, now);
  end;
  if o.colour = RED & RED_DROP = 1 then
    o.cause := DROP_RED;
  elsif PACER = 1 & Max(c.tb, now) - now > HORIZON then
    o.cause := DROP_PACE;
  else
    if PACER = 1 then
      r := Max(c.tb, now);
      o.delay := r - now;
      o.tb := Sat(r + INC);
    end;
    if o.colour = GREEN then
      o.ta := Sat(Max(c.ta, now) + INC);
    end;
  end;
end;

-- Hit on a busy way with the tag, sub-table 0 first. On a miss the set with
-- fewer busy ways (sub-table 0 on a tie), in it the flow's own idle way, else
-- the lowest invalid way, else the lowest idle way, else the pair.
procedure Choose(v: Cands; f: Flow; now: Tat; var sub: Sub; var way: Way;
                 var use_pair: boolean; var fresh: boolean);
var
  found: boolean;
  busy: array[Sub] of Count;
  twin: boolean;
begin
  found := false;
  use_pair := false;
  fresh := false;
  twin := false;
  for s: Sub do
    for w: Way do
      if v[s][w].valid & v[s][w].tag = f then
        if !Idle(v[s][w], now) | FAULT = FAULT_IDLE_HIT then
          assert !found "a flow holds at most one busy way of the bypassed view";
          if !found then
            sub := s;
            way := w;
          end;
          found := true;
        else
          twin := true;
        end;
      end;
    end;
  end;
  if found then
    cover "hit in sub-table 1" sub = 1;
    return;
  end;

  for s: Sub do
    busy[s] := 0;
    for w: Way do
      if v[s][w].valid & !Idle(v[s][w], now) then
        busy[s] := busy[s] + 1;
      end;
    end;
  end;
  sub := (busy[1] < busy[0]) ? 1 : 0;
  fresh := true;
  for w: Way do
    if !found & v[sub][w].valid & v[sub][w].tag = f then
      found := true;
      way := w;
      cover "own idle way taken again" true;
    end;
  end;
  for w: Way do
    if !found & !v[sub][w].valid then
      found := true;
      way := w;
    end;
  end;
  for w: Way do
    if !found & Idle(v[sub][w], now) then
      found := true;
      way := w;
    end;
  end;
  if found then
    cover "miss placed in sub-table 1" sub = 1;
    cover "tie to sub-table 0 with busy ways" WAYS = 1 | busy[0] = busy[1] & busy[0] > 0;
    cover "idle way replaced" v[sub][way].valid;
    cover "idle way of the tag left in the other set" twin & !(v[sub][way].valid & v[sub][way].tag = f);
  else
    use_pair := true;
    fresh := false;
    undefine sub;
    undefine way;
  end;
end;

procedure NewCtx(var c: Ctx; f: Flow; now: Tat);
begin
  c.valid := true;
  c.tag := f;
  c.ta := now;
  if PACER = 1 then
    c.tb := now;
  end;
end;

procedure Invalidate(var c: Ctx);
begin
  undefine c;
  c.valid := false;
end;

procedure ShiftCtx(var c: Ctx);
begin
  if !isundefined(c.ta) then
    c.ta := Sat(c.ta - 1);
  end;
  if !isundefined(c.tb) then
    c.tb := Sat(c.tb - 1);
  end;
end;

procedure ShiftOutcome(var o: Outcome);
begin
  if !isundefined(o.ta) then
    o.ta := Sat(o.ta - 1);
  end;
  if !isundefined(o.tb) then
    o.tb := Sat(o.tb - 1);
  end;
end;

-- Time moves on by one: every stored time is an offset from the newest arrival
procedure Advance();
begin
  for s: Sub do
    for t: Set do
      for w: Way do
        ShiftCtx(ram[s][t][w]);
        ShiftCtx(serial[s][t][w]);
      end;
    end;
  end;
  ShiftCtx(pair);
  ShiftCtx(serial_pair);
  for a: Age do
    if Busy(a) then
      alias op: pipe[a] do
        assert op.now > FLOOR "an op in flight keeps an exact time";
        op.now := op.now - 1;
        for s: Sub do
          for w: Way do
            ShiftCtx(op.ram[s][w]);
            ShiftCtx(op.view[s][w]);
          end;
        end;
        ShiftCtx(op.pair);
        ShiftCtx(op.ctx);
        ShiftOutcome(op.res);
        ShiftOutcome(op.want);
      end;
    end;
  end;
end;

procedure ClearTable(var t: Table; var p: Ctx; subs: 0..SUBS);
begin
  for s: Sub do
    if s < subs then
      for u: Set do
        for w: Way do
          Invalidate(t[s][u][w]);
        end;
      end;
    end;
  end;
  Invalidate(p);
end;

-- SERIAL MODEL

-- The serial table is never scrubbed, so every outcome compared against it
-- also shows that scrubs changed none.

procedure SerialApply(var op: Op);
var
  cands: Cands;
  sub: Sub;
  way: Way;
  use_pair: boolean;
  fresh: boolean;
  c: Ctx;
begin
  if op.kind != PKT then
    return;
  end;
  if op.keyed then
    for s: Sub do
      cands[s] := serial[s][op.cand[s]];
    end;
    Choose(cands, op.flow, op.now, sub, way, use_pair, fresh);
  else
    use_pair := true;
  end;
  if use_pair then
    c := serial_pair;
    if !c.valid then
      NewCtx(c, 0, op.now);
    end;
  else
    c := serial[sub][op.cand[sub]][way];
    if fresh then
      NewCtx(c, op.flow, op.now);
    end;
  end;
  Meter(c, op.now, use_pair, op.want);
  c.ta := op.want.ta;
  if PACER = 1 then
    c.tb := op.want.tb;
  end;
  if use_pair then
    undefine c.tag;
    serial_pair := c;
  else
    serial[sub][op.cand[sub]][way] := c;
  end;
end;

-- PIPELINE STAGES

-- c0: issue and read both candidate sets, or the visited set of a scrub
procedure Issue(hold: boolean; visit: Pair);
var
  forced: boolean;
  credit: boolean;
  q: Pair;
begin
  undefine pipe[0];
  if hold then
    return;
  end;
  forced := pkt_run = FORCE_SCRUB;
  credit := out_level + reserved < OUT_DEPTH;
  if !isundefined(head.kind) & credit & !forced then
    alias op: pipe[0] do
      op.kind := head.kind;
      op.keyed := head.keyed;
      op.now := 0;
      op.seq := issue_seq;
      if head.keyed then
        op.flow := head.flow;
        for s: Sub do
          op.cand[s] := CandSet(head.flow, s);
          op.ram[s] := ram[s][op.cand[s]];
        end;
      end;
    end;
    issue_seq := (issue_seq + 1) % SEQ_MOD;
    reserved := reserved + 1;
    if pkt_run < FORCE_SCRUB then
      pkt_run := pkt_run + 1;
    end;
    undefine head;
    head_waits := 0;
    SerialApply(pipe[0]);
  else
    if !isundefined(head.kind) & credit then
      assert head_waits = 0 "a waiting packet with a credit issues within two slots";
      head_waits := 1;
    end;
    q := (SCRUB_ANY = 1) ? visit : scrub_ptr;
    alias op: pipe[0] do
      op.kind := SCRUB;
      op.keyed := true;
      op.now := 0;
      op.sub := q / (SETS * WAYS);
      op.cand[op.sub] := (q / WAYS) % SETS;
      op.way := q % WAYS;
      op.ram[op.sub] := ram[op.sub][op.cand[op.sub]];
    end;
    if SCRUB_ANY = 0 then
      scrub_ptr := (scrub_ptr + 1) % (SUBS * SETS * WAYS);
    end;
    pkt_run := 0;
  end;
end;

-- c1: valid bit and tag of every way read and of the shared pair, from the
-- op one slot older when it writes them, else from the RAM and the pair flops
procedure View(a: Age);
var
  hit: boolean;
begin
  alias op: pipe[a]; old: pipe[a + 1] do
    if op.kind = UNMETERED then
      return;
    end;
    op.pair := pair;
    op.pair_byp := false;
    if Busy(a + 1) & FAULT != FAULT_NO_PAIR_BYPASS then
      if old.wr_pair then
        op.pair_byp := true;
        op.pair.valid := old.wr_pair_valid;
      end;
    end;
    for s: Sub do
      if Reads(op, s) then
        for w: Way do
          op.view[s][w] := op.ram[s][w];
          op.byp[s][w] := false;
          if Busy(a + 1) & FAULT != FAULT_NO_TAG_BYPASS then
            hit := false;
            if old.wr_way then
              hit := old.sub = s & old.cand[s] = op.cand[s] & old.way = w;
            end;
            if hit & FAULT = FAULT_BOTH_SETS & old.kind = PKT & op.kind = PKT then
              hit := old.cand[Other(s)] = op.cand[Other(s)];
            end;
            if hit then
              cover "bypass between ops sharing one candidate set"
                SETS = 1 | old.kind = PKT & op.kind = PKT & old.cand[Other(s)] != op.cand[Other(s)];
              cover "bypass into sub-table 1" s = 1;
              op.byp[s][w] := true;
              op.view[s][w].valid := old.wr_way_valid;
              if old.wr_way_valid then
                op.view[s][w].tag := old.ctx.tag;
              else
                undefine op.view[s][w].tag;
              end;
            end;
          end;
        end;
      end;
    end;
    undefine op.ram;
  end;
end;

-- c2 (S1): TATs of every way and of the pair from the result of the op one
-- slot older when it writes them
procedure Tats(a: Age);
var
  skip: boolean;
begin
  alias op: pipe[a]; old: pipe[a + 1] do
    if op.kind = UNMETERED then
      return;
    end;
    skip := FAULT = FAULT_NO_TAT_BYPASS | (FAULT = FAULT_SCRUB_RAM & op.kind = SCRUB);
    for s: Sub do
      if Reads(op, s) then
        for w: Way do
          if op.view[s][w].valid then
            if op.byp[s][w] & !skip then
              op.view[s][w].ta := old.res.ta;
              if PACER = 1 then
                op.view[s][w].tb := old.res.tb;
              end;
            elsif isundefined(op.view[s][w].ta) then
              -- a broken bypass meets whatever the RAM held
              op.view[s][w].ta := FLOOR;
              if PACER = 1 then
                op.view[s][w].tb := FLOOR;
              end;
            end;
          else
            undefine op.view[s][w];
            op.view[s][w].valid := false;
          end;
        end;
      end;
    end;
    undefine op.byp;
    if op.pair.valid then
      if op.pair_byp then
        op.pair.ta := old.res.ta;
        if PACER = 1 then
          op.pair.tb := old.res.tb;
        end;
      elsif isundefined(op.pair.ta) then
        op.pair.ta := FLOOR;
        if PACER = 1 then
          op.pair.tb := FLOOR;
        end;
      end;
    else
      undefine op.pair;
      op.pair.valid := false;
    end;
    undefine op.pair_byp;

    -- scrub fields that c3 will not read
    if op.kind = SCRUB then
      alias v: op.view[op.sub][op.way] do
        if v.valid & Idle(v, Sat(1 - MARGIN)) then
          undefine v.tag;
          for w: Way do
            if w != op.way then
              undefine op.view[op.sub][w];
            end;
          end;
        else
          undefine op.view;
          undefine op.sub;
          undefine op.cand;
          undefine op.way;
        end;
      end;
    end;
  end;
end;

-- c3 (S2): hit and way choice, or the scrub decision
procedure Lookup(a: Age);
var
  tlim: Tat;
  fresh: boolean;
begin
  alias op: pipe[a] do
    op.wr_way := false;
    op.wr_pair := false;
    if op.kind = SCRUB then
      tlim := Sat(0 - MARGIN);
      if !isundefined(op.sub) then
        if op.view[op.sub][op.way].valid & Idle(op.view[op.sub][op.way], tlim) then
          op.wr_way := true;
          op.wr_way_valid := false;
          cover "scrub invalidates a way" true;
          cover "scrub invalidates a way of sub-table 1" op.sub = 1;
        end;
      end;
      if op.pair.valid & Idle(op.pair, tlim) then
        op.wr_pair := true;
        op.wr_pair_valid := false;
      end;
    elsif op.kind = PKT then
      if op.keyed then
        Choose(op.view, op.flow, op.now, op.sub, op.way, op.use_pair, fresh);
      else
        op.use_pair := true;
        fresh := false;
      end;
      if op.use_pair then
        op.ctx := op.pair;
        if !op.ctx.valid then
          NewCtx(op.ctx, 0, op.now);
        end;
        op.wr_pair := true;
        op.wr_pair_valid := true;
      else
        op.ctx := op.view[op.sub][op.way];
        if fresh then
          NewCtx(op.ctx, op.flow, op.now);
        end;
        op.wr_way := true;
        op.wr_way_valid := true;
      end;
    end;
    undefine op.view;
    undefine op.pair;
  end;
end;

-- c4 (S3): metering, and the shared pair written at the end of the cycle
procedure Result(a: Age);
begin
  alias op: pipe[a] do
    if op.kind = PKT then
      Meter(op.ctx, op.now, op.use_pair, op.res);
      assert op.res.shared = op.want.shared & op.res.colour = op.want.colour
             & op.res.cause = op.want.cause & op.res.delay = op.want.delay
             "outcome equals serial application";
      assert op.res.ta = op.want.ta & (PACER = 0 | op.res.tb = op.want.tb)
             "meter state equals serial application";
      undefine op.want;
      cover "red packet" op.res.colour = RED;
      cover "keyed packet on the shared pair" WAYS = 2 | op.res.shared & op.keyed;
      cover "pace overflow" PACER = 0 | RED_DROP = 1 | op.res.cause = DROP_PACE;
      cover "red drop" RED_DROP = 0 | op.res.cause = DROP_RED;
    end;
    if op.wr_pair then
      if op.wr_pair_valid then
        pair.valid := true;
        undefine pair.tag;
        pair.ta := op.res.ta;
        if PACER = 1 then
          pair.tb := op.res.tb;
        end;
      else
        Invalidate(pair);
      end;
    end;
  end;
end;

-- c5: way writeback (phase 2) and the push to the output queue
procedure Writeback(a: Age);
begin
  assert phase != 0 "no RAM write in phase 0";
  alias op: pipe[a] do
    if op.wr_way then
      alias e: ram[op.sub][op.cand[op.sub]][op.way] do
        if op.wr_way_valid then
          e.valid := true;
          e.tag := op.ctx.tag;
          e.ta := op.res.ta;
          if PACER = 1 then
            e.tb := op.res.tb;
          end;
        else
          Invalidate(e);
        end;
      end;
    end;
    if op.kind != SCRUB then
      assert op.seq = push_seq "results pushed in issue order, none lost or repeated";
      assert out_level < OUT_DEPTH "output queue overflow";
      push_seq := (push_seq + 1) % SEQ_MOD;
      reserved := reserved - 1;
      out_level := out_level + 1;
    end;
  end;
end;

procedure Cycle(a: Age; c: 0..5);
begin
  if !Busy(a) then
    return;
  end;
  if c = 1 then View(a);
  elsif c = 2 then Tats(a);
  elsif c = 3 then Lookup(a);
  elsif c = 4 then Result(a);
  elsif c = 5 then Writeback(a);
  end;
end;

procedure Step(hold: boolean; visit: Pair);
begin
  if phase = 0 then
    pipe[1] := pipe[0];
    Issue(hold, visit);
  end;
  -- newer op first, so that it reads the pair flops as they were before the
  -- older op writes them at the end of the cycle
  Cycle(0, phase);
  Cycle(1, 3 + phase);
  phase := (phase + 1) % 3;
end;

procedure EndSlot(pop: boolean);
begin
  -- the older op is spent once the newer one has taken its result at c2
  undefine pipe[1];
  if pop & out_level > 0 then
    out_level := out_level - 1;
  end;

  -- Order numbers are kept relative to the next push, which changes no check
  -- and keeps their absolute values out of the state.
  if Busy(0) & pipe[0].kind != SCRUB then
    pipe[0].seq := (pipe[0].seq + SEQ_MOD - push_seq) % SEQ_MOD;
  end;
  issue_seq := (issue_seq + SEQ_MOD - push_seq) % SEQ_MOD;
  push_seq := 0;
end;

-- A packet that arrives at the start of a slot can issue in it
procedure Slot(arrival: Arrival; flow: Flow; advance: boolean; pop: boolean; visit: Pair);
begin
  if arrival != NO_PACKET & isundefined(head.kind) then
    if advance then
      Advance();
    end;
    head.keyed := arrival = KEYED;
    head.kind := (arrival = UNMETERED_PKT) ? UNMETERED : PKT;
    if arrival = KEYED then
      head.flow := flow;
    end;
  end;
  Step(false, visit);
  Step(false, visit);
  Step(false, visit);
  EndSlot(pop);
end;

-- A time step once every accepted packet has issued: the port is held for a
-- slot, the older op writes back, and the sweep then clears both sub-tables
-- and the pair
procedure TimeStep(pop: boolean);
begin
  Step(true, 0);
  Step(true, 0);
  Step(true, 0);
  EndSlot(pop);
  ClearTable(ram, pair, (FAULT = FAULT_SWEEP_SUB0) ? 1 : SUBS);
  ClearTable(serial, serial_pair, SUBS);
end;

-- RULES

-- The slot issues a scrub when no packet can issue
function Scrubs(arrival: Arrival): boolean;
begin
  return isundefined(head.kind) & arrival = NO_PACKET | pkt_run = FORCE_SCRUB
         | out_level + reserved >= OUT_DEPTH;
end;

ruleset arrival: Arrival; flow: Flow; advance: boolean; pop: boolean; visit: Pair do
  rule "slot"
    (arrival != KEYED -> flow = 0) & (arrival = NO_PACKET -> !advance)
    & (OTHERS = 0 -> arrival = KEYED | arrival = NO_PACKET)
    & (POP_STALLS = 0 -> pop)
    & (visit != 0 -> SCRUB_ANY = 1 & Scrubs(arrival))
  ==>
  begin
    Slot(arrival, flow, advance, pop, visit);
  end;
end;

ruleset pop: boolean do
  rule "time step"
    STEPS = 1 & isundefined(head.kind) & (POP_STALLS = 0 -> pop)
  ==>
  begin
    TimeStep(pop);
  end;
end;

startstate
begin
  phase := 0;
  undefine pipe;
  ClearTable(ram, pair, SUBS);
  ClearTable(serial, serial_pair, SUBS);
  undefine head;
  head_waits := 0;
  scrub_ptr := 0;
  pkt_run := 0;
  out_level := 0;
  reserved := 0;
  issue_seq := 0;
  push_seq := 0;
end;

-- PROPERTIES

-- Between slots the older op has written back and the newer one has not
function Drained(): boolean;
begin
  return !Busy(0) | pipe[0].kind != PKT;
end;

-- A flow's TATs as a packet at the newest time would meet them. Any way of
-- the flow other than its busy one is idle and gives 0.
function EffA(t: Table; f: Flow): Tat;
var
  e: Tat;
begin
  e := 0;
  for s: Sub do
    for w: Way do
      alias c: t[s][CandSet(f, s)][w] do
        if c.valid & c.tag = f then
          e := Max(e, c.ta);
        end;
      end;
    end;
  end;
  return e;
end;

function EffB(t: Table; f: Flow): Tat;
var
  e: Tat;
begin
  e := 0;
  if PACER = 1 then
    for s: Sub do
      for w: Way do
        alias c: t[s][CandSet(f, s)][w] do
          if c.valid & c.tag = f then
            e := Max(e, c.tb);
          end;
        end;
      end;
    end;
  end;
  return e;
end;

function EffPairA(c: Ctx): Tat;
begin
  return c.valid ? Max(c.ta, 0) : 0;
end;

function EffPairB(c: Ctx): Tat;
begin
  if PACER = 0 | !c.valid then
    return 0;
  end;
  return Max(c.tb, 0);
end;

invariant "a way holds only a flow whose candidate set it is"
  forall s: Sub do forall u: Set do forall w: Way do
    ram[s][u][w].valid -> CandSet(ram[s][u][w].tag, s) = u
  end end end;

-- Busy at the newest arrival
function BusyAt(c: Ctx): boolean;
begin
  return c.valid & !Idle(c, 0);
end;

invariant "a flow holds at most one busy way of its two candidate sets"
  forall f: Flow do
    forall s: Sub do forall x: Way do forall r: Sub do forall y: Way do
      ((s < r | s = r & x < y)
       & BusyAt(ram[s][CandSet(f, s)][x]) & ram[s][CandSet(f, s)][x].tag = f)
      -> !(BusyAt(ram[r][CandSet(f, r)][y]) & ram[r][CandSet(f, r)][y].tag = f)
    end end end end
  end;

invariant "a tag never holds two ways of one set"
  forall s: Sub do forall u: Set do forall x: Way do forall y: Way do
    (x < y & ram[s][u][x].valid & ram[s][u][y].valid)
    -> ram[s][u][x].tag != ram[s][u][y].tag
  end end end end;

invariant "drained meter state equals serial application"
  Drained() ->
    (forall f: Flow do
       EffA(ram, f) = EffA(serial, f) & EffB(ram, f) = EffB(serial, f)
     end
     & EffPairA(pair) = EffPairA(serial_pair) & EffPairB(pair) = EffPairB(serial_pair));

invariant "output credits conserved"
  out_level + reserved <= OUT_DEPTH;
