The prefix and range ACL (``kt_acl_top``) sits on the same port, clock and
reset as ``kt_top``. It passes every packet through unchanged and emits one
64-bit ACL verdict per packet, in packet order. The verdict names the rule of
a software-ordered list that the packet matches first, or one of the default
actions. Rules match IPv4 and IPv6 source and destination prefixes, a protocol,
source and destination port ranges, the ingress port and the L4 state.

The lookup is algorithmic. Software compiles its ordered list into up to two
decision trees, T0 and T1, which are walked side by side in a pipeline with one
node memory per level. The two leaves reached hold at most three candidate
rules between them, and the matching candidate with the lowest priority value
wins. Software replaces the rule set while traffic runs, and every packet is
looked up entirely in one committed program.

::

   s_pkt ─► kt_acl_key (parser instance, 304-bit key, 8-deep key FIFO) ─► m_pkt (unchanged)
                │ one key per frame
                ▼ one key per 3-cycle slot, program and generation taken at issue
            kt_acl_walk: root registers T0 and T1, level memories 1 to 7 (2,048 nodes each)
                ▼ two leaves, at most three rule slots between them
            kt_acl_match: rule memory (2,048 slots), three reads per slot, lowest priority wins
                ▼
            kt_acl_out (16 verdicts) ─► m_avd (64 bits)
            kt_acl_regs (APB4): staged rows, program shadows, commit, counters

The ACL can sit anywhere on the port's stream. The reference chain is
``kt_top``, then ``kt_pol_top``, then ``kt_acl_top``, and the ACL also works
alone. It needs no time input.

ACL ports
---------

=====================  =====  =====  ==================================================
Port                   Dir    Width  Description
=====================  =====  =====  ==================================================
clk_i                  in     1      Clock, the clock of ``kt_top``
rst_ni                 in     1      Reset, active low, the reset of ``kt_top``
s_pkt_tdata_i          in     256    Packets, as the receive stream of ``kt_top``
s_pkt_tkeep_i          in     32
s_pkt_tuser_i          in     2      Ingress port number
s_pkt_tlast_i          in     1
s_pkt_tvalid_i         in     1
s_pkt_tready_o         out    1
m_pkt_tdata_o          out    256    Packet stream, beats as received
m_pkt_tkeep_o          out    32
m_pkt_tuser_o          out    2
m_pkt_tlast_o          out    1
m_pkt_tvalid_o         out    1
m_pkt_tready_i         in     1
m_avd_tdata_o          out    64     ACL verdict
m_avd_tvalid_o         out    1
m_avd_tready_i         in     1
paddr_i                in     12     APB4 completer, its own register map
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

ACL streams
-----------

The streams follow AXI4-Stream as in Streams, and ``s_pkt`` carries frames as
the receive stream of ``kt_top`` does, with the same keep rules. ``m_pkt``
carries every accepted beat unchanged, in order, through a two-entry register
slice. Neither ready output depends on its stream's valid input.

``m_avd`` carries exactly one verdict per frame accepted on ``s_pkt``, in frame
order, one beat each, without TLAST.

Every frame makes one key, pushed into an 8-entry key FIFO. From the second
cycle after the internal reset is released, a first beat is accepted on
``s_pkt`` whenever fewer than four keys are queued in the FIFO or being built
by the parser and the slice has room, and only then. A beat inside a frame
waits only for room in the slice.

A key issues in the first cycle of a 3-cycle slot when the FIFO has a head, an
output credit is free and no forced write slot is due (see Row writes). The
output queue holds 16 verdicts, and a key takes its credit at issue, so a
verdict always has room when it is formed. Backpressure on ``m_avd`` therefore
holds issue, then fills the key FIFO up to the admission limit, then stops
first beats on ``s_pkt``. The input is stopped by ``m_avd`` only at a frame
boundary. Backpressure on ``m_pkt`` stops ``s_pkt`` beat by beat, because the
ACL holds no frame. Nothing is lost, duplicated or reordered by any pattern of
ready signals.

A consumer must never hold ``m_pkt`` waiting for the verdict of the frame it
is receiving, because the key of a frame can need its fourth beat.

ACL key
-------

The ACL parses each frame with its own instance of the parser and keys both IP
versions whatever the configuration of the other blocks. The only mode is
``CTRL.PORT_MODE``, sampled at the frame's first beat. The ingress port is
``s_pkt_tuser_i`` of the first beat in 4x25G mode and zero in 1x100G mode.

The frame kind and the key are decided at the beat that closes the key, from
the beats up to it. Frame bytes travel in beats as in Receive stream, and VLAN
tags and EtherTypes are read as in Headers.

* A frame that is not IP by its first beat closes the key there. This is a
  NON_IP frame, or an UNPARSED one by its tags, by a frame end before its
  EtherType, or by its IP version or IHL.
* Any other frame closes the key at the beat that holds the last byte the key
  reads, but never before beat 1, or at its last beat if that comes first.
  The key reads the IP addresses, the four port bytes when the L4 state is
  present, and for each extension header walked its Next Header and Hdr Ext
  Len bytes (bytes 0 and 1), or bytes 0 to 3 of a fragment header. A header
  that starts after 56 bytes of extension headers is not read.

==========  =====================================================================
Kind        Condition
==========  =====================================================================
NON_IP      the EtherType after at most two VLAN tags (TPID 0x8100 or 0x88A8) is
            neither 0x0800 nor 0x86DD
UNPARSED    three or more VLAN tags, an IPv4 header with version not 4 or IHL
            below 5, an IPv6 header with version not 6, a frame that ends
            before its EtherType or before the end of both IP addresses, or a
            keep fault on any beat up to the beat that closes the key
IP          any other frame, which is keyed and looked up
==========  =====================================================================

A keep fault on a later beat is ignored, and the frame keeps its kind and key.
An early keep fault makes even an IP frame UNPARSED, so a malformed frame takes
the UNPARSED action instead of a key built from a cut-off header. NON_IP and
UNPARSED frames are not looked up. Their key holds the ingress port, and every
other key field is zero.

The key is 304 bits (``kt_pkg::kt_full_key_t``), read as 19 chunks of 16 bits.
Chunk c is key bits ``[16*(18-c)+15 : 16*(18-c)]``, so chunk 0 is on top.

=======  =========  ============================================================
Chunk    Bits       Content
=======  =========  ============================================================
0        15:13      zero
0        12:11      L4 state (0 present, 1 absent, 2 unknown)
0        10         IP version (0 IPv4, 1 IPv6)
0        9:8        ingress port
0        7:0        protocol (IPv4 protocol or the final IPv6 next header)
1        15:0       source port, zero unless the L4 state is present
2        15:0       destination port, zero unless the L4 state is present
3-10     15:0       source address, chunk 3 holding address bits 127:112
11-18    15:0       destination address, chunk 11 holding address bits 127:112
=======  =========  ============================================================

Addresses are 128-bit values in network order, so address bit 127 is the first
bit on the wire. An IPv4 address is placed in bits 31:0 with zeros above, in
chunks 9 and 10 for the source and 17 and 18 for the destination.

IPv4 options are skipped. An IPv6 header is followed by a walk of extension
headers: hop-by-hop options (next header 0), routing (43), fragment (44) and
destination options (60), chained in any order. Each is (Hdr Ext Len + 1) x 8
bytes long, except the fragment header, which is 8 bytes. At most 56 bytes of
them are walked. The protocol is the first next header that is not one of the
four.

==========  ========================================================================
L4 state    Condition
==========  ========================================================================
present     the protocol is TCP (6) or UDP (17), the packet is not a non-first
            fragment, and the four port bytes were received. The ports are keyed.
absent      a non-first fragment (an IPv4 fragment offset other than 0, or an IPv6
            fragment header with offset other than 0), or a final protocol other
            than TCP and UDP. The protocol of a non-first fragment is the IPv4
            protocol or the fragment header's next header.
unknown     the walk does not end within 56 bytes (after 56 bytes the next header
            is still one of the four, or a header runs past byte 56), or the frame
            ends before the walk or the ports are complete. The protocol is the
            last next header read.
==========  ========================================================================

A first fragment (offset 0) is keyed like an unfragmented packet. The TCP and
UDP headers are not checked beyond their port bytes.

ACL rules
---------

A rule slot holds one rule row of 429 bits, which is written over APB (see Row
writes) and read by the lookup as one row of eleven 39-bit macro columns.
Column c holds row bits ``[39c+38 : 39c]``.

=========  =============  ==============================================================
Bits       Field          Meaning
=========  =============  ==============================================================
127:0      SADDR          source prefix value in the 128-bit space
255:128    DADDR          destination prefix value
263:256    SLEN           source prefix length, 0 to 128
271:264    DLEN           destination prefix length, 0 to 128
287:272    SPORT_LO       lowest source port
303:288    SPORT_HI       highest source port
319:304    DPORT_LO       lowest destination port
335:320    DPORT_HI       highest destination port
343:336    PROTO          protocol value
344        PROTO_ANY      1 any protocol matches
348:345    PORT_MASK      bit p accepts ingress port p
351:349    L4_STATES      bit s accepts L4 state s
353:352    VERSIONS       bit 0 accepts IPv4, bit 1 IPv6
369:354    PRIORITY       the lowest matching value wins
385:370    RULE_ID        reported in the verdict
393:386    ACTION         reported in the verdict
428:394    reserved       written as given, ignored
=========  =============  ==============================================================

A packet of kind IP matches a rule when every one of these holds:

* the bit of its IP version is set in VERSIONS;
* the top SLEN bits of its source address equal the top SLEN bits of SADDR,
  and the top DLEN bits of its destination address equal those of DADDR (a
  length of 0 matches every address, and value bits below the length are
  ignored);
* PROTO_ANY is set, or its protocol equals PROTO;
* SPORT_LO <= source port <= SPORT_HI and DPORT_LO <= destination port <=
  DPORT_HI;
* its L4 state is present, unless both ranges are 0 to 65535;
* the bit of its ingress port is set in PORT_MASK;
* the bit of its L4 state is set in L4_STATES.

In 1x100G mode every packet has ingress port 0, so only rules with bit 0 of
PORT_MASK set can match.

Software writes an IPv4 prefix of length L as the address in bits 31:0 of the
value with length 96 + L. A rule with a range whose low end is above its high
end, or with VERSIONS, PORT_MASK or L4_STATES zero, matches nothing. A length
above 128 cannot be written. A row in memory that holds one is compared as if
the length were 128.

Software gives every rule of its list a distinct priority, increasing along the
list, usually with gaps so that an insert rarely renumbers.

ACL lookup
----------

A node row is 39 bits, an internal node or a leaf.

=======  ==========  ==================================================================
Bits     Field       Internal node (bit 38 clear)
=======  ==========  ==================================================================
10:0     BASE        first node of the child block in the next level
11       reserved    ignored
15:12    WIDTH       w, the number of chunk bits used, 1 to 11
19:16    SHIFT       position of the lowest chunk bit used
24:20    CHUNK       chunk of the key, 0 to 18
37:25    reserved    ignored
38       LEAF        0
=======  ==========  ==================================================================

=======  ==========  ==================================================================
Bits     Field       Leaf (bit 38 set)
=======  ==========  ==================================================================
10:0     SLOT0       first rule slot
21:11    SLOT1       second rule slot
32:22    SLOT2       third rule slot
34:33    COUNT       number of rule slots used, 0 to 3, from SLOT0 up
37:35    reserved    ignored
38       LEAF        1
=======  ==========  ==================================================================

An internal node's 2^w children form a block in the next level's memory that
starts at a multiple of 2^w. The child address is BASE OR ``(chunk >> SHIFT)
AND (2^w - 1)``, where chunk is the 16-bit chunk CHUNK of the key, so no adder
is needed. An internal node is legal
when CHUNK is at most 18, w is 1 to 11, SHIFT + w is at most 16, BASE is a
multiple of 2^w and the node is not at level 7. Because of the alignment, a
legal block always ends inside its level. A leaf with COUNT 0 is an empty
leaf.

The two roots are registers of the program and form level 0. Levels 1 to 7 are
one memory each, 2,048 nodes deep, shared by both trees. A walk starts at its
tree's root and follows internal nodes down until it meets a leaf, so it visits
at most eight nodes. A walk ends as an empty leaf, and sets the error flag of
the verdict, when it meets an internal node that is not legal (which includes
any internal node at level 7), or a leaf whose COUNT is above its tree's
quota. The rules of the other tree's leaf are still checked. A lookup reads
nothing beyond the leaf of each walk.

The quota (q0, q1) with q0 + q1 <= 3 is part of the program and limits the
leaves of T0 to q0 rules and those of T1 to q1 rules. One tree alone is a valid
program, with the other's root an empty leaf and its quota 0.

The candidates of a lookup are the COUNT slots of the T0 leaf and the COUNT
slots of the T1 leaf, at most three in all. The verdict is a hit on the
matching candidate with the lowest PRIORITY. Equal priorities go to T0 ahead of
T1 and to the lower slot position within a leaf. With no matching candidate,
the verdict takes the program's MISS action. A slot named twice is simply
compared twice.

The hardware guarantees only this choice among the candidates. A verdict
equals the linear search of the ordered list (the first rule in list order that
the packet matches, or the MISS action) when software compiles the list so that
every candidate is a rule of the list with its own priority, and the candidates
of every key include the first rule of the list that the key matches, whenever
there is one. Priorities that increase along the list then make that rule the
lowest matching candidate. The driver's compiler keeps this rule.

ACL verdict
-----------

==========  ==============  ====================================================
Bits        Field           Meaning
==========  ==============  ====================================================
15:0        rule ID         RULE_ID of the winning rule, 0 without a hit
23:16       action          ACTION of the winning rule, or the default action
31:24       generation      the generation of the program the key issued with
32          hit             a candidate rule matched
33          NON_IP          the frame is of kind NON_IP
34          UNPARSED        the frame is of kind UNPARSED
35          UNPROGRAMMED    the key issued before the first commit after reset
36          error           a walk met an illegal node
38:37       L4 state        the key's L4 state
39          version         the key's IP version, 1 for IPv6
41:40       port            the key's ingress port
63:42       reserved        0
==========  ==============  ====================================================

A NON_IP or UNPARSED frame is not looked up. Its verdict carries the NON_IP or
UNPARSED action of its generation, hit and error clear, a zero rule ID, and
zero L4 state and version. Such a frame still takes an issue slot, so it keeps
its place in the order and carries the generation of that slot.

ACL registers
-------------

The APB4 completer follows the rules of Registers (word-aligned addresses,
writes with all four strobes, a write taking effect at the clock edge that ends
its access phase, reserved bits read as zero and ignored on write), except that
some writes hold ``pready_o`` low as stated below. Reads never wait. Software
sees the map through ``sw/kt_acl_regs.h``.

========  ====================  ======  ===========  ===================================
Offset    Name                  Access  Reset        Description
========  ====================  ======  ===========  ===================================
0x000     ID                    RO      0x4B410102   block 0x4B41 ("KA"), version 1.2
                                                     in bits 15:8 and 7:0
0x004     CTRL                  RW      0x00000000   bit 0 PORT_MODE, as in ``kt_top``
0x008     STATUS                RO      0x00000000   see below
0x00C     COMMIT                WO      n/a          bit 0 commits, reads as 0
0x010     QUOTA                 RW      0x00000000   shadow, q0 in bits 1:0, q1 in 3:2
0x014     MISS_ACTION           RW      0x00000000   shadow, bits 7:0
0x018     NON_IP_ACTION         RW      0x00000000   shadow, bits 7:0
0x01C     UNPARSED_ACTION       RW      0x00000000   shadow, bits 7:0
0x020     ROOT0_LO              RW      0x00000000   T0 root shadow, node bits 31:0
0x024     ROOT0_HI              RW      0x00000040   T0 root shadow, node bits 38:32
0x028     ROOT1_LO              RW      0x00000000   T1 root shadow, node bits 31:0
0x02C     ROOT1_HI              RW      0x00000040   T1 root shadow, node bits 38:32
0x040     NODE_INDEX            RW      0x00010000   staged node index and level
0x044     NODE_LO               RW      0x00000000   staged node row bits 31:0
0x048     NODE_HI               RW      0x00000000   staged node row bits 38:32, last
                                                     word
0x060     RULE_SLOT             RW      0x00000000   staged rule slot, bits 15:0
0x080     RULE_WORD[0..13]      RW      0x00000000   staged rule row bits 32w+31:32w at
                                                     0x080 + 4w, word 13 last
0x100     VERDICTS              RW      0            64-bit counters, low word at the
                                                     offset, high word at offset + 4
0x108     HITS                  RW      0
0x110     MISSES                RW      0
0x118     NON_IP                RW      0
0x120     UNPARSED              RW      0
0x128     NODE_ERRORS           RW      0
0x130     IN_STALLS             RW      0
0x138     FORCED_SLOTS          RW      0
0x140     COMMITS               RW      0
========  ====================  ======  ===========  ===================================

The map ends at 0x147. The version 1.2 is that of the first release that
holds the ACL.

=======  ================  ===============================================
Bits     Field             STATUS
=======  ================  ===============================================
0        OLD_LIVE          a key of an earlier generation, looked up or
                           not, is in cycles 0 to 19 after its issue
1        PROGRAMMED        a commit has taken effect since reset
2        NODE_PENDING      a node row waits to be written to its memory
3        RULE_PENDING      a rule row waits to be written to its memory
15:8     GENERATION        the generation that keys issuing now carry
=======  ================  ===============================================

=======  ==========  ===============================================
Bits     Field       NODE_INDEX
=======  ==========  ===============================================
15:0     INDEX       node index in its level, 0 to 2,047
18:16    LEVEL       level, 1 to 7
=======  ==========  ===============================================

NODE_HI holds node bits 38:32 in its bits 6:0, and ROOT0_HI and ROOT1_HI
likewise, so the reset value 0x40 of a root's high word is an empty leaf.
RULE_WORD[13] holds row bits 428:416 in its bits 12:0.

Staging registers, program shadows and CTRL read back the value last written.
The node and rule memories and the committed program cannot be read, apart
from STATUS.GENERATION.

Counters are 64 bits wide and wrap. Their words are read and written through
the ACL's own high-word latch by the rules of Counters in the interface
specification, so software reads a count low word first and presets or clears
it high word first.

Each event has a clock edge E, given in the table, and its increment lands at
edge E + 1. The increment that lands at the edge ending a low-word write's
access phase is the one that the write loses. A counter word never waits, so
an event at the edge that ends the write's setup phase is lost, and an event
at the edge that ends its access phase is added to the written word. A read
returns the events up to the edge that starts its setup phase.

=============  ==========================================  ======================
Counter        Event                                       Edge E
=============  ==========================================  ======================
VERDICTS       a verdict sent on ``m_avd``                 the ``m_avd`` transfer
HITS           a verdict sent with hit set                 the ``m_avd`` transfer
MISSES         a verdict sent of a frame of kind IP        the ``m_avd`` transfer
               without hit
NON_IP         a verdict sent with NON_IP set              the ``m_avd`` transfer
UNPARSED       a verdict sent with UNPARSED set            the ``m_avd`` transfer
NODE_ERRORS    a verdict sent with the error flag set      the ``m_avd`` transfer
IN_STALLS      a cycle with ``s_pkt_tvalid_i`` high and    the end of that cycle
               ``s_pkt_tready_o`` low, once the internal
               reset is released
FORCED_SLOTS   an issue slot left empty for a waiting      the end of the slot's
               rule row                                    first cycle
COMMITS        a commit taking effect                      the end of the COMMIT
                                                           access phase
=============  ==========================================  ======================

Row writes
----------

A node row is staged in NODE_INDEX, NODE_LO and NODE_HI, and a rule row in
RULE_SLOT and RULE_WORD[0..13]. The staging words can be written in any order
and kept for later rows. The write of the last word (NODE_HI, or RULE_WORD[13])
checks the row as staged and, if it is accepted, copies it with its index and
level, or its slot, into the node or rule pending register. The unit then
writes the pending row into its memory and clears the pending register.

* A node row is written in the slot phase in which neither tree reads its
  level, so it never delays a lookup. It is in memory at most 3 cycles after
  it enters the pending register.
* A rule row is written in a cycle in which the match stage reads no rule,
  which is every cycle of a slot whose key needs fewer than three rule reads,
  or of a slot in which no key issues. Once a rule row has waited for 63 slots,
  the next issue slot is left empty for it and counted in FORCED_SLOTS. It is
  in memory at most 216 cycles after it enters the pending register.

A last word that finds its pending register full waits with ``pready_o`` low
until the register is free, at most 3 cycles for a node row and 216 cycles for
a rule row, and then completes as above.

The program is held in shadows: ROOT0, ROOT1, QUOTA and the three default
actions. A root is written low word first. The low word is staged, and the
high word checks the node and completes the shadow. Shadow writes never wait and change nothing that lookups use until a
commit.

A write to COMMIT with bit 0 set holds ``pready_o`` low until OLD_LIVE is clear
and both pending registers are empty, then waits for the next slot boundary.
At that boundary the whole program is replaced by the shadows at once, the
generation steps by one (modulo 256), PROGRAMMED is set, COMMITS counts, and
the access phase ends. A key that issues at that boundary or later uses the
new program and carries the new generation, whether it is looked up or not. A
commit is in effect even if no shadow changed. The access phase of a commit
lasts at most 224 cycles. A write to COMMIT with bit 0 clear does nothing.

A lookup takes the program and the generation at issue and reads no memory
after its last rule read, in cycle 19 after issue. Because a commit waits for
OLD_LIVE to clear, lookups of at most two generations are ever in flight. Every
row accepted before a commit is in memory before any lookup of the new
generation reads.

Slot reuse
----------

The hardware does not track which rows a program uses. Software keeps this
rule, and the driver does:

* A node or rule row may be written only when no root of the current program
  reaches it.
* A row that the current program does not reach but the previous one did may be
  rewritten only after the commit that retired the previous program has
  returned and a later read of STATUS has shown OLD_LIVE clear.
* After a reset, which software sees as PROGRAMMED 0, a program is committed
  only once every row it reaches has been written since that reset.

Under this rule a packet's verdict is the candidate rule of its generation's
program, and, with a compiled program, the linear search of the list committed
at its issue. A write that breaks the rule can change the verdict of lookups
in flight, and its outcome is not specified.

ACL errors
----------

An access gets PSLVERR, and changes nothing, in these cases:

* an address outside the map or not word aligned;
* a write to ID or STATUS, or a write without all strobes;
* a QUOTA write with q0 + q1 above 3;
* a NODE_INDEX write with LEVEL 0 or INDEX above 2,047;
* a RULE_SLOT write with a slot above 2,047;
* a NODE_HI write whose staged row is an internal node that is not legal (see
  ACL lookup), including an internal node at level 7;
* a ROOT0_HI or ROOT1_HI write whose node is an internal node that is not
  legal, with its children in level 1;
* a RULE_WORD[13] write whose staged SLEN or DLEN is above 128.

A leaf's COUNT and slot fields are 2 and 11 bits wide, so a count above 3 or a
slot past the rule memory cannot be written, and a legal child block cannot
end past its level.

A refused last word leaves its staging registers, the pending register and the
memory unchanged. A write that gets PSLVERR never waits for a pending register.
A leaf above its tree's quota is not refused at any write, because the quota is
committed with the roots. The walk catches it as an illegal node instead.

A node row that a correct program never wrote can hold any value. A walk that
reaches one follows the legality rule above, so it either reads it as a legal
node or ends as an empty leaf with the error flag, which NODE_ERRORS counts
when the verdict is sent.

ACL requests that meet
----------------------

=========================================================  ==================================
Case                                                       Outcome
=========================================================  ==================================
row write and a lookup read of the same memory             never meet, the row takes a cycle
                                                           that lookups leave free
row write to a row that a lookup in flight reaches         outside the contract, not specified
last word with its pending register full                   ``pready_o`` low until it is free
commit with a row pending                                  waits until the row is in memory
commit with OLD_LIVE set                                   waits until OLD_LIVE clears
commit and a key issuing at its slot boundary              the key uses the new program
shadow write and a key issuing in the same cycle           the key uses the committed program
CTRL write and a first beat in the same cycle              the frame uses the old mode
two commits back to back                                   the second waits until the lookups
                                                           issued before the first commit
                                                           pass their last rule read
staging write while a row is pending                       allowed, the pending row is kept
refused last word with its pending register full           PSLVERR at once, no wait
commit between a root's low and high words                 the commit takes the root shadow
                                                           completed last, and the low word
                                                           stays staged
counter words and increments                               as in Requests that meet of the
                                                           interface specification, with the
                                                           ACL's own latch
low-word write and an event at the edge that ends its      the event is lost
setup phase
low-word write and an event at the edge that ends its      the event is added to the written
access phase                                               word
counter read and an event at the edge that ends its        the read returns the count without
setup phase                                                the event
APB access in the first cycle after reset                  held with ``pready_o`` low until
                                                           the internal reset is released,
                                                           then served with reset values
reset during a commit's wait                               the commit is lost, PROGRAMMED 0
reset with a row staged or pending                         the row is lost, or is in memory
                                                           if it was written before
backpressure on ``m_avd`` and ``m_pkt`` at once            order free, nothing lost
=========================================================  ==================================

ACL reset
---------

The ACL is reset with ``kt_top`` and follows Reset: every queue, credit,
counter and register returns to its reset value, and keys and verdicts in
flight are lost. While ``rst_ni`` is low, ``s_pkt_tready_o``,
``m_pkt_tvalid_o``, ``m_avd_tvalid_o`` and ``pready_o`` are low. The internal
reset is released two cycles after ``rst_ni`` rises, and an APB access that
starts before then is held with ``pready_o`` low. The first beat offered after
reset starts a frame, and the first verdict belongs to it. The source of
``s_pkt`` and the sinks of ``m_pkt`` and ``m_avd`` are reset with the ACL.

After reset both roots are empty leaves, the quota is 0 and 0, the three
default actions are 0 and the generation is 0, so every IP frame takes the MISS
action 0. The node and rule memories are not swept and keep any contents.
PROGRAMMED reads 0 and verdicts carry the UNPROGRAMMED flag until the first
commit takes effect. A driver that reads PROGRAMMED as 0 must write a full
program (every row its roots reach, then the shadows) before it commits,
because a row staged or pending at the reset may or may not be in memory.

ACL performance
---------------

One key issues per 3-cycle slot, 160 million per second. A forced write slot
comes at most once in 64 slots, so capacity is at least 157.5 million keys per
second against the 148.8 Mpps of 64-byte frames at 100 Gb/s. Such traffic is
never stalled at the input, whatever the rule set and the rate of row writes
and commits. Keys of kind NON_IP and UNPARSED take a slot like any other.

The memories hold 2,048 nodes in each of levels 1 to 7 and 2,048 rule slots.
The driver compiles a list within half of each memory, so that a full rebuild
fits beside the live program, and reports a list that does not fit (by depth,
by the nodes of a level or by rule slots) without changing the live program.

For every packet whose outputs (``m_avd`` and ``m_pkt``) are ready from its
first beat until its verdict leaves, the verdict leaves at most 64 cycles after
the first beat is accepted, for any header stack the parser accepts, with keys
queued ahead and a forced write slot. The budget is below.
Issue is cycle 0 of the lookup, T1 runs one cycle behind T0, and each level
takes two cycles (the read, then the chunk select, shift, mask and OR that form
the next address).

===============================================================  ========
Stage                                                            Cycles
===============================================================  ========
parser, first beat to key push, with the deepest stack           10
key FIFO, push to head                                           1
wait for the next slot boundary                                  2
three keys queued ahead                                          9
one forced write slot                                            3
T0 root and levels 1 to 7, two cycles each                       16
T1 one cycle behind T0                                           1
three rule reads, one per cycle                                  3
comparator of the last rule                                      2
lowest-priority pick                                             1
verdict queue write                                              1
output register to ``m_avd``                                     1
total                                                            50
===============================================================  ========

The deepest stack is two VLAN tags, IPv6, 56 bytes of extension headers and
TCP, whose ports end at frame byte 121, so its key closes on the fourth beat
(beat 3). The parser pushes a key five cycles after the beat that closes it,
so the push comes 8 cycles after the first beat with beats back to back, and
the parser term holds two cycles of margin. The admission limit of four keys
bounds the queue term.

ACL scope
---------

The ACL reports a verdict and never drops or changes a packet, so the receive
DMA acts on the action. It keeps no state per flow or connection, has no
per-rule counters, and does not reassemble fragments. It matches no field but
the key's (no MAC address, VLAN ID, DSCP or TCP flags), does not look inside
tunnels, and does not walk AH or ESP, whose next headers 51 and 50 are final
protocols. The node and rule memories cannot be read back over APB. Compiling
the list into trees and checking that a program reaches only written rows are
the driver's work.
