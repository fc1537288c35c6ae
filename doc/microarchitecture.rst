=================
Microarchitecture
=================

This note describes how the RTL meets the interface specification. It is
written for the designers of the block and for the engineers who verify or
lay it out. The block runs on one clock at 480 MHz (2.083 ns). Every stage
holds at most one 32-bit add or one 16x16 multiply, because at the slow corner
a 32-bit add takes about 1.1 ns and a multiply about 1.5 ns.

Block diagram
=============

::

   s_axis --> kt_rx_parser ---------------------------------------> m_pkt
                  |  kt_meta_t (434 bits)
                  v
              kt_meta_fifo (8)
                  |  one op per 3-cycle slot
                  v
      kt_entropy <-- kt_update_pipe <--> kt_flow_table (4 ways x 2,048 x 192)
           |            |    ^    ^
           +----------->|    |    +---- kt_flow_scanner (sweep, aging, flush)
                        |    +--------- kt_feature_alu + kt_recip
                        v
                     kt_tree (8 stages, 2 banks)
                        |
                        v
                     kt_verdict (16) --> m_vrd     kt_export (8) --> m_exp
   APB --> kt_regs: configuration, banks, node window, counters, status

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Job
   * - kt_rx_parser, kt_rx_window, kt_rx_crc
     - Forwards every beat to ``m_pkt`` through ``kt_axis_slice``. Parses the
       headers in a pipeline that never stalls once a beat is accepted,
       captures the payload window by rotating each beat by the payload offset
       modulo 32, and forms the CRC-32 set index and CRC-32C tag as fixed XOR
       trees over the 38-byte key. Enforces the admission limit on first
       beats.
   * - kt_meta_fifo
     - Eight records on ``kt_fifo``. The admission limit keeps at most four
       records queued or in construction.
   * - kt_update_pipe
     - Slot grid, issue rule and credits, the in-flight record window, the set
       bypass, victim choice, writeback, export formation, occupancy and the
       tree input.
   * - kt_flow_table
     - Four way RAMs on ``kt_ram_sp`` (five 2048x39 macros each), tag compare
       and idle-first victim choice on the bypassed view.
   * - kt_flow_scanner
     - Reset sweep, aging walk, flush walk, and the slot owed to the scanner.
   * - kt_feature_alu, kt_recip
     - Welford and exponential updates of the four statistics on two 16x16
       multipliers, state forwarding by slot distance, tree codes.
   * - kt_entropy, kt_entropy_table
     - Approximate entropy of the payload window in a 12-stage pipeline.
   * - kt_tree, kt_tree_stage
     - One stage per level, both banks on flops, node read-back port.
   * - kt_verdict, kt_export
     - Output FIFOs on ``kt_fifo``. Each record that leaves returns one credit
       to the update pipeline.
   * - kt_regs
     - Register map on ``kt_apb_completer``, per-bank in-flight counts and
       commit rules, the TSCALE hold of first beats, counter events.
   * - kt_apb_completer
     - APB4 access phase and response, shared by the register files of both
       blocks, with the bank of 64-bit counters.

Operation timeline
==================

A free-running counter divides time into slots of three cycles. An operation
issues only in phase 0 of a slot (c0) and then advances one stage per cycle
without stalling, so every unit sees it at a fixed offset.

=======  ====================================================================
Cycle    Work
=======  ====================================================================
c0       Issue. A packet issues when the record queue has a head, one verdict
         and one export credit are free, and the scanner is not owed a slot.
         Otherwise a pending scanner operation issues with an export credit.
         All four way RAMs are read. The entropy unit starts on the record.
c1       RAM data arrives. Each way is overlaid with the newest valid bit,
         tag, count and last arrival of any of the five older operations in
         flight on the same set. Tag match and idle time per way.
c2       Hit way, or lowest invalid way, or largest idle time (ties to the
         lowest way). Aging and flush decisions. Saturating count, IAT, phase
         flag. An operation that will not export returns its export credit.
c3       The feature ALU receives the operation, its sample values, the
         count, and the slot distance of the newest older operation on the
         same (set, way), or the RAM state when there is none.
c12      The entropy result is captured.
c15      The ALU delivers the new state and the state it started from.
         Writeback entry, export record and tree input are formed.
c16      Writeback of one way (phase 1). Export push and tree input.
c24      Verdict pushed into the verdict FIFO (tree latency 8).
=======  ====================================================================

The RAMs are single-port. Reads happen only in phase 0 and writes only in
phase 1, so they never meet. The sweep after reset writes all four ways of
one set per cycle before the first operation issues.

In-flight window
================

An older operation is in flight for a younger one when its writeback (c16)
comes at or after the younger one's RAM read (c0). With a slot of three
cycles that is up to five slots back. The window holds, per slot and not per
operation, the set, way, tag, valid bit, count and arrival time that the
operation writes. The bypass at c1 takes the newest of them for each way, so
two packets of a new flow insert it once, and an aging operation never evicts
a flow that a packet in flight has just touched.

The four statistics are forwarded inside the feature ALU. The update
pipeline tells the ALU the distance in slots to the newest older operation on
the same (set, way). The ALU takes each statistic from that operation at the
cycle it needs it: from the result register when the distance is one slot, and
from a short history of results, moved once per slot, for distances two to
five. The export of a victim uses the state the evicting operation started
from, which is that forwarded state, so it includes every update before the
eviction.

Feature ALU schedule
====================

Cycle 0 is the cycle the operation reaches the ALU (c3). Both features follow
the same schedule, the length feature on multiplier A and the IAT feature on
multiplier B.

=====  ======================================================================
Cycle  Work
=====  ======================================================================
0      Reciprocal divisor normalized. An update takes its dither word, and
       the generator steps.
1      Reciprocal table entry, and the Newton step as six shifted copies of
       the divisor reduced to two words. Mean source chosen and x - mean
       formed against it.
2      Reciprocal words added and captured. delta formed and normalized.
       Operands of the first product registered.
3      Product delta x r (slot phase 0). Prior mean read.
4      Product shifted to twelve bits below the mean's last place and
       dithered. The whole part and the carry of the fraction (the step) are
       registered.
5      New mean added and registered. The step recurrence is cycles 2 to 5
       and the mean recurrence cycles 3 to 6.
6      x - mean' formed for delta2, both signs
7      delta2 normalized, operands of the second product registered
8      Product delta x delta2 (slot phase 2)
9      Variance read, grid alignment, operands of the third product
       registered
10     Product (p - var) x r (slot phase 1), shifted onto the result grid
       and complemented when p < var. Old variance moved onto the result
       grid with the dither.
11     Add and normalize (a shift of at most three places)
12     Result. The variance recurrence is cycles 9 to 12.
=====  ======================================================================

The step is added to the mean one cycle after the next operation on the
flow forms its delta. When that operation is one slot behind, it forms
x - mean at cycle 1 against the predecessor's base, which is the
predecessor's old mean, or its new mean when a first sample or an init sets
it outright. At cycle 2 it subtracts the predecessor's step inside its own
delta add. The step already holds the rounding of the mean update, so the
delta is exactly x - mean'. This keeps the shift of the product and the
mean add in different stages.

The first two products are registered as they leave the multiplier, and
the third is registered after its shift onto the result grid, which leaves
cycle 11 with the add and the normalization alone. Both multipliers are
instances of ``kt_mul``, which reduces the partial-product rows in a
carry-save tree and adds the last two rows through a Kogge-Stone carry
network.

Synthesis builds ``+`` as the smallest adder that its own estimate allows,
and before repair those ripple chains missed the clock on the late paths of
the ALU. The sums of cycles 1, 2, 5, 9, 10 and 11 are therefore written as
carry-lookahead logic. The delta add of cycle 2 and the variance add of
cycle 11 are carry-select sums: the upper part is formed for both carries
out of the lower part, each candidate is normalized, and the carry picks one
at the end.

The reciprocal writes its Newton step r0 x (2 - m x r0) as
z x 2^28 - n x z^2. Each table entry holds z^2 as six signed powers of two,
so the step is a constant and six shifted copies of n, and only the add of
cycle 2 has a carry chain.

Each multiplier takes the three products of one operation in three different
slot phases, so operations in consecutive slots never compete for a
multiplier. The result grid follows from the leading-one positions of the old
variance, the product and the weight, which the stored format gives exactly.
A stored, forwarded or exported variance is therefore always normalized, and
its 16-bit tree code is monotonic.

APB completer
=============

``kt_apb_completer`` owns what every register file of the project shares:
the access phase, ``pready_o``, the PSLVERR rules and the counter bank. The
block around it decodes ``paddr_i`` itself and reports the kind of word it
found in the same cycle. The completer decodes the counter words from its
parameters, so the block leaves them out of its own map.

==============  =====  =====================  =================================
Port            Dir    Width                  Meaning
==============  =====  =====================  =================================
hold_i          in     1                      holds the access phase with
                                              ``pready_o`` low
mapped_i        in     1                      ``paddr_i`` is a word of the
                                              block
read_only_i     in     1                      a write gets PSLVERR
write_only_i    in     1                      a read gets PSLVERR
refuse_i        in     1                      the block refuses the access,
                                              for example a value out of range
rdata_i         in     32                     read data of the block's word
access_o        out    1                      the access phase ends at this
                                              edge
wr_en_o         out    1                      a write of a block word takes
                                              effect at this edge
rd_en_o         out    1                      a read of a block word ends at
                                              this edge without error
cnt_add_i       in     NumCounters x CntAddW  amount added to each counter at
                                              the next edge
==============  =====  =====================  =================================

The parameters are ``NumCounters``, ``CntAddW``, ``CntBase`` (aligned to a
power of two that holds all counter words) and ``HoldMax``, the longest hold
the block may ask for, which an assertion checks.

* ``pready_o`` is high out of reset unless ``hold_i`` is high. Without a
  hold every access has zero wait states, and an access held in reset
  completes in the first cycle out of it. ``wr_en_o`` and ``rd_en_o`` pulse only in the cycle
  that ends the access, so a held write takes effect once.
* The response is combinational from ``paddr_i`` and the block's decode, as
  in the register files before, so ``prdata_o`` and ``pslverr_o`` show no
  extra cycle. ``prdata_o`` is zero outside a read that ends without error.
* A counter is a low and a high register of 32 bits. The low word adds the
  increment and registers its carry, and the high word adds the carry one
  cycle later, so no path holds more than one 32-bit add. A low-word read
  latches the high word together with a carry still on its way, and the
  latch adds that carry in the next cycle, which is always a setup or idle
  cycle of the bus. The latch is one register for the whole bank.
* A low-word write is registered and lands in the cycle after its access
  phase, so the address decode stays off the counters' inputs. One shared
  adder adds that cycle's increment to the written word, and a carry pending
  for the replaced count is dropped. To software this is the write winning
  over the increment that ends its access phase.
* The blocks register their counter inputs, so the event logic of other
  units stays off the adder. ``kt_regs`` registers its event bits.
  ``kt_pol_regs`` registers its event record and then the amounts, because
  the colour decode and the byte select in front of a 32-bit add did not
  meet the clock. An event of cycle t at a port therefore lands at edge
  t + 2 in the engine and at edge t + 1 in ``kt_top``, with cycle t ending
  at edge t.

The ACL's register unit is meant to use ``hold_i`` for a row's last word that
finds its pending register full and for a COMMIT that waits for older
lookups, ``write_only_i`` for its staging words, and a counter bank of its
own.

Reset distribution
==================

Each block has one two-flop synchronizer, ``kt_rst_sync``, and its second flop
drives the asynchronous clear or set of every reset flop in the block, so the
whole block leaves reset at one clock edge. The synchronized reset is a single
net in the RTL and in the synthesized netlist, because synthesis leaves reset
nets to layout. Placement buffers it.

* ``rst_ni`` itself reaches only the synchronizer. The constraints give it
  the budget of every input, which its paths into the synchronizer meet. An
  integrator whose reset is asynchronous to ``clk_i`` may cut these two paths,
  because the second flop resolves the release.
* Recovery and removal of the synchronized reset are timed like any data path,
  at the slow and fast corners. ``make synth`` takes each block's flat netlist
  through placement and the clock tree for this check, since the synthesis
  timer neither buffers the net nor times removal.
* A unit laid out alone sees the synchronized reset at its ``rst_ni`` port,
  with the budget of every other input (5 % to 30 % of the period after the
  clock edge at its registers).
* The layout cuts recovery and removal from the floorplan through placement,
  because the net is a single unbuffered net until placement repairs it and
  its delay means nothing before then. They are timed from the clock tree on.

Storage
=======

=======================  ============================  =====================
Item                     Size                          Implementation
=======================  ============================  =====================
Flow table               4 x 2,048 x 192 bits          20 macros, 2048x39
Record queue             8 x 434 bits                  flops
Tree nodes, levels 0-6   2 x 127 x 21 bits             flops
Tree leaves, level 7     2 x 128 x 6 bits              flops
Verdict FIFO             16 x 64 bits                  flops
Export FIFO              8 x 256 bits                  flops
Entropy table            1,024 x 17 bits               constant logic
=======================  ============================  =====================

Latency
=======

For every packet whose outputs are ready from its first beat until its verdict
leaves, the verdict leaves at most 64 cycles after its first beat is accepted.
The path is the parser (record formed by the sixth beat at the latest, plus its
pipeline), the record queue, the wait for a slot (at most 2 cycles), up to
three records ahead (9 cycles), a forced scanner slot (3 cycles), issue to tree
input (16 cycles), the tree (8 cycles) and the verdict FIFO. The admission
limit of four records bounds the queue term. Measured figures are in the
README.

Full key of the ACL
===================

The ACL keys its lookups through an instance of ``kt_rx_parser`` with the
parameter ``FullKey`` set. ``kt_top`` and the engine keep it at its default,
so their parsers are built as before and leave the new outputs open. With
``FullKey`` set, the parser pushes a 304-bit key (``kt_full_key_t``) and a
frame kind (``kt_frame_kind_e``) with ``meta_push_o``, one per frame and in
frame order, in place of the metadata record. Admission, the pass-through to
``m_pkt`` and the Ethernet, IP and L4 stages are shared. The record stage
is left without a reader, and synthesis removes it. The fields of the key and
the rules for the frame kind and the L4 state belong to the ACL's
specification.

==============  ============================================  ===================
Output          With ``FullKey``                              Default
==============  ============================================  ===================
meta_push_o     push of the key, at the key's close beat      push of the record
key_full_o      the key, valid with the push                  zero
key_kind_o      the frame kind, valid with the push           ``KT_FRAME_NON_IP``
meta_o          sequence number and port, the rest zero       the record
meta_set_o      zero                                          the set index
evt_o           ``rx_pkt``, ``rx_port``, ``rx_stall``, and    every event
                ``late_keep`` for TKEEP faults after the
                key's close beat, the rest zero
==============  ============================================  ===================

Extension-header walk
---------------------

Extension headers start 40 bytes after the IP header, at byte 54, 58 or 62
of the frame. Every header is a multiple of 8 bytes long, so we count
positions in 8-byte slots, with the 56 bytes that the walk may cover as slots
8 to 14 and the header after them at slot 15. In every beat the slots start
at lanes 2, 10, 18 and 26, or 6, 14, 22 and 30, depending on the number of
VLAN tags.

Following the chain one header after the other does not fit in a cycle at
480 MHz, because a beat can hold four headers and each step is a compare, an
add and a select. The walk is therefore split into three stages, of which
only the last depends on the frame's state:

* Slot stage (``kt_rx_ext_walk``, beside the IP stage). For each of the four
  slot starts of the beat it keeps the first four bytes, the class of the next
  header they name (options, fragment, TCP or UDP, or the end of the walk), the
  position after the slot as an options header, whether the fragment offset is
  zero, and which of the bytes the frame holds.
* Walk stage (``kt_rx_ext_walk``, beside the L4 stage). For each slot and each
  class the walk can enter it with, it works out where the walk leaves the
  beat: at a position in a later beat, decided, or with bytes pending in the
  next beat. The twelve outcomes are found from slot 3 back to slot 0, so a
  header that ends inside the beat takes the outcome already found for the
  slot it leads to.
* Key record (``kt_rx_key``, beside the record stage). The frame's walk state
  holds the position and class of the next header, the last next header
  read and any pending bytes. In each beat it selects one of the twelve
  outcomes, or passes the beat by, so the loop through the state register is
  one select wide.

The key record looks up two outcomes in every beat, both from registers: one
at slot 8 with the class that the IP header names, for a first beat, and one
at the position and class in the walk state. The first-beat flag then picks
between them, because it fans out to the whole walk state and would make the
loop too long at 480 MHz in front of the slot subtract. An IPv4 frame never
has bytes pending, so its port window is applied on a branch of its own beside
the IPv6 steps. Neither takes a cycle.

When the slots start at lane 6, slot 3 ends in the next beat. A fragment
header there waits for its offset, and a TCP or UDP header for its
destination port, in bytes 0 and 1 of the next beat. The key record also
holds the address window and, for IPv4, a port window at the offset that the
IHL gives, both as ``kt_rx_window`` instances on the L4 stage's beat.

Close and push
--------------

The key closes at the beat that holds the last byte it reads, or at TLAST.
An IP frame never closes before beat 1, because the addresses end there
whatever the tags. The push follows the close beat by five cycles, as the
record's does. A plain IPv4 frame closes at beat 1 and is pushed 6 cycles
after its first beat, and the deepest stack closes at beat 3 and is pushed
after 8. The last byte a key can read is frame byte 121 (two tags,
IPv6, 56 bytes of extension headers, then the ports), so every key closes by
beat 3, which an assertion checks. TKEEP faults are judged up to the close
beat, and later ones count as ``late_keep``.

Admission is unchanged. ``AdmitDepth`` bounds the frames accepted and not
yet pushed, and the ACL sets it from its key queue, as the engine does with
its record queue.

The number of cycles from the acceptance of a frame's first beat to the push
of its key, with beats back to back and ``m_pkt`` ready, is measured by
``make test-parser-acl``:

===============================================================  ======
Frame                                                            Cycles
===============================================================  ======
Two VLAN tags, IPv6, 56 bytes of extension headers, TCP          8
IPv4 and TCP without options, 60 bytes                           6
===============================================================  ======

Policer and pacing engine
=========================

.. include:: policer_units.rst

Prefix and range ACL
====================

.. include:: acl_units.rst
