The engine is built from six units under ``kt_pol_top``, with its types in
``kt_pol_pkg``. The units meet at the interfaces below, and every handshake is
valid and ready or a single-cycle strobe. The slot grid, the table and the
bypass follow the update pipeline of ``kt_top``.

Units
-----

===============  ==============================================================
Unit             Job
===============  ==============================================================
kt_pol_join      packet pass-through through ``kt_rx_parser`` (key, two sets, tag),
                 first-beat time, frame length, the 32-entry record queue,
                 first-beat hold
kt_pol_rate      verdict acceptance, class-map and profile snapshot, L x T on
                 one 16x16 multiplier
kt_pol_pipe      issue on the 3-cycle grid, lookup, bypass, metering, shared
                 pairs, scrubber, reset sweep, time steps, with
                 ``kt_pol_choose`` (hit, busy counts, set and way choice at c3)
                 and ``kt_pol_meter`` (colour, drop, delay and new TATs at c4)
kt_pol_table     2 sub-tables of 2,048 sets x 6 ways on 36 macros of 2,048 x 39
                 through ``kt_ram_sp``, one macro per column of a way
kt_pol_out       extended-verdict queue with issue credits
kt_pol_regs      register map on ``kt_apb_completer``, class map, profiles,
                 counter events, status
===============  ==============================================================

Join to rate and pipe
---------------------

==================  =====  ==========  ==============================================
Signal              Dir    Type        Meaning
==================  =====  ==========  ==============================================
rec_valid_o         out    logic       a record is at the head of the queue
rec_o               out    kp_rec_t    the head record
rec_pop_i           in     logic       the rate unit takes the head record
oldest_valid_o      out    logic       a frame is accepted and its record not popped
oldest_now_o        out    TAT         first-beat time of the oldest such frame
empty_o             out    logic       no frame in progress and no record queued
hold_first_i        in     logic       accept no further first beat on ``s_pkt``
cfg_i               in     kp_cfg_t    key and port mode
==================  =====  ==========  ==============================================

Rate to pipe
------------

==================  =====  ==========  ==============================================
Signal              Dir    Type        Meaning
==================  =====  ==========  ==============================================
op_valid_o          out    logic       an op waits at issue
op_o                out    kp_op_t     the op, with its snapshot and increments
op_ready_i          in     logic       the pipe issues the op this cycle
held_valid_o        out    logic       an op is in the rate unit or at issue
held_now_o          out    TAT         its first-beat time
hold_i              in     logic       accept no verdict (sweep)
class_map_i         in     16 entries  from the registers
profiles_i          in     16 entries  from the registers, committed values
==================  =====  ==========  ==============================================

The rate unit pops a record in the cycle it accepts the record's verdict.
``s_vrd_tready_o`` is ``rec_valid && room && !hold``, never a function of
``s_vrd_tvalid_i``.

Pipe, table and output
----------------------

The pipe reads the six ways of both candidate sets in phase 0 of a slot, one
set in each sub-table and so on different macros, and writes back one way in
phase 2, never in phase 0. A scrub visit reads only its own sub-table. The
table gives the words one cycle after the read. The output queue grants a credit per packet op at issue and takes the
result later. ``credit_o`` is high while a free entry is not reserved.

The pipe also takes ``oldest_*`` and ``held_*`` to form ``t_ref``, the largest
tolerance from the registers, ``empty_o`` of the join for the time-step drain,
and drives ``hold_first_i`` of the join and ``hold_i`` of the rate unit.

The pipe runs one op per slot on the timeline below, counted from the issue
cycle c0.

=====  =====  ==================================================================
Cycle  Phase  Step
=====  =====  ==================================================================
c0     0      a packet op with a credit, or a scrub visit, issues and reads its
              candidate sets
c1     1      valid bit and tag of the twelve ways, from the RAM or from the
              op one slot older when that op writes the way, the way with the
              tag in each set, and the shared pair
c2     2      TATs of the two tag ways and the pair, from the older op's result
              when bypassed, then ``d(TAT, now)`` for all three, and
              ``d(TAT, now) > 0`` for each TAT of the twelve ways
c3     0      tolerance compares and ``TAT + inc``, busy counts, hit (a tag way
              that is busy), set and way choice, or the scrub decision
c4     1      colour, drop, delay and new TATs, shared pair written
c5     2      way written back, result pushed to the output queue
=====  =====  ==================================================================

Only the op one slot older can still have a write outstanding when an op reads
its sets, so the bypass is one slot deep. It is compared per sub-table, so an
op that shares only one candidate set with the older op still sees its write.
One flow's TATs go round difference, compare and update in three cycles.

The twelve-way search is spread over three cycles to keep it off that loop.
The tag compare sits behind the macro's read delay at c1. A tag holds at most
one way of a set, so each set gives at most one tag way. Whether a tag way is
busy, and so a hit, is known only from the ``d(TAT, now) > 0`` bits at the end
of c2, so the tag ways of both sets carry their TATs and differences to c3,
where the hit picks one of them after the compares. At c2, ``d(TAT, now) > 0``
of each way is the sign of the difference, formed from two half-width
compares because ``now_q`` drives 26 of them, with the zero test on the
operands beside it. A tag way takes its busy bits from its own way's compares
at c3 rather than from compares of its own. The busy counts of six bits, their
compare, the hit and the way choice start from registers at c3. An inserted
way starts new, so only the two tag ways and the shared pair carry TATs past
c2, and their ``TAT + inc`` is added at c3.

The reset and time-step sweeps write the six ways of one set index in both
sub-tables per cycle, 2,048 cycles in all. The scrubber keeps its position as a
sub-table, set and way, and its shared pair as a count of visits modulo 16.

Events
------

Every unit drives its own fields of ``kp_evt_t`` and leaves the rest zero, and
the top ORs them into the registers' counter inputs.
