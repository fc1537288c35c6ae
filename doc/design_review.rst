=============
Design review
=============

The plan (Kithairon-MAP architecture) was checked case by case before any RTL
was written, from the Kithairon-MAP requirements and the plan alone. Each
concrete case was worked through the plan cycle by cycle, and only faults that
a case could show were reported. A second reading of the revised plan added the
cases in the second table. Every fault below was fixed in the plan, and the
last column names the test or run that covers it. Test names are those of
``make test-top`` unless another target is given.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 40 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Four flows alternating in one set at one operation per slot. The second
       packet of a flow reads the RAM one cycle before the first one writes
       back, and the in-flight table had already freed that entry, so lookup
       sees stale state, a new flow is inserted twice and a victim is exported
       twice.
     - serious
     - The in-flight table is indexed by age from issue. An entry lives until
       the youngest operation that read the RAM before its writeback has formed
       its export.
     - ``four_flows_one_set``, ``two_flows_alternating``; ``make test-pipe``
       (``gap5_*`` scenarios); ``make model``; ``make formal``
   * - 2
     - A flush or a miss on way 0 in the slot right after a hit on way 0. The
       evicting operation formed its export after the hit's entry had left the
       table, so the export lost the hit's update.
     - serious
     - Same lifetime rule. The victim's newest state is still in the table when
       the export is formed.
     - ``evict_race``; ``make test-pipe`` (``gap1_*`` scenarios)
   * - 3
     - Two exact-phase operations in adjacent slots. An 8-cycle ALU placed a
       feature's three products at cycles 1, 4 and 6, so one multiplier got two
       products in one cycle.
     - serious
     - The three products of an operation fall in three different slot phases,
       the ALU is 12 cycles long, every state recurrence is 3 cycles, and
       writeback is never in phase 0.
     - ``random_new_flows``; the multiplier assertion of the feature ALU;
       ``make test-alu``
   * - 4
     - Flush while one flow runs at line rate. The flush evicts the flow, its
       next packet re-inserts it, and a rule that stays on a set until no way
       qualifies never moves on.
     - serious
     - Every scanner operation visits one (set, way) pair, and a walk covers
       all 8,192 pairs in order without revisiting.
     - ``flush_under_traffic``, ``aging_timeout_zero``,
       ``flush_export_backpressure``
   * - 5
     - Two-beat frames every two cycles, or the packets right after a long
       verdict stall with a full 32-entry record queue. Each queued record adds
       three cycles, so late packets miss the 64-cycle verdict deadline.
     - serious
     - A first beat is admitted only while fewer than four records are queued
       or being built, and the queue is eight deep.
     - ``latency_line_rate``, ``latency_burst``, ``latency_after_stall``
       (``make test-targets``)
   * - 6
     - Switch exponent 8 with lengths uniform on 64 to 98. An integer variance
       cannot fall once below 128 and settles 25 % high. Lengths of 1,000 then
       alternating 1,000 and 1,010 keep it at 0.
     - serious
     - Variances are stored in a floating format with a 6-bit exponent and a
       20-bit mantissa.
     - ``make accuracy``; ``accuracy_flush``
   * - 7
     - A 47-beat packet with a keep fault on beat 20, after its verdict has
       left. A 60-byte frame whose IP header claims 1,500 bytes, whose payload
       window would read bytes that never arrived.
     - moderate
     - Parse errors are judged only on beats up to the record. Later keep
       faults are counted. Valid payload bytes are capped by the bytes
       received.
     - ``parser_late_keep``, ``parser_truncated``, ``parser_short_window``
   * - 8
     - Time scale changed from 0 to 10 with live flows. Stored arrival times
       are in the old unit, every flow's next IAT saturates and aging empties
       the table.
     - moderate
     - A write that changes the time scale is accepted only while the table is
       empty, and gets PSLVERR otherwise.
     - ``regs_tscale``
   * - 9
     - IPv6 payload length of 65,496 or more. The length sample wraps.
     - moderate
     - The sample saturates at 0xFFFF and the event is counted.
     - ``parser_ipv6_jumbo_len``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 40 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 10
     - A variance whose result exponent is taken from the larger operand and
       not renormalized (2,012 held with exponent 20) ranks above a threshold
       of 100,000 in the tree, and small later updates are lost.
     - serious
     - Stored variances are normalized, so the 16-bit code (exponent over
       mantissa) is monotonic in the value.
     - ``make test-alu`` (variance code order); ``tree_variance_order``
   * - 11
     - A UDP packet with 2 payload bytes padded to 60 bytes. Taking the IP
       payload length as the limit counts the UDP header, so 6 padding bytes
       are scored as payload.
     - moderate
     - Valid payload bytes are limited by the L4 payload length (IP length
       minus IP and L4 headers).
     - ``parser_udp_padded``; ``make test-parser``
   * - 12
     - Inter-arrival times repeating 6, 7, 7 with k = 11. With 12 fraction bits
       each rounding step is biased and the mean settles 1.25 % high.
     - serious
     - Means are u16.17, using ten of the entry's reserved bits.
     - ``make accuracy`` (the 6, 7, 7 flow)
   * - 13
     - Time scale written while a packet is in the parser with an empty table.
       The packet later inserts its flow in the old unit.
     - moderate
     - The write is accepted only while no packet is held in the parser,
       record queue or pipeline, and first beats wait during its access
       phase.
     - ``regs_tscale_in_flight``, ``regs_tscale_first_beat``; ``make test-regs``
   * - 14
     - Reset in the middle of a packet with a source that is not reset. The
       rest of the packet is parsed as a new packet.
     - moderate
     - The specification requires the source and the packet sink to be reset
       with the block, and the first beat after reset starts a frame.
     - ``reset_mid_traffic``

Policer and pacing engine
=========================

The engine's plan (Policer and pacing engine architecture) was checked in the
same way, from the Kithairon-MAP requirements, that plan and the classifier's
specification. The findings are E1 to E9. E10 came after release from the
engine's own reading of its specification (S1 below) and changed the table.
Test names are those of ``make test-pol`` unless another target is given.

.. list-table::
   :header-rows: 1
   :widths: 4 40 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Meters keyed by the classifier's flow index and reset on its new-flow
       flag. 16,384 flows at 2 Mb/s miss on every packet in the classifier, so
       every packet resets its meter and passes green against a 1 Mb/s
       policer. The engine held 8,192 flows, not 16K.
     - serious
     - The engine keeps contexts of its own (24,576 ways, see E10), keyed
       by its own hash through the classifier's parser. A miss takes
       only an invalid or idle way, and a flow that finds none is metered on
       its class's shared pair.
     - ``e1_rotation_16k``, ``e1_rotation_20k``, ``e1_thirteen_colliding``,
       ``e1_paced_flow_aged_out``
   * - E2
     - A scrub clamped TATs against the current time while older packets
       waited at issue. After a 20 us ``m_pvd`` stall with 5 us tolerances, a
       packet of a long-idle flow turns red where serial application gives
       green.
     - serious
     - A scrub invalidates only contexts whose TATs are both at or below
       ``t_ref`` minus the largest tolerance, with ``t_ref`` the first-beat
       time of the oldest packet not yet issued.
     - ``e2_stall_with_scrub``; ``make model``
   * - E3
     - A new-flow verdict of a class without profile reset nothing, and the
       flow's next packet inherited the previous flow's pacing backlog.
     - moderate
     - Meters no longer depend on the classifier's new-flow flag, and a way is
       reused only when invalid or idle.
     - ``e3_unmetered_then_pacer`` and the E1 tests
   * - E4
     - L x T formed before issue from the configuration of that cycle, while
       the snapshot was taken at issue, and a profile of two APB words seen
       half written.
     - moderate
     - The class-map entry and profiles are taken once, when the verdict is
       accepted, and carried with the packet. A profile is written through a
       shadow committed by its last word.
     - ``e4_writes_around_acceptance``, ``e4_profile_between_words``;
       ``make test-pol-rate``
   * - E5
     - Marked red packets skipped the pacer and overtook earlier green packets
       of their flow.
     - moderate
     - Every delivered packet, marked red included, goes through the pacer.
     - ``e5_red_through_pacer``
   * - E6
     - Packets that the parser does not key passed green whatever their class.
     - moderate
     - Such packets are metered on their class's shared pair.
     - ``e6_not_keyed``, ``e6_not_keyed_chained``
   * - E7
     - Only class-map writes were checked for two pacers, so a profile write
       could turn a policer into a second pacer.
     - moderate
     - The pacer role belongs to meter B in the class-map entry, and profiles
       carry no mode.
     - ``regs_encodings``; ``make test-pol-regs``
   * - E8
     - A 1 kb/s policer and a 1,000-byte frame push TAT 8 s ahead, which a
       39-bit TAT reads as past.
     - moderate
     - A profile whose largest L x T plus tolerance reaches 2^32 ns is refused
       with PSLVERR, and TATs are 46 bits with a 2^39 ns difference range.
     - ``regs_profile_limits``, ``policer_1m_9000``; ``make test-pol-regs``
   * - E9
     - A forward step of 5 s in ``time_ns_i`` makes idle TATs read as 3.6 s in
       the future.
     - moderate
     - A backward step, or a forward step above 2^29 ns in one cycle, is
       counted and starts an invalidating sweep with the inputs held.
     - ``e9_time_steps``
   * - E10
     - 16,384 flows that all hold debt (backlogged pacers) hashed into 4,096
       sets of four ways, as many contexts as flows. About a fifth find their
       set full and are metered together on their class's shared pair, so
       their pacing and policing are wrong.
     - serious
     - Two-choice hashing over two sub-tables of 2,048 sets x 6 ways (24,576
       contexts on 36 macros). Both candidate sets are read in one slot, and
       a miss inserts into the set with fewer busy ways. The bypass and the
       scrubber cover both sub-tables.
     - ``rotation_16384``, ``rotation_20000``, ``one_shared_set``,
       ``sub1_insert_then_hit``, ``scrub_behind_insert``,
       ``twelve_busy_ways`` (``make test-pol-pipe``); behind ``kt_top``,
       ``e10_backlogged_16k`` and ``make pol-targets`` (shared fraction),
       ``one_set_shared_back_to_back``, ``sub_table_one_hit`` and
       ``twelve_ways_debt``; ``spec_scrub_race_aimed`` and
       ``scrub_race_chained`` in both sub-tables;
       ``make model``; ``make formal``

A reading of the engine's specification, written from the plan, found seven
more cases (S1 to S7). S8 was added with the two-choice table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - 16,384 flows that all hold debt, hashed into 4,096 sets of four ways.
       About a fifth find their set full and are metered together on their
       class's shared pair.
     - serious
     - Fixed by the two-choice table of E10. At 16,384 flows in debt with
       random keys the pipe bench puts no packet on a shared pair, against
       the target of fewer than 0.1 %.
     - ``rotation_16384`` (``make test-pol-pipe``), ``e1_rotation_16k``
       and ``make pol-targets`` (shared fraction against the model)
   * - S2
     - ``m_pvd`` held for 10 us. A receiver that counts the pace delay from
       the verdict's arrival releases a later packet of the flow first.
     - moderate
     - The specification states that the delay counts from the packet's
       first-beat time.
     - none, a rule for the receiver
   * - S3
     - A flow whose large packets fall in a pacing class and small ones in a
       class without a pacer. A small packet leaves ahead of the paced
       backlog.
     - moderate
     - Software must give every class that one flow can reach the same pacer
       profile or none. The specification says so.
     - none, a rule for software
   * - S4
     - A flow moves from its class's shared pair to a way that went idle, and
       its next packet starts new, ahead of the backlog it left.
     - moderate
     - Not fixed, and the specification states the limit. With two choices a
       flow reaches a shared pair only when all twelve ways of its two sets
       hold debt, which 16,384 flows in debt whose keys spread like random
       keys do not cause.
     - ``twelve_busy_ways`` (``make test-pol-pipe``, flows moving between
       ways and the shared pair against the reference)
   * - S5
     - ``m_pkt`` held for 600 s in the middle of a frame. ``t_ref`` stays at
       its first beat, nothing is scrubbed, and TAT differences wrap.
     - moderate
     - The specification limits any wait between first-beat acceptance and
       metering to 2^38 ns, and the advance of ``time_ns_i``.
     - none, a limit of the specification
   * - S6
     - A first beat accepted in the very cycle of a backward time step is
       metered before the sweep, against contexts that a scrub may or may not
       have cleared.
     - minor
     - The specification leaves that packet's outcome open. The step
       detector registers the time input for timing, so this holds for the
       cycle of the step and the next.
     - ``e9_time_steps``
   * - S7
     - ``t_ref`` sampled a cycle after the scrub visit issues lets a later
       packet's time invalidate a context that an earlier packet still meets.
     - minor
     - ``t_ref`` is taken in the cycle the visit issues.
     - ``e2_stall_with_scrub``; ``make model``
   * - S8
     - Found while the two-choice table was designed. A flow whose way in
       sub-table 0 went idle and was scrubbed. Without the scrub its next
       packet hits that way. After it the packet misses and is inserted into
       sub-table 1 when that set has fewer busy ways. A later flow whose sets
       are the same sub-table 0 set and a full sub-table 1 set then finds a
       free way in one case and its class's shared pair in the other, so a
       scrub can change a later packet's shared flag and metering. Keys that
       share a set and the tag see it at once, because an idle way with the
       tag in sub-table 0 hid the debt of their way in sub-table 1.
     - moderate
     - Fixed. A hit is a busy way with the tag. An idle way with the tag
       counts as an idle way, and the packet is inserted by the rule of
       Lookup, into its own idle way when that lies in the chosen set, so a
       tag still holds one way per set. An idle way meets every packet as an
       empty way does, so a scrubbed idle way changes no hit, busy count,
       set choice or outcome. A flow holds at most one busy way of its two
       sets, and any other way with its tag is idle.
     - ``scrub_idle_tag_twin`` and ``scrub_free_placement``
       (``make test-pol-pipe``, against a reference that never scrubs);
       ``scrub_idle_flow_choice`` and the other chained scrub tests, with a
       model that never scrubs; the idle-tag case of ``make test-kp-model``;
       ``step_choice`` and ``step_set0`` to 3 of ``make formal-scrub``;
       ``unscrubbed_outcome`` (``make test-formal-sva``);
       ``FAULT_IDLE_HIT`` and ``pol_sets`` (``make model``)

A review of the engine's RTL against its specification, before release, and
a set of top-level tests written from the specification alone, without the
RTL or the reference model, found the cases below. Each has a directed test
that failed before the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A scrub visit that clears a way and its shared pair adds 3 to
       ``SCRUB_INV``, and one that clears the shared pair alone adds 2. The
       pipe flags the two contexts in one bit each, and the register file
       added the field as a number.
     - minor
     - The register file adds the two flags.
     - ``scrub_inv_counts_contexts``, ``spec_scrub_count_pairs``;
       ``make test-pol-regs`` (scrub invalidation flags)
   * - R2
     - Saturated frames while ``m_pvd`` is held. ``LEN_SAT`` counted each
       frame when its record formed in the join, so a read showed frames
       that were not yet metered (24 with 16 metered), against the rule that
       packet counters other than those of the transfer count at metering.
     - minor
     - The pipe raises the event at metering, beside ``NOT_KEYED``, and the
       join no longer drives it.
     - ``len_sat_counts_at_metering``; ``make test-pol-pipe`` (``len_sat``
       events against the reference)
   * - R3
     - ``STATUS`` lags the readies by a cycle. ``s_pkt`` takes its first beat
       in the cycle in which ``STATUS`` still reads ``INIT_DONE`` low, and
       after a time step a first beat is held in a cycle in which
       ``STEP_BUSY`` still reads low. The register file registered both
       status inputs.
     - minor
     - ``STATUS`` reads both bits straight from the pipe's registers.
     - ``spec_ready_after_sweep``, ``spec_step_timing``

Prefix and range ACL
====================

The ACL's plan (Prefix and range ACL architecture) was checked in the same
way, from the Kithairon-MAP requirements, that plan and the Kithairon-MAP
architecture. The findings are A1 to A8. Test names are those of the ACL's
top-level tests (``make test-acl``) unless another target is given.

.. list-table::
   :header-rows: 1
   :widths: 4 40 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A firewall set on one tree with three rules per leaf: 300 rules that
       deny source hosts B_i/32 and 300 that permit destination S_j, TCP, port
       P_j. Every leaf that holds (B_i, S_j:P_j) needs both rules, so each
       blocked host must be pinned by a full 32-bit path or split into about
       150 leaves. That takes about 17,600 node rows over levels 2 to 7, more
       than the memories hold.
     - serious
     - Up to two trees compiled from one list share the level memories, each
       level read in two phases of the slot and written in the third. A
       committed quota q0 + q1 <= 3 splits the three rule reads of a slot.
       Rule rows carry a 16-bit priority and the lowest matching value wins.
       The rule memory grows to 11 macros.
     - ``make acl-fit`` on every generated kind, this firewall set among
       them, with node use per level; ``acl_two_trees``, ``acl_firewall``
   * - A2
     - List [deny tcp dport 22; permit ipv6 any]. An IPv6 TCP SYN to port 22
       behind an 8-byte destination-options or fragment header keys as no-L4
       with protocol 60 or 44 and is permitted. No rule can name an unknown
       L4 header, and three VLAN tags turn an IP frame into a non-IP one.
     - serious
     - The ACL's parser instance walks IPv6 hop-by-hop, routing, fragment and
       destination-options headers up to 56 bytes and keys the final next
       header. Rules match an L4 state (present, absent, unknown), and IP
       frames the parser cannot key take a separate UNPARSED action.
     - ``acl_ext_headers`` (each header, chains at and past 56 bytes),
       ``acl_fragments`` (first and non-first, both versions),
       ``acl_vlan_tags`` (up to three tags), ``acl_l4_states``;
       ``make acl-pcap`` (keys against tshark)
   * - A3
     - Two VLAN tags, 40 bytes of IPv4 options, 40 bytes of TCP options,
       three keys queued and a forced write slot. The key leaves the parser
       with its payload window, and the stages add up to 49 to 52 cycles
       against the plan's 48, which had no budget.
     - serious
     - The target is 64 cycles from the first beat, and the specification
       gives the budget stage by stage.
     - ``make acl-targets`` (``acl_latency_deepest``: deepest header stacks
       of both versions, keys queued, forced write slots)
   * - A4
     - Old list [deny 10/8] with MISS permit, new list [permit 10.1/16] with
       MISS deny. Writing MISS before the commit, which can wait about 200
       cycles on a rule row, denies old-generation packets from 192.168/16.
       Writing it after lets new-generation packets through. The defaults
       were plain registers.
     - serious
     - Both roots, the quota and the MISS, NON_IP and UNPARSED actions are
       shadowed, committed together and taken with the generation at issue.
     - ``acl_default_commit`` (default change committed between back-to-back
       packets), ``acl_commit_pending_rule`` (the same while a rule row is
       pending), each verdict against the list of its generation
   * - A5
     - Reset while a rule row is pending, or between the words of a row. The
       row is lost or half reset, nothing tells software, and its next commit
       points the tree at a stale slot or at an all-zero rule that matches
       everything.
     - serious
     - STATUS.PROGRAMMED reads 0 from reset until the first commit, verdicts
       carry an UNPROGRAMMED flag until then, the specification names the
       reset values, and the driver writes a full program when PROGRAMMED is
       0.
     - ``acl_reset_mid_update`` (reset between words and with a row pending,
       under traffic, then the driver's recovery, verdicts against the linear
       search); ``acl_unprogrammed``; ``make test-acl-driver``
       (``recovery``: resets at every stage of an update)
   * - A6
     - The address cycle held a key-store select, a 19:1 chunk multiplexer,
       a shift, a mask and an 11-bit add after a RAM read, close to two add
       stages at the slow corner.
     - moderate
     - Child blocks are aligned to their size, so the next address is the
       base OR the chunk bits, and a misaligned base is refused.
     - ``make synth`` (slack of ``kt_acl_top`` before any repair)
   * - A7
     - Path copies into contiguous blocks fragment the free half of a level,
       so a full rebuild can find no free run of 2^w rows.
     - moderate
     - The driver allocates size-aligned blocks with a buddy allocator per
       level.
     - ``make test-acl-driver`` (``update_sequence``: long insert and
       delete sequences, then a full rebuild, fit reported)
   * - A8
     - A path that reaches a row never written decodes fields that the write
       checks never saw (chunk 25, width 14).
     - moderate
     - A node with an illegal field, or a leaf above its tree's quota, ends
       the walk as an empty leaf, with an error flag in the verdict and a
       counter.
     - ``acl_illegal_nodes`` (illegal nodes and leaves over quota placed in
       memory by backdoor)

Register files and counters
===========================

The change that moved both register files onto the shared APB completer, with
64-bit counters read and written through a latch, was checked in the same way
on the cases below, from the Kithairon-MAP requirements and the change's
specification (the registers, requests that meet and reset of both blocks, and
the completer's notes). Test names are those of ``make test-top`` unless
another target is given.

.. list-table::
   :header-rows: 1
   :widths: 4 40 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Software clears ``PVD_OUT`` (high word 0, then low word 0), and an
       extended verdict leaves on ``m_pvd`` two cycles before the edge that
       ends the low-word write. The engine's increments land three cycles
       after their event, so the count reads 1 after the clear. The
       specification states the outcome only for an increment in the cycle
       of the write and places the increment anywhere up to four cycles
       after its event, so a testbench cannot tell whether 0 or 1 is right.
       The same holds for every counter of both blocks, presets included.
     - minor
     - The specification numbers edges so that cycle t ends at edge t and
       gives each block's delay from a port event to its increment, edge
       t + 1 in ``kt_top`` and t + 2 in the engine. A low-word write ending
       at edge w loses every increment that lands at or before w, with the
       carry it left pending, and later increments add to the written value.
       The RTL already behaved so and is unchanged.
     - ``counter_clear_near_event`` in ``make test-top`` (``VERDICTS`` and
       ``RX_PKTS``) and
       ``make test-pol`` (``PVD_OUT``), a clear with one event at each
       offset from five cycles before to one cycle after the write's edge,
       and a low-word preset of 0xFFFFFFFF with the increment landing at
       that edge and at the next
   * - C2
     - A driver written for release 1.0 checks that ID reads 0x4B540100 and
       then reads ``RX_PORT0`` at 0x104 and ``EXPORTS`` at 0x148. It gets
       the latch and the low word of ``LATE_KEEP``, without PSLVERR. Every
       counter but the first has moved in both blocks, yet both ID registers
       still read the released versions, so software cannot tell the two
       maps apart.
     - moderate
     - Open. Both ID registers still read 0x4B540100 and 0x4B500101, and
       the finding stands among the project's known issues.
     - none yet

The other cases we worked follow the specification, and software can live
with them:

* a counter pair with another register access, or a low-word write of another
  counter, between its two reads
* two increments in consecutive cycles across a carry, and a low-word read in
  the cycle of either
* a high-word or low-word write in the cycle of an increment or of a pending
  carry, and a preset of both words
* a reset between the two reads of a pair, after which the high word reads 0,
  and a counter access in the first cycle after reset
* the largest increment, 16,383 bytes per transfer on ``m_pvd``, which
  carries into a high word at most once in about 262,000 cycles
* the counter words at 0x100 to 0x197 and 0x100 to 0x17F, each in a
  naturally aligned window of the 12-bit address space, with 0x198 to 0x1FF
  holes of ``kt_top``'s map
* a held counter access, which neither block asks for, so only the
  completer's own testbench reaches it

Faults found after layout
=========================

These faults came to light after the blocks had been laid out. Each case
below has a test or a run that failed, or could not be made,
before the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 9 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C3
     - After reset, an APB read of STATUS with PSTRB 0 and PWDATA 0x12345678
       in the setup phase and 0x9ABCDEF0 in the access phase. APB4 leaves
       PWDATA free on reads, but the completer's assertion held PWDATA and
       PSTRB stable in every access phase and stopped the simulation,
       although the read data was right.
     - moderate
     - The stability checks of PWDATA and PSTRB apply to writes only.
     - ``apb_read_data_free`` in ``make test-top`` and ``make test-pol``,
       ``acl_apb_read_data_free`` in ``make test-acl``, the read step of
       ``make test-apb``, and every read run by the testbenches' APB
       masters, whose PWDATA changes in each access and wait cycle
   * - T1
     - A CTRL write held over reset completes in the first cycle after the
       internal reset is released. The constraints cut recovery and removal
       at every asynchronous pin, so the net from the synchronizer to the
       3,602 reset pins of ``kt_top`` (4,243 in the engine, 2,494 in the
       ACL) was timed at no corner, and a late release could lose the write
       or leave the flop metastable.
     - serious
     - The constraints time recovery and removal everywhere. The layout cuts
       them only from the floorplan through placement.
       ``make synth`` times every reset pin of each block after placement
       and the clock tree, at both corners.
     - ``make synth`` (reset release of each block, failing on a negative
       or missing slack or an untimed reset pin) and ``make pnr``
   * - T2
     - ``kt_pol_table`` laid out alone. Its macro address was chosen between
       the write set and the read set by ``wr_i`` and its complement, so the
       routed select could pulse an address bit that both sets hold while
       the strobes changed, which the RTL's select cannot. The equivalence
       check of the routed unit ended without an answer and ``make pnr``
       failed.
     - minor
     - Each set is gated by its own strobe and the two are ORed, so no
       strobe reaches the address on paths of both senses. An idle
       sub-table sees address 0.
     - ``make pnr`` (``kt_pol_table`` equal), ``make test-pol-pipe``,
       ``make test-pol`` and the engine's pipe proof in ``make formal``
   * - T3
     - ``make pnr`` passed layouts that it had not checked in full. The
       ACL's five units and the reset synchronizer were not laid out. A
       unit passed whose final constraints held a false path or a case
       analysis, whose clock was not the propagated 2083 ps ``clk_i``,
       whose port lacked a minimum or maximum delay, whose reset pins went
       untimed, whose routed metal left a net open, or whose violation was
       smaller than the printed digits. A slack printed as -0.000, a
       command after a semicolon or in brackets of the final constraints,
       and a unit whose flops showed no reset pin also passed.
     - serious
     - Every unit of the three blocks is laid out, the synchronizer on a
       fixed core. The layout check reports the clocks, the constraint gaps,
       the timed reset pins and the router's wiring check, refuses a
       violated endpoint whose slack prints as zero, and the summary fails
       on any of them, on a slack with a minus sign, on any command in the
       final SDC other than the clock, the port delays and the fan-out limit
       (object queries in brackets aside), on flops without any reset pin,
       on an unknown or repeated report line, and on a unit of a block that
       the run left out.
     - ``make pnr`` on all 21 units. Each new check failed in a one-off
       run on a copy of one unit's reports or constraints with the fault
       planted. No target repeats these runs, because the scripts have no
       tests of their own
