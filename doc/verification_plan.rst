=================
Verification plan
=================

Kithairon-MAP is checked against one bit-exact transaction model, written
from the interface specification without reference to the RTL. The model
takes every accepted packet, APB access and stall cycle the block sees, and
predicts each verdict, export record, register read and PSLVERR. Where the
RTL and the model disagree, the interface specification decides which is
fixed. Expected values always come from the model or from an independent
implementation in a testbench, never from the design.

Strategy
========

We verify at five levels, each aimed at the faults the others find least
easily.

* The reference model (``dv/model``) is a C++ transaction model of the whole
  block. It follows the integer definitions of the Statistics and Entropy
  estimate sections bit for bit, and its own self-test (``make test-model``)
  checks it against a floating-point computation of the same formulas.
* Unit testbenches cover the units whose state is hardest to reach from the
  ports: the parser, the update pipeline with the flow table and scanner,
  the feature ALU, the entropy estimator, the tree and the register file.
  Each has its own reference, so a fault shared with the model is still
  caught.
* Top-level tests drive ``kt_top`` from a C++ harness that links the model
  and checks every output cycle by cycle. Traffic comes from pcap traces
  that scapy writes at test time.
* Formal proofs and a Murphi model cover the ordering and forwarding rules
  of the update pipeline at four sets and two ways, where simulation is
  weakest.
* Mutants and coverage measure how much of the RTL the tests actually
  observe.

Every simulation runs with assertions on, in the simulator and in
Verilator. The top-level harness and the parser and pipe testbenches start
every flop from a random value. Each top-level test runs in a process of its
own on a fixed seed derived from ``SEED`` and the test name.

Top-level harness
=================

The harness drives the receive stream, the three output sinks and an APB
master. It checks on every cycle:

* each output stream against the AXI4-Stream hold rules, and ``m_pkt``
  beat by beat against the accepted input;
* that ``s_axis_tready_o`` does not depend on ``s_axis_tvalid_i``;
* every verdict and export record against the model, in order, with
  ``next_seq`` never stepping back;
* every APB read value and PSLVERR against the model, and that no access
  waits except in the two cycles after reset;
* that every valid and ready output is low while ``rst_ni`` is low.

It also records the latency of every verdict, from first-beat acceptance to
its transfer.

A test fails on any model mismatch or assertion, on its watchdog, and on a
drain that does not finish. The APB master drives random values on idle
cycles and on ``pprot_i``, and the source fills unused byte lanes and the
TUSER of later beats with junk. On every read that it runs, the APB master of
each testbench drives PSTRB low and changes PWDATA from the setup phase to the
access phase and again in each wait state.

Tests by feature
================

Test names are those of ``make test-top``. ``make test-top-vl`` runs the
same tests in Verilator, and a single test or group is selected with
``TOP_TESTS``.

Parsing and packet classes
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``smoke``
     - A few clean TCP and UDP packets end to end.
   * - ``parser_vlan``
     - One and two tags of either TPID, and a third tag that makes the frame
       non-IP.
   * - ``parser_ipv4_options``, ``parser_tcp_options``
     - Header lengths above the minimum move the ports and the payload
       window.
   * - ``parser_ipv6``
     - IPv6 headers in both key modes.
   * - ``parser_udp``
     - UDP headers at two entropy settings.
   * - ``parser_udp_padded``
     - Ethernet padding is never payload.
   * - ``parser_fragment``, ``parser_icmp``
     - Non-first fragments and other protocols are keyed without L4.
   * - ``parser_non_ip``, ``parser_ip_version``
     - Non-IP frames, version fields that do not match the ethertype, IHL
       and data offset below 5.
   * - ``parser_truncated``
     - TLAST inside each header the parser needs.
   * - ``parser_short_window``
     - An IP length that claims more bytes than arrived.
   * - ``parser_late_keep``
     - Keep faults before and after the record is formed.
   * - ``parser_ipv6_jumbo_len``
     - Length samples that saturate and the ``LEN_SAT`` counter.
   * - ``parser_no_payload``, ``parser_short_payload``, ``entropy_payloads``
     - Payloads of 0 to 32 bytes at each window size, all-zero and periodic
       payloads.
   * - ``parser_port_mode``
     - The ingress port in the key in 4x25G mode and not in 1x100G mode.

Flow table, update pipeline and statistics
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``one_flow``, ``four_flows_one_set``, ``two_flows_alternating``
     - The three traffic patterns of the requirements at line rate, the last
       two also back to back, with one index per flow and exact counts at the
       flush.
   * - ``random_flows``, ``random_new_flows``
     - Random flows with output backpressure, and a pattern in which every
       packet evicts once the sets are full.
   * - ``new_flow_back_to_back``
     - Two packets of a new flow in adjacent slots: the first inserts and
       the second hits.
   * - ``evict_race``
     - A miss and a flush op right behind a hit on their victim. The export
       includes the hit.
   * - ``alias_flows``
     - Keys that collide on set and tag share one entry.
   * - ``phase_switch``
     - One flow two packets past 2^k at each k from 8 to 12, so the length
       and then the IAT statistics make their first exponential update.
   * - ``accuracy_flush``
     - Six 4,096-packet flows at k = 12, 11 and 8 with the trace's arrival
       times. ``make test-pcap`` compares the exports with NumPy.
   * - ``time_wrap``
     - Arrival times across the 32-bit wrap, large time scales and saturated
       IATs.
   * - ``aging_timeout_zero``, ``aging_idle``
     - Aging with a zero timeout under traffic, and aging of idle flows while
       one flow stays refreshed.
   * - ``flush_under_traffic``
     - A flush while each traffic pattern runs at line rate. Every flow is
       exported once and the walk ends.
   * - ``flush_export_backpressure``
     - A flush while every packet evicts and ``m_exp`` takes a record in one
       cycle of four. The walk must end within the bound of one scanner
       operation in every 64.

Decision tree
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``tree_random_full``, ``tree_shallow``, ``tree_deep_leaves``
     - Full programs and programs with leaves from level 0 to 6.
   * - ``tree_features``
     - Every feature select in both banks and both key modes, on clean
       traffic mixed with every parser corner.
   * - ``tree_variance_order``
     - The length variance code orders flows as their variance in double
       precision does.
   * - ``tree_commit_back_to_back``
     - A commit at each cycle offset around a first beat. The packet in the
       commit's cycle uses the old bank.
   * - ``tree_busy_pslverr``, ``tree_commit_backpressure``
     - Node writes and commits refused while the shadow bank has packets in
       flight, also with ``m_vrd`` held.
   * - ``tree_readback``, ``tree_no_program``
     - Node read-back of both banks, and verdicts before any commit and
       after a reset.

Registers, backpressure and reset
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``regs_reset_values``
     - Every register after reset, during the sweep and after it.
   * - ``regs_pslverr``, ``regs_unaligned``
     - Every PSLVERR case of the register map, and that a refused access
       changes nothing.
   * - ``regs_tscale``, ``regs_tscale_in_flight``
     - The empty and idle rule of TSCALE, with a packet held in the parser
       and with a first beat in the setup or the access phase of the write.
   * - ``regs_tscale_first_beat``
     - A keyed first beat offered in the setup or the access phase of TSCALE
       writes that change the value, keep it or are refused. The beat's
       acceptance cycle, the response, the scale of the flushed arrival time
       and ``RX_STALLS`` are checked.
   * - ``regs_same_cycle``
     - A CTRL or ENT_THR write and a counter read in the cycle of a first
       beat.
   * - ``regs_counters``
     - Every counter, both words, read while traffic runs and after it
       settles.
   * - ``regs_counter_preset``
     - Counters preset near 2^32 and 2^64 through their two words, carried
       and wrapped by traffic, and read in pairs while it runs.
   * - ``counter_clear_near_event``
     - ``VERDICTS`` cleared high word first with one verdict sent in each
       cycle from five before to one after the low-word write's access
       phase, each count read back against the rule of Counters. Then a
       low-word preset of 0xFFFFFFFF with the verdict's increment landing at
       the write's edge (lost) and at the next (carried into the high word),
       and ``RX_PKTS`` cleared around a first beat in the same way.
   * - ``apb_read_data_free``
     - Reads of STATUS, CTRL and both words of ``RX_PKTS`` (preset to carry
       into the high word) with PWDATA 0x12345678 in the setup phase,
       0x9ABCDEF0 in the access phase and PSTRB 0. Each read must end in its
       first access cycle without PSLVERR and return the expected word, and
       no assertion may fire.
   * - ``bp_pkt``, ``bp_vrd``, ``bp_exp``, ``bp_all``, ``bp_random``
     - Each output held in long stalls, all three together, and random
       ready, with aging, evictions and keep faults in the traffic.
   * - ``bp_pkt_hold``
     - ``m_pkt`` held with a record that needs a third beat.
   * - ``reset_mid_traffic``, ``reset_first_cycle``
     - Reset in the middle of a frame with every output busy, and an APB
       read, a write and a frame in the first cycle after reset.
   * - ``random_mix``
     - All traffic kinds with random register steps, ready patterns, pacing
       and time rates.

Unit testbenches
================

Each unit testbench runs in the simulator (``make test-<unit>``) and in
Verilator (``make test-<unit>-vl``).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - What it checks
   * - parser
     - Parser and metadata FIFO against a reference parser in the testbench.
       CRCs against the published check values, no beat before the sweep,
       directed frames in both port and key modes, again under
       backpressure and gaps, two-beat frames back to back with ``m_pkt``
       stalling, the admission limit with the FIFO not popped, random
       traffic, and reset in mid-traffic with a frame in the first cycle
       after it.
   * - parser-acl
     - The same bench on the ACL's build of the parser, checking the full
       key and frame kind of every push against a reference key parser in
       the testbench. It adds hand-worked cases of each IPv6 extension
       header alone, chains at 56 bytes and past them, fragments of both
       versions (first, non-first, at a beat edge, with a reserved byte),
       one to three tags, non-IP frames, headers that cannot be keyed,
       TKEEP faults before and after the close beat, every cut of four deep
       stacks byte by byte, and random extension-header chains. It prints
       the cycles from first beat to push of the deepest stack and of an
       IPv4 TCP frame.
   * - pipe
     - Update pipeline, flow table and scanner against a serial C++ model,
       at full size and at four sets by two ways. The scenarios cover the
       traffic patterns, evictions behind a hit, flush and aging races,
       random backpressure and reset in traffic. The bench also checks the
       slot grid, the issue rule, the forced scanner slot and idle.
   * - alu
     - Feature ALU against the bit-exact model: every forwarding distance,
       counts around the switch with k changing per op, variances near the
       bottom and top of the range, reset with ops in flight and every
       reciprocal of the exact phase. ``make accuracy`` compares the model
       with double precision.
   * - entropy
     - Every table entry against its formula, the documented examples,
       every m and n including reserved codes, random traffic and reset,
       against the bit-exact model and the floating-point formula.
   * - tree
     - Tree against a reference walk: programs of every depth written into
       one bank while the other carries traffic, index 255 dropped, and
       reset in traffic.
   * - regs
     - Register file against a model of the register map: held accesses,
       PSLVERR rules, bank and in-flight rules, the first-beat hold of
       TSCALE writes, and random accesses. The 64-bit counters are read in
       the cycle of an increment, carried into the high word between the two
       reads of one count, preset near 2^64 and wrapped, and written in the
       cycle of an increment.
   * - apb
     - The APB completer and its counter bank (``make test-apb``), behind a
       small register block of every access kind and three counters with
       5-bit increments, against a model: zero wait states, held access
       phases of 0 to 6 cycles, PSLVERR for unmapped, read-only and
       write-only words, refused writes and partial strobes, the counter
       rules of the specification, reset with an access held over it, and
       random accesses under random increments. Reads whose PWDATA changes
       between the setup and access phases must pass the completer's
       assertions.

Formal and model checking
=========================

``formal/kt_pipe.sby`` places the update pipeline at four sets and two ways
next to a serial shadow of the flow table, with an abstract ALU. It states
five properties: ordering of writebacks, exclusive ownership (a flow in at
most one way, and the table equal to the serial state), forwarding of the
newest older op, nothing lost or duplicated in the export and verdict
records, and progress of a waiting packet or scanner request. ``make formal``
proves them all unbounded, by k-induction, and runs cover tasks that show the
environment reaches the interesting cases. ``formal/kt_pipe_sva.sv`` states
the same properties as concurrent SVA, which ``make test-formal-sva`` runs in
the simulator on random legal traffic. The formal note (Formal proofs) gives
the depth, run times, environment and what is not proved.

``model/kt_update_pipe.m`` is a Murphi model of the same pipeline, cycle by
cycle, with one set, two ways and three flows, in two configurations (full
rate, and stalling consumers with few credits). It checks that a flow
occupies at most one way, that every op sees the serial state, that the
drained RAM equals the serial model, that credits are conserved, that records
leave in order, and that a walking flush is passed by at most the forced-slot
count of packets. ``make model`` runs it outside CI, and
``make model-check-fault`` switches on three faults in the model (a way freed
at its own writeback, a victim export read from the RAM, a forced-slot count
restarted by an empty slot) and requires each to be caught. The third was a
real fault of the scanner, and ``flush_export_backpressure`` now covers it at
the top level. The model's note (Update pipeline Murphi model) lists what it
leaves out.

Mutants
=======

``make mutants`` applies 90 one-line faults, 30 drawn once across the units of
each block, half of them in control logic, each to a copy of the RTL, and runs
the test named for it. A fault counts as killed only when its test fails. A
fault that does not build, whose test stops on a build error or that runs past
the time limit of 20 minutes fails the target. The table of faults, with the
test that catches each, is kept with the script once drawn.

Coverage
========

``make coverage`` rebuilds the top-level harness and the unit testbenches in
Verilator with line and branch counters (``--coverage-line``) and user cover
points (``--coverage-user``), runs every test, merges the data with
``verilator_coverage`` and reports the figures of ``rtl/*.sv`` alone. It
writes annotated sources, an lcov file and the list of uncovered lines to
``$(BUILD)/coverage``. The target fails if a test fails, if a data file is
missing, if lines or branches fall below 90 %, or if a cover point of this
plan is not hit.

A line counts as covered when any block that contains it ran. Branches are
the arms of ``if``, ``else``, ``?:`` and each case item, summed over all
instances and all runs. Exclusions are listed in ``dv/coverage_waivers.txt``,
each with its kind and reason, and anchored on source text, so a waiver that
no longer matches exactly one line fails the run. There are four kinds:

* ``elaboration``: constant functions that only compute localparams;
* ``unreachable``: defaults of case statements that list every value;
* ``assertion``: checker state that feeds assertions only;
* ``cover``: a cover point whose condition cannot hold.

An ``elaboration``, ``unreachable`` or ``cover`` waiver whose points are hit
fails the run, because the reason no longer holds.

Cover points
------------

The cover points of the plan are concurrent ``cover property`` statements in
``dv/coverage``, bound into the RTL by the coverage build only, so the RTL is
not changed for them. They are counted in the top-level tests. The cover
points that the RTL carries itself (``KT_COVER``) count in every test and
are required too. Verilator folds the cover points of one generate loop into
one counter, so the plan writes points such as the forwarding distances out
one by one.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Area
     - Cover points
   * - Packet classes
     - Keyed with L4 and keyed without L4, each for IPv4 and IPv6 keys. The
       other IP version, non-IP and parse error.
   * - Headers and payload
     - One and two VLAN tags, saturated length, no payload, 1 to 31 payload
       bytes, a full 32-byte window, a late keep fault, each ingress port in
       4x25G mode.
   * - Entropy
     - Valid and invalid at each window m, valid at each n from 4 to 8, an
       all-zero payload.
   * - Flow table
     - Hit, insertion into a free way and eviction of a victim, each in every
       way. The first exponential update at each k from 8 to 12. Count and
       IAT saturation.
   * - Forwarding
     - Distance 1 to 5 for each of the four statistics (length mean and
       variance, IAT mean and variance) on an update.
   * - Scanner
     - Flush and aging ops issued while packets wait, and a scanner op
       waiting for an export credit.
   * - Exports
     - Each reason: evicted, aged, flushed.
   * - Tree
     - A leaf, a low step and a high step at levels 0 to 6, and a leaf at
       level 7. Packets on each bank, without a program, the first packet
       with a program and a bank switch between consecutive packets.
   * - Registers
     - Each PSLVERR case: unmapped address, index 255 of the node window,
       unaligned address, read-only register, partial strobes, CTRL out of
       range, TSCALE above 20, TSCALE change while not idle, flush while
       flushing, commit and node write while the shadow bank is busy. A
       commit with the active bank busy, a commit in the cycle of a first
       beat, and an access in the first cycle after reset.
   * - Counters
     - Carried by ``kt_apb_completer``: a carry into a high word, a low-word
       read and a low-word write in the cycle of an increment of that
       counter, a high-word write, and a held access phase, which only the
       completer's own testbench reaches.
   * - Backpressure and reset
     - ``m_pkt`` held, ``m_pkt`` held with a frame half through, all three
       outputs held at once, the input stalled, issue waiting for a verdict
       credit and for an export credit, and reset with a frame half
       through.

One cover point carried by the RTL is waived as unreachable. In
``kt_tree_stage`` at level 7 the equal-threshold cover needs a test node, and
every level-7 node is a leaf.

The entropy unit does not saturate its quotient. Its unit testbench takes
the largest table entry that each order can reach and checks that their
normalized sum is at most 0xFFFF for every m and n, and the assertion
``quotient_fits`` checks the quotient's top bit in simulation.

Targets
=======

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Measured as
     - Make target
   * - 148.8 Mpps with no input stall for one flow, four flows in one set
       and random flows
     - Input stall cycles at line rate
     - ``make test-targets`` (``latency_line_rate``)
   * - Verdict within 64 cycles of the first beat
     - Largest latency, and verdicts over the bound
     - ``make test-targets`` (``latency_line_rate``, ``latency_burst``,
       ``latency_after_stall``)
   * - Packet capacity during a flush under full load
     - Mpps and flush cycles
     - ``make test-targets`` (``flush_full_load``)
   * - Means and variances within 0.5 % over 4,096-packet and 65,536-packet
       flows
     - Worst relative error against double precision
     - ``make accuracy``, ``make test-pcap``
   * - Entropy within 2^-8 of the formula
     - Worst error against the floating-point formula
     - ``make test-entropy``, ``make entropy-error``
   * - Two multipliers and 192 bits of state per flow
     - Word-level products in the synthesis summary, and the flow table's
       RAM word
     - ``make synth``
   * - 90 % of lines and branches, every cover point
     - Figures of ``rtl/*.sv`` after waivers
     - ``make coverage``

Coverage results
================

The CI run of ``make coverage`` at ``SEED=1`` on this tree gave these figures
after waivers for the 29 files of the classifier, the ACL and the units they
share. The engine's files follow in their own table below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``kt_entropy.sv``
     - 162 of 167 (97.0 %)
     - 35 of 40 (87.5 %)
   * - ``kt_rx_key.sv``
     - 135 of 138 (97.8 %)
     - 58 of 61 (95.1 %)
   * - the other 27 files
     - 100 %
     - 100 %
   * - Total
     - 3,304 of 3,312 (99.8 %)
     - 1,918 of 1,926 (99.6 %)

Every cover point of the plan and of the RTL was hit, apart from the one
waived above.

The eight lines and eight branches left are case items that Verilator does
not count. It places no counter in a case item whose only statement is a
``return``, so the items of ``series_term`` in ``kt_entropy`` and of
``lookup`` in ``kt_rx_key`` never count, whether they run or not. The entropy
unit testbench runs every n and so every item of ``series_term``. For
``lookup`` the figures show nothing either way. Writing the functions with a
result variable would let them count.

Policer and pacing engine
=========================

The engine (``kt_pol_top``) is checked against its own transaction model
(``dv/model/kp_model.cc``), which applies every packet serially and predicts
each extended verdict, counter read and PSLVERR. Unit testbenches check the
join, the rate unit, the register file and the pipeline with the table, each
against its own reference.

Engine harness
--------------

The C++ harness (``dv/pol``) drives ``kp_tb_chain``, which holds ``kt_top``
and the engine. A test either chains the engine behind ``kt_top`` or drives
``s_pkt`` and ``s_vrd`` itself, with verdict words of its choosing. On every
cycle it checks ``m_pkt`` beat by beat, every extended verdict in order
against the model, the hold rules of both output streams, that no input ready
follows its valid, and every APB read and PSLVERR of the engine. Counter reads
in traffic must lie within the events of the last five cycles, one cycle
looser than the specification's four for events inside the engine.
``spec_counter_latency`` checks the bound on port events, and
``counter_clear_near_event`` their exact edge around a write. Each test runs
in a process of its own on a seed derived from ``SEED`` and the test name.

The model has no scrubber, because the cycle of a visit is not fixed at the
ports and the specification makes a scrub invisible. A scrub removes only
idle contexts, and an idle way is neither a hit nor busy, so the model meets
every packet as the engine does whether or not a context was scrubbed. Any
difference from the model after a flow went idle is therefore an error.
The test runner, the registry, the error log and the seeding are shared with
the top-level harness (``dv/common``).

``make test-pol`` runs the tests in the simulator and ``make test-pol-vl`` in
Verilator, both with ``POL_TESTS`` to select a test or a group. The groups
``targets`` and ``accuracy`` run only from ``make pol-targets`` and
``make pol-rate-accuracy``.

Engine tests by feature
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``policer_1m_9000``
     - A 1 Mb/s policer with 9,000-byte frames at twice the rate, then
       1,000-byte frames.
   * - ``two_rate_boundaries``
     - The two-rate marker at each colour boundary.
   * - ``pacer_horizon``, ``limits_tolerance_horizon``
     - Pace delays up to the horizon and then pace overflow, and the largest
       horizon and tolerance with 100 Gb/s and 1 Mb/s profiles.
   * - ``e5_red_through_pacer``
     - Red packets marked at twice the policed rate still pass the pacer in
       order.
   * - ``e3_unmetered_then_pacer``
     - A class without meters, then a pacing class, on one flow.
   * - ``rate_100g_line``
     - A 100 Gb/s policer fed at the rate of 64-byte frames on the wire.
   * - ``set_twelve_ways_debt``, ``four_flows_alternating``
     - Four flows of one pair of candidate sets back to back, and a pair whose
       twelve ways hold debt, so further flows go to the shared pair.
   * - ``back_to_back_one_flow``, ``idle_across_wrap``
     - Frames of one flow back to back with both meters, and a flow idle for
       longer than the TAT range.
   * - ``e6_not_keyed``, ``e6_not_keyed_chained``
     - Frames the engine does not key are metered on their class's shared
       pair, driven directly and behind ``kt_top``.
   * - ``e1_rotation_16k``, ``e1_rotation_20k``, ``e1_thirteen_colliding``
     - 16,384 and 20,000 flows in rotation behind ``kt_top``, with the
       fraction of packets on shared pairs, and thirteen flows of one pair of
       candidate sets.
   * - ``e10_backlogged_16k``, ``e10_backlogged_16k_random``
     - 16,384 backlogged paced flows behind ``kt_top`` at line rate, fewer
       than 0.1 % of their packets on shared pairs, with no input stall and
       the 16-cycle latency. The flows differ in their source port, or in
       every field of the key. ``make pol-targets`` runs both with six rounds
       (``target_e10_backlogged_16k``, ``target_e10_backlogged_16k_random``).
   * - ``one_set_shared_back_to_back``, ``sub_table_one_hit``,
       ``twelve_ways_debt``
     - Behind ``kt_top``, back to back: flows that share one candidate set and
       not the other competing for a full pair of sets, a flow inserted in
       sub-table 1 and then hit, and a pair of sets whose twelve ways hold
       debt next to flows that share only one of them.
   * - ``sweeps_clear_sub_table_one``
     - Paced flows placed in sub-table 1 with a backlog start new after a
       time step and after a reset.
   * - ``scrub_race_chained``
     - Behind ``kt_top``, pairs of packets aimed at the scrubber's visit of
       their idle way in each sub-table, the second of each pair meeting the
       first's debt.
   * - ``scrub_idle_flow_choice``
     - A flow whose idle way was scrubbed returns while its other candidate
       set has as many busy ways, and a later flow finds both its sets full
       as it would without the scrub.
   * - ``e1_paced_flow_aged_out``
     - A paced flow keeps its backlog while ``kt_top`` ages its entry out.
   * - ``scrub_race``, ``e2_stall_with_scrub``
     - Pairs of frames of idle flows that scrubbing may be visiting, and a
       long ``m_pvd`` stall with small tolerances while scrubbing runs.
   * - ``e9_time_steps``, ``e9_steps_random``, ``time_near_top``
     - Forward and backward time steps with packets queued, steps at random
       cycles with first beats in the jump cycle, and time near the top of
       its 64-bit range.
   * - ``jumbo_early_verdict``, ``record_queue_limit``
     - Verdicts ahead of their frame's last beat, lengths around saturation,
       and verdicts held back until 32 records wait.
   * - ``keep_faults``, ``ctrl_writes_in_traffic``
     - Keep faults before and after the record, and CTRL writes in traffic.
   * - ``e4_writes_around_acceptance``, ``e4_profile_between_words``
     - Class-map and profile writes around every verdict acceptance and
       between the two words of a profile.
   * - ``counters_in_traffic``
     - Counter reads back to back in traffic.
   * - ``regs_map``, ``regs_encodings``, ``regs_profile_limits``
     - Every word of the map, holes, unaligned and read-only accesses, field
       encodings, the profile shadow and the limits of T and tolerance.
   * - ``counter_clear_near_event``
     - The clear and preset cases of ``counter_clear_near_event`` of
       ``make test-top``, on ``PVD_OUT`` with its port events landing at
       edge t + 2.
   * - ``apb_read_data_free``
     - CTRL after a known write, STATUS after the sweep and both words of
       ``PVD_OUT`` (preset to carry into the high word), each read with
       PWDATA changing between the setup and access phases and PSTRB 0.
   * - ``random_direct``, ``chain_random``
     - Random traffic, classes, backpressure, writes and resets in mid-traffic,
       driven directly and behind ``kt_top``.

Tests from the specification
----------------------------

The ``spec`` group (``dv/pol/tests_spec.cc``) was written from the engine
specification and the top's ports alone, without the RTL or the reference
model. Its expected values come from a calculator of its own
(``dv/pol/kp_spec_calc.cc``), which holds both CRCs, the frame parser and
key, the increment and its rounding, the profile range check, the 46-bit TAT
arithmetic, serial metering without scrubbing and the counters. Frames are
sent with the arrival time frozen, so every expected outcome is exact, and the
harness still checks every packet against the reference model as well.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Tests
     - What they check
   * - ``spec_increment_rounding``, ``spec_increment_limit``,
       ``spec_conform_boundary``, ``spec_pacer_boundary``,
       ``spec_delay_field_limit``
     - Rounding ties of the increment, the largest increment, conformance at
       ``d = tau * 64`` and one TAT unit past it, the horizon, and the largest
       delay, tolerance and horizon.
   * - ``spec_drops_and_updates``, ``spec_flow_across_classes``,
       ``spec_snapshot_at_verdict``
     - Which meter a pace drop, a red drop and a yellow packet update, one
       flow's TATs across classes, and the class entry and profile of the
       verdict's acceptance.
   * - ``spec_hit_over_invalid_way``, ``spec_idle_needs_both_tats``,
       ``spec_shared_pair_common``, ``spec_tag_collision``,
       ``spec_tag_in_both_sets``
     - The lookup order with a hit in sub-table 1, idle ways, shared pairs per
       class, keys that collide on both candidate sets and the tag or on one
       set and the tag, and a tag held in both candidate sets.
   * - ``spec_calculator_agrees_with_model``
     - Random traffic on crowded candidate sets metered by the calculator and
       by the reference model, compared packet by packet without the RTL.
   * - ``spec_key_modes``, ``spec_parse_classes``, ``spec_length_rules``,
       ``spec_keep_fault_record_beat``, ``spec_chained_own_keys``
     - Port and IP modes of the key, 21 frame shapes, lengths around
       saturation and keep faults, and the engine's own key behind ``kt_top``.
   * - ``spec_time_step_threshold``, ``spec_step_mid_frame``,
       ``spec_step_timing``, ``spec_step_after_reset``,
       ``spec_debt_across_wrap``
     - Steps at exactly 2^29 ns and one past it, a step in mid-frame, the
       cycles of detection, hold and ``STEP_BUSY``, jumps in each of the
       first cycles after reset, and debt carried across 2^40 ns.
   * - ``spec_scrub_one_tat_ahead``, ``spec_scrub_margin``,
       ``spec_scrub_count_pairs``, ``spec_scrub_t_ref_waiting``,
       ``spec_scrub_under_stall``, ``spec_scrub_race_aimed``
     - Exact ``SCRUB_INV`` counts around the margin of the largest
       tolerance, ``t_ref`` while a frame or a record waits, a long
       ``m_pvd`` stall, and packets aimed at the visit of their idle way in
       each sub-table.
   * - ``spec_regs_access``, ``spec_profile_shadow``, ``spec_max_tol``,
       ``spec_counter_timing``, ``spec_counter_latency``,
       ``spec_stalls_in_sweep``, ``spec_ready_after_sweep``
     - The register map, the profile shadow and range limits, ``MAX_TOL``,
       when each counter counts and within four cycles, ``IN_STALLS`` outside
       the sweep, and readies against ``STATUS.INIT_DONE``.
   * - ``spec_pvd_layout``, ``spec_pvd_latency``, ``spec_reset_under_traffic``,
       ``spec_random_serial``, ``spec_random_bursts``
     - The extended-verdict layout, the 16-cycle latency, reset in traffic,
       and random traffic against the calculator.

The ``review`` group (``dv/pol/tests_review.cc``) holds the tests of a review
of the RTL: ``scrub_inv_counts_contexts``, ``len_sat_counts_at_metering`` and
``mixed_scrub_commit_step`` (scrubbing with tolerance commits, ``m_pvd``
stalls, saturated frames, early verdicts, backward steps and counter reads).
The faults these two groups found are R1 to R3 of the design review.

Not in the suite: a wrap of the 32-bit byte counters, which a one-off run
that no target repeats showed correct (262,200 frames of 16,383 bytes, about
22 minutes), and the 2^38 ns limit on waits, which simulation cannot reach.

Engine unit testbenches
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - What it checks
   * - pol-join
     - Pass-through, records and admission of ``kt_pol_join`` against a
       reference parser, in the simulator and in Verilator.
   * - pol-rate
     - The snapshot rule, increments against a wide reference, throughput and
       flow control of ``kt_pol_rate``, in the simulator and in Verilator.
   * - pol-regs
     - ``kt_pol_regs`` against a model of its register map, in the simulator
       and in Verilator, and ``sw/kt_pol_regs.h`` against the map. PROF_TOL
       is written at the room of its byte time, one above and one below it
       and at the largest TOL, for the mantissas on either side of bit 14 and
       at the edges of the room, at every exponent (1,262 writes). The
       counter cases of the regs bench are repeated with byte amounts, and
       ``regs_counter_preset`` of ``make test-pol`` presets counters near
       2^32 and 2^64 and lets traffic carry and wrap them.
   * - pol-pipe
     - ``kt_pol_pipe`` and ``kt_pol_table`` against a serial reference of the
       metering rules, in the simulator only.

Engine cover points
-------------------

The engine's cover points are in ``dv/coverage/kt_cover_pol_*.sv``, bound into
the engine by ``kt_cover_pol_bind.sv`` in the coverage build of the engine
harness only. The ``KT_COVER`` points of the engine's RTL count as well.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Area
     - Cover points
   * - Lookup
     - Hit, insertion into an invalid way, replacement of an idle way, the
       shared pair because the set is full, a packet not keyed on the shared
       pair, and an unmetered packet.
   * - Bypass
     - A packet that hits the way the older op writes (same flow), and one
       that uses another way of the set the older op writes.
   * - Metering
     - Each colour, red drop, pace overflow and a pace delay above zero.
   * - Scrubbing and credits
     - Scrub invalidation of a way and of a shared pair, a forced scrub slot
       with a packet waiting that has a credit, and a packet waiting at issue
       without a credit.
   * - Time steps and sweeps
     - A forward and a backward step, a packet metered while the step drains,
       the invalidating sweep, the resume, and the end of the sweep after
       reset.
   * - Records
     - A verdict waiting for its frame's record, a first beat refused because
       32 records wait, and a saturated length.
   * - Registers
     - PSLVERR at an unmapped and at an unaligned address, on a read-only
       register, on partial strobes and on a profile out of range, and a
       profile commit.

Engine coverage
---------------

``make coverage`` builds the engine harness with ``make test-pol-vl`` and
runs every test of ``make test-pol``, together with the Verilator builds of
the pol-join, pol-rate, pol-regs and pol-pipe testbenches (the last at the
seeds of ``make test-pol-pipe``). The harness ends each test
in its own process without writing coverage, so the bound module
``kt_cover_pol_top`` writes one data file per test from its final block, and
the target fails unless there is one for every test. The engine's files
(``kt_pol_*.sv``) are reported in a table of their own, and each of them must
reach 90 % of lines and of branches. The files the engine shares with
``kt_top`` (the parser, FIFOs, RAM, reset synchronizer and APB completer) count with
``kt_top``, and the engine's tests add to their figures.

Two exclusions come with the engine, both in ``dv/coverage_waivers.txt``:

* the ``default`` arm of the state case in ``kt_pol_pipe``, which cannot run
  because the state register is only ever loaded with one of its three named
  states;
* the ``admit_full`` cover point of the parser inside ``kt_pol_join``. The
  join drives the parser's enable low once 32 records are queued or being
  built, and the parser's own count of frames not yet pushed never exceeds
  the join's, so the parser's limit never refuses a first beat there.

The CI run of ``make coverage`` at ``SEED=1`` on this tree gave these figures
for the engine after the waivers, and every cover point of the engine was
hit. ``kt_pol_table.sv`` holds continuous assignments only and has no line or
branch that Verilator counts.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``kt_pol_choose.sv``
     - 25 of 25
     - 9 of 9
   * - ``kt_pol_join.sv``
     - 71 of 71
     - 33 of 33
   * - ``kt_pol_meter.sv``
     - 30 of 30
     - 22 of 22
   * - ``kt_pol_out.sv``
     - 22 of 22
     - 16 of 16
   * - ``kt_pol_pipe.sv``
     - 304 of 304
     - 115 of 115
   * - ``kt_pol_rate.sv``
     - 57 of 57
     - 25 of 25
   * - ``kt_pol_regs.sv``
     - 169 of 169
     - 52 of 52
   * - Total
     - 678 of 678 (100 %)
     - 272 of 272 (100 %)

Prefix and range ACL
====================

The ACL (``kt_acl_top``) is checked against a reference written from its
specification without the RTL or the driver's compiler
(``dv/model/ka_*``). The model keys each frame from its bytes and keep
values, searches the ordered rule list for the first match, applies the
defaults, and keeps the programs of recent generations, so that each verdict
is compared with the program of the generation it carries. That generation
must lie between the commits that returned before the frame's first beat and
those that returned before its verdict, and generations never go back along
the verdict order. The model also walks a tree image node by node for the
tests that program trees of their own.

Model self-test and keys
------------------------

``make test-ka-model`` (in ``make test``) checks the model on hand-worked
cases:

* both ends of prefixes of length 0, 1, 8, 31, 32, 63, 64, 65, 96, 127 and
  128 in the 128-bit space, and one address outside each end;
* both ends of port ranges and one port outside each, ranges 0 to 0 and
  65535 to 65535, and ranges that name port 0 against absent and unknown L4
  states;
* versions, protocol, ingress-port mask, L4-state mask, list order against
  lowest priority, the three defaults and the generation wrap;
* keys of frames written out byte by byte: tags, fragments of both versions,
  extension chains of exactly 56 and of 64 bytes, a header across byte 56,
  cuts inside addresses, headers and ports, and keep faults;
* the verdict word, rule and node rows against the register header;
* frames built from the generated keys of every rule-set kind, which must
  key back to the same key.

``make acl-pcap`` writes the ACL's traces with scapy
(``dv/tests/cases/gen_acl_pcaps.py``) and the model's own frame cases, then
works each frame's key out of tshark's decode (``check_acl_tshark.py``) and
compares it with the model's key. A frame whose IPv4 header is cut inside its
options gets no addresses from tshark and is listed as not compared.

Rule sets
---------

``dv/model/ka_rulegen.h`` generates ordered lists of the driver's rule type
for each kind of the plan: ACL-like prefixes and ranges, firewall-like rules
with many wildcards, the firewall set of design review A1 with 300 blocked
hosts and 300 services, IPv6-heavy lists, nested prefixes in both orders,
overlapping port ranges and lists with every field random.
``dv/model/ka_frames.h`` aims keys at the first and last address of every
prefix and one outside each end, at lo - 1, lo, hi and hi + 1 of every range,
and at every L4 state, version and ingress port.

The harness builds its own tree programs (``dv/model/ka_build.h``) so that it
does not depend on the driver. Its trees cut address bits, port bits and the
fields of chunk 0. A built program is walked against its list for every frame
before it is sent, and every verdict of such a program is checked against the
walk of the rows written and the walk against the list, each with its own
message.

ACL harness
-----------

The C++ harness (``dv/acl``) drives ``kt_acl_top`` alone. It sends frames
with random valid gaps, holds ``m_pkt`` and ``m_avd`` at random, and on every
cycle checks ``m_pkt`` beat by beat, every verdict in order against the model,
the hold rules of both outputs and that ``s_pkt_tready_o`` does not follow its
valid. A verdict that leaves before its frame's last beat is checked against
the key of the bytes seen, which must equal the key of the whole frame. At
the end of a test the nine counters are read and compared with the events
seen at the ports, and FORCED_SLOTS may not exceed the rule rows written. A
counter read in traffic must hold every event up to five cycles before the
read and none of its own cycle or later.
Illegal node rows are written through VPI into the RAM wrapper's storage,
which the harness build makes public, and the harness finds each level
memory by a row it first writes there over APB, so it needs no instance
names. ``make test-acl`` runs it in the simulator, ``make test-acl-vl`` in Verilator,
``ACL_TESTS`` selects tests, and the ``targets`` group runs only from
``make acl-targets``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``acl_reset_values``, ``acl_apb_errors``
     - Reset values and read-back of every register, and each PSLVERR case
       of the specification with the register left unchanged.
   * - ``acl_apb_after_reset``
     - An access whose setup phase is the first cycle after reset, held
       until the internal reset is released and then served.
   * - ``acl_apb_read_data_free``
     - CTRL after a known write, STATUS after a commit and both words of
       ``VERDICTS``, once as counted and once preset to carry into the high
       word, each read with PWDATA changing between the setup and access
       phases and PSTRB 0.
   * - ``acl_counters``, ``acl_counters_in_traffic``
     - Counts against the verdicts seen, counter writes and the latched
       high word, and low words read back to back under traffic. In every
       test, each read of a counter other than FORCED_SLOTS, until software
       writes a counter, is compared with the events up to two cycles before
       its access phase ends.
   * - ``acl_unprogrammed``
     - The UNPROGRAMMED flag and STATUS before the first commit, with
       shadows written, and again after a reset.
   * - ``acl_root_leaf``, ``acl_random``, ``acl_adversarial``
     - Random lists of every kind at the prefix edges and range ends, port
       modes and backpressure.
   * - ``acl_two_trees``, ``acl_firewall``
     - Two-tree programs of every kind, and the firewall set of design
       review A1.
   * - ``acl_ext_headers``, ``acl_fragments``, ``acl_vlan_tags``,
       ``acl_l4_states``
     - Each extension header, chains at and past 56 bytes, a TCP SYN to
       port 22 behind up to eight headers, fragments of both versions, zero
       to three tags, non-IP and unparsed frames, and rules on each L4 state.
   * - ``acl_port_mode_writes``
     - CTRL written in every free APB cycle under back-to-back traffic, each
       frame keyed in the port mode of its first beat.
   * - ``acl_keep_faults``
     - Keep faults on the first six beats of frames of both versions, which
       make the frame UNPARSED up to the beat that closes its key and are
       ignored after it.
   * - ``acl_illegal_nodes``
     - Leaves above their tree's quota, and internal nodes with illegal
       fields placed in a level memory past the write checks.
   * - ``acl_default_commit``, ``acl_commit_pending_rule``
     - The list change of design review A4 with its defaults, committed
       between back-to-back packets and behind a pending rule row.
   * - ``acl_commit_back_to_back``, ``acl_update_storm``
     - Commits between back-to-back packets, and rows and commits as fast as
       APB allows under line-rate traffic with no input stall.
   * - ``acl_reset_mid_update``, ``acl_reset_traffic``
     - Reset between the words of a row, with a row pending and in
       mid-frame, then a full program written again.
   * - ``acl_backpressure``
     - Long ``m_avd`` stalls stop the input only between frames.
   * - ``acl_driver_lists``, ``acl_driver_updates``
     - Lists of every fit kind programmed by the driver (1,024 rules, or a
       quarter of the size where the driver refuses one), and 80 inserts,
       deletes, default changes and rebuilds under traffic, each verdict
       against the harness's own copy of the list.
   * - ``acl_driver_reset_recovery``
     - A reset at a random access of a driver insert, then the driver's
       recovery, verdicts against the linear search.
   * - ``acl_line_rate_compiled``
     - Line rate on a 1,024-rule list compiled by the driver.
   * - ``acl_line_rate``, ``acl_latency_deepest``
     - 148.8 Mpps of 64-byte frames with no input stall and every verdict
       within 64 cycles, on two trees of depth 8 whose leaves fill the quota,
       on the firewall set, and during row writes and commits. The deepest
       header stacks of both versions back to back, with forced write slots.

Chain behind kt_top and the engine
----------------------------------

``make test-acl-chain`` runs ``kt_top``, ``kt_pol_top`` and ``kt_acl_top``
in one wrapper (``dv/acl/ka_tb_chain.sv``) on one clock and reset. The
engine takes ``m_pkt`` and ``m_vrd`` of ``kt_top`` as in the engine's chain,
and the ACL takes the engine's ``m_pkt``. The wrapper keeps the port list of
the engine's chain and is built under its class name, so the engine's
harness drives both front blocks unchanged and checks every verdict of
``kt_top`` and every extended verdict against ``kp_model``. The ACL's APB
port, ``m_pkt`` and ``m_avd`` are added through a per-cycle hook
(``dv/acl/ka_chain.cc``).

* The ACL is programmed by the driver over APB, and the test keeps its own
  copy of the list. Every ACL verdict is compared with the linear search of
  the list committed at the frame's first beat, with the generation rules of
  the ACL harness.
* The ACL's ``m_pkt`` is compared beat by beat with the beats accepted at
  the input of ``kt_top``.
* Traffic is every frame of the ACL's scapy traces, the model's parser
  cases, frames at the prefix edges and range ends of the list and random
  frames of both IP versions, shuffled and sent at line rate.
* Six driver inserts and deletes, each with its commit, are made while the
  frames flow.
* At the end the counters of both front blocks are checked by the engine's
  harness, and the ACL's verdict, outcome and commit counters against the
  verdicts seen.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``acl_chain``
     - The chain with every output ready.
   * - ``acl_chain_backpressure``
     - The same with ``m_pvd``, the ACL's ``m_pkt`` and ``m_avd`` held at
       random.

Status
------

``make test`` runs these ACL targets: ``test-ka-model``,
``test-parser-acl``, ``test-acl-key``, ``test-acl-key-keep``,
``test-acl-pipe``, ``test-acl-regs``, ``test-acl-header``,
``test-acl-headers``, ``test-acl-layout``, ``test-acl-driver``, ``test-acl``
and ``test-acl-chain``, with the unit testbenches also in their Verilator
builds (``-vl``). All of them pass at
seed 1 on this tree. ``make test-ka-model`` passes 695 checks, and
``make test-acl`` passes its 29 tests.

The one known issue is ``test-acl-driver-fit``, which ``make test`` runs
after the others without failing the build. It fails on every 1,024-rule list
and every change that the compiler refuses for want of room (18 of its 245
checks at seed 1), as the ACL driver notes describe (section Tests).

``make acl-pcap`` compares 1,419 frames with tshark with no mismatch and
leaves one frame uncompared.

Both chain tests of ``make test-acl-chain`` pass at seeds 1 to 6. Each run
sends 4,064 frames, 1,420 from the traces and 2,644 of the model's parser
cases and generated frames. Every frame gets a verdict of
``kt_top``, an extended verdict and an ACL verdict, all checked, and each run
makes 7 ACL commits.
A run takes 28,000 to 44,000 cycles and a few seconds, apart from the build.
In one run of the twelve the last update came after the last verdict.

``make acl-targets`` measured these figures at seed 1.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16

   * - Figure
     - Target
     - Measured
   * - Input stall cycles at 148.8 Mpps of 64-byte frames, two trees of
       depth 8 with leaves at the quota, alone and during row writes and
       commits, and on the firewall set of 600 rules
     - 0
     - 0, 0, 0
   * - Input stall cycles at 148.8 Mpps on a 1,024-rule list compiled by
       the driver
     - 0
     - 0
   * - Verdict latency from the first beat in the same runs
     - 64 cycles
     - 33 cycles
   * - Verdict latency of the deepest header stacks among back-to-back
       frames, keys queued, 76 forced write slots
     - 64 cycles
     - 38 cycles
   * - COMMIT access phase behind a pending rule row
     - 224 cycles
     - 195 cycles

The specification leaves open when an extension header's Next Header field
counts as read. The model reads it with the bytes the walk needs from that
header (Next Header and Hdr Ext Len, or the first four bytes of a fragment
header), so a header cut shorter keys the value that named it.

Not yet covered
===============

* Expression and toggle coverage are not measured, and there are no
  covergroups, because Verilator's ``get_coverage()`` returns 0. Crosses such
  as forwarding distance by phase are therefore not measured.
* The cover points count in the Verilator build only. The simulator runs the
  same tests without them.
* Coverage is measured at one seed. Other seeds run in ``make test-top`` but
  are not merged.
* ``make model`` runs outside CI.
* The runtime that the engine adds to ``make coverage`` on eight cores has not
  been measured.
