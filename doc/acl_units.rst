The ACL's lookup pipeline is three units under ``kt_acl_top``, between the key
unit and the verdict stream, with the register unit beside them. Its own types
are at the end of ``kt_acl_pkg``. Every lookup runs the same fixed timeline on
the 3-cycle slot grid, so verdicts leave in issue order without tags.

Units
-----

===============  ==============================================================
Unit             Job
===============  ==============================================================
kt_acl_walk      slot grid, issue, committed program and generation, commit,
                 OLD_LIVE, key store, root registers, the seven level memories
                 with their write port, both tree walks
kt_acl_match     rule memory with its write port, read plan from the quota,
                 two-cycle comparator, lowest-priority pick, forced write slots
kt_acl_out       16-entry verdict queue with issue credits, ``m_avd``
kt_acl_key       parser instance, pass-through and key FIFO
kt_acl_regs      APB4 completer, staging and pending rows, program shadows,
                 counters
===============  ==============================================================

Interfaces
----------

The walk takes the key FIFO's head (``key_valid_i``, ``key_i``, ``kind_i``)
and pops it with ``key_ready_o`` in the issue cycle. Issue also needs
``credit_i`` from the queue, takes it with ``reserve_o``, and is held by
``force_slot_i`` from the match stage. The walk drives the slot phase
(``phase_o``), which the match stage follows.

Walk to match, in cycle 17 after issue:

==================  =====  =============  =======================================
Signal              Dir    Type           Meaning
==================  =====  =============  =======================================
res_valid_o         out    logic          a key issued 17 cycles ago
res_o.issue         out    ka_issue_t     kind, generation, UNPROGRAMMED, the
                                          default action of its kind, the quota
res_o.leaf0         out    ka_leaf_t      the T0 leaf, count 0 after an error
res_o.leaf1         out    ka_leaf_t      the T1 leaf
res_o.error         out    logic          either walk met an illegal node
res_o.key           out    kt_full_key_t  the key, from the key store
==================  =====  =============  =======================================

Walk and match to the queue:

==================  ======  ======  ==========  =================================
Signal              From    To      Type        Meaning
==================  ======  ======  ==========  =================================
credit_o            queue   walk    logic       an entry is free and not reserved
reserve_o           walk    queue   logic       a key issues and takes a credit
push_o              match   queue   logic       a verdict, 23 cycles after its
                                                issue
avd_o               match   queue   ka_avd_t    the verdict
==================  ======  ======  ==========  =================================

The register side is as the register unit's port list gives it. The walk
takes the node pending register (``node_wr_*``), ``shadow``, ``commit_req``
and ``rule_wr_valid``, and returns ``node_wr_done``, ``commit_done``,
``old_live``, ``programmed`` and ``generation``. The match stage takes the rule
pending register and returns ``rule_wr_done``. Every unit drives its own bits
of ``ka_evt_t`` and the top ORs them.

Timeline
--------

Issue is cycle 0 and always phase 0 of the grid. T0 runs one cycle ahead of
T1 through one chain of token registers, so each level has a single decoder
that serves T0 in one phase and T1 in the next.

=========  =====  ==============================================================
Cycle      Phase  Step
=========  =====  ==============================================================
0          0      key popped with a credit, program and generation taken, key
                  and issue record written to the store at the lookup's id,
                  T0 root registered
1          1      T0 root decoded (chunk select, shift, mask, OR), T1 root
                  registered
2L         2L     T0 reads level L (L = 1 to 7)
2L + 1     2L+1   T0 node decoded from the memory's output, T1 reads level L
2L + 2     2L+2   T1 node decoded, level L free for a node write
16         1      T0 leaf final, T1 decodes level 7
17         2      both leaves to the match stage, rule read 0
18, 19     0, 1   rule reads 1 and 2
18 + k     k      read k, first compare cycle: prefix masks from the lengths,
                  the differing address bits under them, ranges and fields
19 + k     k + 1  read k, second compare cycle: OR of the differing bits, match
20 + k     k + 2  read k, pick against the best so far
23         2      verdict formed and pushed to the queue
24         0      verdict on ``m_avd`` when the queue was empty
=========  =====  ==============================================================

Phases are counted modulo 3. Read k of a lookup serves T0's slot k while
k < q0, then T1's slot k - q0 while k < q0 + q1, so T0 comes first and slots
within a leaf in order. A strict compare keeps the earlier read on equal
priorities, which is the specification's tie rule. A read beyond the leaf's
count, every read of a NON_IP or UNPARSED key and every read of an empty slot
is not made.

Memories
--------

All 18 memories are ``kt_ram_sp`` with one cycle of read latency, 2,048 deep.
The seven level memories are 39 bits wide, one macro each in the ``KT_MACROS``
build. The rule memory is 429 bits wide and tiles to eleven macros. The
roots are registers of the committed program.

* Level L is read only in phases 2L and 2L + 1 (mod 3), so a pending node row
  of that level is written in phase 2L + 2 (mod 3). It is in memory at most
  three cycles after it is pending, whatever the traffic.
* A pending rule row is written in any cycle in which the match stage makes no
  read. The match stage counts slot boundaries while the row waits, and after
  63 it asserts ``force_slot`` at the next boundary, so no key issues there and
  all three reads 17 cycles later are free. A row is therefore written at
  most 208 cycles after it becomes pending, within the specification's 216.

Hazards
-------

* The key store holds 8 keys, indexed by a 3-bit id that steps at each issue.
  The last read of a key is in cycle 17, and an id comes back no sooner than 24
  cycles later, so an entry is never overwritten while in use.
* A commit takes effect at a boundary with ``commit_req`` high, OLD_LIVE clear
  and neither pending register full. The key issuing at that boundary takes
  the shadow program and the stepped generation through a bypass, so the
  committed program register is never read a cycle late.
* OLD_LIVE is a 19-bit shift register of issues with an old-generation mark,
  set on every key in cycles 1 to 18 when a commit fires. It is clear once the
  last key of the earlier generation has passed its last rule read in cycle
  19, so at most two generations are ever in flight.
* Commit waits on pending rows, and APB is held during the commit's access
  phase, so no row can enter between the check and the boundary.
* NON_IP and UNPARSED keys enter the walk already done and make no reads. Their
  verdict carries the default action taken at issue, which keeps a defaults
  change exact between back-to-back keys.

Assertions
----------

The units check, among others: a node write never in a phase that reads its
level, a rule write never in a read cycle, every pending row lands within its
bound, a forced slot makes no read in its rule cycles, issue only on a
boundary with a key, a credit and no forced slot, T0 and T1 leaves paired and
within their quota, a commit never with OLD_LIVE set or a row pending, lookups
of at most two generations in flight, an old-generation lookup marked in
OLD_LIVE, credits within the queue's depth, and ``m_avd`` held under
backpressure.

Unit testbench
--------------

``make test-acl-pipe`` runs the walk, match and queue in the simulator, and
``make test-acl-pipe-vl`` the same bench in Verilator for coverage. The bench
plays the key unit and the pending registers. Its reference walks the
specification's node rules over its own copy of the memories and picks the
lowest-priority matching candidate, so each verdict is checked bit for bit
against the program and generation in force at the key's issue. It also
checks OLD_LIVE, the generation and PROGRAMMED every cycle against its own
count of issues and commits. Programs
alternate between the two halves of every memory and are rewritten only
after OLD_LIVE has cleared, as the slot-reuse rule asks.

The bench covers random trees of widths 1 to 3 with both quotas, illegal nodes
of every kind (chunk, width, shift, alignment, internal at level 7, leaf over
quota) and a rare illegal root, two full-depth trees at full quota, rules
aimed at prefix edges and range ends with overlapping broad rules of equal
priority, defaults committed back to back under traffic, commits with a rule
row pending, write storms at one key per slot and at 148.8 Mpps, and random
``m_avd`` backpressure.

With seed 1 and the default 12 programs, in the simulator:

================================================  ============  ==============
Measure                                           Limit         Result
================================================  ============  ==============
verdicts checked against the reference            every one     36,703, none
                                                                wrong
issue to verdict with ``m_avd`` ready             25 cycles     24 cycles
issue stalls at one key per slot, full depth and  0             0
full quota
keys queued at 148.8 Mpps during a write storm    below 4       at most 1
forced slots at one key per slot in a write       at least one  9 in 2,000
storm                                                           cycles
pending node row to memory                        3 cycles      3 cycles
pending rule row to memory                        216 cycles    208 cycles
keys issued at a commit's boundary, each with     at least one  40
the new program
commit request to commit                          224 cycles    33 cycles
================================================  ============  ==============

The issue-to-verdict limit is the specification's latency budget from issue
on, so the 64 cycles from the first beat are measured at the top level.

Synthesis
---------

``make synth`` synthesizes ``kt_acl_top`` flat at the ASAP7 slow corner in
the ``KT_MACROS`` build. Every memory maps to macros and no product is built.
These are the figures of its last run on this RTL.

=======================================  ====================
Figure                                   Result
=======================================  ====================
worst setup slack before repair          +28.7 ps
worst slack, estimate of the layout      +43 ps
worst slack in ``u_walk``                +540.6 ps
worst slack in ``u_match``               +555.0 ps
cells                                    56,292
flops                                    11,964
area                                     68,448 um2, of which
                                         60,369 in macros
macros (2,048 x 39)                      18
multipliers                              0
=======================================  ====================

Before repair the worst path is in the key unit, from the parser's L4 stage
register into the walk state of the full-key unit (``kt_rx_key``). In the
estimate of the layout the worst path runs from ``paddr_i`` to ``prdata_o``.
In the lookup pipeline the worst paths run from a level memory's output into
the walk's token registers, and from the walk's slot phase into the match
stage.

Key unit
--------

``kt_acl_key`` is an instance of ``kt_rx_parser`` with ``FullKey`` set and an
admission depth of four, followed by the key FIFO. The parser's own two-entry
slice carries ``m_pkt``, so the pass-through and ``s_pkt_tready_o`` are the
parser's. Its configuration is zero apart from ``port_mode_i``, which the
parser samples at each first beat, and its time input is tied to zero.

The key FIFO is a ``kt_fifo`` of eight entries, each a frame kind and a full
key. We feed its level back to the parser as the metadata level, so a first
beat is admitted only while the keys queued and the keys being built are fewer
than four. The FIFO therefore never holds more than four keys and a push never
meets a full FIFO. NON_IP and UNPARSED frames are pushed like any other, so
the walk sees every frame in order. ``in_stall_o`` is the input's valid and
not ready in the same cycle.

We count the key's latency from the edge that accepts a frame's first beat to
the first edge at which the walk can pop the key, with an idle unit and
outputs ready.

===============================================  ==========  ========
Frame                                            Budget      Measured
===============================================  ==========  ========
two VLAN tags, IPv6, 56 bytes of extension       11 cycles   9 cycles
headers, TCP with 40 bytes of options
60-byte IPv4 TCP                                 11 cycles   7 cycles
===============================================  ==========  ========

The budget is the specification's parser and key FIFO terms.

Register unit
-------------

``kt_acl_regs`` sits on ``kt_apb_completer`` with nine counters at 0x100, one
bit of increment each, and a hold limit of the specification's longest access
phase (224 cycles). The unit decodes the other addresses itself, compares each
with its offset, and takes the rule words by page and word index.

Write checks
~~~~~~~~~~~~

A write that fails a check is refused through the completer, which then gives
PSLVERR and no write enable. The last words are checked against registers, so
the access cycle carries field compares only.

================  ============================================================
Write             Check and its inputs
================  ============================================================
QUOTA             q0 + q1 from the written word
NODE_INDEX        LEVEL and INDEX from the written word
RULE_SLOT         slot from the written word
NODE_HI           LEAF from the written word, the other fields from the staged
                  NODE_LO and the level from the staged NODE_INDEX
ROOT0_HI and      LEAF from the written word, the other fields from the root's
ROOT1_HI          staged low word
RULE_WORD[13]     SLEN and DLEN from the staged RULE_WORD[8]
================  ============================================================

Waits
~~~~~

The unit holds an access phase in three cases: an accepted NODE_HI while the
node pending register is full, an accepted RULE_WORD[13] while the rule pending
register is full, and an accepted COMMIT with bit 0 set. The hold uses the
same refusal as PSLVERR, so a refused write never waits.

* A last word is released in the cycle of its ``*_wr_done_i`` and loads the
  pending register at the same edge that frees it. The wait is therefore
  bounded by the lookup side's landing time (3 cycles for a node row, 216 for
  a rule row).
* ``commit_req_o`` is a register set in the first cycle of the COMMIT access
  phase and cleared by ``commit_done_i``. The access ends in the cycle of
  ``commit_done_i``. Because APB is held, no row or shadow can change between
  the lookup side's check and the slot boundary.

Staging, pending rows and shadows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The staging registers and program shadows are reset to the specification's
values. An accepted last word copies the staged row with its level and index,
or its slot, into the pending register, whose valid bit is reset and whose row
is not, because nothing reads the row while the bit is clear. A root's high
word completes the shadow from the root's staged low word, which stays staged.

Counters
~~~~~~~~

The lookup pipeline's events and ``in_stall_i`` are registered once before
they reach the completer. Each event input is high in the cycle that ends at
the event's edge, so the increment lands one edge later, as the specification
gives. The 64-bit words, the shared high-word latch and the counter writes are
the completer's.

Key and register unit testbenches
---------------------------------

``make test-acl-regs`` runs the register unit's bench in the simulator and
``make test-acl-regs-vl`` in Verilator. The bench plays the lookup side: it
writes pending rows into its own memories after a set delay and commits at a
slot boundary once OLD_LIVE is clear and no row is pending. Its model is
written from the register map. It checks every register's reset value and
fields, every PSLVERR case, node and root checks at every field limit and
level, rule rows staged in random order and kept for later rows, the wait of
a last word on a full pending register and its bound, COMMIT held by OLD_LIVE
and by each pending register, a commit between a root's two words, counters
preset near 2^64 and wrapped, a carry into bit 32 between the two reads,
reads and writes in cycles of increments, single counter words through the
shared latch, an event at each edge of a low-word write and of a read, an access held in reset and one in
the first cycle after it, a reset during a commit's wait with a row pending,
and 1,500 random accesses. Every counter read is compared with the model at
the specification's one-edge delay, and ``pready_o`` is checked in every
access cycle against the wait rule. ``make test-acl-header`` compares the offsets, counter
numbers, status bits and sizes of ``sw/kt_acl_regs.h`` with those of
``kt_acl_pkg``.

``make test-acl-key`` and ``make test-acl-key-vl`` run the key unit's bench.
Frames come from the ACL model's frame builder (the parser cases of the model
and 600 frames built for random keys), and each key is compared with the
model's frame-to-key function at the port mode sampled with the first beat.
The bench sends frames with random gaps and random ``m_pkt`` backpressure,
toggles the port mode inside frames, and in one phase pops keys rarely, so
admission reaches its limit. It checks every ``m_pkt`` beat against the
accepted beat, one key per frame in order, the admission limit at every first
beat, that no beat inside a frame waits while the sink is ready, and
``in_stall_o``. It ends with six resets in mid-traffic, each followed by a
frame offered from the first cycle after the reset, and checks that nothing
is taken or offered in reset. ``make test-acl-key-keep`` and
``make test-acl-key-keep-vl`` run the same bench with a keep fault on one of
the first six beats of about a third of the frames.

Results with seed 1, the same in both simulators:

=================================================  ================  =================
Check                                              Expected          Result
=================================================  ================  =================
register unit checks                               all pass          all pass (193,971
                                                                     simulator, 193,908
                                                                     Verilator)
key unit frames, keys equal to the model's         846               846
admission limit reached under a slow consumer      4 keys            4 keys
key unit resets in traffic                         6, none failing   6, none failing
key unit frames with keep faults, keys equal       all               all, 412
                                                                     (Verilator) and 397
                                                                     (simulator)
=================================================  ================  =================

With keep faults, the model makes a frame UNPARSED when its first fault is on
or before the beat that closes its key, which is the rule of the
specification. A faulty last beat that keeps no lane still counts as the
frame's last beat there.
