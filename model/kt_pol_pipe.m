-- Policer pipeline model: two sets of two ways, one shared pair, the scrubber
-- and the one-slot set bypass, cycle by cycle against a serial table.
--
-- Left out: the reset sweep and time steps (no op issues during either), the
-- colour arithmetic (one policer with tolerance 0 and, with PACER, one pacer
-- with horizon 1, increment 1, the same function in both models), a second
-- policer, TAT wrap (times are offsets from the newest arrival, saturating at
-- FLOOR, where every comparison the pipeline makes is still exact), more than
-- one class, t_ref staleness (the scrub limit is one unit below the newest
-- arrival), and the register slices of the rate and output units.

-- SIZES AND TIMING

const
  SETS: 2;
  WAYS: 2;
  FLOWS: 4;                 -- flows 0 to 2 in set 0, flow 3 in set 1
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

  FAULT_NONE: 0;
  FAULT_NO_TAT_BYPASS: 1;   -- S1 takes the RAM TATs
  FAULT_NO_TAG_BYPASS: 2;   -- the view takes the RAM valid bit and tag
  FAULT_SCRUB_RAM: 3;       -- a scrub visit judges the RAM TATs
  FAULT_NO_PAIR_BYPASS: 4;  -- the pair is read at c1 without the older op's write
  FAULT: FAULT_NONE;

type
  Set: 0..SETS-1;
  Way: 0..WAYS-1;
  Flow: 0..FLOWS-1;
  Tat: FLOOR..TOP;
  Age: 0..1;
  Phase: 0..2;
  Seq: 0..SEQ_MOD-1;
  Level: 0..OUT_DEPTH;
  Run: 0..FORCE_SCRUB;
  Pair: 0..SETS*WAYS-1;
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
    set: Set;
    way: Way;                 -- visited way of a scrub, chosen way of a packet
    now: Tat;
    seq: Seq;
    ram: SetView;             -- read data, c1
    byp: array[Way] of boolean;
    view: SetView;            -- valid and tag at c1, TATs at c2
    pair: Ctx;                -- valid at c1, TATs at c2
    pair_byp: boolean;
    use_pair: boolean;        -- c3
    new_ctx: boolean;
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
  ram: array[Set] of SetView;
  pair: Ctx;
  head: Head;               -- issue head, undefined when empty
  head_waits: 0..1;
  scrub_ptr: Pair;
  pkt_run: Run;
  out_level: Level;
  reserved: Level;
  issue_seq: Seq;
  push_seq: Seq;

  serial: array[Set] of SetView;
  serial_pair: Ctx;

-- HELPERS

function SetOf(f: Flow): Set;
begin
  return (f < 3) ? 0 : 1;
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

-- Hit, else lowest invalid, else lowest idle, else the shared pair
procedure Choose(v: SetView; f: Flow; now: Tat; var way: Way; var use_pair: boolean;
                 var fresh: boolean);
var
  found: boolean;
begin
  found := false;
  use_pair := false;
  fresh := false;
  for w: Way do
    if v[w].valid & v[w].tag = f then
      assert !found "a flow holds at most one way of the bypassed view";
      found := true;
      way := w;
    end;
  end;
  if !found then
    for w: Way do
      if !found & !v[w].valid then
        found := true;
        fresh := true;
        way := w;
      end;
    end;
  end;
  if !found then
    for w: Way do
      if !found & Idle(v[w], now) then
        found := true;
        fresh := true;
        way := w;
      end;
    end;
  end;
  if !found then
    use_pair := true;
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
  for s: Set do
    for w: Way do
      ShiftCtx(ram[s][w]);
      ShiftCtx(serial[s][w]);
    end;
  end;
  ShiftCtx(pair);
  ShiftCtx(serial_pair);
  for a: Age do
    if Busy(a) then
      alias op: pipe[a] do
        assert op.now > FLOOR "an op in flight keeps an exact time";
        op.now := op.now - 1;
        for w: Way do
          ShiftCtx(op.ram[w]);
          ShiftCtx(op.view[w]);
        end;
        ShiftCtx(op.pair);
        ShiftCtx(op.ctx);
        ShiftOutcome(op.res);
        ShiftOutcome(op.want);
      end;
    end;
  end;
end;

-- SERIAL MODEL

procedure SerialApply(var op: Op);
var
  way: Way;
  use_pair: boolean;
  fresh: boolean;
  c: Ctx;
begin
  if op.kind != PKT then
    return;
  end;
  if op.keyed then
    Choose(serial[op.set], op.flow, op.now, way, use_pair, fresh);
  else
    use_pair := true;
  end;
  if use_pair then
    c := serial_pair;
    if !c.valid then
      NewCtx(c, 0, op.now);
    end;
  else
    c := serial[op.set][way];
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
    serial[op.set][way] := c;
  end;
end;

-- PIPELINE STAGES

-- c0: issue and read every way of the set
procedure Issue();
var
  forced: boolean;
  credit: boolean;
begin
  undefine pipe[0];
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
        op.set := SetOf(head.flow);
        op.ram := ram[op.set];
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
    alias op: pipe[0] do
      op.kind := SCRUB;
      op.keyed := true;
      op.now := 0;
      op.set := scrub_ptr / WAYS;
      op.way := scrub_ptr % WAYS;
      op.ram := ram[op.set];
    end;
    scrub_ptr := (scrub_ptr + 1) % (SETS * WAYS);
    pkt_run := 0;
  end;
end;

-- c1: valid bit and tag of every way and of the shared pair, from the op one
-- slot older when it writes them, else from the RAM and the pair flops
procedure View(a: Age);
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
    if op.keyed then
      for w: Way do
        op.view[w] := op.ram[w];
        op.byp[w] := false;
        if Busy(a + 1) & FAULT != FAULT_NO_TAG_BYPASS then
          if old.wr_way & old.set = op.set & old.way = w then
            op.byp[w] := true;
            op.view[w].valid := old.wr_way_valid;
            if old.wr_way_valid then
              op.view[w].tag := old.ctx.tag;
            else
              undefine op.view[w].tag;
            end;
          end;
        end;
      end;
      undefine op.ram;
    end;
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
    if op.keyed then
      skip := FAULT = FAULT_NO_TAT_BYPASS | (FAULT = FAULT_SCRUB_RAM & op.kind = SCRUB);
      for w: Way do
        if op.view[w].valid then
          if op.byp[w] & !skip then
            op.view[w].ta := old.res.ta;
            if PACER = 1 then
              op.view[w].tb := old.res.tb;
            end;
          elsif isundefined(op.view[w].ta) then
            -- a broken bypass meets whatever the RAM held
            op.view[w].ta := FLOOR;
            if PACER = 1 then
              op.view[w].tb := FLOOR;
            end;
          end;
        else
          undefine op.view[w];
          op.view[w].valid := false;
        end;
      end;
      undefine op.byp;
    end;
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
  end;
end;

-- c3 (S2): way choice, or the scrub decision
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
      if op.view[op.way].valid & Idle(op.view[op.way], tlim) then
        op.wr_way := true;
        op.wr_way_valid := false;
        cover "scrub invalidates a way" true;
      end;
      if op.pair.valid & Idle(op.pair, tlim) then
        op.wr_pair := true;
        op.wr_pair_valid := false;
      end;
    elsif op.kind = PKT then
      if op.keyed then
        Choose(op.view, op.flow, op.now, op.way, op.use_pair, fresh);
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
        op.ctx := op.view[op.way];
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
      cover "shared pair in use" op.res.shared & op.keyed;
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
      if op.wr_way_valid then
        ram[op.set][op.way].valid := true;
        ram[op.set][op.way].tag := op.ctx.tag;
        ram[op.set][op.way].ta := op.res.ta;
        if PACER = 1 then
          ram[op.set][op.way].tb := op.res.tb;
        end;
      else
        Invalidate(ram[op.set][op.way]);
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

procedure Step();
begin
  if phase = 0 then
    pipe[1] := pipe[0];
    Issue();
  end;
  -- newer op first, so that it reads the pair flops as they were before the
  -- older op writes them at the end of the cycle
  Cycle(0, phase);
  Cycle(1, 3 + phase);
  phase := (phase + 1) % 3;
end;

-- A packet that arrives at the start of a slot can issue in it
procedure Slot(arrival: Arrival; flow: Flow; advance: boolean; pop: boolean);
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
  Step();
  Step();
  Step();
  -- the older op is spent once the newer one has taken its result at c2
  undefine pipe[1];
  if pop & out_level > 0 then
    out_level := out_level - 1;
  end;
end;

-- RULES

ruleset arrival: Arrival; flow: Flow; advance: boolean; pop: boolean do
  rule "slot"
    (arrival != KEYED -> flow = 0) & (arrival = NO_PACKET -> !advance)
    & (POP_STALLS = 0 -> pop)
  ==>
  begin
    Slot(arrival, flow, advance, pop);
  end;
end;

startstate
begin
  phase := 0;
  undefine pipe;
  for s: Set do
    for w: Way do
      Invalidate(ram[s][w]);
      Invalidate(serial[s][w]);
    end;
  end;
  Invalidate(pair);
  Invalidate(serial_pair);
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

-- A flow's TATs as a packet at the newest time would meet them
function EffA(t: SetView; f: Flow): Tat;
begin
  for w: Way do
    if t[w].valid & t[w].tag = f then
      return Max(t[w].ta, 0);
    end;
  end;
  return 0;
end;

function EffB(t: SetView; f: Flow): Tat;
begin
  if PACER = 0 then
    return 0;
  end;
  for w: Way do
    if t[w].valid & t[w].tag = f then
      return Max(t[w].tb, 0);
    end;
  end;
  return 0;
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

invariant "a flow holds at most one way"
  forall s: Set do forall x: Way do forall y: Way do
    (x < y & ram[s][x].valid & ram[s][y].valid) -> ram[s][x].tag != ram[s][y].tag
  end end end;

invariant "drained meter state equals serial application"
  Drained() ->
    (forall f: Flow do
       EffA(ram[SetOf(f)], f) = EffA(serial[SetOf(f)], f)
       & EffB(ram[SetOf(f)], f) = EffB(serial[SetOf(f)], f)
     end
     & EffPairA(pair) = EffPairA(serial_pair) & EffPairB(pair) = EffPairB(serial_pair));

invariant "output credits conserved"
  out_level + reserved <= OUT_DEPTH;
