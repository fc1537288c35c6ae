# Kithairon-MAP

Kithairon-MAP is an inline flow-anomaly classifier for the receive path of a
100 GbE SmartNIC port. Every packet passes through unchanged. For every packet
the block parses the headers, updates Welford statistics of its flow in an
8,192-flow table, estimates the entropy of the first payload bits, and
classifies it with a decision tree that software loads over APB. One 64-bit
verdict per packet leaves in arrival order, and flows that leave the table are
exported with their statistics.

Two companion blocks sit on the same port. The policer and pacing engine
`kt_pol_top` acts on the classifier's verdicts, and the prefix and range ACL
`kt_acl_top` looks every packet up in a software-ordered rule list.

This tree holds release 1.1 (the classifier `kt_top` of release 1.0 and the
first release of the engine) with the work done since toward release 1.2,
which is not yet declared:

- the engine's flow table is a two-choice table of 24,576 contexts, so that
  16,384 flows in debt whose keys spread like random keys are each metered on
  their own context;
- both register files sit on one shared APB completer, and every counter is
  64 bits wide (the counter maps have changed, the ID registers have not);
- the classifier's entropy unit decodes its modes a stage earlier;
- the parser has a full-key build for the ACL;
- the ACL `kt_acl_top` is new, with every unit in RTL and tested, its driver
  in `sw/`, and the known issues listed below;
- the constraints time the release of each block's reset at every reset pin,
  and `make synth` checks recovery and removal at both corners on each block
  taken through placement and its clock tree.

```
 s_axis ─► kt_rx_parser ──────────────────────────────────────► m_pkt ──► s_pkt ─► kt_pol_join ──► m_pkt ──► s_pkt ─► kt_acl_key ──► m_pkt
               │ packet record                                                        │ records, 32 deep                    │ full key, 8 deep
               ▼                                                                      ▼                                     ▼ one lookup per slot
          kt_meta_fifo (8)                                            m_vrd ──► s_vrd ─► kt_pol_rate                   kt_acl_walk (2 roots,
               │ one operation per 3-cycle slot                                       │ class map and profile         │ 7 level memories)
               ▼                                                                      ▼ snapshot, L x T               ▼ two leaves, 3 rules
          kt_update_pipe ◄──► kt_flow_table (4 ways x 2,048 sets)                kt_pol_pipe ◄──► kt_pol_table    kt_acl_match (2,048
            │    ▲    ▲                                                           │  (2 x 2,048 sets x 6 ways)      │ rule slots)
            │    │    └── kt_flow_scanner (reset sweep, aging, flush)             │  scrubber, shared pairs         ▼
            │    └─────── kt_feature_alu + kt_recip (two 16x16 kt_mul)            ▼                               kt_acl_out ──► m_avd
            │ kt_entropy (approximate entropy, started at issue)              kt_pol_out ──► m_pvd (128 bits)      (64 bits)
            ▼                                                                 kt_pol_regs (APB4)               kt_acl_regs (APB4)
          kt_tree (8 level stages, 2 program banks)
            ▼
          kt_verdict ──► m_vrd (64 bits)        kt_export ──► m_exp (256 bits)
          kt_regs (APB4): configuration, tree programs, commands, counters, status
                                     kt_top                                               kt_pol_top                   kt_acl_top
```

The ACL can sit anywhere on the port's stream. The chain above is the one the
tests run.

## Features

Classifier (`kt_top`):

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

Policer and pacing engine (`kt_pol_top`):

- 24,576 flow contexts of its own (two sub-tables of 2,048 sets x 6 ways on
  36 macros of 2,048 x 39). A flow has one candidate set in each sub-table,
  and a new flow goes to the set with fewer ways in debt, so 16,384 flows in
  debt whose keys spread like random keys each keep a context of their own.
  Keys come through an instance of the classifier's parser with the engine's
  own key and port modes, so a flow keeps its meter debt when `kt_top`
  forgets it.
- Per class of the verdict: a GCRA policer (meter A), a peak policer or a
  pacer (meter B), two-rate three-colour marking, red marked or dropped, pace
  delay and pace-overflow drop for every delivered packet. 16 profiles written
  through a shadow, 100 kb/s to 100 Gb/s, tolerance and horizon up to 2^30 ns.
- One op per 3-cycle slot with a set bypass over both candidate sets, 16
  shared meter pairs for full set pairs and packets it does not key, a
  scrubber that never changes an outcome, and an invalidating sweep after a
  step of the NIC time.
- One 128-bit extended verdict per packet, in order, within 16 cycles of the
  later of its verdict and its frame's last beat while `m_pvd` is ready.
  Register header: `sw/kt_pol_regs.h`. The ID register reads 0x4B500101
  (version 1.1).

Prefix and range ACL (`kt_acl_top`, not yet released):

- Rules match IPv4 and IPv6 source and destination prefixes, a protocol or
  any, source and destination port ranges, the ingress port, the IP version
  and the L4 state (present, absent, unknown). The first rule of the list that
  a packet matches wins, or one of the MISS, NON_IP and UNPARSED defaults.
- The ACL's parser instance walks IPv6 hop-by-hop, routing, fragment and
  destination-options headers up to 56 bytes and keys the final next header.
- Algorithmic lookup: up to two decision trees compiled from one list, walked
  side by side over seven level memories of 2,048 nodes, then at most three
  candidate rules from a 2,048-slot rule memory, lowest priority value wins.
  18 macros of 2,048 x 39 and no multiplier.
- One lookup per 3-cycle slot. One 64-bit verdict per packet in order, with
  the rule ID, action, generation of the program and flags.
- Hitless update: node and rule rows written through staging and pending
  registers, program shadows taken together at COMMIT, and a generation per
  program, so every packet is looked up entirely in one committed program.
- A C++ driver (`sw/kt_acl_driver.h`): compiler, split into two trees,
  buddy allocator per level, insert and delete by path copy, full rebuild,
  commit and reclaim, recovery after a reset. Register header:
  `sw/kt_acl_regs.h`. The ID register reads 0x4B410102.

All three blocks share one APB completer. Their counters are 64 bits wide,
read low word first through a latch and preset high word first. Each block
leaves reset at one clock edge, two cycles after `rst_ni` rises, through one
synchronizer whose output net is timed for recovery and removal.

The interface specification is `doc/interface.rst`, which includes the
engine's part (`doc/policer.rst`) and the ACL's (`doc/acl.rst`). The
microarchitecture, verification plan, design review, model, driver and formal
notes are in `doc/`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `rtl/kt_top.f`, `rtl/kt_pol_top.f` and `rtl/kt_acl_top.f`, the entropy table generator in `rtl/gen/` |
| `dv/` | reference models (`dv/model`), top-level harnesses (`dv/top`, `dv/pol`, `dv/acl`), unit testbenches, test inputs (`dv/tests/cases`), mutants |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of both update pipelines and of the ACL commit protocol |
| `doc/` | specification and engineering notes (reStructuredText) |
| `syn/` | constraints and layout flow settings |
| `sw/` | register headers and the ACL driver |
| `tools/` | tool commands and versions (see `tools/README.rst`) |

## Building and testing

The test command, run by CI:

```
make ci
```

It runs these targets:

- `make lint`: Verible formatting, then Verilator `-Wall` and slang on the six
  shipped builds (each block with its RAM on flops and on macros) and on the
  parser's full-key build.
- `make test`: unit testbenches, the model self-tests, the driver tests,
  `make accuracy` and `make pol-rate-accuracy`, and the top-level tests of the
  three blocks on the team simulator, with assertions on, the ACL alone and
  chained behind the engine behind the classifier. Targets listed in
  `KNOWN_ISSUE_TESTS` run after them and print `known issue: <target> failed`
  without failing the build (see Known issues).
- `make elab`: the three blocks and the parser's full-key build read as
  synthesis reads them, refusing latches, loops and undriven or multiply
  driven nets.
- `make coverage`: line, branch and cover-point coverage with Verilator.
- `make formal`: SymbiYosys proofs of both update pipelines and of the
  engine's scrubbing rule. The ACL's proof is `make formal-acl`, outside
  CI, because it does not close yet.
- `make mutants`: 90 deliberate one-line faults, 30 in each block.

The top-level tests install scapy into a virtual environment under the build
folder.

Other targets, outside CI: `make test-targets`, `make pol-targets` and
`make acl-targets` (throughput and latency figures), `make entropy-error`,
`make acl-fit` (rule sets of each kind compiled against the memories),
`make test-pcap` and `make acl-pcap` (tshark and NumPy cross-checks;
`.ci/run` installs tshark), `make model` (Murphi), `make formal-acl`,
`make synth`, `make pnr`, `make gate-test` and `make gate-reset-x`.
`make synth` also takes each block's flat netlist through placement and the
clock tree to time its reset release. The tool behind each step is named in
`tools/README.rst`.

## Measured results: classifier

Each figure names the make target that measured it. Targets are those of the
Kithairon-MAP requirements (section Targets, and section Verification and
sign-off for coverage, mutants and layout). A figure marked (1.0) was measured
on the RTL of release 1.0 and not again, because nothing it depends on has
changed. Every other figure was measured on the RTL of this tree.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Input stalls at 148.8 Mpps of 64-byte frames: one flow, four flows in one set, random flows | 0 | 0, 0, 0 cycles | `make test-targets` |
| Verdict latency from first beat, outputs ready, line rate | 64 cycles | 34 cycles max | `make test-targets` |
| Verdict latency, bursts above line rate | 64 cycles | 37 cycles max | `make test-targets` |
| Verdict latency right after a 3,000-cycle m_vrd stall | 64 cycles | 39 cycles max | `make test-targets` |
| Operation capacity, back-to-back frames | 160 Mops/s | 160 Mpps | `make test-targets` |
| Packet capacity during a flush under overload | above 148.8 Mpps | 157.5 Mpps | `make test-targets` |
| Mean and variance error against double precision, 4,096-packet flows, k = 8, 10, 11, 12 | 0.5 % | 0.042 % worst (8.3 % of the bound) (1.0) | `make accuracy` |
| The same over 65,536-packet flows, k = 8 and 12, sub-unit IAT means and the 6, 7, 7 flow among them | 0.5 % | 0.38 % worst (76.4 % of the bound, k = 12) (1.0) | `make accuracy` |
| Exported statistics against NumPy over the pcap | 0.5 % | 0.0075 % worst, 18 flows (1.0) | `make test-pcap` |
| Parsed 5-tuples against tshark | equal | 5,874 keyed frames, 0 mismatches (1.0) | `make test-pcap` |
| Entropy estimate against the floating-point formula | 2^-8 | 0.0015576 bound by analysis, 94 x 2^-16 worst seen | `make entropy-error` |
| Multipliers | 2 | 2 instances of `kt_mul` (16x16, in kt_feature_alu) | `make synth` |
| Flow state | 192 bits | 192 bits per entry, 20 macros of 2048x39 | `make synth` |
| Setup slack at 480 MHz, slow corner, before repair | 0 ps or more | +26.1 ps (see Known issues) | `make synth` |
| Setup slack at 480 MHz, slow corner, layout estimate | 0 ps or more | +2 ps | `make synth` |
| Reset release after placement and clock tree, synchronizer to its 3,602 reset pins: recovery at WC and BC, removal at WC and BC | 0 ps or more | +1158.8 and +1630.8 ps, +199.8 and +92.6 ps | `make synth` |
| Reset release, `rst_ni` to the synchronizer's 2 pins under the input budget: recovery at WC and BC, removal at WC and BC | 0 ps or more | +1422.9 and +1437.3 ps, +75.4 and +86.3 ps | `make synth` |
| RTL line and branch coverage | 90 % | 99.8 % of lines and 99.6 % of branches of the classifier, the ACL and the shared units together, every cover point hit | `make coverage` |
| Mutants killed (deliberate test bugs) | 30 of 30 | 30 of 30 | `make mutants` |
| Ordering, ownership, forwarding, nothing lost, progress of the update pipeline at 4 sets x 2 ways | proved | proved unbounded by k-induction | `make formal` |
| Update pipeline model: serial state, one way per flow, order, progress | no error | no error in the rate and stall configurations, 1,244,787 and 782,000 states (1.0) | `make model` |
| Layout of each unit: routed, router DRC, setup and hold slack at WC and BC, recovery and removal included | routed, 0, 0 ps or more | all 10 units routed (the reset synchronizer among them), 0 DRC, 0 wiring faults, worst setup +156.1 ps (WC, kt_tree), worst hold +20.0 ps (BC, kt_tree) | `make pnr` |
| Routed unit netlists equal to RTL, X taken as free | equal | 10 of 10 equal | `make pnr` |
| Synthesized netlist, top-level test | pass | `one_flow` passes against the model | `make gate-test` |
| Netlist from X: control outputs known in and after reset | known | known from the first cycle, ready and valid low in reset | `make gate-reset-x` |

Synthesis at the ASAP7 slow corner (`make synth`) gives 85,343 um2 in all,
of which 67,077 um2 are the 20 flow-table macros, and 26,970 flops in
128,817 cells.

## Measured results: policer and pacing engine

Every figure was measured on the RTL of this tree, with the two-choice table,
unless marked (1.1).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Stall cycles on s_vrd and s_pkt behind kt_top at 148.8 Mpps, both meters active: one flow, four flows alternating in one set, random flows, 16,384 flows in rotation, 16,384 backlogged paced flows | 0 | 0, 0, 0, 0, 0 | `make pol-targets` |
| Packets of 16,384 backlogged paced flows on shared pairs, every extended verdict against the model | under 0.1 % | 0 of 98,304, structured and random keys | `make pol-targets` |
| Extended verdict after the later of its verdict's acceptance and its frame's last beat, m_pvd ready | 16 cycles | 11 cycles max | `make pol-targets` |
| Long-run conforming rate against the configured rate, policer and pacer, 1 Mb/s to 100 Gb/s, 64 to 9,000 bytes (model against a floating-point GCRA, 56 points) | 0.5 % | 0.0975 % worst (100 Gb/s, 64 bytes) | `make pol-rate-accuracy` |
| The same, RTL against the floating-point GCRA (6 points) | 0.5 % | 0.000 %, the same packets conform | `make pol-rate-accuracy` |
| Multipliers | 1 | 1 instance of `kt_mul` (15x16, in kt_pol_rate) | `make synth` |
| Macros | 36 of 2048x39 | 36 | `make synth` |
| Setup slack at 480 MHz, slow corner, before repair and layout estimate | 0 ps or more | +18.7 ps and +8 ps | `make synth` |
| Reset release after placement and clock tree, synchronizer to its 4,243 reset pins: recovery at WC and BC, removal at WC and BC | 0 ps or more | +951.8 and +1542.7 ps, +245.5 and +123.3 ps | `make synth` |
| Reset release, `rst_ni` to the synchronizer's 2 pins under the input budget: recovery at WC and BC, removal at WC and BC | 0 ps or more | +1077.8 and +1276.1 ps, +363.0 and +214.3 ps | `make synth` |
| RTL line and branch coverage of each engine file | 90 % | 100 % of lines and branches of every file, every cover point hit | `make coverage` |
| Mutants killed (deliberate test bugs) | 30 of 30 | 30 of 30 | `make mutants` |
| Pipeline proofs at 2 sub-tables x 2 sets x 2 ways | proved | meter state against a serial shadow, at most one busy way of a flow and one way of a tag per set, nothing lost or duplicated and progress proved unbounded by k-induction | `make formal` |
| A scrub never changes a later outcome, at 2 sub-tables x 2 sets x 2 ways | proved | proved on the metering rules (base case and all 15 step tasks of the induction), and `unscrubbed_outcome` passes on the pipe in simulation | `make formal`, `make test-formal-sva` |
| Pipeline model at 2 sub-tables x 2 sets x 2 ways and smaller (6 configurations) | no error | no error, 723,801 states in all, 7 planted faults caught | `make model`, `make model-check-fault` |
| Layout of each unit: routed, router DRC, setup and hold slack at WC and BC, recovery and removal included | routed, 0, 0 ps or more | all 6 units routed, 0 DRC, 0 wiring faults, worst setup +132.6 ps (WC, `kt_pol_regs`), worst hold +24.8 ps (BC, `kt_pol_join`) | `make pnr` |
| Routed unit netlists equal to RTL, X taken as free | equal | 6 of 6 equal | `make pnr` |
| Synthesized engine netlist behind the kt_top RTL | pass | `chain_random` passes against the model | `make gate-test` |
| Engine netlist from X | known | every control output known from the first cycle, ready and valid low in reset | `make gate-reset-x` |

Synthesis (`make synth`) gives 131,652 um2 for the engine, of which
120,739 um2 are the 36 table macros, and 16,932 flops in 74,371 cells.

## Measured results: prefix and range ACL, not yet released

Every figure was measured on the RTL of this tree.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Input stall cycles at 148.8 Mpps of 64-byte frames: two trees of depth 8 with full leaves, the same during row writes and commits, the 600-rule firewall set, a 1,024-rule list compiled by the driver | 0 | 0, 0, 0, 0 | `make acl-targets` |
| Verdict after the first beat, outputs ready, line rate | 64 cycles | 33 cycles max | `make acl-targets` |
| The same, deepest header stacks back to back, keys queued, 76 forced write slots | 64 cycles | 38 cycles max | `make acl-targets` |
| Verdicts against the linear search of the list of their generation, through row writes, commits, inserts, deletes and rebuilds, alone and behind `kt_pol_top` behind `kt_top` | equal | equal in all 29 tests of `make test-acl` and both chained tests (4,064 frames each) | `make test-acl`, `make test-acl-chain` |
| Longest COMMIT access phase, a rule row pending | 224 cycles | 195 cycles | `make test-acl` |
| Keys of the scapy traces against tshark | equal | 1,419 frames, 0 mismatches (one frame cut inside its IPv4 options not compared) | `make acl-pcap` |
| Rule sets of 1,024 rules of each kind within half of each memory at depth 8 or less | every kind | missed: at seed 1 four of six kinds fit, two of them only through an early rule that matches every key, and the firewall-like and IPv6-heavy sets do not compile (see Known issues) | `make acl-fit` |
| Macros and multipliers | 18, none | 18 macros of 2048x39, no multiplier | `make synth` |
| Setup slack at 480 MHz, slow corner, before repair and layout estimate | 0 ps or more | +28.7 ps and +43 ps | `make synth` |
| Reset release after placement and clock tree, synchronizer to its 2,494 reset pins: recovery at WC and BC, removal at WC and BC | 0 ps or more | +884.6 and +1528.4 ps, +207.4 and +96.4 ps | `make synth` |
| Reset release, `rst_ni` to the synchronizer's 2 pins under the input budget: recovery at WC and BC, removal at WC and BC | 0 ps or more | +1405.6 and +1420.0 ps, +78.4 and +93.4 ps | `make synth` |
| Layout of each unit: routed, router DRC, setup and hold slack at WC and BC, recovery and removal included | routed, 0, 0 ps or more | all 5 units routed, 0 DRC, 0 wiring faults, worst setup +95.9 ps (WC, `kt_acl_regs`), worst hold +23.3 ps (BC, `kt_acl_match`) | `make pnr` |
| Routed unit netlists equal to RTL, X taken as free | equal | 5 of 5 equal | `make pnr` |
| Synthesized ACL netlist, top-level test | pass | `acl_two_trees` passes against the model (14 programs, 12,381 verdicts) | `make gate-test` |
| ACL netlist from X | known | every control output known from the first cycle, ready and valid low in reset, `s_pkt_tready_o` high 3 cycles after `rst_ni` rises | `make gate-reset-x` |
| Commit protocol model: data of the generation, rows before the new generation reads, order, at most two generations, no deadlock | no error | no error in 3 configurations, 1.54 million states, 2 planted faults caught | `make model`, `make model-check-fault` |
| RTL line and branch coverage of each ACL file, from the unit benches | 90 % | 100 % of lines and branches of `kt_acl_walk`, `kt_acl_match`, `kt_acl_out`, `kt_acl_regs`, `kt_acl_key` and `kt_rx_ext_walk`, 97.8 % and 95.1 % of `kt_rx_key`, every cover point hit | `make coverage` |
| Mutants killed (deliberate test bugs) | 30 of 30 | 30 of 30 | `make mutants` |

Synthesis (`make synth`) gives 68,448 um2 for the ACL, of which 60,369 um2
are the 18 macros, and 11,964 flops in 56,292 cells.

## Known issues

Classifier:

- The setup slack before repair of `kt_top` is +26.1 ps in `make synth` on
  this tree, but the figure moves by up to about 190 ps with changes
  elsewhere in the design: the same build gave -153.3 ps after the entropy
  change alone, on the feature ALU's MeanUse and DiffMul stages, whose RTL
  has not changed since release 1.0. The ALU keeps little margin, so the
  figure is a timing risk until the ALU's stages are retimed. The layout
  estimate is +2 ps.
- The exponential phase rounds with a shared dither generator, so a flow's
  statistics depend on the order of every update since reset (the model
  tracks this bit for bit). The dither noise is about 1.7e-4 time units at
  k = 12, so over 65,536 packets an IAT mean below about 0.08 time units can
  exceed the 0.5 % bound. In a one-off run that no target repeats, a mean of
  0.05 time units reached 1.4 to 2.5 times the bound across seeds. A smaller
  time scale raises such means.
- A TSCALE write holds a waiting first beat for one cycle, even when the
  write is refused.

Layout of all blocks:

- Each block is above 40,000 cells, so `make pnr` lays out each of the 21
  units of the three blocks alone, from one configuration (`syn/config.mk`)
  and one SDC (`syn/kt_top.sdc`), with the generic port budget (5 % to 30 %
  of the period) in place of the real neighbours. The reset synchronizer,
  the same module in every block, is laid out once, on a fixed 16.2 um die
  that holds the power straps.
- The logic of each top outside its units is laid out by no unit and is not
  in any routed equivalence check: `kt_top`'s time-base register and its
  shifter, its first-beat hold and its event ORs, and the event ORs of the
  engine and the ACL. It is timed, with the paths between units, only in the
  flat netlist of `make synth`, and `make gate-test` runs that netlist. The
  unit budgets do not compose: a path that leaves one unit late in its 70 %
  and enters the next early in its 30 % is met by both layouts and only
  `make synth` times it whole.
- DRC is the router's own count and its wiring check; no separate DRC or
  LVS deck was run.
- The units of each block are listed by hand in the layout make file, and
  the check that no unit was left out compares against the same lists. A
  unit newly instanced in a top but missing from its list would go unseen.
  Today the lists hold every instance of the three tops.
- The layout, equivalence and gate-level figures above come from one run on
  a clean checkout of this tree's RTL: `make synth`, then `make pnr`,
  `make gate-test` and `make gate-reset-x`, all passing. Two later changes
  were not put through a whole run again. The layout check now fetches the
  layout database once for its flop count, and it was run again on all 21
  routed units with the same summary. The ACL's reset-from-X bench checks
  ready before and at its rise in one statement, and it was run again on the
  same ACL netlist, passing.

Reset of all blocks:

- The unit layouts assume that the synchronized reset reaches a unit's
  `rst_ni` port between 5 % and 30 % of the period (104 ps and 625 ps) after
  the clock edge at its registers, the budget of every input, and time
  recovery and removal from there (`make pnr`: worst +731.0 ps recovery at
  WC in `kt_pol_regs`, +75.0 ps removal at WC in `kt_pol_rate`).
  The whole reset net of each block is timed only by `make synth`, on a
  placement and clock tree of the whole block that is not the unit layouts,
  with wires estimated from the placement rather than routed. There the
  release reaches the reset pin of worst recovery slack (path reports of
  `make synth`) 941 ps (`kt_top`), 1,112 ps (engine) and 1,222 ps (ACL) after the
  clock edge at the synchronizer, buffer tree included, which the unit budget
  does not bound. The layout cuts recovery and removal from the floorplan
  through placement and times them from the clock tree on.

Registers of all blocks:

- The counter maps of `kt_top` and `kt_pol_top` changed with the 64-bit
  counters, but their ID registers still read versions 1.0 and 1.1, so
  software cannot tell the maps apart (design review C2). The IDs change with
  release 1.2.
- One holding register serves all counters of a block, so another master's
  counter access between the two words of a pair breaks the pair. This is
  specified, not protected against.

Policer and pacing engine:

- The engine's setup slack before repair is +18.7 ps in `make synth` on
  this tree, in `kt_pol_rate`, but like `kt_top`'s it moves by well over
  100 ps with changes elsewhere in the block: `kt_pol_rate` read +216.1 ps
  in a build whose RTL differed only in the flow table and `kt_pol_regs`.
  The figure is a timing risk. The layout estimate is +8 ps.
- Both set indices come from one CRC-32, so they are linear in the key bits.
  With structured keys, 20,000 busy flows put 6.0 % of their packets on
  shared pairs in `e1_rotation_20k` of `make test-pol` (independent random
  set pairs give about 0.1 %). At 16,384 flows no packet went to a shared
  pair, in `e1_rotation_16k` of `make test-pol` or with the structured and
  random keys of `make pol-targets`.
- A flow that moves from its class's shared pair to a way starts new there
  (design review S4). With two choices this needs all twelve ways of its two
  sets in debt.
- The pace delay counts from the packet's first-beat time on `s_pkt`, and
  order of release is kept only among the packets of one flow that meet the
  same pacer (design review S2 and S3).
- The scrubber relies on two limits of the specification: no packet waits
  more than 2^38 ns between its first beat and its metering, and the NIC time
  advances by at most 2^32 ns in 9.8 ms (design review S5). A first beat
  accepted in the cycle of a time step or the next has an outcome that the
  specification leaves open (design review S6). The 2^38 ns limit is not in
  the test suite, because simulation cannot reach it.
- The local form of the scrub property is checked in simulation only. The
  induction step of the rules proof is split by hand into 15 tasks, because
  the solver did not close it whole. With the two-choice table `make formal`
  takes much longer than before: about 19 minutes for the pipe proof and 24
  for the rules proof with two jobs on a loaded machine.
- The engine's Murphi model keeps the pipe timeline of release 1.1 (one slot
  of bypass), not the two-choice pipe's own, which the formal proof and the
  pipe bench check. At two sets per sub-table it holds three flows and no
  pacer, so the shared pair is reached only in the smaller configurations.
  `pol_two` takes about three of its five minutes on a loaded machine.
  `make model` runs outside CI and needs the Debian package rumur, which
  `.ci/run` does not install.
- `make pnr` lays out the engine unit by unit, and `make gate-test` runs the
  engine netlist behind the `kt_top` RTL, not behind `kt_top`'s netlist.

Prefix and range ACL:

- `make acl-fit` misses its target after two attempts at the compiler. At
  seed 1, the ACL-like set, the firewall set of design review A1 (300 denied
  source hosts and 300 permitted services), nested prefixes and overlapping
  ranges fit in half of each memory at depth 8 or less, the last two only
  because an early rule of the generated list matches every key. The
  firewall-like and IPv6-heavy sets do not compile at any seed tried: a node
  at level 6 still holds more rules than its quota after any single cut.
  The best figure for the firewall-like set is 15,662 rows at level 6
  (seed 3). ACL-like misses at seed 3, and overlapping ranges at seeds 2
  and 3. No change of the node format was tried. A node that cuts two chunk
  windows at once is the likely remedy and is described in the driver notes.
- `test-acl-driver-fit` runs in `make test` as a known issue: it fails on
  every 1,024-rule list and every change the compiler refuses for want of
  room. `make test-acl-driver` checks every program that does load against
  the linear search, and passes.
- The ACL's SymbiYosys proof (`make formal-acl`) does not close: the base
  case stops before the first verdict (step 16) within its time-out and
  induction finds no inductive window up to 13, so the target fails. The
  same properties pass as concurrent SVA in simulation (`make
  test-formal-sva`), where a planted fault makes them fail. The proof uses
  the software slot-reuse rule in a derived form, as an assumption.
- `make coverage` measures the ACL's unit benches, not its top-level tests,
  so `kt_acl_top.sv` has no figure.
- `make gate-test` checks the ACL netlist with one program in use at a time,
  so an address bit that tells the two halves of a level memory apart could
  fail in the netlist and go unseen. In a one-off run on netlists with a
  planted fault, which no target repeats, a fault on one such bit passed and
  one on address bit 0 failed.
- The Murphi model of the commit protocol holds one tree of one node level,
  with no branching on the key, no NON_IP or UNPARSED packets, no `m_avd`
  backpressure and no reset in mid-update.
- `make acl-pcap` (keys against tshark) runs outside CI.
