# Kithairon-MAP

Kithairon-MAP is an inline flow-anomaly classifier for the receive path of a
100 GbE SmartNIC port. Every packet passes through unchanged. For every packet
the block parses the headers, updates Welford statistics of its flow in an
8,192-flow table, estimates the entropy of the first payload bits, and
classifies it with a decision tree that software loads over APB. One 64-bit
verdict per packet leaves in arrival order, and flows that leave the table are
exported with their statistics.

This is release 1.1. It holds the classifier `kt_top`, whose RTL is that of
release 1.0 apart from the entropy unit's mode decode, and its companion
block, the policer and pacing engine `kt_pol_top`, which sits behind `kt_top`
and acts on its verdicts at 16,384 flows. Release 1.1 is the first release
of the engine.

```
 s_axis ─► kt_rx_parser ──────────────────────────────────────► m_pkt ──► s_pkt ─► kt_pol_join ──► m_pkt
               │ packet record                                                        │ records, 32 deep
               ▼                                                                      ▼
          kt_meta_fifo (8)                                            m_vrd ──► s_vrd ─► kt_pol_rate
               │ one operation per 3-cycle slot                                       │ class map and profile
               ▼                                                                      ▼ snapshot, L x T
          kt_update_pipe ◄──► kt_flow_table (4 ways x 2,048 sets)                kt_pol_pipe ◄──► kt_pol_table
            │    ▲    ▲                                                           │  (2 x 2,048 sets x 6 ways)
            │    │    └── kt_flow_scanner (reset sweep, aging, flush)             │  scrubber, shared pairs
            │    └─────── kt_feature_alu + kt_recip (two 16x16 kt_mul)            ▼
            │ kt_entropy (approximate entropy, started at issue)              kt_pol_out ──► m_pvd (128 bits)
            ▼                                                                 kt_pol_regs (APB4)
          kt_tree (8 level stages, 2 program banks)
            ▼
          kt_verdict ──► m_vrd (64 bits)        kt_export ──► m_exp (256 bits)
          kt_regs (APB4): configuration, tree programs, commands, counters, status
                                     kt_top                                               kt_pol_top
```

## Features

Classifier (`kt_top`, release 1.0):

- 256-bit AXI4-Stream input with TKEEP, TREADY and a 2-bit port number in
  TUSER, for 1x100G or 4x25G port mode. Backpressure on any output stalls the
  input at a frame boundary without losing a record.
- Ethernet with up to two VLAN tags, IPv4 with options and fragments, IPv6
  without extension headers, TCP and UDP. IPv4 or IPv6 keys at run time.
- CRC-32 set index and CRC-32C tag into a 4-way set-associative table of 8,192
  flows. Idle-first eviction, background aging and a flush command.
- One operation per 3 cycles (160 Mops/s at 480 MHz) with an age-indexed
  in-flight window, set bypass and state forwarding, so back-to-back packets of
  one flow or one set see the latest state.
- Running mean and bounded variance of packet length and inter-arrival time,
  exact Welford up to 2^k packets (k from 8 to 12), exponential after that,
  with dithered rounding so that long flows do not drift. Means are u16.17 and
  variances a normalized 26-bit floating format.
- Approximate payload entropy over m = 64, 128 or 256 bits with derivative
  count n from 4 to 8, after the reference paper on low-entropy detection in
  TRNG architectures (section Low entropy detector, power weighting).
- A 255-node decision tree in two banks that switch at a packet boundary.
- TSCALE is decided from registered state only. First beats wait during the
  access phase of a TSCALE write, so no APB response depends on the receive
  stream.
- Register header for software: `sw/kt_map_regs.h`. The ID register reads
  0x4B540100 (version 1.0).

Policer and pacing engine (`kt_pol_top`, first released in 1.1):

- 24,576 flow contexts of its own (two sub-tables of 2,048 sets x 6 ways on
  36 macros of 2,048 x 39, two-choice insertion), keyed through an instance
  of the classifier's parser with the engine's own key and port modes, so a
  flow keeps its meter debt when `kt_top` forgets it, and 16,384 flows in
  debt each keep a context of their own.
- Per class of the verdict: a GCRA policer (meter A), a peak policer or a
  pacer (meter B), two-rate three-colour marking, red marked or dropped, pace
  delay and pace-overflow drop for every delivered packet. 16 profiles written
  through a shadow, 100 kb/s to 100 Gb/s, tolerance and horizon up to 2^30 ns.
- One op per 3-cycle slot with a one-slot set bypass, 16 shared meter pairs
  for full sets and packets it does not key, a scrubber that never changes an
  outcome, and an invalidating sweep after a step of the NIC time.
- One 128-bit extended verdict per packet, in order, within 16 cycles of its
  verdict. Register header: `sw/kt_pol_regs.h`. The ID register reads
  0x4B500101 (version 1.1).

Both blocks share one APB completer. Their counters are 64 bits wide, read
low word first through a latch, and writable for presets.

The interface specification of both blocks is `doc/interface.rst` (the
engine's part is `doc/policer.rst`). The microarchitecture, verification plan,
design review, model and formal notes are in `doc/`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `rtl/kt_top.f` and `rtl/kt_pol_top.f`, the entropy table generator in `rtl/gen/` |
| `dv/` | reference model (`dv/model`), top-level harnesses (`dv/top`, `dv/pol`), unit testbenches, test inputs (`dv/tests/cases`), mutants |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of both update pipelines and of the ACL commit protocol |
| `doc/` | specification and engineering notes (reStructuredText) |
| `syn/` | constraints and layout flow settings |
| `sw/` | register headers |
| `tools/` | tool commands and versions (see `tools/README.rst`) |

## Building and testing

The test command, run by CI:

```
make ci
```

It runs `make lint` (Verible formatting, then Verilator `-Wall` and slang on
the four shipped builds, each block with its RAM on flops and on macros, and
on the parser's full-key build for the ACL),
`make test` (unit testbenches, the model self-tests and the top-level tests of
both blocks on the team simulator, with assertions on), `make elab` (both
blocks and the parser's full-key build read as synthesis reads them, refusing
latches, loops and undriven or multiply driven nets), `make coverage` (line,
branch and cover-point coverage with Verilator), `make formal` (SymbiYosys proofs of both update pipelines)
and `make mutants` (60 deliberate one-line faults, 30 in each block).
`make formal` also proves the engine's scrubbing rule on the metering rules
alone. The
top-level tests install scapy into a virtual environment under the build
folder.

Other targets, outside CI: `make test-targets` and `make pol-targets`
(throughput and latency figures), `make accuracy` (statistics error),
`make entropy-error`, `make pol-rate-accuracy` (conforming rate against a
floating-point GCRA), `make test-pcap` (tshark and NumPy cross-checks;
`.ci/run` installs tshark), `make model` (Murphi), `make synth`, `make pnr`,
`make gate-test` and `make gate-reset-x`. The tool behind each step is named
in `tools/README.rst`.

## Measured results: classifier, release 1.0

Each figure names the make target that measured it. Targets are those of the
requirements. Every figure was measured on the released RTL, apart from a
later change in the entropy unit, whose modes are now decoded a stage
earlier. On that RTL we measured again the figures of `make synth`,
`make test-targets`, `make entropy-error`, `make coverage`, `make gate-test`
and `make gate-reset-x`, and those of `make pnr` for the entropy unit alone.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Input stalls at 148.8 Mpps of 64-byte frames: one flow, four flows in one set, random flows | 0 | 0, 0, 0 cycles | `make test-targets` |
| Verdict latency from first beat, outputs ready, line rate | 64 cycles | 34 cycles max | `make test-targets` |
| Verdict latency, bursts above line rate | 64 cycles | 37 cycles max | `make test-targets` |
| Verdict latency right after a 3,000-cycle m_vrd stall | 64 cycles | 39 cycles max | `make test-targets` |
| Operation capacity, back-to-back frames | 160 Mops/s | 160 Mpps | `make test-targets` |
| Packet capacity during a flush under overload | above 148.8 Mpps | 157.5 Mpps | `make test-targets` |
| Mean and variance error against double precision, 4,096-packet flows, k = 8, 10, 11, 12 | 0.5 % | 0.042 % worst (8.3 % of the bound) | `make accuracy` |
| The same over 65,536-packet flows, k = 8 and 12, sub-unit IAT means and the 6, 7, 7 flow among them | 0.5 % | 0.38 % worst (76.4 % of the bound, k = 12) | `make accuracy` |
| Exported statistics against NumPy over the pcap | 0.5 % | 0.0075 % worst, 18 flows | `make test-pcap` |
| Parsed 5-tuples against tshark | equal | 5,874 keyed frames, 0 mismatches | `make test-pcap` |
| Entropy estimate against the floating-point formula | 2^-8 | 0.0015576 bound by analysis, 94 x 2^-16 worst seen | `make entropy-error` |
| Multipliers | 2 | 2 instances of `kt_mul` (16x16, in kt_feature_alu) | `make synth` |
| Flow state | 192 bits | 192 bits per entry, 20 macros of 2048x39 | `make synth` |
| Setup slack at 480 MHz, slow corner, before repair | 0 ps or more | -153.3 ps (missed, see Known issues) | `make synth` |
| Setup slack at 480 MHz, slow corner, layout estimate | 0 ps or more | +2 ps | `make synth` |
| RTL line and branch coverage | 90 % | 99.8 % of lines, 99.7 % of branches, every cover point hit | `make coverage` |
| Mutants killed | 30 of 30 | 30 of 30 | `make mutants` |
| Ordering, ownership, forwarding, nothing lost, progress of the update pipeline at 4 sets x 2 ways | proved | proved unbounded by k-induction | `make formal` |
| Update pipeline model: serial state, one way per flow, order, progress | no error | no error in both configurations, 1.24 million states | `make model` |
| Layout of each unit: routed, router DRC, setup and hold slack at WC and BC | routed, 0, 0 ps or more | all 9 units routed, 0 DRC, worst setup +156.1 ps (WC, kt_tree), worst hold +20.0 ps (BC, kt_tree) | `make pnr` |
| Routed unit netlists equal to RTL, X taken as free | equal | 9 of 9 equal | `make pnr` |
| Synthesized netlist, top-level test | pass | `one_flow` passes against the model | `make gate-test` |
| Netlist from X: control outputs known in and after reset | known | known from the first cycle, ready and valid low in reset | `make gate-reset-x` |

Synthesis at the ASAP7 slow corner (`make synth`) gives 84,701 um2 in all,
of which 67,077 um2 are the 20 flow-table macros, and 26,390 flops in
123,644 cells.

## Measured results: policer and pacing engine, release 1.1

Every figure was measured on the released RTL.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Stall cycles on s_vrd and s_pkt behind kt_top at 148.8 Mpps, both meters active: one flow, four flows alternating in one set, random flows, 16,384 flows in rotation | 0 | 0, 0, 0, 0 | `make pol-targets` |
| Extended verdict after the later of its verdict's acceptance and its frame's last beat, m_pvd ready | 16 cycles | 11 cycles max (12 in `spec_pvd_latency`, `make test-pol`) | `make pol-targets` |
| Long-run conforming rate against the configured rate, policer and pacer, 1 Mb/s to 100 Gb/s, 64 to 9,000 bytes (model against a floating-point GCRA, 56 points) | 0.5 % | 0.0975 % worst (100 Gb/s, 64 bytes) | `make pol-rate-accuracy` |
| The same, RTL against the floating-point GCRA (6 points) | 0.5 % | 0.000 %, the same packets conform | `make pol-rate-accuracy` |
| Multipliers | 1 | 1 instance of `kt_mul` (15x16, in kt_pol_rate) | `make synth` |
| Macros | 36 of 2048x39 | 36 | `make synth` |
| Setup slack at 480 MHz, slow corner, before repair and layout estimate | 0 ps or more | -39.5 ps and +73 ps (see Known issues) | `make synth` |
| RTL line and branch coverage of each engine file | 90 % | 100 % of lines and branches of every file, all 47 cover points hit | `make coverage` |
| Mutants killed (deliberate test bugs) | 30 of 30 | 30 of 30 | `make mutants` |
| Pipeline proofs at 2 sub-tables x 2 sets x 2 ways | proved | meter state against a serial shadow, one way of a tag per set, nothing lost or duplicated and progress proved unbounded by k-induction | `make formal` |
| A scrub never changes a later outcome, at 2 sub-tables x 2 sets x 2 ways | proved | proved on the metering rules (BMC from reset and all 15 step tasks of the induction pass), and `unscrubbed_outcome` passes on the pipe in simulation | `make formal`, `make test-formal-sva` |
| Pipeline model at 2 sets x 2 ways (4 configurations) | no error | no error, 1.4 million states in all, 4 planted faults caught | `make model` |
| Layout of each unit: routed, router DRC, setup and hold slack at WC and BC | routed, 0, 0 ps or more | all 6 units routed, 0 DRC, worst setup +135.2 ps (WC, kt_pol_regs), worst hold +25.7 ps (BC, kt_pol_join) | `make pnr` |
| Routed unit netlists equal to RTL | equal | 6 of 6 equal | `make pnr` |
| Synthesized engine netlist behind the kt_top RTL | pass | `chain_random` passes against the model | `make gate-test` |
| Engine netlist from X | known | every control output known from the first cycle, ready and valid low in reset | `make gate-reset-x` |

Synthesis (`make synth`) gives 131,038 um2 for the engine, of which
120,739 um2 are the 36 table macros, and 16,291 flops.

## Known issues

Classifier, release 1.0:

- `make synth` misses its target of non-negative setup slack before repair:
  -153.3 ps over 85 endpoints, all in the feature ALU. The worst path runs
  from the forwarded step (`handoff_q`) through the carry-select sums of the
  MeanUse stage to the multiplier operand and the delta register, with 298 ps
  of it on nets of over 16 readers. The DiffMul stage is at -117.6 ps. The
  ALU's RTL has not changed since release 1.0, where the same build put it at
  -30.1 ps. The entropy unit's window mode register, which fanned out to
  about 1,200 mask gates, was then the worst path at -137.1 ps. The unit now
  decodes its modes a stage earlier into copies per order, and its worst
  path has +306.3 ps. Two rounds of ALU retiming (the product registered
  unshifted, then the shared `kt_mul` multiplier with carry-select sums)
  brought the ALU from -110 ps to between +16 and -30 ps. The best figure for
  the whole block was +16.4 ps, on the RTL of the second round before the
  multiplier gained its addend row and the parser its wide set output. The
  figure varies by about 150 ps with changes elsewhere in the design, and the
  ALU's own moved by 123 ps with the entropy change alone. The layout
  estimate is +2 ps and every unit closes in `make pnr`, so this is a timing
  margin risk, not a functional one.
- `make pnr` lays out each unit alone (the design is above 40,000 cells),
  from one configuration (`syn/config.mk`) and one SDC (`syn/kt_top.sdc`),
  with generic port budgets in place of the real neighbours. The top-level
  glue and the paths between units are timed only by `make synth`. The
  two-flop reset synchronizer is too small for the power grid and is not
  laid out. DRC is the router's own count; no separate DRC or LVS deck was
  run.
- The exponential phase rounds with a shared dither generator, so a flow's
  statistics depend on the order of every update since reset (the model
  tracks this bit for bit). The dither noise is about 1.7e-4 time units at
  k = 12, so over 65,536 packets an IAT mean below about 0.08 time units can
  exceed the 0.5 % bound (0.05 time units reached 1.4 to 2.5 times the bound
  across seeds). A smaller time scale raises such means.
- A TSCALE write holds a waiting first beat for one cycle, even when the
  write is refused.
- `make model` (Murphi) runs outside CI. For both blocks it took 314 s on
  eight cores that were busy with other runs.

Policer and pacing engine, release 1.1:

- Synthesis of the engine misses non-negative setup slack before repair by
  39.5 ps, on two bits of `mul_round_q` in `kt_pol_rate`, from the class
  field of `s_vrd_tdata_i` through the class map and profile selects. The
  same unit had +170 ps before the pipe's hit began to depend on the busy
  compares, and its RTL did not change, so synthesis built that path
  differently. The pipe's own worst endpoint is at +159.3 ps, and the
  layout estimate of the engine is +73 ps, on the pipe's c2 select of the
  tag way's TATs. `make pnr`, `make coverage` and `make mutants` have not
  been run again on the changed pipe.
- A flow that moves from its class's shared pair to a way starts new there
  (S4). With two choices this needs all twelve ways of its two sets in debt.
- `make pnr` of the two-choice `kt_pol_table` routes with no DRC and
  positive slack, but its equivalence check ends inconclusive: it reports
  that a macro address pin may pulse in the routed netlist where it cannot in
  the reference. The address is a select between the read and write sets,
  sampled at the clock edge. Only `kt_pol_pipe`, `kt_pol_join` and
  `kt_pol_table` were laid out again for this table.
- The pace delay counts from the packet's first-beat time on `s_pkt`, and
  order of release is kept only among the packets of one flow that meet the
  same pacer (S2, S3).
- The scrubber relies on two limits of the specification: no packet waits
  more than 2^38 ns between its first beat and its metering, and the NIC time
  advances by at most 2^32 ns in 9.8 ms (S5). A first beat accepted in the
  cycle of a time step or the next has an outcome that the specification
  leaves open (S6).
- The local form of the scrub property is checked in simulation only. The
  induction step of the rules proof is split by hand into 15 tasks, because
  the solver did not close it whole, and takes about 24 minutes with two
  jobs, most of it in the four set tasks. The proof against the serial shadow
  takes about 10 minutes with two jobs.
- `make pnr` lays out the engine unit by unit (66,646 cells), and
  `make gate-test` runs the engine netlist behind the `kt_top` RTL, not
  behind `kt_top`'s netlist.
- The 2^38 ns limit on waits is not in the test suite, because simulation
  cannot reach it.
