The policer and pacing engine (``kt_pol_top``) sits behind ``kt_top`` on the
same port, clock and reset. It takes ``kt_top``'s packet stream and verdict
stream, meters each packet's flow against the profiles that the packet's class
selects, colours the packet, computes a pacing delay and emits one 128-bit
extended verdict per packet, in packet order. It neither buffers nor drops
packets. The receive DMA drops or delays a packet from its extended verdict.

::

   kt_top.m_pkt ──► s_pkt ─► kt_pol_join ─────────────────────────► m_pkt (unchanged)
                                │ records, 32 deep
   kt_top.m_vrd ──► s_vrd ─►    ▼ paired in order
                            kt_pol_rate (class map and profile snapshot, L x T)
                                ▼
                            kt_pol_pipe ◄──► kt_pol_table (2 x 2,048 sets x 6 ways)
                                ▼
                            kt_pol_out ──► m_pvd (128 bits)
                            kt_pol_regs (APB4)

The engine keeps 24,576 flow contexts of its own, keyed by its own hash of the
packet, because ``kt_top`` replaces its entries under load and a flow must keep
its meter debt when ``kt_top`` forgets it. The table is sized so that 16,384
flows in debt whose keys spread like random keys are each metered on a context
of their own.

Engine ports
------------

=====================  =====  =====  ==================================================
Port                   Dir    Width  Description
=====================  =====  =====  ==================================================
clk_i                  in     1      Clock, the clock of ``kt_top``
rst_ni                 in     1      Reset, active low, the reset of ``kt_top``
time_ns_i              in     64     NIC time in nanoseconds, the input of ``kt_top``
s_vrd_tdata_i          in     64     Verdicts from ``kt_top.m_vrd``
s_vrd_tvalid_i         in     1
s_vrd_tready_o         out    1
s_pkt_tdata_i          in     256    Packets from ``kt_top.m_pkt``
s_pkt_tkeep_i          in     32
s_pkt_tuser_i          in     2
s_pkt_tlast_i          in     1
s_pkt_tvalid_i         in     1
s_pkt_tready_o         out    1
m_pkt_tdata_o          out    256    Packet stream, beats as received
m_pkt_tkeep_o          out    32
m_pkt_tuser_o          out    2
m_pkt_tlast_o          out    1
m_pkt_tvalid_o         out    1
m_pkt_tready_i         in     1
m_pvd_tdata_o          out    128    Extended verdict
m_pvd_tvalid_o         out    1
m_pvd_tready_i         in     1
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

Engine streams
--------------

The streams follow AXI4-Stream as in Streams. ``s_pkt`` carries frames as the
receive stream of ``kt_top`` does, and ``m_pkt`` carries every accepted beat
unchanged, in order, through a two-entry register slice. Neither ready output
depends on its stream's valid input.

Every frame accepted on ``s_pkt`` makes one record, formed at its last beat.
Verdicts on ``s_vrd`` belong to the frames on ``s_pkt`` in order, one each,
which is what ``kt_top`` produces. A verdict is accepted only when the record of
its frame is complete and the engine can take the packet. It is accepted at the
earliest in the cycle after its frame's last beat, so a verdict that arrives
before then (as for a jumbo frame) waits on ``s_vrd``.

A record waits for its verdict in a 32-entry queue. A record being built or
queued counts toward the 32 until the edge at which its verdict is accepted.
After the sweep, a first beat is accepted on ``s_pkt`` whenever fewer than 32
records are counted, the slice has room and no time step holds first beats,
and only then.

``m_pvd`` carries exactly one extended verdict per frame, in frame order, one
beat each, without TLAST. A packet takes its place in the pipeline only with
room reserved in the output queue, so backpressure on ``m_pvd`` stops the
pipeline, then ``s_vrd``, and once the record queue is full, the first beats on
``s_pkt`` and so the input of ``kt_top``. Backpressure on ``m_pkt`` stops
``s_pkt`` beat by beat. Nothing is lost, duplicated or reordered by any
pattern of ready signals. As for ``kt_top``, a consumer must never hold
``m_pkt`` waiting for the extended verdict of the frame it is receiving,
because that verdict needs the frame's last beat.

Engine flows
------------

The engine parses each frame with the rules of Packet parsing, under its own
``CTRL.PORT_MODE`` and ``CTRL.KEY_V6``, sampled at the frame's first beat.
A frame is keyed when it is of class keyed or no-L4 under those rules. The key
is the 38-byte key of Key, set and tag. The flow has one candidate set in each
of the table's two sub-tables. Its set index in sub-table 0 is bits 10:0 of the
key's CRC-32, its set index in sub-table 1 is bits 21:11 of the same CRC-32,
and its tag is bits 23:0 of its CRC-32C.

Keep faults follow Errors. A fault at or before the parser forms its record
makes the frame not keyed, and a later one is ignored.

The frame length L is the number of bytes of the frame, 32 per beat before the
last plus the kept lanes of the last beat below its first dropped lane. It
saturates at 16,383, and each saturation increments ``LEN_SAT`` and sets the
length-saturated flag of the extended verdict. L x T uses the saturated value.

The packet's time ``now`` is ``time_ns_i`` in the cycle its first beat is
accepted on ``s_pkt``. ``time_ns_i`` must be monotonic (see Time steps).

Meters and profiles
-------------------

A meter holds one theoretical arrival time (TAT). TATs and ``now`` are kept in
TAT units of 1/64 ns, modulo 2^46, so ``now`` enters as ``(time_ns_i mod 2^40)
* 64``. Every comparison takes the difference of two values modulo 2^46 as a
signed 46-bit number, written ``d(x, y)`` below, which is exact while the two
lie within 2^39 ns of each other. ``max(x, y)`` is ``x`` when ``d(x, y) > 0``
and ``y`` otherwise.

A profile holds a byte time T and a tolerance. T is ``MAN * 2^(EXP - 24)`` ns
per byte, with a 16-bit mantissa and a 5-bit exponent, which spans 100 kb/s
(``MAN`` 40,000 and ``EXP`` 25) to 100 Gb/s (``MAN`` 41,943 and ``EXP`` 5) and
beyond. The tolerance (0 to 2^30 - 1 ns) is the burst tolerance tau of a policer
and the horizon H of a pacer. The increment of a meter for a frame of L bytes
is L x T in TAT units, rounded to the nearest unit with ties up:

``inc = (L * MAN * 2^EXP + 2^17) >> 18``

A profile whose ``16,383 * T + tolerance`` reaches 2^32 ns (exactly,
``16383 * MAN * 2^EXP + TOL * 2^24 >= 2^56``) is refused with PSLVERR, so an
increment of an accepted profile is below 2^38 and every stored TAT stays in
the difference range.

A class-map entry, one for each of the 16 classes of ``kt_top``'s verdict,
selects meter A (a policer) with its profile or none, meter B with its profile
or none, B's role (peak policer or pacer) and whether red packets are marked or
dropped. Two pacers in one class cannot be expressed.

Metering
--------

Each packet is metered once, in packet order, with the class-map entry of its
verdict's class and the profiles sampled when its verdict is accepted. The
state the packet meets is the result of every earlier packet in this order
(serial application), whatever the timing of the pipeline.

A packet whose class selects neither meter is unmetered: it is green with
delay zero and reads or writes no meter state. Every other packet is metered on
a context, which holds a TAT for A and a TAT for B:

* a keyed packet uses its flow's table entry (see Lookup), or its class's
  shared pair when both its candidate sets are full of debt;
* a packet that is not keyed uses its class's shared pair and carries the
  not-keyed and shared flags.

A context that is new (an inserted way, or an invalid shared pair) starts with
both TATs equal to ``now``. The packet is then metered in these steps.

#. A policer X (A, or B as peak policer) conforms when ``d(TAT_X, now) <=
   tau_X * 64``.
#. Colour. With A and B both policers, the packet is red when B does not
   conform, yellow when B conforms and A does not, and green otherwise. With
   one policer it is green when that policer conforms and red otherwise. With
   no policer (B pacing alone) it is green.
#. A red packet of a class that drops red is dropped with cause red, and the
   pacer is not applied.
#. Pacer. When B paces, every packet that is not dropped in step 3 (marked red
   ones too) forms ``R = max(TAT_B, now)``. When ``d(R, now) > H * 64`` the
   packet is dropped with cause pace overflow. Otherwise its pace delay is
   ``d(R, now) >> 6`` ns and ``TAT_B' = R + inc_B``.
#. Policer updates, for a packet that is not dropped. Green sets ``TAT_X' =
   max(TAT_X, now) + inc_X`` for every policer X of the class. Yellow does so
   for B only. Red changes no policer.
#. The context is written back valid. Every TAT that the packet did not change
   is written as ``max(TAT, now)``, which no later packet can tell apart from
   the old value and which keeps stored TATs in the difference range.

A dropped packet updates no meter. Its context is still written back, so a
dropped packet that inserted a flow leaves an entry whose TATs equal ``now``.

Lookup
------

The table has two sub-tables of 2,048 sets of 6 ways. An entry holds a valid
bit, the tag, TAT A and TAT B. A keyed packet of a metered class looks up both
of its candidate sets:

A way is idle when both its TATs are at or below ``now`` (``d(TAT, now) <=
0``), so that it remembers nothing, and busy when it is valid and not idle.

#. A busy way with the packet's tag in either set is a hit, and the packet
   uses it. When both sets hold such a way, the one in sub-table 0 is used.
#. Otherwise the packet is inserted into the candidate set with fewer busy
   ways, or into the set of sub-table 0 when both have as many. A valid way
   with the tag that is idle counts as an idle way, not as a hit. In the
   chosen set the packet takes its own idle way (the one with its tag), or
   else the lowest invalid way, or else the lowest idle way.
#. When all twelve ways are busy, the packet is metered on its class's shared
   pair and carries the shared flag. A flow with debt is therefore never
   evicted.

An inserted way takes the packet's tag and starts new. Because an inserted
way starts with both TATs equal to ``now``, and ``max(TAT, now)`` of an idle
TAT is ``now``, an idle way meets every packet exactly as an empty way does.
Which non-busy way a packet takes therefore never changes an outcome, and an
idle way left with the tag behind a flow that moved is harmless.

A flow holds at most one busy way of its two candidate sets, and any other
valid way with its tag is idle. A tag never holds two ways of one set,
because the packet takes its own idle way first. Keys that share a candidate
set and the tag share the entry held in that set, so keys that collide on
both sets and the tag share one entry, as in ``kt_top``.

The 16 shared pairs, one per class, follow the same serial rule as the table.

Only flows that hold debt keep a way, but a flow near its rate holds debt most
of the time. With 16,384 such flows whose keys spread like random keys, two
choices over 24,576 ways leave essentially none of them on a shared pair. Keys
that agree on bits 21:0 of the CRC-32 share both candidate sets, so a
thirteenth flow in debt among them is metered on its class's shared pair. A
flow that moves from the shared pair to a way starts new there and is not held
behind the backlog it left on the shared pair.

Scrubbing
---------

A scrubber keeps stored TATs from wrapping. It visits the 24,576 (sub-table,
set, way) triples in turn, in the order of ``q = 6 * (2,048 * sub-table + set) +
way`` from 0 to 24,575, so sub-table 0 set 0 ways 0 to 5 come first. Each
visit also looks at shared pair ``q mod 16``. A visited context that is valid,
and whose TATs are both at or below ``t_ref`` minus the largest tolerance of
the 16 profiles, is invalidated and counted in ``SCRUB_INV``. ``t_ref`` is
taken in the cycle the visit issues. It is the first-beat time of the oldest
packet accepted on ``s_pkt`` that has not issued by then, or ``time_ns_i`` of
that cycle when there is none. Every TAT of such a context is at or below
``now`` of every later packet. Such a context is idle for that packet, and an
idle way is neither a hit nor counted as busy, so every hit, busy count, set
choice and shared flag is the same whether or not the context was scrubbed.
A scrub therefore never changes the outcome of any packet. It can change only
which non-busy way of the chosen set a flow takes next.

A scrub visit takes a pipeline slot that no packet is waiting for, and one is
forced after 63 packet slots without one. Every context is therefore visited
at least once every 24,576 x 64 slots of 3 cycles (4,718,592 cycles, 9.8 ms at
480 MHz). The comparisons stay exact under two limits of this specification:

* no packet waits for more than 2^38 ns (about 275 s) between the acceptance of
  its first beat and the start of its metering, whether held by ``m_pvd``,
  ``m_pkt`` or a gap inside a frame;
* ``time_ns_i`` advances by at most 2^32 ns in any 4,718,592 clock cycles.

Time steps
----------

The engine compares ``time_ns_i`` with its value in the previous cycle. A step
backwards, or forwards by more than 2^29 ns, is a time step, because every
stored TAT is then meaningless. A time step is counted in ``TIME_STEPS`` and
handled in three phases, with ``STATUS.STEP_BUSY`` high throughout:

#. ``s_pkt`` accepts no further first beat. A frame already started completes,
   and every packet already accepted is metered as usual.
#. With ``s_vrd`` and ``s_pkt`` not ready, every table entry and shared pair is
   invalidated. The sweep clears one set index in both sub-tables per cycle and
   takes 2,048 cycles.
#. ``s_pkt`` and ``s_vrd`` resume.

The step is detected in the cycle after ``time_ns_i`` jumps, and first beats
are held from the cycle after that. A first beat accepted in the cycle of the
jump or the next has the new time but is metered in phase 1 against the old
table, so its outcome can differ from serial application by whether the
scrubber had visited its context. A time step detected while one is handled
is counted and has no other effect. A step detected during the sweep after
reset is counted, and that sweep stands for its handling, with ``STEP_BUSY``
low. A jump into one of the first three cycles with ``rst_ni`` high is not a
step, because the engine's reset synchronizer and the registered time input
must both have filled.

Extended verdict
----------------

==========  ==============  ====================================================
Bits        Field           Meaning
==========  ==============  ====================================================
63:0        verdict         the packet's verdict from ``kt_top``, unchanged
65:64       colour          0 green, 1 yellow, 2 red
66          drop            the DMA must drop the packet
68:67       cause           0 none, 1 red, 2 pace overflow
69          A applied       the class selects meter A
70          B applied       the class selects meter B
71          pacer           meter B paced this packet's class
72          shared          metered on the class's shared pair
73          not keyed       the engine did not key the frame
74          length sat      the frame length saturated
104:75      delay           pace delay in ns, 0 without a pacer or when dropped
118:105     length          frame length L
127:119     reserved        0
==========  ==============  ====================================================

Bits 69 to 71 copy the class entry (``A_EN``, ``B_EN`` and ``B_EN`` with
``B_PACER``) for every metered packet, dropped or not, and are zero for an
unmetered packet, which is green. The not-keyed flag is set for every frame the
engine did not key, metered or not.

The delay counts from the packet's first-beat time on ``s_pkt``. Order of
release is kept among the packets of one flow that meet the same pacer. Software
must therefore give every class that one flow can reach the same pacer profile,
or none, because a packet of a class without a pacer is not held behind the
flow's paced backlog.

Engine registers
----------------

The engine's APB4 completer has zero wait states and follows the rules of
Registers: word-aligned addresses, writes with all four strobes, a write taking
effect at the clock edge that ends its access phase, reserved bits reading zero.
Software sees the map through ``sw/kt_pol_regs.h``.

========  ==================  ======  ===========  ===================================
Offset    Name                Access  Reset        Description
========  ==================  ======  ===========  ===================================
0x000     ID                  RO      0x4B500101   engine identifier 0x4B50, version
                                                   1.1 in bits 15:8 and 7:0
0x004     CTRL                RW      0x00000000   bit 0 PORT_MODE, bit 1 KEY_V6, as
                                                   in ``kt_top``'s CTRL
0x008     STATUS              RO      see below    status
0x00C     MAX_TOL             RO      0x00000000   largest tolerance of the profiles
0x040     CLASS[0..15]        RW      0x00000000   class-map entry c at 0x040 + 4c
0x080     PROF_T[0..15]       RW      0x00000000   byte time of profile p at 0x080 + 8p
0x084     PROF_TOL[0..15]     RW      0x00000000   tolerance of profile p at 0x084 + 8p
0x100     PKTS_GREEN          RW      0            green packets
0x108     PKTS_YELLOW         RW      0            yellow packets
0x110     PKTS_RED            RW      0            red packets
0x118     BYTES_GREEN         RW      0            frame bytes L of green packets
0x120     BYTES_YELLOW        RW      0            of yellow packets
0x128     BYTES_RED           RW      0            of red packets
0x130     DROP_RED            RW      0            packets dropped as red
0x138     DROP_PACE           RW      0            packets dropped for pace overflow
0x140     SHARED              RW      0            packets metered on a shared pair
0x148     UNMETERED           RW      0            packets of classes without meters
0x150     NOT_KEYED           RW      0            frames the engine did not key
0x158     IN_STALLS           RW      0            cycles with ``s_vrd`` or ``s_pkt``
                                                   valid and not ready after the sweep
0x160     SCRUB_INV           RW      0            contexts invalidated by scrubbing
0x168     TIME_STEPS          RW      0            time steps detected
0x170     LEN_SAT             RW      0            saturated frame lengths
0x178     PVD_OUT             RW      0            extended verdicts sent
========  ==================  ======  ===========  ===================================

The counters from 0x100 are 64 bits wide, wrap, and have their low word at
the offset in the table and their high word at the offset plus 4. They are
read and written through the engine's own high-word latch, by the rules of
Counters. ``PKTS_*``, ``BYTES_*`` and ``PVD_OUT``
count at the transfer on ``m_pvd``, by colour whether dropped or not (an
unmetered packet is green). The other packet counters count when the packet is
metered. ``IN_STALLS`` counts every such cycle once INIT_DONE is high, also
while a time step is handled and while a verdict waits for its frame's last
beat. Byte counters add the saturated length L.

The engine registers its events once more than ``kt_top``, so an event at a
port lands one edge later, with edges numbered as in Counters:

================================  ==================================  ==========
Counters                          Event in cycle t                    Lands at
================================  ==================================  ==========
``PKTS_*``, ``BYTES_*``,          transfer on ``m_pvd``               edge t + 2
``PVD_OUT``
``IN_STALLS``                     a stall cycle of ``s_vrd`` or       edge t + 2
                                  ``s_pkt``
other counters                    metering or a time step, inside     at most
                                  the engine                          t + 4
================================  ==================================  ==========

The rules of Counters then apply to the edge where an increment lands. A
low-word write whose access phase ends at edge w loses a port event of cycle
w - 2 or earlier and counts one of cycle w - 1 or later. A low-word read whose
access phase ends at edge r includes a port event of cycle r - 3 and not one
of cycle r - 2.

=======  ==========  ===============================================
Bits     Field       CLASS[c]
=======  ==========  ===============================================
3:0      A_PROF      profile of meter A
4        A_EN        meter A is applied
8:5      B_PROF      profile of meter B
9        B_EN        meter B is applied
10       B_PACER     1 meter B paces, 0 meter B is a peak policer
11       RED_DROP    1 red packets are dropped, 0 they are marked
=======  ==========  ===============================================

=======  ==========  ===============================================
Bits     Field       PROF_T[p] and PROF_TOL[p]
=======  ==========  ===============================================
15:0     MAN         PROF_T: mantissa of the byte time
20:16    EXP         PROF_T: exponent of the byte time
29:0     TOL         PROF_TOL: tolerance or horizon in ns
=======  ==========  ===============================================

A profile is written through a shadow. A PROF_T write changes only the
profile's shadow byte time. A PROF_TOL write commits the shadow byte time and
the written tolerance together, and both take effect at once, or gets PSLVERR
when the pair is out of range (see Meters and profiles) and changes neither
the profile nor its shadow. Reads return the profile in effect, never the
shadow. A class-map entry or profile that takes effect at the end of an access
phase is used by every packet whose verdict is accepted on ``s_vrd`` after that
edge, and a verdict accepted in the access cycle uses the old value. Writes
never wait.

``MAX_TOL`` follows every profile commit within 16 cycles. A CTRL write applies
to frames whose first beat is accepted on ``s_pkt`` after its access phase.

=======  ============  =====================================================
Bit      Field         STATUS
=======  ============  =====================================================
0        INIT_DONE     the sweep after reset has finished
1        STEP_BUSY     a time step is being handled
=======  ============  =====================================================

An access gets PSLVERR, and changes nothing, at an address outside the map
or not word aligned, on a write to a read-only register or without all
strobes, and on a PROF_TOL write out of range.

Engine requests that meet
-------------------------

==============================================  ===============================
Case                                            Outcome
==============================================  ===============================
class-map or profile write and a verdict        the packet uses the old value
accepted in the same cycle
PROF_T written, packets, then PROF_TOL          packets before the PROF_TOL
                                                write use the old profile
CTRL write and a first beat in the same cycle   the frame uses the old mode
two packets of one flow back to back            the second meets the first's
                                                result
packets of two flows that share one or both     each meets both sets as left
candidate sets, back to back                    by every earlier packet
scrub visit and a packet of the same context    no outcome of this or any
                                                later packet changes
                                                (Scrubbing)
time step with packets queued                   queued packets are metered
                                                before the table is cleared
verdict before its frame's last beat            the verdict waits on ``s_vrd``
counter words and increments                    as in Requests that meet, with
                                                the engine's own latch and its
                                                port events landing at edge
                                                t + 2
==============================================  ===============================

Engine reset
------------

The engine is reset with ``kt_top`` and follows Reset: every queue, counter
and register returns to its reset value, records in flight are lost, and while
``rst_ni`` is low ``s_vrd_tready_o``, ``s_pkt_tready_o``, ``m_pkt_tvalid_o``,
``m_pvd_tvalid_o`` and ``pready_o`` are low. The internal reset is released two
cycles after ``rst_ni`` rises, and an APB access that starts before then is held
with ``pready_o`` low. The engine then invalidates every table entry and shared
pair in 2,048 cycles, with ``s_vrd`` and ``s_pkt`` not ready until
``STATUS.INIT_DONE`` rises.
The APB port works during the sweep. The first beat offered after reset starts
a frame, and the first verdict belongs to it.

Engine performance
------------------

The pipeline starts one packet or scrub visit every three cycles. With a scrub
visit forced after 63 packets, packet capacity is 157.5 Mpps against the 148.8
Mpps of 64-byte frames at 100 Gb/s, so such traffic behind ``kt_top`` is never
stalled, whatever its flows. This relies on the cycles in which verdicts
arrive. A verdict is taken in two of the three cycles of a slot, those in which
``kt_top`` offers it. A verdict offered in the third waits one or two cycles,
which ``IN_STALLS`` counts.

For every packet with ``m_pvd`` ready from its first beat until its extended
verdict leaves, the extended verdict leaves within 16 cycles of the later of
the acceptance of its verdict and the acceptance of its frame's last beat.
