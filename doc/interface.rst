=======================================
Kithairon-MAP interface specification
=======================================

Kithairon-MAP sits on the receive path of a 100 GbE port. Every packet passes
through unchanged, and for every packet the block emits one 64-bit verdict that
classifies it against the statistics of its flow, an estimate of its payload
entropy and a decision tree loaded by software. Flows that leave the flow table
are reported on a separate export stream. This document specifies what is seen
at the ports and registers. It is the reference for the transaction model and
the tests, and where the RTL and this document disagree, this document decides
which one is fixed.

The block has one clock (``clk_i``, 480 MHz) and one active-low reset
(``rst_ni``, asserted asynchronously, released synchronously inside the block).

Ports
=====

=====================  =====  =====  ==================================================
Port                   Dir    Width  Description
=====================  =====  =====  ==================================================
clk_i                  in     1      Clock
rst_ni                 in     1      Reset, active low
time_ns_i              in     64     NIC time in nanoseconds, monotonic
s_axis_tdata_i         in     256    Receive stream data
s_axis_tkeep_i         in     32     Byte enables
s_axis_tuser_i         in     2      Ingress port number
s_axis_tlast_i         in     1      Last beat of a frame
s_axis_tvalid_i        in     1
s_axis_tready_o        out    1
m_pkt_tdata_o          out    256    Packet stream, beats as received
m_pkt_tkeep_o          out    32
m_pkt_tuser_o          out    2
m_pkt_tlast_o          out    1
m_pkt_tvalid_o         out    1
m_pkt_tready_i         in     1
m_vrd_tdata_o          out    64     Verdict record
m_vrd_tvalid_o         out    1
m_vrd_tready_i         in     1
m_exp_tdata_o          out    256    Export record
m_exp_tvalid_o         out    1
m_exp_tready_i         in     1
paddr_i                in     12     APB4 completer
psel_i                 in     1
penable_i              in     1
pwrite_i               in     1
pwdata_i               in     32
pstrb_i                in     4
pprot_i                in     3      Ignored
prdata_o               out    32
pready_o               out    1
pslverr_o              out    1
=====================  =====  =====  ==================================================

Streams
=======

All four streams follow AXI4-Stream. A transfer happens in a cycle where valid
and ready are both high. Once valid is high it stays high, with the payload
stable, until the transfer. The block never makes ``s_axis_tready_o`` depend on
``s_axis_tvalid_i``.

Receive stream
--------------

Frames arrive as Ethernet frames without preamble or FCS. Frame byte ``32*b + j``
travels in beat ``b`` on ``s_axis_tdata_i[8*j+7:8*j]``, so byte 0 of a frame is in
the lowest byte lane, and bit ``j`` of ``s_axis_tkeep_i`` marks lane ``j``. A beat
that is not the last of its frame must have all 32 keep bits set. A last beat
must have keep ``2^n - 1`` for some n from 1 to 32. Any other keep value is a
keep fault (see Errors). ``s_axis_tuser_i`` is sampled on the first beat of a
frame only.

The block stalls the receive stream in two places only. A first beat waits
until the table sweep after reset is done and fewer than four packet records
are queued for the update pipeline or still being built by the parser (the
admission limit D = 4). It also waits while a TSCALE write is in its access
phase (see TSCALE). Every beat waits for room in the register slice in
front of ``m_pkt``. A frame that has started is therefore never held for
metadata, only for ``m_pkt``.

Packet stream
-------------

``m_pkt`` carries every accepted beat with the same data, keep, user and last
values, in the same order, through a two-entry register slice. A packet's
verdict can depend on its first six beats, and beats enter the block only while
that slice has room. A consumer must therefore never hold ``m_pkt`` waiting for
the verdict of the packet it is receiving. A verdict may leave before the beats
of its packet have left ``m_pkt``.

Verdict stream
--------------

``m_vrd`` carries exactly one 64-bit record per accepted packet, in the order
the packets were accepted. The layout is in Records. There is no TLAST.

Export stream
-------------

``m_exp`` carries one 256-bit record each time a valid flow leaves the table,
either as the victim of a new flow, aged out by the scanner, or flushed. Records
leave in the order of the operations that caused them. There is no TLAST.

Backpressure
------------

Backpressure on ``m_vrd`` or ``m_exp`` is absorbed without loss. Each operation
reserves room for its records before it starts (a verdict slot for a packet, an
export slot for every operation), so when an output is held the operations
stop, the packet record queue fills, and ``s_axis_tready_o`` falls at the next
frame boundary. No record is lost, duplicated or reordered by any pattern of
ready signals.

Per-packet configuration
========================

Every field that changes how a packet is processed is sampled once, in the
cycle the packet's first beat is accepted, and travels with the packet. The
fields are the port mode, key mode, entropy window m, derivative count n,
entropy threshold, switch exponent k, time scale and the active tree bank with
its valid bit. A register write whose APB access phase completes in the same
cycle as a first beat is not seen by that packet. It is seen by every packet
whose first beat is accepted in a later cycle. A TSCALE write never meets a
first beat in this way, because first beats wait during its access phase. No
packet ever sees a mix of old and new values.

The aging timeout and aging interval are read live by the scanner.

Packet parsing
==============

Headers
-------

The parser reads the Ethernet header, then up to two VLAN tags (TPID 0x8100 or
0x88A8, four bytes each). The ethertype that follows selects IPv4 (0x0800) or
IPv6 (0x86DD). Any other ethertype, a third VLAN TPID among them, makes the
frame non-IP.

* IPv4. The version field must be 4 and IHL at least 5. Options are skipped.
  A fragment with a non-zero fragment offset has no L4 header. Protocol 6 is
  TCP, 17 is UDP, and any other protocol has no L4 header.
* IPv6. The version field must be 6. Next header 6 is TCP and 17 is UDP. Any
  other next header, extension headers included, has no L4 header.
* TCP. The data offset must be at least 5, and options are skipped.
* UDP. The header is eight bytes.

Packet classes
--------------

===========  =================================================================
Class        Condition
===========  =================================================================
keyed        IP of the configured key version (``CTRL.KEY_V6``), no parse error
no-L4        keyed, but without a TCP or UDP header (other protocol, non-first
             fragment, IPv6 next header other than 6 or 17)
not keyed    IP of the other version, non-IP, or any parse error
===========  =================================================================

A keyed packet is looked up in the flow table and updates its flow. A not-keyed
packet takes its place in the packet order and is classified by the tree, but
it neither reads nor changes the flow table. Its flow features are zero, its
flow index is zero, and its verdict carries the not-keyed flag.

Key, set and tag
----------------

The key is a string of 38 bytes, hashed in this order.

=========  =====================================================================
Bytes      Content
=========  =====================================================================
0          ingress port in bits 1:0, bits 7:2 zero
1          IPv4 protocol or IPv6 next header
2 to 17    source address, network byte order (IPv4 in bytes 14 to 17, zeros
           before)
18 to 33   destination address, as the source
34 to 35   TCP or UDP source port, big-endian (zero without an L4 header)
36 to 37   TCP or UDP destination port, big-endian (zero without an L4 header)
=========  =====================================================================

The ingress port is ``s_axis_tuser_i`` of the first beat in 4x25G mode and zero
in 1x100G mode. The set index is bits 10:0 of the CRC-32 of the key (the IEEE
802.3 polynomial, reflected, initial value and final XOR 0xFFFFFFFF, as computed
by zlib). The tag is bits 23:0 of the CRC-32C of the key (Castagnoli
polynomial, reflected, initial value and final XOR 0xFFFFFFFF). Because CRCs are
linear, keys that collide on both set and tag can be constructed. Such flows
share one table entry and are counted as one flow.

Length sample
-------------

The length sample is the IPv4 total length, or the IPv6 payload length plus 40.
It saturates at 0xFFFF, and each saturation increments ``LEN_SAT``. It is zero
for non-IP frames and for frames that end before the IP length field.

Payload window
--------------

The payload starts after the TCP header (data offset times four bytes) or the
UDP header. The number of valid payload bytes is the smallest of 32, the L4
payload length and the number of bytes received from the payload start up to
TLAST. The L4 payload length is the IP length minus the IP header length minus
the L4 header length, clamped at zero (for IPv6 the IP header length is 40 and
the IP length is the payload length plus 40). Ethernet padding and bytes of a
truncated frame are therefore never payload. A packet with a parse error, or
without a parsed TCP or UDP header, has no valid payload bytes.

The entropy estimator reads bit ``j`` of the payload as bit ``7 - (j mod 8)`` of
payload byte ``j / 8``, so the bits of each byte are taken from the most
significant first.

Sequence number
---------------

Every accepted packet gets a 16-bit sequence number, counting from zero after
reset and wrapping. It is reported in the verdict, and export records use it to
mark their place in the packet order.

Errors
------

==========================================  ==================================
Condition                                   Effect
==========================================  ==================================
TLAST before the end of the last header     parse error
the parser needs (Ethernet and VLAN for
non-IP, the IP header for no-L4, the L4
header for TCP and UDP)
IPv4 IHL below 5                            parse error
IP version field not matching the           parse error
ethertype
TCP data offset below 5                     parse error
keep fault on a beat at or before the       parse error
packet's record is formed
keep fault on a later beat                  ``LATE_KEEP`` counts it, the
                                            packet is processed as if there
                                            were none
length sample above 0xFFFF                  saturates, ``LEN_SAT`` counts it
==========================================  ==================================

A packet's record is formed at the beat that holds byte N - 1 of the frame, or
at TLAST if that comes first. N is the end of the last header the parser needs
(Ethernet and VLAN for non-IP, the IP header for no-L4, the L4 header for TCP
and UDP), and for TCP and UDP packets N also includes min(32, L4 payload
length). A header that fails its check counts at its nominal length for this
rule (IPv4 20 bytes when IHL is below 5 and IHL times four otherwise, IPv6 40,
TCP 20). The record is always formed by the sixth beat. ``LATE_KEEP`` counts
each faulty beat after the record beat. On a faulty last beat the frame length
counts the kept lanes below the first dropped lane.

A parse error makes the packet not keyed, sets the parse-error flag in its
verdict, and increments ``PARSE_ERR`` (and ``NOT_KEYED``). A packet is counted
in at most one of ``NO_L4`` and ``NOT_KEYED``, because no-L4 is a flag of keyed
packets only. The protocol feature is reported whenever the IP header arrived
whole and passed its checks, and the port features whenever the TCP or UDP
header did, whatever the packet's class.

Flow table
==========

The flow table holds 8,192 flows in 2,048 sets of four ways. A flow is named by
its flow index, the set in bits 12:2 and the way in bits 1:0. Each entry holds
a valid bit, the tag, a saturating 16-bit packet count, the arrival time of the
flow's last packet in time units, and the four statistics of Statistics.

Time
----

Time is kept in time units of ``2^s`` ns, where s is ``TSCALE`` (0 to 20). A
packet's arrival is ``(time_ns_i >> s) mod 2^32`` in the cycle its first beat is
accepted. The inter-arrival time (IAT) of a packet is ``min((arrival - last) mod
2^32, 0xFFFF)``.

Operations
----------

The table is changed only by operations, which take effect one at a time in a
single order, the operation order. Packets enter the operation order in their
arrival order. Scanner operations (aging and flush) are placed between packets
by the block. The state of every flow after any interleaving equals the serial
application of the operations in that order.

==============  ================================================================
Operation       Effect
==============  ================================================================
keyed packet,   the flow's entry is updated (count, last arrival, statistics)
hit
keyed packet,   a new entry is written into the lowest invalid way of the set, or
miss            if none, into the way whose entry has the largest idle time
                ``(arrival - last) mod 2^32``, ties to the lowest way. A valid
                entry displaced this way is exported as evicted.
aging           visits one (set, way) pair. If the entry is valid and
                ``(now - last) mod 2^32 > AGE_TIMEOUT``, it is invalidated and
                exported as aged.
flush           visits one (set, way) pair. If the entry is valid, it is
                invalidated and exported as flushed.
==============  ================================================================

A keyed packet hits when a valid entry of its set has its tag. A flow occupies
at most one way of its set. A new flow starts with count 1, last arrival equal
to the packet's arrival, length mean equal to the length sample and every other
statistic zero. A hit increments the count (saturating at 0xFFFF), updates the
statistics with the length sample and the IAT, and sets the last arrival.

For a scanner operation ``now`` is the current time in time units when the
operation is issued, and it is reported as the export's operation time.

Scanner
-------

The scanner visits the 8,192 (set, way) pairs in order: set 0 ways 0 to 3, then
set 1, and so on. Aging walks the pairs continuously and requests one
operation every ``AGE_INTERVAL`` cycles. A request waits for a slot, and one
still waiting when the next falls due is merged with it. Aging is off while
``AGE_INTERVAL`` is 0. When ``AGE_INTERVAL`` becomes non-zero again, aging goes
on where it stopped. While aging is on, ``AGE_TIMEOUT`` plus one aging walk
(8,192 x ``AGE_INTERVAL`` cycles, longer when requests are merged or a flush
pauses aging) must stay below 2^32 time units, because a longer idle time
wraps.

A flush command walks all pairs exactly once from pair 0 and ends when the
last flush operation has taken effect, and ``STATUS.FLUSH_BUSY`` is high
meanwhile. Aging is paused during a flush and resumes where it stopped. A
flush command is ignored while a flush runs (the write gets PSLVERR). A flush
written before the table sweep has ended starts its walk when the sweep ends.
A flow inserted again into a pair that the walk has not yet visited is flushed
again there.

A scanner operation takes an operation slot that no packet is waiting for.
Once 63 packet operations have issued since the last scanner operation, a
pending scanner operation is owed the next slot in which it can issue, and no
packet issues before it. A slot left empty for lack of credits does not cancel
the debt. Flush therefore completes under any traffic and any output stall
that lets records drain, and the packet capacity stays above 157 Mpps.

Table sweep
-----------

After reset the block writes every entry invalid, one set per cycle, which
takes at least 2,048 cycles. ``s_axis_tready_o`` stays low until the sweep ends and
``STATUS.INIT_DONE`` rises. The APB port works during the sweep.

Statistics
==========

.. include:: statistics.rst

Entropy estimate
================

.. include:: entropy.rst

Decision tree
=============

Nodes
-----

A tree program has 255 nodes in eight levels. Level L (0 to 7) has ``2^L``
nodes, and node j of level L has the heap index ``2^L - 1 + j``. A packet starts
at node 0. A test node compares one feature with its 16-bit threshold, unsigned.
From level-L node j the packet moves to level-(L+1) node ``2j + 1`` when the
feature is greater than or equal to the threshold, and to node ``2j``
otherwise. A leaf node ends the walk with its class and action. Every node of
level 7 is a leaf, whatever its leaf bit.

Features
--------

Features describe the packet and the state of its flow after this packet's
update.

======  ============  ==========================================================
Select  Feature       Value
======  ============  ==========================================================
0       length        length sample
1       IAT           IAT sample, 0 for the first packet of a flow
2       count         flow's packet count after this packet
3       len mean      length mean code
4       len var       length variance code
5       IAT mean      IAT mean code
6       IAT var       IAT variance code
7       entropy       entropy estimate, 0xFFFF when not valid
8       sport         L4 source port (0 without an L4 header)
9       dport         L4 destination port
10      protocol      IPv4 protocol or IPv6 next header (0 for non-IP)
11      port          ingress port as used in the key
12      flags         verdict flag bits 0 to 8 of the Verdict record (new flow
                      to tree bank), bit 9 and above zero
13-15   none          0
======  ============  ==========================================================

For a not-keyed packet the count, IAT, mean and variance features are zero.
The mean and variance codes are defined in Statistics.

Program banks
-------------

There are two banks of 255 nodes. One is active and is used by new packets,
the other is the shadow bank, which the APB node window reads and writes. A
commit (``CMD.COMMIT``) makes the shadow bank active for every packet whose
first beat is accepted after the commit's access phase, and marks it valid.
The old active bank becomes the shadow bank with its old contents, so software
rewrites every node before the next commit.

The block counts the packets in flight for each bank, from first-beat
acceptance until the packet leaves the tree. While the shadow bank has packets
in flight it is busy (``STATUS.SHADOW_BUSY``), and a node write or a commit gets
PSLVERR and changes nothing. Every packet is therefore classified by one
program from start to end.

After reset neither bank is valid. A packet whose bank is not valid gets class
0, action 0 and the no-program flag.

Records
=======

Verdict
-------

==========  ==============  ====================================================
Bits        Field           Meaning
==========  ==============  ====================================================
12:0        flow            flow index {set, way}, 0 if not keyed
16:13       class           class of the leaf reached
18:17       action          action of the leaf reached
26:19       entropy         bits 15:8 of the entropy estimate (0xFF if invalid)
42:27       seq             the packet's sequence number
43          new flow        a miss inserted this flow
44          victim          that miss displaced a valid flow (exported)
45          exp phase       the length statistics used the exponential update
46          entropy low     entropy valid and below ``ENT_THR``
47          entropy inv     no entropy estimate for this packet
48          no-L4           keyed without an L4 header
49          not keyed       see Packet classes
50          parse error     see Errors
51          tree bank       the program bank that classified the packet
52          no program      that bank was not valid
63:53       reserved        0
==========  ==============  ====================================================

Export
------

===========  ============  ====================================================
Bits         Field         Meaning
===========  ============  ====================================================
1:0          reason        1 evicted by a new flow, 2 aged, 3 flushed
14:2         flow          flow index {set, way}
38:15        tag           the entry's tag
54:39        count         packet count
86:55        last          last arrival in time units
112:87       IAT var       IAT variance, floating format
145:113      IAT mean      IAT mean, u16.17
171:146      len var       length variance, floating format
204:172      len mean      length mean, u16.17
236:205      op time       arrival of the evicting packet, or ``now`` of the
                           scanner operation
252:237      next seq      sequence number of the first packet after this
                           operation in the operation order
255:253      reserved      0
===========  ============  ====================================================

The exported state includes every packet before the operation in the
operation order and none after it. ``next seq`` tells a checker exactly where
in the packet order the flow left. For an eviction by a packet it is that
packet's sequence number plus one.

Registers
=========

The APB4 completer has zero wait states: ``pready_o`` is high in every access
phase out of reset. A write takes effect at the clock edge that ends its access
phase. A read returns the value before that edge. Addresses must be word
aligned, and writes must have all four strobes set. ``pstrb_i`` is ignored on
reads and ``pprot_i`` always. Reserved bits read as zero and are ignored on
write, so TSCALE takes bits 4:0 of the written word. After reset bank 0 is
active and neither bank is valid.

========  =============  ======  ===========  ===================================
Offset    Name           Access  Reset        Description
========  =============  ======  ===========  ===================================
0x000     ID             RO      0x4B540100   block identifier and version
0x004     CTRL           RW      0x00000A80   packet configuration
0x008     ENT_THR        RW      0x00000000   entropy threshold, bits 15:0, Q0.16
0x00C     TSCALE         RW      0x00000000   time scale s, bits 4:0
0x010     AGE_TIMEOUT    RW      0xFFFFFFFF   aging timeout in time units
0x014     AGE_INTERVAL   RW      0x00000000   cycles between aging requests,
                                              0 turns aging off
0x018     CMD            WO      n/a          commands, read as 0
0x01C     STATUS         RO      see below    status
0x020     OCCUPANCY      RO      0x00000000   valid entries, bits 13:0
0x024     INFLIGHT       RO      0x00000000   packets in flight, bank 0 in bits
                                              7:0, bank 1 in bits 15:8
0x100     RX_PKTS        RW      0            accepted packets
0x108     RX_PORT0       RW      0            accepted packets of port 0
0x110     RX_PORT1       RW      0            of port 1
0x118     RX_PORT2       RW      0            of port 2
0x120     RX_PORT3       RW      0            of port 3
0x128     RX_STALLS      RW      0            cycles with s_axis_tvalid_i high
                                              and s_axis_tready_o low after
                                              the sweep
0x130     NOT_KEYED      RW      0            not-keyed packets
0x138     NO_L4          RW      0            keyed packets without L4 header
0x140     PARSE_ERR      RW      0            packets with a parse error
0x148     LATE_KEEP      RW      0            keep faults after the record
0x150     LEN_SAT        RW      0            saturated length samples
0x158     HITS           RW      0            keyed packets that hit
0x160     NEW_FLOWS      RW      0            keyed packets that missed
0x168     EVICTED        RW      0            flows exported as evicted
0x170     AGED           RW      0            flows exported as aged
0x178     FLUSHED        RW      0            flows exported as flushed
0x180     ENT_LOW        RW      0            verdicts with entropy low
0x188     VERDICTS       RW      0            verdicts sent
0x190     EXPORTS        RW      0            export records sent
0x400     NODE[0..254]   RW      undefined    shadow bank node i at 0x400 + 4i
========  =============  ======  ===========  ===================================

The counters from 0x100 are 64 bits wide and wrap. Each has its low word at
the offset in the table and its high word at the offset plus 4. The port
counters count by the port used in the key, so in 1x100G mode every packet
counts on port 0.

Counters
--------

A count of 64 bits is read and written through one 32-bit latch, which all
counters of the block share and reset clears.

=========================  ====================================================
Access                     Effect
=========================  ====================================================
read of a low word         returns bits 31:0 of the count and loads the latch
                           with bits 63:32 of the same count
read of a high word        returns the latch, whichever counter it belongs to
write of a high word       loads the latch, no counter changes
write of a low word        sets the count to the latch in bits 63:32 and the
                           written word in bits 31:0
=========================  ====================================================

Software therefore reads a count low word first and presets or clears it high
word first. The two accesses of a pair must follow each other, because any
low-word read or high-word write in between, of any counter, replaces the
latch. A counter word written without all four strobes gets PSLVERR and
changes neither the count nor the latch.

We number clock edges so that cycle t ends at edge t, the edge at which a
transfer of cycle t takes place. An increment changes the count at the edge
where it lands. The counters below count an event at a port, and an event in
cycle t lands at edge t + 1.

===================================  ===========================================
Counters                             Event
===================================  ===========================================
``RX_PKTS``, ``RX_PORT0`` to 3       first beat accepted on ``s_axis``
``RX_STALLS``                        a stall cycle of ``s_axis`` after the sweep
``VERDICTS``, ``ENT_LOW``            transfer on ``m_vrd``
``EXPORTS``                          transfer on ``m_exp``
===================================  ===========================================

The other counters count events inside the block, which no port shows at a
fixed cycle. Their increments land at most four cycles after the event.

A low-word read whose access phase ends at edge r returns the count with
every increment that landed at or before edge r - 1. For the counters above
it includes an event of cycle r - 2 and not one of cycle r - 1.

A low-word write whose access phase ends at edge w sets the count to the
written value and loses every increment that lands at or before edge w,
together with a carry into the high word that such an increment left
pending. Increments that land after edge w add to the written value, and
their carries reach the high word as usual. For the counters above, an event
in cycle w - 1 or earlier is therefore lost, and one in cycle w or later is
counted. For example, a low word preset to 0xFFFFFFFF under a high word H,
with one event in cycle w, reads back as H + 1 in the high word and 0 in the
low word. A high-word write changes no count.

ID
--

=======  ==========  ======  ==========================================
Bits     Field       Value   Meaning
=======  ==========  ======  ==========================================
31:16    BLOCK       0x4B54  block identifier ("KT" in ASCII)
15:8     MAJOR       0x01    major version
7:0      MINOR       0x00    minor version
=======  ==========  ======  ==========================================

The value 0x4B540100 therefore reads as version 1.0.

CTRL
----

=======  ==========  =====  ===============================================
Bits     Field       Reset  Meaning
=======  ==========  =====  ===============================================
0        PORT_MODE   0      0 1x100G, 1 4x25G (ingress port in the key)
1        KEY_V6      0      0 IPv4 keys, 1 IPv6 keys
3:2      ENT_M       0      entropy window: 0 64 bits, 1 128, 2 256
7:4      ENT_N       8      derivative count n, 4 to 8
11:8     WEXP        10     switch exponent k, 8 to 12
=======  ==========  =====  ===============================================

A write with ENT_M 3, ENT_N outside 4 to 8, or WEXP outside 8 to 12 gets
PSLVERR and changes nothing.

TSCALE
------

A write with a value above 20 gets PSLVERR. A write that changes the value is
accepted only while the block is empty and idle: the table has no valid entry,
and no packet is held in the parser, the packet record queue or the update
pipeline. A packet is held from the cycle after its first beat is accepted, so
a first beat accepted in the setup phase of the write makes the block busy.
Otherwise the write gets PSLVERR and changes nothing. Stored arrival times
would otherwise mix units, or a packet already accepted would insert a flow in
the old unit. Writing the current value is always accepted.

No first beat is accepted in the access phase of a TSCALE write, whatever its
value, strobes or response, and this includes an access held over reset. A
first beat offered in that cycle waits one cycle and then uses the value the
write leaves behind. The wait counts in ``RX_STALLS``. Beats inside a frame
are not held. The response of a TSCALE write therefore depends only on the
state of the block, never on the receive stream in the same cycle.

CMD
---

=======  ==========  ===============================================
Bit      Field       Action when written 1
=======  ==========  ===============================================
0        FLUSH       start a flush walk
1        COMMIT      make the shadow bank active and valid
=======  ==========  ===============================================

A flush while ``FLUSH_BUSY`` is high, or a commit while ``SHADOW_BUSY`` is
high, gets PSLVERR, and then neither action of that write happens.

STATUS
------

=======  ============  =====================================================
Bit      Field         Meaning
=======  ============  =====================================================
0        INIT_DONE     the table sweep after reset has finished
1        FLUSH_BUSY    a flush walk is in progress
2        ACTIVE_BANK   bank used by new packets
3        BANK0_VALID   bank 0 holds a committed program
4        BANK1_VALID   bank 1 holds a committed program
5        SHADOW_BUSY   the shadow bank has packets in flight
6        IDLE          the empty and idle condition of TSCALE
=======  ============  =====================================================

FLUSH_BUSY rises at the edge that ends the flush write, also when the walk
must then wait for the sweep.

The table counts as empty from reset, so IDLE is high during the sweep. IDLE
falls in the cycle after a first beat is accepted, not in the same cycle.

NODE
----

=======  ==========  ===================================================
Bits     Field       Meaning
=======  ==========  ===================================================
31       LEAF        1 leaf, 0 test
19:16    FSEL        feature select of a test node
15:0     THR         threshold of a test node. A leaf holds its class in
                     bits 3:0 and its action in bits 5:4.
=======  ==========  ===================================================

Node words read and write the shadow bank. A node that has not been written
since power-up reads an undefined value. A level-7 node (heap index 127 to 254)
keeps only its class and action, so it reads back as a leaf with FSEL 0 and
THR bits 15:6 zero, whatever was written.

PSLVERR
-------

An access gets PSLVERR, and changes nothing, in these cases:

* an address that is not in the map (including 0x7FC and above 0x7FF), or
  not word aligned
* a write to a read-only register, or a write without all strobes
* a CTRL or TSCALE write with a value out of range
* a TSCALE change while the block is not empty and idle
* a flush while a flush is running, a commit or node write while the shadow
  bank is busy

Requests that meet
==================

==============================================  ===============================
Case                                            Outcome
==============================================  ===============================
APB write other than TSCALE and a first beat    the packet uses the old value
in the same cycle
commit and a first beat in the same cycle       the packet uses the old bank
TSCALE write and a first beat offered in its    the beat waits one cycle and
access phase                                    uses the value the write leaves
TSCALE change and a first beat accepted in its  PSLVERR, no change
setup phase
node write or commit while the shadow bank is   PSLVERR, no change
busy
second flush while flushing                     PSLVERR, no change
flush or aging operation and packets of the     operation order decides: the
same flow                                       export includes every packet
                                                before the operation, a later
                                                packet starts a new flow
packet miss whose victim an earlier packet is   the export includes that
still updating                                  earlier packet's update
two packets of a new flow back to back          the first inserts, the second
                                                hits
TSCALE change with flows present or a packet    PSLVERR, no change
in flight
low-word read ending at edge r and an           the read returns the count
increment landing at edge r (a port event of    without the increment, and the
cycle r - 1)                                    latch takes the high word of
                                                that count
increments, a carry into bit 32 among them,     the high-word read returns the
between the low-word and high-word read of one  latched word, so the pair is
count                                           the count at the low-word read
low-word write ending at edge w and an          the write wins, and that
increment landing at or before edge w (a port   increment and its pending carry
event of cycle w - 1 or earlier)                are lost
low-word write ending at edge w and an          the increment adds to the
increment landing after edge w (a port event    written value, with its carry
of cycle w or later)                            into the high word
high-word write and an increment in the same    the increment counts and the
cycle                                           latch takes the written word
low-word read between the two writes of a       the low-word write stores the
preset                                          high word latched by the read
==============================================  ===============================

Reset
=====

Reset clears every queue, credit, counter and register to its reset value,
clears both bank valid bits and the in-flight counts, and restarts the table
sweep. Records in flight are lost. While ``rst_ni`` is low every valid and ready
output (``s_axis_tready_o``, ``m_pkt_tvalid_o``, ``m_vrd_tvalid_o``,
``m_exp_tvalid_o``) and ``pready_o`` are low, so no port accepts a transfer. The
internal reset is released two cycles after ``rst_ni`` rises. An APB access
that starts before then is held with ``pready_o`` low and then completes
normally. The first receive beat waits for the sweep.

The block does not resynchronize a frame cut by reset. The packet source and
the ``m_pkt`` sink are reset together with the block, and the first beat
offered after reset starts a frame. A source that resumes in mid-frame would
have its remaining beats parsed as a new frame.

Performance
===========

The update pipeline starts one operation every three cycles (160 million per
second). With the scanner's guaranteed slot, packet capacity is at least 157.5
Mpps against the 148.8 Mpps of 64-byte frames at 100 Gb/s, so such traffic is
never stalled at the input, whatever its flows, outside the access phase of a
TSCALE write. For every packet whose outputs are ready from its first beat
until its verdict leaves, the verdict leaves within 64 cycles of the cycle its
first beat was accepted.

Policer and pacing engine
=========================

.. include:: policer.rst

Prefix and range ACL
====================

.. include:: acl.rst
