============================
Update pipeline Murphi model
============================

``model/kt_update_pipe.m`` models ``kt_update_pipe`` together with the flow
table RAM, the state forwarding of the feature ALU, the scanner's walk, the
credits and the two output FIFOs, cycle by cycle, and checks it exhaustively
against a serial model of the flow table. It was written from the pipeline
timing (Microarchitecture, section Operation timeline) at the same time as
the pipeline RTL, independently of that RTL. ``make model`` runs it outside CI
with rumur (Debian package ``rumur``), whose C output is compiled with
``-O2 -mcx16``. Everything it builds goes to ``$(BUILD)/model``.

What is modelled
================

One set with two ways is shared by three flows, so a miss with both ways
valid must evict. Every transition of the model is one slot of three cycles,
and the three cycles are evaluated in turn inside it, so every stage acts in
its own cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - In the model
   * - Issue
     - c0 of a slot. The op reserves an export credit, and a packet op also a
       verdict credit. Both way RAMs are read.
   * - Lookup
     - c2. The RAM data is overlaid, way by way, with the valid bit, tag,
       count and last arrival written by the newest of the ops one to five
       slots older. Hit, victim choice, aging and flush decisions, the
       forwarding distance and the export decision are made on this view.
       An op that will not export returns its export credit.
   * - Stats forwarding
     - c13. The op takes the statistics from the result of the op at the
       forwarding distance, or from its own RAM read when the distance is 0.
   * - Result
     - c15.
   * - Writeback
     - c16 (phase 1), in issue order. A victim's export record is formed from
       the same forwarding source. The verdict is pushed.
   * - In-flight table
     - Indexed by slot age. Overlay fields are read up to age 5 and results
       are kept to age 10. This is the lifetime rule, by which an entry lives
       until the youngest op that read the RAM before its writeback has
       formed its export.
   * - Ops
     - Packet (hit, or insert into the lowest invalid way, else the way idle
       longest, ties to way 0), aging and flush, one way per scanner op.
   * - Scanner
     - Flush walks way 0 then way 1 once, and ``flush_busy`` falls at the
       writeback of the op on the last way. Aging walks both ways in turn
       and is paused while ``flush_busy`` is high. A walking flush is owed a
       slot after two packet slots.
   * - Consumers
     - Either always ready, or stalling at will. Each takes at most one
       record per slot. A credit returned by a record that leaves, or at
       lookup, can be spent at the next issue.

The abstractions are these.

* Time moves one unit per issued op. The last arrival of an entry is kept as
  its idle time, the number of ops issued since it was written, saturating
  at 2. Aging evicts above a timeout of 1, so an entry written by the op just
  before is spared and one written two ops earlier is not.
* The packet count is kept modulo 2 and is carried by the in-flight table.
  The statistics are an owner flow and an update count modulo 2, carried
  through the ALU forwarding. Every op is compared with the serial model, so
  one lost or repeated update shows at the op that makes it. Modulo 4 costs
  about three and a half times the states.
* Records carry their place in issue order as a distance from the record
  the consumer expects next, which keeps absolute sequence numbers out of the
  state. Fields that no later cycle reads are undefined.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Where it is checked
   * - The bypassed view equals the serial set before the op
     - Lookup, both ways: valid, tag, count, idle time
   * - Way, action and export decision as in serial order
     - Lookup
   * - Count and last arrival after the op, and the victim's, as serial
     - Lookup
   * - Statistics after the op equal serial application
     - Result (c15)
   * - The export carries the victim's newest statistics
     - Writeback
   * - A flow occupies at most one way
     - Every state (RAM) and every lookup view
   * - The drained RAM equals the serial model
     - Every state with no op in flight
   * - Verdicts and exports leave in issue order, none lost or repeated
     - Each record taken by a consumer
   * - Credits conserved, no FIFO overflow
     - Every state, every push
   * - Every op writes back at c16, never a RAM write in phase 0
     - Writeback and the end of the slot
   * - A waiting packet with both credits issues within one slot
     - Issue
   * - At most two packets pass a walking flush
     - Issue

rumur's stuttering deadlock check is on. Its liveness pass proved about 6,000
of 13 million per-state constraints a second on an early, smaller version of
the model, so the bounded checks above stand in for it. Together they give
progress. Every op writes back at a fixed cycle, every record reaches the
head of its FIFO in order, credits are conserved, and a packet or flush op
that can issue does so within its bound.

Fifteen cover statements must be reached, or the run fails: forwarding from
one slot back, a lookup seeing the op five slots back, an export formed from a
result five slots back, the second packet of a new flow hitting in flight, a
lookup seeing an eviction in flight, aging sparing a flow touched in flight,
aging and flush evicting a flow with an update in flight, a miss evicting a
victim with an update in flight, victim choice by idle time and by the tie
rule, a packet waiting for credits, a flush taking a forced slot from a
waiting packet, and both FIFOs full. The FIFOs fill only in the stall
configuration, and the forced slot is not reachable there with two verdict
credits, so each of these covers is written to pass in the configuration that
cannot reach it.

Results
=======

``make model`` runs this model in two configurations. Stalls only take
issue opportunities away, so the rate configuration, whose consumers never
stall, already produces every op sequence the pipeline can see. The stall
configuration checks the flow control.

.. list-table::
   :header-rows: 1
   :widths: 12 40 16 16 16

   * - Name
     - Settings
     - States
     - Rules fired
     - Time
   * - rate
     - 6 verdict credits, 2 export credits, consumers ready
     - 1,244,787
     - 7,969,806
     - 38 s
   * - stall
     - 2 verdict credits, 2 export credits, both consumers stall
     - 782,000
     - 6,129,496
     - 23 s

Both end with no error and every cover reached. The times are rumur's own,
on 8 cores shared with other jobs, and vary with that load. Across runs
the rate configuration took 38 s to 68 s and the stall configuration 23 s to
44 s, and both took 100 s with the two compilations in the run shown. The
three faults of this model in ``make model-check-fault`` take two to three
minutes, most of it on the third. Two larger variants of the rate
configuration passed in one-off runs on copies of the model source that no
target repeats: a count and update count modulo 4 (4,265,076 states, 169 s)
and three export credits (1,878,102 states, 92 s). They stay out of
``make model`` to keep it well inside five minutes. The target has not been
run on fewer cores. rumur spreads the search over all of them, so two cores
should take about four times as long.

``make model-check-fault`` builds three broken variants of this model from
one constant, ``FAULT``, and passes only if each fails on its own property.
They run on one thread so that rumur reports the shortest trace.

.. list-table::
   :header-rows: 1
   :widths: 30 45 12 13

   * - ``FAULT``
     - Property that fails
     - Slots
     - States
   * - ``FAULT_FREE_AT_WB``
     - Bypassed view equals the serial set
     - 6
     - 3,656
   * - ``FAULT_EXPORT_FROM_RAM``
     - Export carries the victim's newest statistics
     - 7
     - 17,670
   * - ``FAULT_RUN_RESTARTS``
     - At most two packets pass a walking flush
     - 10
     - 959,145

Counterexamples
===============

Slot s issues at cycle 3s. Each case below should become a directed
top-level test, and the cycle offsets are the ones the test must hit.

Entry freed at writeback. This is the first review finding.

* Stimulus: a packet of a new flow A in slot 0, no op in slots 1 to 4, and
  a flush starting in slot 5.
* Expected: A is inserted in way 0. The flush op reads the RAM at cycle 15,
  one cycle before A's writeback, and its lookup still sees A through the
  in-flight table. It evicts A and exports it (count 1, the statistics of its
  first packet). In the microarchitecture the overlay happens at cycle 16, in
  the cycle of A's writeback.
* Seen: A's entry was freed at its writeback (cycle 16), so the flush sees
  way 0 invalid, exports nothing, and A stays in the table after the flush.
  With a packet of A in slot 5 instead of the flush, the packet misses and
  inserts A again with count 1.
* Test: second packet of a new flow exactly five slots after the first
  (hit, count 2, no new-flow flag), and the same with a flush or an aging op
  (timeout 0) in place of the second packet.

The pipeline testbench covers this case with the scenarios ``gap5_packet``,
``gap5_flush`` and ``gap5_age``, and each of them fails unless the second op
issues exactly 15 cycles after the first.

Export formed from the RAM read. This is the second review finding.

* Stimulus: a packet of a new flow A in slot 0 and a flush starting in
  slot 1.
* Expected: the flush op reads the RAM at cycle 3, before A's writeback,
  sees A at lookup through the in-flight table, and its export at cycle 19
  carries A's state after that packet.
* Seen: the export is taken from the RAM read at cycle 3, which holds no
  valid entry, so A's statistics are lost from the record.
* Test: a flush, an aging op and a miss that picks the victim, each one slot
  behind the packet that inserted or updated the victim, with the export
  checked against the model.

The pipeline testbench covers this case with the scenarios
``gap1_flush_insert``, ``gap1_flush_update``, ``gap1_age_insert``,
``gap1_age_update``, ``gap1_evict_insert`` and ``gap1_evict_update``, each
with the second op exactly 3 cycles behind the first.

Forced slot count restarted by an empty slot. This is the rule "forced after
63 consecutive packet slots" read literally, so that any slot without a packet
restarts the count.

* Stimulus: packets of A (slot 0) and B (slot 1) fill both ways. A flush
  starts in slot 2 and evicts A. Packets of A (slot 3) and C (slot 4) pass
  the walking flush, and C evicts B, so both export credits are held. The
  owed slot 5 is empty for lack of an export credit. The consumers take
  the records in slots 6 to 8, and a packet of B arrives in slot 9.
* Expected: the flush op for way 1 takes slot 9, the first slot with a free
  export credit, and the packet waits one slot.
* Seen: the empty slot restarted the count, so the packet takes slot 9 and
  the walk is passed again. Under steady export backpressure this repeats
  and the flush never ends.
* Test: flush under line-rate traffic that evicts on every miss, with
  ``m_exp`` held so that export credits run out when the forced slot falls
  due, then released one record at a time. No more than 63 packet ops may
  issue between two flush ops, and the flush must complete.

What the model leaves out
=========================

* More than one set, so the set compare of the bypass, and four ways. The
  formal proof at four sets and two ways covers the set compare.
* Tag collisions, count saturation, the exact and exponential phases, the
  arithmetic of the statistics, and the wrap of 32-bit arrival times.
* Arrival times earlier than issue, ties in idle time other than at the
  saturation value, and timeouts other than one unit.
* Not-keyed packets, the reset sweep, reset in mid-traffic, the entropy
  unit, the tree and its banks, occupancy, ``idle_o``, and the export fields
  ``op_time`` and ``next_seq``. The verdict is pushed at writeback rather than
  at the tree output, which only delays credit return.
* The statistics are forwarded once, at c13. The microarchitecture takes
  each statistic at its own ALU cycle, and exports the state the evicting op
  started from, which must come from the same source.
* Full sizes: the forced scanner slot falls after 2 packet slots instead of
  63, and there are 6 or 2 verdict credits and 2 export credits instead of
  16 and 8. Smaller depths make stalls more frequent.
* The aging timer may fire in any slot without a packet and does not wait
  for one, so aging is never owed a forced slot. The rule is checked for
  flush only and applies to aging in the same way.

Decisions the specification must state
======================================

* The forwarding source of a way is the newest op one to five slots older
  that writes it. An eviction in flight makes the way invalid for younger
  ops and hides older writers, and a scanner op that finds its way invalid
  writes nothing and is no source.
* An aging op that finds its way valid and not expired writes the entry back
  unchanged (``ALU_PASS``), so it is a forwarding source like an update. The
  model checks this form. If it writes nothing instead, it must not be
  named as a source.
* The export decision is made once, at lookup, on the bypassed view, and an
  op that will not export returns its export credit there.
* The export carries the count and last arrival of the lookup view and the
  statistics of the forwarding source. A result must stay readable until the
  youngest op that read the RAM before its writeback has formed its export,
  which is 31 cycles after its issue (slot age 10).
* A scanner op may take a slot in which the waiting packet lacks only a
  verdict credit, if an export credit is free.
* The forced scanner slot counts packet slots since the scanner's last op.
  An empty slot must not restart the count, otherwise export backpressure
  starves flush and aging (third counterexample).
* A flush walk starts at pair 0, aging keeps its own position and resumes
  there, and aging is paused from the flush request until ``flush_busy``
  falls.
* ``flush_busy`` falls at the writeback of the op on the last pair, even
  when that op finds the way invalid.
* A credit returned in a cycle can be spent at the next issue.
* The victim is the way with the largest idle time (now minus last arrival),
  ties to the lowest way, and aging evicts when the idle time is strictly
  greater than the timeout.

Policer pipeline model
======================

``model/kt_pol_pipe.m`` models ``kt_pol_pipe`` with the two-choice table:
two sub-tables of two sets of two ways, one shared pair, the set bypass, the
scrubber and the time-step sweep, cycle by cycle against a serial table.
Times are offsets from the newest arrival that saturate at a floor, so every
comparison the pipeline makes stays exact.

What it holds
-------------

We kept the timeline of release 1.1, because the redesigned pipe's timing
was not fixed when the model was written. A packet op reads both candidate
sets at c0 (phase 0). Valid bits and tags come from the RAM or from the op
one slot older at c1, TATs at c2, the hit, set and way choice is made at c3,
metering and the shared pair write at c4, and the way is written back at c5
(phase 2 of the next slot). One more pipeline stage would move the writeback
to c6 or later, past the read of the op two slots younger, and the bypass
would then have to be two slots deep. The model would need the same change.

* A flow has one candidate set in each sub-table. Flows 0 and 1 share both
  candidate sets, and flow 2 shares only set 0 of sub-table 0 with them, so
  one op can meet an older op on one of its sets and not the other.
* A busy way (valid, a TAT above ``now``) with the flow's tag in either
  candidate set is a hit, sub-table 0 first. A way with the tag that is idle
  is not a hit and counts as an idle way. On a miss the set with fewer busy
  ways is chosen, sub-table 0 on a tie, and in it the flow's own idle way,
  else the lowest invalid way, else the lowest idle way. With every way of
  both sets busy the packet is metered on the shared pair.
* The bypass compares sub-table, set and way of the older op's write with
  every way of both candidate sets of the younger op.
* A scrub visit reads one (sub-table, set, way). In the configuration with
  two sets it may visit any of the eight in any slot, which covers the walk
  in turn and keeps the pointer out of the state. The one-set
  configurations walk q = ways x (sets x sub-table + set) + way in turn.
  A visit whose way is invalid, or too busy to be scrubbed after one more
  time unit, drops its sub-table, set, way and view at c2, because no later
  cycle reads them. The order numbers of results are kept relative to the
  next push, so their absolute values stay out of the state.
* A time step holds the port for one slot, the older op writes back, and
  the sweep then clears both sub-tables and the pair at once.

The model checks that every outcome and every TAT equal serial application,
that the drained table equals the serial table, that a flow holds at most one
busy way of its two candidate sets and sits only in its own candidate sets,
that a tag never holds two ways of one set, that results are pushed in issue
order with none lost or repeated, that no way is written in phase 0, and that
a waiting packet with a credit issues within two slots. rumur's deadlock
check is on.

The serial table is never scrubbed, while the pipe's RAM is. Every outcome
check therefore also shows that no scrub changed an outcome, within the
flows and sizes of the model. The drained comparison takes, for each flow,
the largest TAT of its ways at the newest time, because a flow may leave an
idle way with its tag behind in the other set, and the two tables may place
flows differently after a scrub.

=================  ==========  ==========  ==========================================
Configuration      States      Time        Content
=================  ==========  ==========  ==========================================
``pol_two``        589,371     180 s       2 sub-tables x 2 sets x 2 ways, 3 flows,
                                           keyed packets, a policer, red marked
``pol_sets``       6,372       1 s         as ``pol_two`` with 1 way per set
``pol_mark``       11,963      1 s         2 sub-tables x 1 way, 3 flows, not-keyed
                                           and unmetered packets, red marked
``pol_stall``      34,821      6 s         as ``pol_mark``, output queue stalls
``pol_pace``       69,311      7 s         as ``pol_mark``, a pacer
``pol_pace_drop``  11,963      1 s         as ``pol_pace``, red dropped
=================  ==========  ==========  ==========================================

Every configuration ends with no error and every cover reached. The times
are rumur's own on three threads (``POL_MODEL_THREADS=3``), on 8 cores
shared with other jobs at a load of about 20, and ``make model-pol`` took
3 minutes 16 seconds with the programs already compiled. Compiling the
thirteen programs took about 4 minutes on three jobs. Before the scrub
fields and order numbers were dropped, the new lookup rule took ``pol_two``
past 2 million states in six minutes without finishing. No configuration
was timed on an idle machine. With tolerance 0 and red packets dropped, meter B follows
meter A, so ``pol_pace_drop`` explores the same states as ``pol_mark``.
``pol_sets`` is the only configuration in which a scrub could change an
outcome, because at two ways no flow can find all four ways of its sets
busy with three flows.

Covers that a configuration cannot reach are written to pass in it. The
covers are a hit in sub-table 1, a miss placed in sub-table 1, a tie between
two partly busy sets, an idle way replaced, a flow's own idle way taken
again, an idle way with the tag left behind in the other set, a bypass
between ops that share one candidate set, a bypass into sub-table 1, a scrub
invalidating a way of sub-table 1, a red packet, a keyed packet on the
shared pair, a pace overflow and a red drop.

What it leaves out
------------------

* A fourth flow at two sets, and not-keyed or unmetered packets at two sets.
  Either took the run past five minutes (4 flows passed 4 million states
  without finishing, the other packets 0.8 million in three minutes). The
  configurations with those packets have one way per set, because one set of
  two ways passed 2.4 million states. A keyed packet on the
  shared pair is therefore reached only in the one-way configurations,
  ``pol_sets`` among them, and a tie between two partly busy sets only in
  ``pol_two``. Set 1 of sub-table 0 is visited by the scrubber but holds no
  flow.
* A pacer at two sets (1.1 million states in 231 s, which left no room for
  the other configurations).
* The reset sweep apart from the time-step sweep, a second policer, more
  than one class, TAT wrap, staleness of ``t_ref``, and the register slices
  of the rate and output units.
* Tags that alias. Every flow has its own tag in the model, so the case of
  keys that share a set and the tag, where the first lookup rule showed at
  once, is left to the formal proof of the scrub and to the pipe tests.

``make model-pol-check-fault``, part of ``make model-check-fault``, plants
seven faults, and each must fail on its own property.

========================  ==============================================  =====
``FAULT``                 Property that fails                             Slots
========================  ==============================================  =====
``FAULT_NO_TAT_BYPASS``   drained meter state equals serial application   3
``FAULT_NO_TAG_BYPASS``   outcome equals serial application               3
``FAULT_SCRUB_RAM``       drained meter state equals serial application   3
``FAULT_NO_PAIR_BYPASS``  outcome equals serial application               3
``FAULT_BOTH_SETS``       drained meter state equals serial application   3
``FAULT_SWEEP_SUB0``      drained meter state equals serial application   3
``FAULT_IDLE_HIT``        outcome equals serial application               10
========================  ==============================================  =====

The first four traces are those of release 1.1, in sub-table 0, and the
scenarios of ``make test-pol-pipe`` cover them. The last three are new, and
each must become a directed scenario of the pipe testbench. Slot s issues at
cycle 3s. ``FAULT_IDLE_HIT`` is the lookup rule the model first had, and it
runs at two sets of one way, the only size at which a scrub can reach an
outcome with three flows. At two ways no candidate set pair can have all
four ways busy, so the shared pair and every outcome stay the same whatever
the placement.

Bypass on one shared candidate set (``FAULT_BOTH_SETS``, the bypass taken
only when both candidate sets match):

* Stimulus: a packet of a new flow A in slot 0, whose candidate sets are set
  0 of both sub-tables, then a packet of a new flow B in slot 1, whose
  candidate sets are set 0 of sub-table 0 and set 1 of sub-table 1, then an
  empty slot.
* Expected: A is inserted into sub-table 0, set 0, way 0 (tie). B reads its
  sets at cycle 3, before A's writeback at cycle 5, and sees A's way through
  the bypass as valid and busy, so its set in sub-table 1 has fewer busy
  ways and B is inserted there, in way 0 of set 1. Both flows keep their
  debt.
* Seen: B sees way 0 of set 0 invalid, both sets tie at no busy way, and B
  is written over A. A's debt is lost, and A's next packet starts new.

Sweep of one sub-table (``FAULT_SWEEP_SUB0``):

* Stimulus: packets of new flows A and B in slots 0 and 1, with the same
  two candidate sets, so that A takes sub-table 0 and B sub-table 1, then a
  time step.
* Expected: after the sweep neither flow holds a way, and the next packet of
  each starts new.
* Seen: B keeps its way in sub-table 1 and its debt across the time step.

An idle way with the tag taken as a hit (``FAULT_IDLE_HIT``), at one way per
set. Flows A and B have set 0 of both sub-tables as candidate sets, and flow
C set 0 of sub-table 0 and set 1 of sub-table 1.

* Stimulus: a packet of A in slot 0, an empty slot, a packet of B in slot 2
  and of A in slot 3 one time unit later, an empty slot (a scrub of
  sub-table 1, set 0), a packet of B in slot 5 one time unit later, an empty
  slot, and packets of C and A in slots 7 and 8.
* Expected: A takes sub-table 0 and B sub-table 1. At slot 5 both ways are
  idle, and the scrub of B's way is judged at the time of B's packet, so it
  invalidates the way. With or without it B's packet misses, both sets tie
  at no busy way, and B takes the idle way of A in sub-table 0. C then goes
  to its set of sub-table 1, and A finds set 0 of sub-table 1 free.
* Seen: without the scrub (the serial table) B hits its idle way in
  sub-table 1, C takes sub-table 0 on the tie, and A finds both its sets
  busy and is metered on the shared pair with the shared flag. With the
  scrub (the pipe) A gets a way of its own.

Writing the model settled these points of the pipe:

* The bypass must compare the set of the sub-table that the older op
  writes, not the pair of candidate sets of its flow, or an op that shares
  only one candidate set with the op ahead misses its write (fifth fault).
* The busy count of each candidate set is taken on the bypassed view, so the
  older op's insert counts.
* A scrub visit judges the bypassed TATs, not the RAM's, and the shared pair
  needs a bypass from the op one slot older, as in release 1.1.
* The sweep must start after the writeback of the last op issued before the
  port is held, or that writeback can make an entry valid again behind it.
* A hit needs a busy way. With the first rule, under which any valid way
  with the tag was a hit, a scrubbed idle way sent the flow's next packet to
  the other sub-table, and a later packet could land on the shared pair in
  one case and not the other (seventh fault). Under the rule now in the
  specification a flow can leave an idle way with its tag in the other set,
  so the model checks one busy way per flow, and one way per tag and set,
  instead of one way per flow.
* Two keys with the same tag that share only one candidate set can each
  hold a way. The specification takes the busy way in sub-table 0 first.
  The model gives every flow its own tag and does not meet this case.

ACL commit model
================

``model/kt_acl_commit.m`` models the update protocol of ``kt_acl_top``
before its walk RTL is written: the staging and pending registers of node
and rule rows, the program shadows, COMMIT and ``STATUS.OLD_LIVE``, together
with the lookups in flight and a driver that keeps the software contract. It
was written from the Prefix and range ACL architecture (sections Updates,
Driver and Errors).

What it holds
-------------

The smallest size at which a new program must go beside a live one is two
rows in each memory. A program is the root register, one node row of level 1
(a leaf naming one rule slot) and one rule row (an action, 0 or 1). The root
may also be an empty leaf, which takes the MISS action. Levels 2 to 7 are
left out, because they only lengthen the walk.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - In the model
   * - Lookup
     - Issues in phase 0 (c0) and takes the root, the MISS action and the
       generation. It reads its node row at c2 (the read of tree 1 at c3 is
       reserved) and its rule at c4, and a leaf that fills the quota also
       reads the rule memory at c5 and c6. The verdict leaves at c6. Whether
       a leaf fills the quota is chosen freely per lookup.
   * - Node rows
     - The last word moves the staged row to the pending register, and the
       row lands in phase 1, the phase that no walk reads.
   * - Rule rows
     - The pending row lands in the first cycle the match stage leaves free.
       After ``FORCE_WRITE`` slots (3 in the model, 63 in the design) issue
       leaves one slot empty.
   * - APB
     - One access per slot, starting at the slot boundary, also in the slot
       in which a held COMMIT returns. The accesses are the first words of a
       row, its last word, a whole row, the shadow root, the shadow MISS
       action, COMMIT and a read of STATUS. A last word that finds its
       pending register full is held with PREADY low.
   * - COMMIT
     - Held until a slot boundary with ``OLD_LIVE`` clear and both pending
       registers empty. There the shadows are copied, the generation steps
       and COMMIT returns. A lookup that issues in that slot takes the new
       program.
   * - ``OLD_LIVE``
     - Set while a lookup of an earlier generation is between c0 and c6.
   * - Driver
     - Stages only slots that it does not hold protected and checks again at
       the last word. It writes the words of a row with no other access
       between them, and commits only a program whose rows are written or
       pending. A slot is protected once a committed root reaches it. After a
       COMMIT has returned, the first read of STATUS that shows ``OLD_LIVE``
       clear releases every slot that the live root does not reach.

Each row carries the number of commits since it was accepted (0, 1, or 2 and
more) and each lookup the number of commits since its own, so the checks
below need no absolute generation.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Property
     - Where it is checked
   * - A lookup reads only rows accepted before its generation's COMMIT and
       not written since
     - Every node and rule read
   * - A row accepted before a COMMIT is in memory before a lookup of the new
       generation reads it
     - Every read, against the pending registers
   * - A lookup reads only rows that were written
     - Every read
   * - The verdict equals a walk of the program committed at the lookup's
       issue
     - c6, against the walk done at issue
   * - Verdicts in issue order, none lost or repeated
     - c6
   * - At most two generations in flight
     - Every COMMIT
   * - The live program reaches no row accepted after its COMMIT
     - Every issue
   * - A node row lands within three cycles, a rule row within
       ``FORCE_WRITE`` + 1 slots, and a held last word or COMMIT returns
       within ``FORCE_WRITE`` + 1 slots
     - Every slot

Covers show that each bound is reached (a last word's one slot short of a
row's, because the row in its way was accepted at least one access earlier),
that COMMIT waits for a pending row and takes effect with lookups in flight,
that a forced write slot occurs, that slots are released, and that a verdict
of the old generation leaves after a COMMIT.

Results
-------

``make model-acl`` runs three configurations of the same source on two
threads (``ACL_MODEL_THREADS=2``, the default follows
``POL_MODEL_THREADS``). Each ends with no error and every cover reached.

==============  ==========  ======  ==============================================
Configuration   States      Time    Content
==============  ==========  ======  ==============================================
``acl_commit``  488,952     123 s   each row written in one slot, leaves that may
                                    fill the quota, a fixed MISS action
``acl_split``   479,672     132 s   the words of a row in separate slots, leaves
                                    that leave match cycles free, a fixed MISS
                                    action
``acl_miss``    573,536     138 s   each row written in one slot, leaves that
                                    leave match cycles free, the MISS action
                                    changed by the driver
==============  ==========  ======  ==============================================

The times are rumur's own, on 8 cores shared with other jobs at a load
between 15 and 23, and ``make model-acl`` took 6 minutes 43 seconds with the
three compilations. In an earlier run the same configurations took up to
206 s. A first version with split rows, full leaves and a changing
MISS action explored 2.6 million states in 231 s, and a later one 1.2 million
in 315 s without finishing, so each configuration now leaves one of the
three out. Covers that need a full leaf are written to pass in the
configurations without one.

``make model-check-fault`` also builds two broken variants of
``acl_commit`` and passes only if each fails on its own property.

=========================  ===========================================================  =====
``FAULT``                  Property that fails                                          Slots
=========================  ===========================================================  =====
``FAULT_EARLY_REUSE``      a lookup reads only rows of its own generation's program     7
``FAULT_COMMIT_PENDING``   a row accepted before a COMMIT is in memory before a lookup  10
                           of the new generation reads it
=========================  ===========================================================  =====

Counterexamples
---------------

Both traces are cases for the ACL's top-level tests, through the driver.
Slot s issues at cycle 3s.

Slot reused before ``OLD_LIVE`` clears (``FAULT_EARLY_REUSE``, a driver that
releases the old program's slots when COMMIT returns):

* Stimulus: program A (root, leaf N0, rule R0 with action permit) is
  committed. A packet P issues in the slot in which COMMIT of program B
  (which does not reach R0) is written. COMMIT returns at the next slot
  boundary, and the driver writes R0 with action deny at once, without a
  read of STATUS.
* Expected: a read of STATUS right after COMMIT returns shows ``OLD_LIVE``
  set, because P has read N0 but not yet R0, so the driver writes R0 only
  later, and P's verdict is permit with A's generation.
* Seen: the new R0 lands before P's rule read, and P is denied with A's
  generation.
* Test: COMMIT between back-to-back packets, with STATUS read in every
  access after COMMIT returns. ``OLD_LIVE`` must read 1 until the last
  packet of the old generation has read its rules and 0 after, and a driver
  that follows the contract must give every verdict of the linear search.

COMMIT that does not wait for a pending rule row (``FAULT_COMMIT_PENDING``):

* Stimulus: program A is committed with leaves that fill the quota, and
  lookups arrive in every slot, so every match cycle reads. The driver
  writes B's leaf N1 and then B's rule row R1, which stays pending, then
  COMMIT. A packet issues right after COMMIT returns.
* Expected: COMMIT is held until R1 has landed, which the forced write slot
  bounds, and the packet reads the new R1.
* Seen: COMMIT returns with R1 still pending, and the packet reads R1 before
  it lands.
* Test: an update storm under line-rate traffic with full leaves, COMMIT
  written right after the last rule row, the COMMIT's PREADY-low time
  measured against the bound above, and every verdict against the linear
  search of its generation.

Two earlier versions of the model passed with a planted fault, and were
fixed before the runs above. With one access per slot and the driver acting
only from the slot after COMMIT returned, every read of an old lookup was
done before the driver's first write, so the reuse fault could not show. The
model now lets an access start in the slot in which COMMIT returns, and lets
a whole row be written in one slot, which stands for the longer walk of the
design. With ``FORCE_WRITE`` at 2 the forced slot fell on the very slot in
which the new generation would have issued, and the pending-row fault could
not show either. It is now 3. Covers also showed that the first guessed
bounds on waiting were one and two slots too loose, and the checks now use
the exact bounds.

What it leaves out
------------------

* The second tree and the quota. The quota only decides how many match
  cycles a leaf uses, which the model chooses freely.
* Levels 2 to 7 and branching on the key. Every node has one child.
* NON_IP and UNPARSED packets, which take their action at issue and read no
  memory, and backpressure on ``m_avd``, which only holds issue.
* Row checks and PSLVERR, reset in the middle of an update, the counters and
  the exact APB timing (an access takes at least two cycles, so the model's
  driver is faster than a real one).

What we had to decide
---------------------

Each point below is a fact the ACL's specification must state.

* COMMIT is held until a slot boundary at which ``OLD_LIVE`` is clear and
  both pending registers are empty. It takes effect and returns at that
  boundary, and a lookup issued in the slot that begins there uses the new
  program.
* ``OLD_LIVE`` covers a lookup from its issue to its last rule cycle, also
  when its leaf holds fewer rules than the quota and also for a lookup of an
  empty root.
* A row is judged against the contract at its last word. A COMMIT does not
  wait for a row that is only staged, and a row whose last word follows a
  COMMIT belongs to the next program, so the driver finishes every row
  before it writes COMMIT.
* The shadow root and the shadow defaults may be written at any time,
  between the words of a row included. Only COMMIT moves them.
* A rule row accepted in slot t lands by slot t + F + D, where F is the
  forced-slot count (63) and D is the number of slots from an issue slot to
  its first rule cycle, because the slot that issue leaves empty frees the
  match stage D slots later. In the model D is 1 and rows landed exactly at
  this bound.
* A last word that finds the rule pending register full is held until that
  row lands, so for at most F + D slots less the time to write the row's
  other words. COMMIT is held for at most the longer of the same bound and
  the lifetime of a lookup.
* A slot that only earlier roots reach may be rewritten once a COMMIT has
  returned and a later read of STATUS shows ``OLD_LIVE`` clear. One such read
  releases the slots of every earlier root, not only the last one.
