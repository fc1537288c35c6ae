=============
Formal proofs
=============

We prove the update pipeline with SymbiYosys at four sets and two ways. The
design under proof is ``kt_update_pipe`` with everything below it (flow table,
scanner and the flop model of the RAM wrapper), built with ``Sets = 4`` and
``Ways = 2``. Every property is proved unbounded by k-induction. Only the
reachability checks and the fault runs below are bounded.

``make formal`` runs every task of ``formal/kt_pipe.sby`` and fails on a
failed, undecided or broken task. ``make test-formal-sva`` runs the same
properties as concurrent assertions in the simulator on random legal traffic,
and ``make test-formal-sva-vl`` does the same in Verilator.

Harness
=======

``formal/kt_pipe_formal.sv`` instantiates the pipeline and drives its inputs
freely within the environment rules below. It holds three models of its own.

* A serial shadow of the table. Each op is applied whole in its issue cycle,
  in issue order, by the rules of the Operations section of the interface
  specification: a hit, the lowest invalid way, or the way with the largest
  idle time (ties to the lowest way), aging with a strictly greater idle time,
  flush of any valid entry. The outcome of each op (way, hit, eviction, the
  entry it started from, the entry it writes, its forwarding source) is kept
  in a record that travels beside the op through its 16 cycles.
* An abstract feature ALU (``formal/kt_pipe_formal_alu.sv``). Each op gets a
  version number (its issue count modulo 64). An insert or update writes its
  own version into the statistics, a pass keeps the version it started from,
  and all other statistics bits are zero. The ALU keeps the request contract
  of the real one: it takes the op at c3, answers 12 cycles later, and takes
  the state it starts from out of its own result history when ``fwd`` is
  ``d`` (the result 3d cycles back), or from ``stats_i`` when ``fwd`` is 0.
  A wrong forwarding source therefore shows as a wrong version in the
  writeback, the export and the verdict.
* Credit bookkeeping for the verdict and export queues, which are not part of
  the design under proof. A record handed out counts as queued until its
  credit comes back.

Environment
-----------

These are the only assumptions. In simulation they are assertions, so every
simulated trace is also a trace of the proof.

==================  ===========================================================
Input               Rule
==================  ===========================================================
``rst_ni``          low in the first cycle, free afterwards (a reset may come in
                    any cycle)
``meta_i``          free, except that the head carries the next sequence number
                    and a tag below 4, so that flows collide in a set
``meta_valid_i``    free
``ent_res_i``       valid exactly 12 cycles after each packet issue; value and
                    flags free
``vrd_credit_i``,   a pulse only while a record handed out earlier is still
``exp_credit_i``    queued
``flush_i``,        free in every cycle (``now_i`` need not increase)
``now_i``,
``age_interval_i``
``age_timeout_i``   any value, held from the first cycle after a reset
==================  ===========================================================

Arrival times, counts and sequence numbers keep their full widths.

Properties
==========

Each property is written twice. ``formal/kt_pipe_formal.sv`` has the form
that the prover takes, a boolean per cycle under ``KT_ASSERT_ALWAYS``
(an immediate assertion on the clock under ``KT_FORMAL``).
``formal/kt_pipe_sva.sv`` has the concurrent form with ``|->`` and ``##``,
bound into the harness for simulation.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - #
     - Assertions
     - Statement
   * - 1
     - ``issue_in_phase0``, ``wb_when_due``, ``wb_not_phase0``,
       ``wb_target``, ``wb_data``, ``no_write_on_read``, ``sweep_until_init``
     - Ops issue in phase 0 after the sweep. The table is written after the
       sweep only by writebacks, exactly 16 cycles (``KT_WB_CYCLE``) after
       the op issued, so in issue order and one per slot, never in phase 0
       and never while a RAM is read. Each writes its own (set, way) with the
       entry of the serial model.
   * - 2
     - ``ram_one_way``, ``one_way``, ``view_one_way``, ``shadow_one_way``,
       ``table_serial``, ``view_valid_serial``, ``view_entry_serial``
     - No tag is valid in two ways of a set: in the RAM, in every state
       between the RAM and the serial state (RAM plus the writes in flight,
       oldest first), and in the bypassed view at c2. The RAM with the writes
       in flight applied equals the serial state, and the view of each op
       equals the serial state it was issued into.
   * - 3
     - ``alu_fwd``, ``alu_kind_serial``, ``alu_count``, ``alu_sample``,
       ``prior_serial``
     - ``alu_op_o.fwd`` names the newest older op in flight that writes the
       chosen way with a valid entry, and is 0 when the RAM holds the newest
       state. The state the ALU starts from at c15 has the version of the
       serial state, and the kind, count, length and IAT sample match it.
   * - 4
     - ``verdict_once``, ``verdict_seq``, ``verdict_flow``,
       ``verdict_flags``, ``verdict_features``, ``export_once``,
       ``export_record``, ``occupancy_exact``, ``vrd_credit_sum``,
       ``exp_credit_sum``
     - Exactly one tree input per packet op, at c16, for that packet and
       nothing else. An export exactly when an op displaces, ages or flushes
       a valid entry, at most one per op, carrying the victim's newest state,
       its count and last arrival, the op time and next sequence number.
       ``occupancy_o`` counts the valid entries of the RAM. Every credit is
       free, held by an op in flight or held by a queued record.
   * - 5
     - ``wb_when_due``, ``pkt_issue_bound``, ``scan_issue_bound``,
       ``vrd_credit_max``, ``exp_credit_max``
     - An op writes back exactly 16 cycles after issue. A packet at the head
       with both credits free issues in that slot or, when the slot is owed
       to the scanner, in the next one. A pending scanner request issues
       within 64 slots that have an export credit free (slots without one
       neither count nor end the wait). Credits never exceed the queue depths.

The assertions of the design's own modules that survive ``KT_FORMAL`` are
proved with them.

Reachability
------------

Five ``reach_*`` tasks show that the environment admits the cases the
properties are about: a hit forwarded from the op one slot older, a packet
whose victim is in flight, a flush of an entry in flight, an aged entry, and a
lookup with both ways of its set in flight. Each task asserts that its case
never happens and expects that assertion to fail, so the task passes only with
a trace that reaches the case. The lemmas are left out of these tasks, which
are bounded searches from reset.

Results
=======

Run times are wall times of ``make formal`` with two jobs on the development
machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
     - Time
   * - ``prove``
     - smtbmc, Bitwuzla
     - k-induction, 2
     - pass, unbounded
     - 3.5 min
   * - ``reach_hit``, ``reach_flush``, ``reach_aged``
     - ABC ``bmc3``
     - 24
     - reached in cycle 14
     - 15 s each
   * - ``reach_set``
     - ABC ``bmc3``
     - 24
     - reached in cycle 16
     - 15 s
   * - ``reach_victim``
     - ABC ``bmc3``
     - 24
     - reached in cycle 17
     - 15 s

The whole job takes about 4 minutes. The induction needs depth 2 only because
the clocked assertions of ``KT_ASSERT_ALWAYS`` are checked one clock late.
Yices closes the same induction in more than twice the time. ABC's PDR did
not converge within 7 minutes, and bounded checks from reset of the full
property set slow down past about 16 cycles, before the first writeback, so
neither is used for the proof.

Inductive strengthening
-----------------------

The properties alone are not inductive, because the pipeline holds state that
they do not mention. The harness therefore also asserts, as lemmas proved
with everything else, that the design's slot records, bypassed view, RAM read
data, ALU request and writeback registers match the records of the serial
model at each phase of the slot, that the abstract ALU's pipeline and result
history hold the versions of the ops in flight, and that the scanner's count
of packet slots bounds the waits of property 5. ``KT_PIPE_NO_HELPERS`` leaves
these lemmas out for bounded runs.

Simulation
==========

``formal/tb_pipe_sva.sv`` drives the harness with random legal traffic in
epochs that change the packet rate, the share of keyed packets, the credit
return rates, flushes, aging and resets, including stretches at line rate with
the outputs drained. It runs 40,000 cycles per seed, on seeds ``SEED``, 2 and
3. The immediate forms and the concurrent forms are checked in every cycle,
the environment rules are assertions, and the testbench fails if a run never
forwards to a hit, never evicts or flushes an entry in flight, never ages an
entry or never gives the scanner its forced slot.

The concurrent form of the scanner bound is weaker than the proved one: its
window of 64 slots also ends at a slot without a free export credit.

Faults caught
=============

To show that the properties can fail, each key property was checked once on
a copy of the RTL with one deliberate fault. Each run is a bounded check from
reset with ABC ``bmc3`` (Bitwuzla for the three credit and packet faults),
with the lemmas left out, only the target properties kept and the data
narrowed to one set and one-bit times. The scanner fault runs with a packet at
every slot and the outputs drained. The same faults were run in the simulator
against the concurrent forms (``tb_pipe_sva``, seed 1), and every one fails
there too. The copies are not in the repository, and no target repeats these
runs.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Fault
     - Change
     - First failure (cycle from reset)
   * - writeback every cycle
     - ``wb_we_q <= res_rec.wr``, without ``retire``
     - ``wb_when_due`` (22)
   * - bypass on the other way
     - ``slot_q[d].way != WayW'(w)`` in the overlay
     - ``view_one_way`` (16), ``ram_one_way`` (28)
   * - oldest op as forwarding source
     - overlay loop from the oldest slot to the newest
     - ``alu_fwd`` (17)
   * - statistics of the wrong way
     - ``way_stats_o = view_stats_q[hit_way]``
     - ``prior_serial`` (44)
   * - export credit returned twice
     - ``exp_ret = look_en``
     - ``exp_credit_sum`` (14)
   * - export for every op
     - ``exp_push_q <= retire``
     - ``export_once`` (24)
   * - scanner always owed
     - ``owed_o = req_o``
     - ``pkt_issue_bound`` (12)
   * - scanner never owed
     - ``run_q > RunW'(KT_FORCE_SCAN)`` in ``owed_o``
     - ``scan_issue_bound`` (198)
   * - export credits off by one
     - reset value ``KT_EXP_DEPTH + 1``
     - ``exp_credit_max`` (2)

What is not proved
==================

* Other sizes. The proof holds at four sets and two ways. The full size runs
  in simulation (``make test-pipe``, ``make test-top``).
* The statistics. The ALU is abstract and its 12-cycle contract is assumed.
  The entropy unit, the tree, the verdict and export queues and the registers
  are outside the harness, and the queues are reduced to their credits.
* Tags above two bits. The design compares all 24 bits, and the harness keeps
  the upper bits zero.
* A change of ``AGE_TIMEOUT`` while aging ops are in flight.
* The scanner's walk: the order of the pairs, that a flush visits every pair
  once, ``flush_busy_o``, the aging interval and the sweep's coverage beyond
  the four sets. The harness takes each scanner op as the scanner issues it
  and checks only what the op does.
* ``idle_o``, ``evt_o`` and the verdict fields that the pipeline copies from
  the metadata record without deciding anything (ports, protocol, the no-L4,
  parse-error and bank flags).
* The RAM macros (``KT_MACROS``). The proof uses the flop model.

Policer pipe
============

We prove the policer engine's pipeline ``kt_pol_pipe`` with SymbiYosys at
two sub-tables of two sets of two ways, four sets of two ways in all, with
``kt_pol_table`` at that size and the flop model of the RAM wrapper behind it
(both built with ``Sets = 2`` and ``Ways = 2``). TATs, packet times,
increments and tolerances keep their full widths. Properties 1, 2, 4 and 5
below are proved unbounded by k-induction. Property 3 is proved on the
metering rules alone (see Policer scrubbing), and on this harness it is
checked in simulation. ``make formal`` also runs every task of
``formal/kt_pol_pipe.sby`` and ``formal/kt_pol_scrub.sby`` and fails on a
failed, undecided or broken task. ``make test-formal-sva`` and
``make test-formal-sva-vl`` run both policer harnesses in the simulator and
in Verilator.

Harness
-------

``formal/kt_pol_pipe_formal.sv`` instantiates the pipe and the table and
drives the pipe's other inputs freely within the rules below. It records each
op at issue (a packet op at ``op_ready_o``, a scrub visit with its ``t_ref``
and the largest tolerance) and carries the record beside the op to c5. The
metering rules of the engine specification (Metering, Lookup, Scrubbing) are
written out once, as functions in ``formal/kt_pol_rules.svh``. The harness
applies them to two shadows of the 8 ways and the shared pairs, in which an
op looks up set ``set[0]`` of sub-table 0 and set ``set[1]`` of sub-table 1:

* the serial shadow applies each op whole at its c4, in issue order, and
  gives the extended verdict each packet must receive;
* the unscrubbed shadow does the same but skips every scrub visit.

Visit ``q`` covers way ``q mod 2`` of set ``(q / 2) mod 2`` of sub-table
``q / 4`` and also looks at shared pair ``q mod 16``. At this size ``q`` runs
from 0 to 7, so pairs 8 to 15 are never visited.

Environment
-----------

These are the only assumptions. In simulation they are assertions.

==================================  ===================================================
Input                               Rule
==================================  ===================================================
``rst_ni``                          low in the first cycle, free afterwards
``op_valid_i``, ``op_i``            an op stays at issue unchanged until it issues
                                    and carries the next sequence number in its
                                    verdict. Its class is below 4, both its sets
                                    below 2, its tag below 4 and both increments
                                    below 2^38. The two sets and the tag are free
                                    of each other, so keys that share one set and
                                    the tag occur.
                                    No op waits during a sweep.
``held_valid_i``, ``held_now_i``    high with the op's time while an op is at issue,
                                    low during a sweep
``oldest_*``, ``time_ns_i``         t_ref (from the held op, the oldest frame or
                                    ``time_ns_i``, in that order) never falls while
                                    the pipe runs, and every packet's time is at or
                                    above the t_ref of every earlier cycle. Both
                                    move by less than 2^38 TAT units (2^32 ns) per
                                    cycle. The chain is held while a time step
                                    drains and restarts with its sweep.
``join_empty_i``, ``max_tol_i``,    free
``out_credit_i``
==================================  ===================================================

The time rule leaves out the one case the specification exempts, a first
beat accepted in the cycle of a time step.

Properties
----------

Each property has a clocked boolean form in the harness and a concurrent form
in ``formal/kt_pol_pipe_sva.sv``, bound into the harness for simulation.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - #
     - Assertions
     - Statement
   * - 1
     - ``result_serial``, ``table_serial``, ``pairs_serial``
     - Every extended verdict equals the serial one: colour, drop, cause,
       delay, the meter and shared flags, and the fields copied from the op.
       Outside a sweep the table (with this cycle's write applied) and the
       shared pairs equal the serial shadow, tag and both TATs of every valid
       context. The serial shadow applies scrub visits by the rule of the
       specification, so a scrub invalidates exactly the contexts it should.
   * - 2
     - ``one_way``, ``one_way_per_set`` (in the pipe) and ``own_in_valid``
       (in ``kt_pol_choose``)
     - No tag is valid in two ways of one set in the table, and no lookup
       sees two ways with its tag in one set. Keys that share one set and the
       tag can hold a way in both candidate sets, so the rule is stated per
       set. A flow holds at most one busy way of its two sets, because only a
       busy way with the tag is a hit.
   * - 3
     - ``unscrubbed_outcome``, ``scrub_limit``, ``scrubbed_idle``, and
       ``outcome_equal`` in the rules harness
     - The serial shadow and the unscrubbed shadow give every packet the same
       colour, drop, cause, delay and shared flag. In simulation the design's
       own results are also compared with the unscrubbed shadow. In the local
       form, every context the design invalidates outside the sweep is
       removed by the scrub visit at c5, with both TATs at or below that
       visit's ``t_ref`` minus the largest tolerance, and stays idle for every
       later packet that looks at it. ``outcome_equal`` states the property
       on the rules alone and is proved there.
   * - 4
     - ``push_once``, ``push_seq``, ``reserve_at_issue``, ``issue_in_slot``
     - Ops issue only in phase 0 outside a sweep. Exactly one result is pushed
       for each packet op, 5 cycles after issue, with that op's verdict, and
       nothing else is pushed. Because sequence numbers are consecutive at
       issue, results keep issue order.
   * - 5
     - ``issue_bound``, ``scrub_bound``, ``scrub_forced``
     - An op at issue with a credit in every cycle issues within 5 cycles of
       waiting, which includes one forced scrub slot. A running pipe gives the
       scrubber a slot after at most 63 packet slots in a row.

The assertions of ``kt_pol_pipe``, ``kt_pol_choose``, ``kt_pol_meter`` and
``kt_pol_table`` that survive ``KT_FORMAL`` are proved in both induction
tasks.

Results
-------

Run times are wall times of ``make formal`` with two jobs on the development
machine, shared with other jobs, where the policer job takes about 19 minutes.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Engine
     - Depth
     - Result
     - Time
   * - ``prove``
     - 2, 4, 5
     - smtbmc, Bitwuzla
     - k-induction, 10
     - pass, unbounded
     - 47 s
   * - ``serial``
     - 1, 2, 4, 5
     - smtbmc, Bitwuzla
     - k-induction, 7
     - pass, unbounded
     - 19 min
   * - ``reach_*``
     - reachability
     - smtbmc, Bitwuzla
     - BMC, 22 (28 for ``reach_shared``)
     - all five reached
     - up to 4.5 min each

The ``serial`` induction closes with a window of six cycles. Nearly all of its
time goes into that one step, where the solver shows that the design's
lookup and meter give the serial result from a candidate view that matches
the shadow.

Property 3 is not proved on this harness. Without a bound it does not hold,
because a shadow that never scrubs sees its old TATs wrap after 2^39 ns.
Bounded from reset, the first packet that meets a scrubbed context appears at
step 18 (see ``reach_scrub_met``), so a useful depth is at least 19. Bitwuzla
checked depth 18 in 3.5 minutes, but a run to depth 19 was stopped after 15
minutes on its last step (Yices after 5 minutes on step 16).
``unscrubbed_outcome`` is therefore left out of ``make formal`` and checked in
simulation only. Property 1 shows that the design gives every packet the
result of the serial shadow, which applies each scrub visit by its rule in
issue order, so property 3 reduces to the same statement on the rules alone,
which Policer scrubbing proves.

We also state a local form of the property. When the design
clears the valid bit of a way (a table write) or of a shared pair outside the
sweep, ``scrub_limit`` requires a scrub visit at c5 and both removed TATs at or below
the visit's ``t_ref`` minus the largest tolerance. The harness keeps a ghost
copy of the removed TATs per way and per shared pair, cleared when the
context becomes valid again or the sweep starts. ``scrubbed_idle`` requires
that at the c5 of every later metered packet, each ghost TAT of its set and
of its shared pair is at or below the packet's ``now`` (d(TAT, now) <= 0). A
ghost TAT is followed only while it lies less than 2^44 TAT units (2^38 ns)
below the visit's limit, and is dropped once the floor of the time rule is
2^44 units past it. Beyond that the 46-bit difference can no longer order the
two, and because the time rule never lets ``t_ref`` fall, the TAT stays
below every later ``now`` anyway.

The local form would give property 3 through the rules by the argument
below, which the rules harness of Policer scrubbing now checks. Steps 1 to 6
of Metering in the specification give the same colour, drop, cause, delay and
new TATs for a context whose TATs are at or below ``now`` as for a new
context, whose TATs start at ``now``. A packet of the removed flow therefore
gets the same outcome from a new way as from a hit on the kept one. The way
choice falls back to the shared pair only when no way of the set is invalid
or idle, so counting a removed way as invalid or as idle makes no difference
there, and only decides where a new context is placed. Property 1 then ties
the design's results to the serial shadow, which applies the scrub visits in
issue order. The argument holds in unwrapped time, which is why the ghosts
are dropped as described.

The local form is not proved yet. ``h_ghost_way``, ``h_ghost_pair`` and
``h_ghost_flight`` hold the ghosts and the limits of scrubs in flight at or
below the floor and the time of every packet in flight. With them and the
lemmas of ``prove``, the base case of k-induction passes to depth 10, which
is too short to reach an invalidation (step 15 in ``reach_scrub``). The
induction step did not finish: Bitwuzla at depths 7 and 10 ran for more than
8 minutes and Yices at depth 7 for more than 4 minutes. The step needs the design's scrub decision against the RAM contents, which in
``serial`` is where most of the time goes. All five assertions run in
simulation, where they pass.

Inductive strengthening
-----------------------

The ``h_*`` lemmas in the harness, proved with everything else, tie the
design to the records: the slot phase, the scrub index and the output credits
owed, the sweep pointer and the swept sets, the wait and run counters, the
slot record ``op1_q`` at c4 (kind, fields and the lookup choice of the serial
shadow), the set view and differences at c3, and the result TATs at c5.
``KT_POL_NO_HELPERS`` leaves them out of the reachability tasks.

Reachability
------------

Five ``reach_*`` tasks show that the environment admits the cases the
properties are about, each expecting its assertion that the case never
happens to fail.

=====================  ================================================  ========
Task                   Case                                              Step
=====================  ================================================  ========
``reach_hit``          a keyed packet hits a busy way bypassed from the  11
                       op one slot older
``reach_scrub``        a scrub visit invalidates a way                   12
``reach_pace``         a packet is dropped for pace overflow             13
``reach_scrub_met``    a packet's way with its tag is scrubbed in the    15
                       serial shadow and kept in the unscrubbed one
``reach_shared``       a keyed packet finds all four ways of its two     22
                       sets busy and uses the shared pair
=====================  ================================================  ========

Simulation
----------

``formal/tb_pol_pipe_sva.sv`` drives the harness with a queue of packets
whose first-beat times follow a NIC time, in epochs that change the arrival
rate, credits, keyed and metered shares, increments and tolerances, and that
bring rare time steps (back, or 2^30 ns forward) and resets. A quarter of
the epochs use increments of up to 4 us, so that both candidate sets of a
packet fill with debt. It runs 40,000 cycles per seed. The testbench fails if
a run misses a bypassed hit, a full set, a scrub invalidation, a packet
meeting a scrubbed context, a pace overflow or a forced scrub slot. On seeds
1 to 3 a run gives 8,600 to 10,500 results, of which 10 to 54 fall back to a
shared pair on a full set, and 2,000 to 2,400 packets find their way with
their tag scrubbed in the serial shadow and kept in the unscrubbed one. Every
assertion of the harness passes, ``result_serial`` and ``unscrubbed_outcome``
among them.

Faults caught
-------------

Three faults were run once on copies of the one-table pipe outside the
repository, and have not been run again on the two-choice pipe. These runs,
and the four below, were one-off runs on copies that no target repeats. With
the forced scrub slot removed, ``prove`` fails on ``scrub_forced``. With the
view taking the valid bit from the RAM instead of the older op, ``prove``
fails on ``one_way_per_flow`` (now ``one_way_per_set``). With the TAT bypass
removed, the simulator (seed 1) fails ``result_serial``, ``table_serial``,
``pairs_serial`` and ``unscrubbed_outcome``.

Two faults of the busy-hit lookup were run in the simulator (seed 1) on
copies of ``kt_pol_choose`` outside the repository. With a tag way taken as a
hit when it is idle, ``result_serial``, ``table_serial``, ``pairs_serial``
and ``unscrubbed_outcome`` fail. With the op's own idle way no longer taken
first, ``one_way`` and ``table_serial`` fail.

Two more faults, in the scrub limit of the pipe, were run as BMC to depth 22
without the ``h_*`` lemmas, keeping one assertion. With the limit taken as
``t_ref`` instead of ``t_ref`` minus the largest tolerance, ``scrub_limit``
fails at step 16. With the limit 2^40 TAT units above ``t_ref``, so that a
scrub can remove a context that is still busy, ``scrubbed_idle`` fails at
step 19.

What is not proved
------------------

* Property 3 on this harness, which is proved on the rules alone (Policer
  scrubbing) and checked here in simulation. The local form (above).
* Other sizes, classes above 3 and tags above two bits.
* The rate, join, output and register units, which are reduced to the rules
  of the environment. ``join_empty_i`` is free, so the drain of a time step is
  not shown to end.
* Counter events (``evt_o``) and the status outputs.
* The RAM macros (``KT_MACROS``). The proof uses the flop model.

Policer scrubbing
=================

Property 3 of the policer pipe says that a scrub never changes a later
packet's outcome. Property 1 ties every result of the pipe to the serial
shadow, which applies each scrub visit by its rule in issue order, so the
property reduces to one about the metering rules alone. Applied serially,
the rules must give every packet the same outcome with the scrub visits as
without them. We check that statement on ``formal/kt_pol_scrub_formal.sv``, a
harness that holds no design. It is proved for the two-choice rules of
Lookup, in which a hit is a busy way with the tag.

Harness
-------

Every cycle carries one op, either a packet or a scrub visit. Two shadows of
two sub-tables of two sets of two ways and four shared pairs take the ops by
the functions of ``formal/kt_pol_rules.svh``, which the pipe harness uses as
well. The scrubbed shadow takes every op, and the unscrubbed shadow skips the
scrub visits. A visit names a pair ``q`` from 0 to 7, which is way ``q mod 2``
of set ``(q / 2) mod 2`` of sub-table ``q / 4``, and also looks at shared pair
``q mod 16``. It carries its
``t_ref`` and a largest tolerance. A reset stands for the sweep and empties
both shadows. The harness keeps a floor, the time of the last op (a packet's
``now`` or a visit's ``t_ref``).

Environment
-----------

These are the only assumptions. In simulation they are assertions.

==============================  =======================================================
Input                           Rule
==============================  =======================================================
``rst_ni``                      low in the first cycle, free afterwards
``scrub_i``, ``visit_i``        free
``op_i``                        class and tag below 4, both sets below 2, both
                                increments below 2^38.
                                Keyed, meter enables, pacer and red-drop flags and
                                tolerances are free.
``tref_i``, ``op_i.rec.now``    the op's time is at or above the floor and below 2^44
                                TAT units (2^38 ns)
``max_tol_i``                   free
==============================  =======================================================

Op times never fall in the engine, because ``t_ref`` never falls, every
packet's time is at or above the ``t_ref`` of every earlier cycle, and a
packet held at issue is itself the source of ``t_ref``. The largest tolerance
is left free, so the proof also covers a limit equal to ``t_ref``. Property 3
needs only a limit at or below ``t_ref``, and the tolerance matters to the
local form alone.

Times count from the sweep, at 0. The rules compare and add times only
modulo 2^46, so a run whose sweep falls at another time behaves as the same
run shifted. We argue this and do not prove it.

The bound of 2^38 ns after a sweep keeps every TAT of both shadows below
2^44 + 2^39 TAT units, because a TAT lies less than 2^39 units above the op
that wrote it, and there the 46-bit differences of the rules order times
exactly. Without a bound the property is false, because the unscrubbed
shadow keeps old TATs until they wrap. Past the bound we rely on an argument.
Every pair is visited within 9.8 ms, and the engine specification limits
waits to 2^38 ns and the advance of ``time_ns_i`` to 2^32 ns in that time
(Scrubbing), so the scrubbed design removes every idle context before its
TATs leave the range that the 46-bit differences order.

Properties
----------

A context is live when it is valid and one of its TATs lies above the floor,
and dead otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Statement
   * - ``outcome_equal``
     - Both shadows give every packet the same colour, drop, cause, delay,
       meter flags and shared flag.
   * - ``h_live_sets``
     - In each set, every live context of one shadow has a live twin in the
       other with the same tag and TATs, though not always in the same way,
       and both shadows hold as many live contexts. No tag is valid in two
       ways of a set in either shadow.
   * - ``h_live_pairs``
     - A shared pair is live in both shadows or in neither, and a live pair
       has the same TATs in both.
   * - ``h_range``
     - The floor is below 2^44 and every valid TAT below 2^44 + 2^39.

The lemmas hold for these reasons:

* A visit clears only contexts with both TATs at or below its limit, which
  is at or below its ``t_ref``, the new floor. It removes dead contexts only.
* TATs at or below ``now`` give the same results as TATs equal to ``now``
  (steps 1 to 6 of Metering), so a dead context, an invalid way and a new
  context meet a packet alike.
* A hit is a busy way with the tag, sub-table 0 first, and a busy context is
  live. The live contexts are the same in both shadows, so both hit the same
  context or neither hits.
* A packet that does not hit goes to the set with fewer busy ways, which is
  the same set in both shadows, and takes a way that is not busy. Which one
  it takes changes no outcome, and the way it overwrites is dead afterwards.
* A keyed packet falls back to the shared pair only when every way of its
  two sets is busy at ``now``, so both fall back or neither does.
* After a packet the floor is its ``now``, so every context it leaves with
  TATs at or below ``now`` is dead, wherever each shadow placed its own.

Proof
-----

The ``base`` task checks every assertion by BMC from reset to depth 4, which
covers the state after the sweep. The step tasks take the induction step by
hand in the ``KT_SCRUB_STEP`` form of the harness. There the shadows and the
floor start free, the lemmas are assumed, and one op of the environment is
applied. Each step task asserts one group of facts about that op and
assumes only groups from tasks above it in the table, so the chain has no
cycle. Each task first checks that its assumptions can be met, so none
passes for want of a state, and checks that exactly its own assertions are
kept. A reset returns to the state after the sweep. The lemmas therefore
hold after every op, and ``outcome_equal`` holds for every packet, for any
number of ops.

===================  ==============================================================
Task                 Asserts, for one op from a state that meets the lemmas
===================  ==============================================================
``step_view``        the lemmas for the set and pair the op selects
``step_order``       the rules' modular comparisons with the op time agree with
                     plain ones, for the contexts a packet can meet
``step_limit``       the same for the scrub limit and the contexts a visit looks at
``step_dead``        a context that is not live is idle at the op time, and a
                     cleared context is not live after the visit
``step_choice``      both shadows use the shared pair or neither, and both meet a
                     new or dead context or both meet the same live one
``step_meter``       both shadows meter to the same result and TATs
``step_mono``        a context live after the op was live before it
``step_displaced``   a way overwritten while its context stays live was a hit
``step_outcome``     ``outcome_equal``
``step_range``       ``h_range`` after the op
``step_set0`` to 3   ``h_live_sets`` of one set after the op
``step_pairs``       ``h_live_pairs`` after the op
===================  ==============================================================

We take the step by hand because the solver did not close it whole. The
k-induction of the same assertions, one op per cycle at depth 3, ran for 12
minutes on its one real step without an answer. Step queries that asserted
each lemma after the op with no groups in between ran for more than 5
minutes each and were stopped. With the work split into the groups above,
and ``h_live_sets`` into one task per set, every query closes, the set
tasks in 5.5 to 18 minutes.

Results
-------

Run times are solver times of each task in one run of ``make formal-scrub``
with two jobs on the development machine, shared with other jobs. The whole
run takes 24 minutes and passes every task.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
     - Time
   * - ``base``
     - smtbmc, Bitwuzla
     - BMC, 4
     - pass
     - 26 s
   * - ``step_choice``
     - smtbmc, Bitwuzla
     - one op from a free state
     - pass
     - 87 s
   * - ``step_set0`` to 3
     - smtbmc, Bitwuzla
     - one op from a free state
     - pass, each
     - 5.5 to 18 min each
   * - the other 11 ``step_*``
     - smtbmc, Bitwuzla
     - one op from a free state
     - pass, each
     - up to 126 s each
   * - ``reach_*``
     - smtbmc, Bitwuzla
     - BMC, 8
     - all three reached
     - up to 66 s each

Before a hit needed a busy way, ``step_choice`` and ``step_set0`` to 3 failed
in seconds. In one counterexample the unscrubbed shadow hit a flow's dead way
and the scrubbed one inserted the flow into its other candidate set, so a
later packet found all its ways busy in one shadow only. In the other, keys
that share one set and the tag met a dead way with the tag in sub-table 0 in
one shadow and a live way in sub-table 1 in the other. Neither case exists
once a dead way with the tag counts as idle.

Reachability
------------

Three ``reach_*`` tasks show that the environment admits the cases the proof
is about, each expecting its assertion that the case never happens to fail.

=====================  ======================================================  ======
Task                   Case                                                    Step
=====================  ======================================================  ======
``reach_scrub``        a scrub visit clears a context                          3
``reach_scrub_met``    a packet's way with its tag is cleared in the           4
                       scrubbed shadow and kept in the unscrubbed one
``reach_shared``       a keyed packet finds both its sets full and uses the    7
                       shared pair
=====================  ======================================================  ======

Simulation
----------

``formal/tb_pol_scrub.sv`` drives the harness with random legal ops in
epochs that change the scrub share, keyed and metered shares, increments,
tolerances and time advance, with rare jumps of up to 2^40 TAT units and a
reset before times reach the bound. ``make test-formal-sva`` runs it for
40,000 cycles on each seed, and ``make test-formal-sva-vl`` does the same in
Verilator. The environment rules are assertions there, and
the testbench fails if a run never clears a context, never has a packet meet
a cleared context or never falls back to a shared pair. On seeds 1 to 3 a
run meters 25,400 to 26,700 packets, clears 4,200 to 4,500 ways, has 7,800 to
9,300 packets whose way with their tag is cleared in the scrubbed shadow and
kept in the other, and 26 to 54 keyed packets fall back to a shared pair, and
its op times pass 2^43 TAT units before a reset. Every assertion passes.

Faults caught
-------------

With the scrub limit taken 2^40 TAT units above ``t_ref`` in a copy of
``formal/kt_pol_rules.svh`` outside the repository, so that a visit can clear
a live context, ``base`` fails ``outcome_equal`` and ``h_live_sets`` at
step 4, and ``step_limit`` fails. In the simulator (``tb_pol_scrub``, seed 1)
the same copy fails ``outcome_equal``, ``h_live_sets`` and ``h_live_pairs``.
A limit of ``t_ref`` itself, without the tolerance, is not a fault for
property 3, because the proof already covers a largest tolerance of 0.

What is not proved
------------------

* Runs longer than 2^38 ns after a sweep, and a sweep at a time other than 0
  (both argued above).
* The pipe itself. Property 1 carries the result over to the design, but
  the two harnesses are not joined in one proof. That the pipe's ops reach
  the serial shadow with times that never fall follows from the time rule of
  the pipe harness, by the argument under Environment.
* Other sizes, classes above 3 and tags above two bits, as for the pipe.

ACL lookup pipeline
===================

The ACL's lookup pipeline has a SymbiYosys harness at two node levels of
eight nodes and eight rule slots. Its proof does not close yet (see Results),
and the same properties pass in simulation. The design under proof is
``kt_acl_walk`` (``Levels = 2``, ``Nodes = 8``), ``kt_acl_match`` (``Levels = 2``,
``Slots = 8``) and ``kt_acl_out`` with a queue of four verdicts
(``Depth = 4``), wired as ``kt_acl_top`` wires them, on the flop model of the
RAM wrapper. The key store keeps its eight entries. Keys, node rows and rule
rows keep their full widths. At these sizes a lookup reads level 1 in cycles
2 and 3 after issue, level 2 in cycles 4 and 5, its rules in cycles 7 to 9,
and pushes its verdict in cycle 13. Below the package's sizes the units use
only the low bits of a child address and of a rule slot, and the harness
does the same.

``make formal-acl`` runs both tasks of ``formal/kt_acl.sby``, a base case
from reset and an induction step, and fails on a failed, undecided, timed-out
or broken task. ``make formal`` includes it.

Harness
-------

``formal/kt_acl_formal.sv`` instantiates the three units and drives the key
FIFO head, both pending registers, the program shadows, COMMIT and
``m_avd_tready_i`` freely within the rules below. It holds these models of
its own.

* The committed program, the generation and PROGRAMMED, taken from the
  shadows in the cycle that ``commit_done_o`` reports a commit.
* A combinational walk written from the ACL lookup and ACL rules sections of
  the specification. In the issue cycle it walks both trees of the program
  that the key issues with (the shadows, when a commit takes effect in that
  cycle) over the memories' contents of that cycle, and forms the candidate
  reads, the winning rule and the whole verdict.
* A record per lookup in flight, with its generation, the node address it
  reads at each level of each tree, the slot of each rule read and the
  verdict of the walk. Record p was issued p cycles ago.
* The verdicts in issue order from their push until they leave on
  ``m_avd``.

The memories start with any contents, because no sweep defines them, and
the walk reads them as they are.

Environment
-----------

These are the only assumptions. In simulation they are assertions, so every
simulated trace is also a trace of the proof.

====================================  ==================================================
Input                                 Rule
====================================  ==================================================
``rst_ni``                            low in the first cycle, free afterwards
``key_valid_i``, ``key_i``            free
``kind_i``                            IP, NON_IP or UNPARSED
``node_wr_*``, ``rule_wr_*``          low in reset, held unchanged until the unit
                                      reports the row written, a node row at level 1
                                      or 2, no new row while COMMIT is requested, and
                                      no pending row on the walk of a lookup issued in
                                      this cycle or not yet past its last rule read
``commit_req_i``                      low in reset, held until the commit takes
                                      effect, low in the cycle after
``shadow_i``                          free, with q0 + q1 at most 3
``m_avd_tready_i``                    free
====================================  ==================================================

The rule for pending rows stands for the software side of slot reuse in the
specification. A lookup's walk only visits rows that its own program reaches,
a commit waits for the pending rows, and by property C OLD_LIVE is set exactly
while a lookup of the previous generation is before its last read. Software
that writes only rows that no live program reaches therefore never has a
pending row on such a walk. The proof does not join these steps. The
testbench does: it writes only rows that neither the live program nor,
until OLD_LIVE reads clear after a commit, the previous program reaches, and
checks the rule above as an assertion.

Properties
----------

Each property has a clocked boolean form in the harness and a concurrent form
in ``formal/kt_acl_sva.sv``, bound into the harness for simulation.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - #
     - Assertions
     - Statement
   * - A
     - ``verdict_walk``
     - Every verdict pushed to the queue equals the verdict of the
       combinational walk of the program and the memories at its issue:
       rule ID, action, generation, hit, NON_IP, UNPARSED, UNPROGRAMMED,
       error, L4 state, version, port and the reserved bits.
   * - B
     - ``node_read_path`` (per level), ``rule_read_path``, ``rows_written``
     - The level memories and the rule memory are read exactly when a lookup
       in flight is due to read them by the timeline, each at the address of
       that lookup's walk, and at no other time. The memories change only by
       the pending rows, each written once, in the cycle the unit reports it,
       at its own index and with its own contents. With the pending-row rule
       every read of a lookup therefore returns the row of its own
       generation as it stood at issue. In simulation the concurrent form
       also compares the row each read returns with the row the walk used.
   * - C
     - ``rows_before_reads``, ``commit_rule``, ``old_live_exact``
     - No lookup reads any memory while a row that was accepted in an earlier
       generation than the lookup's is still pending. A commit takes effect
       only with its request, with no row pending and with no lookup of an
       earlier generation before its last read, and OLD_LIVE is set exactly
       while such a lookup is in flight. The concurrent form states that no
       commit takes effect between the acceptance of a row and its write.
   * - D
     - ``push_on_time``, ``avd_in_order``, ``avd_owed``
     - Every lookup pushes exactly one verdict, 13 cycles after its issue,
       and nothing else is pushed, so pushes keep issue order. ``m_avd``
       carries the verdicts of the walk in that order, holds one whenever one
       is owed, and carries nothing else.

The ``h_*`` lemmas tie the design to the models for the induction: the
committed program, generation and PROGRAMMED, the credits taken against the
records in flight, the queue, its pointers and the output register against
the owed verdicts, the slot phase against the records, and the generation of
a pending row. The credit lemma bounds the sum of credits and queued
verdicts in full width. The unit's own ``credit_bound`` adds them in a
counter of ``$clog2(Depth + 1)`` bits, which wraps in unreachable states, so
it alone does not carry the induction. The assertions of the three units that
survive ``KT_FORMAL`` are proved as well.

Results
-------

Run times are wall times on the development machine, shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
     - Time
   * - ``base``
     - smtbmc, Bitwuzla
     - BMC from reset, 16
     - steps 0 to 14 pass, step 15 undecided
     - step 15 still open after 14 min
   * - ``step``
     - smtbmc, Bitwuzla
     - k-induction, 16
     - windows up to 13 give counterexamples to induction, window 14
       undecided
     - window 14 still open at the 15-minute timeout

``make formal-acl`` therefore fails, which is a known issue. Each task stops
at the job's timeout of 15 minutes and counts as failed. Neither task is a
proof yet, and no depth is claimed for the properties.

Some observations from the runs:

* A lookup issued in cycle t pushes its verdict in cycle t + 13, and after
  reset the first key issues at step 3, so the first verdict is checked at
  step 16. A base case of 16 steps checks no verdict, and the induction needs
  a window of at least 14 cycles unless further lemmas tie the walk's tokens,
  the key store and the match stage to the records.
* The base case passes steps 0 to 14 in about 2 minutes. ABC's ``bmc3`` on
  the same model took 81 s to step 14 and had not closed step 15 after
  5 minutes either.
* A BMC of all assertions to depth 8 takes 31 s.
* An earlier run of the step task, before the job's timeout was set to
  15 minutes, had window 14 still open after 22 minutes.
* Yices was slower than Bitwuzla on the induction step and had reached only
  a window of 11 after 12 minutes.
* An earlier induction at depth 16 failed on the unit's ``credit_bound``.
  Its 3-bit sum of queued verdicts and credits wrapped from 8 to 0 in an
  unreachable state with a full queue, which led to the full-width bound in
  ``h_credits``.
* A combinational walk over a copy of the memories, updated from the pending
  registers, made each BMC step several times slower than a walk over the
  memories' own contents, with ``rows_written`` checking every write.
* Selecting a row by a shift over a whole memory, instead of by comparing
  every index, made the early steps several times slower.

Simulation
----------

``formal/tb_acl_sva.sv`` drives the harness with random legal traffic in
epochs that change the key rate, the ``m_avd`` backpressure, the row write
rates and the commit rate. The memories start with random rows, and rare
resets come in mid-traffic. Node rows are mostly legal internal nodes with
aligned blocks or leaves of one rule, with some illegal and some random rows.
Rules take their addresses and ports from small pools, so that they hit. The
testbench writes only rows that neither the live program nor, until OLD_LIVE
reads clear after a commit, the previous program reaches, which it learns
from the harness. The environment rules are assertions there, and the
testbench fails if a run never hits a rule, never hits through both levels
of both trees, never pushes an old-generation verdict after a commit, never
writes a row while old-generation lookups are in flight, never commits after
waiting for a pending row, or never meets an illegal node.

``make test-formal-sva`` runs it for 30,000 cycles (``ACL_FORMAL_CYCLES``) on
each seed, and ``make test-formal-sva-vl`` does the same in Verilator. On
seed 1 in the simulator a run checks 6,768 verdicts, with 503 hits (72
through both levels of both trees), 2,385 node errors, 351 commits (54 after
a pending row), 926 old-generation verdicts after a commit and 144 rows
written beside old-generation lookups.

Faults caught
-------------

One fault was run once on a copy of the RTL outside the repository, and no
target repeats it. With the commit no longer waiting for a pending rule row
(``!rule_wr_valid_i`` dropped from ``commit_fire`` in ``kt_acl_walk``), a BMC
of the harness's assertions fails ``commit_rule`` at step 11, and the
simulator (seed 1) fails ``rule_before_commit``, ``commit_rule`` and
``h_pending``, and the unit's own ``commit_without_rows``.

What is not proved
------------------

* Properties A to D, at any depth that checks a verdict (see Results).
* Other sizes. The harness is built at two levels of eight nodes, eight rule slots
  and a queue of four verdicts. The full size runs in simulation
  (``make test-acl-pipe``).
* That software keeping the slot-reuse rule keeps every pending row off the
  walks in flight. The proof assumes the latter and shows the OLD_LIVE and
  commit rules it rests on, and simulation checks the step between them.
* The key unit, the register unit and the counters. The pending registers,
  shadows and COMMIT are reduced to the rules of the environment, and
  ``evt_o`` and the status outputs other than OLD_LIVE are not checked.
* Progress: that a pending row is written within its bound and that a
  waiting commit takes effect. The units' own assertions check the bounds in
  simulation.
* The RAM macros (``KT_MACROS``). The proof uses the flop model.
