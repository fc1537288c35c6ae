# Kithairon-MAP

Kithairon-MAP is an inline flow-anomaly classifier for the receive path of a
100 GbE SmartNIC port. Every packet passes through unchanged. For every packet
the block parses the headers, updates Welford statistics of its flow in an
8,192-flow table, estimates the entropy of the first payload bits, and
classifies it with a decision tree that software loads over APB. One 64-bit
verdict per packet leaves in arrival order, and flows that leave the table are
exported with their statistics.

```
 s_axis ─► kt_rx_parser ──────────────────────────────────────► m_pkt (unchanged)
               │ packet record (set, tag, samples, payload window, configuration)
               ▼
          kt_meta_fifo (8)
               │ one operation per 3-cycle slot
               ▼
          kt_update_pipe ◄──► kt_flow_table (4 ways x 2,048 sets, 192-bit entries)
            │    ▲    ▲
            │    │    └── kt_flow_scanner (reset sweep, aging, flush)
            │    └─────── kt_feature_alu + kt_recip (two 16x16 multipliers)
            │ kt_entropy (approximate entropy, started at issue)
            ▼
          kt_tree (8 level stages, 2 program banks)
            ▼
          kt_verdict ──► m_vrd (64 bits)        kt_export ──► m_exp (256 bits)
          kt_regs (APB4): configuration, tree programs, commands, counters, status
```

## Features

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
  exact Welford up to 2^k packets (k from 8 to 12), exponential after that.
  Means are u16.17 and variances a normalized 26-bit floating format.
- Approximate payload entropy over m = 64, 128 or 256 bits with derivative
  count n from 4 to 8, after the reference paper on low-entropy detection in
  TRNG architectures (section Low entropy detector, power weighting).
- A 255-node decision tree in two banks that switch at a packet boundary.
- Register header for software: `sw/kt_map_regs.h`.

The interface specification is `doc/interface.rst`. The microarchitecture,
verification plan, design review and formal notes are in `doc/`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file list `rtl/kt_top.f`, the entropy table generator in `rtl/gen/` |
| `dv/` | reference model (`dv/model`), top-level harness (`dv/top`), unit testbenches, test inputs (`dv/tests/cases`), mutants |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi model of the update pipeline |
| `doc/` | specification and engineering notes (reStructuredText) |
| `syn/` | constraints and layout flow settings |
| `sw/` | register header |
| `tools/` | tool commands and versions (see `tools/README.rst`) |

## Building and testing

The test command, run by CI:

```
make ci
```

It runs `make lint` (Verible formatting, then Verilator `-Wall` and slang on
both shipped builds), `make test` (unit testbenches, the model self-test and
the top-level tests on the team simulator, with assertions on), `make elab`
(the design read as synthesis reads it, refusing latches, loops and undriven
or multiply driven nets), `make coverage` (line, branch and cover-point
coverage with Verilator), `make formal` (SymbiYosys proofs of the update
pipeline) and `make mutants` (the 30 deliberate one-line faults). The top-level tests install scapy into a virtual environment under
the build folder.

Other targets, outside CI: `make test-targets` (throughput and latency
figures), `make accuracy` (statistics error), `make entropy-error`,
`make test-pcap` (tshark and NumPy cross-checks; `.ci/run` installs tshark),
`make model` (Murphi), `make synth`, `make pnr`, `make gate-test` and
`make gate-reset-x`. The tool behind each step is named in
`tools/README.rst`.

## Measured results

Each figure names the make target that measured it. Targets are those of the
requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Input stalls at 148.8 Mpps of 64-byte frames: one flow, four flows in one set, random flows | 0 | 0, 0, 0 cycles | `make test-targets` |
| Verdict latency from first beat, outputs ready, line rate | 64 cycles | 34 cycles max | `make test-targets` |
| Verdict latency, bursts above line rate | 64 cycles | 37 cycles max | `make test-targets` |
| Verdict latency right after a 3,000-cycle m_vrd stall | 64 cycles | 39 cycles max | `make test-targets` |
| Operation capacity, back-to-back frames | 160 Mops/s | 160.0 Mpps | `make test-targets` |
| Packet capacity during a flush under overload | above 148.8 Mpps | 157.5 Mpps | `make test-targets` |
| Mean and variance error against double precision, 4,096-packet flows, k = 8, 10, 11, 12 | 0.5 % | 0.042 % worst (8.3 % of the bound) | `make accuracy` |
| Exported statistics against NumPy over the pcap | 0.5 % | 0.0085 % worst | `make test-pcap` |
| Entropy estimate against the floating-point formula | 2^-8 | 94 x 2^-16 worst seen, 0.0015576 bound by analysis | `make entropy-error` |
| Multipliers | 2 | 2 (16x16, in kt_feature_alu) | `make synth` |
| Flow state | 192 bits | 192 bits per entry, 20 macros of 2048x39 | `make synth` |
| Setup slack at 480 MHz, slow corner, after synthesis | 0 ps or more | +54 ps (layout estimate) | `make synth` |
| RTL line and branch coverage | 90 % | 99.8 % of lines, 99.7 % of branches, every cover point hit | `make coverage` |
| Mutants killed | 30 of 30 | 30 of 30 | `make mutants` |
| Ordering, ownership, forwarding, nothing lost, progress of the update pipeline at 4 sets x 2 ways | proved | proved unbounded by k-induction | `make formal` |
| Update pipeline model: serial state, one way per flow, order, progress | no error | no error in both configurations, 1.24 million states | `make model` |
| Layout of each unit: routed, router DRC, setup and hold slack at WC and BC | routed, 0, 0 ps or more | all 9 units routed, 0 DRC, worst setup +149.6 ps (WC, kt_regs), worst hold +20.0 ps (BC, kt_tree) | `make pnr` |
| Routed unit netlists equal to RTL | equal | 9 of 9 equal | `make pnr` |
| Synthesized netlist, top-level tests | pass | `one_flow` and `smoke` pass against the model | `make gate-test` |
| Netlist from X: control outputs known in and after reset | known | known from the first cycle, ready and valid low in reset | `make gate-reset-x` |

Synthesis at the ASAP7 slow corner (`make synth`) gives 84,285 um2 in all,
of which 67,077 um2 are the 20 flow-table macros, and 25,965 flops.

## Known issues

- `make pnr` lays out each unit of `kt_top` alone (the design is above
  40,000 cells), from one configuration (`syn/config.mk`) and one SDC
  (`syn/kt_top.sdc`), with generic port budgets in place of the real
  neighbours. The top-level glue and the paths between units are timed only
  by `make synth`, before layout. The two-flop reset synchronizer is too small
  for the power grid and is not laid out. DRC is the router's own count; no
  separate DRC or LVS deck was run.
- The equivalence check of the parser accepts any value where synthesis
  found a constant X in the parser's reference, which points at an
  out-of-range select in the parser RTL not yet found.
- Before buffering and sizing, synthesis times the worst paths at -110 ps in
  the feature ALU's multiplier stage (a 16x16 multiply alone in its stage),
  -35 ps in the tree's level-7 node write and -14 ps in the register unit.
  The layout estimate after repair is +54 ps, and every unit closes with
  positive slack in `make pnr`, so these are a margin risk, not a measured
  failure.
- After the 4,096-packet horizon of the accuracy target, with k = 12, an IAT
  mean below one time unit can drift up to 4.6 % from double precision,
  because the mean increment is truncated. Within the horizon the worst error
  is 0.042 %.
- The entropy unit's saturation guard can never act (every table entry
  normalizes to at most 0xFFFF), so its cover point is waived as unreachable.
- `make model` (Murphi) runs outside CI. It took about 100 s on 8 cores and
  may pass five minutes on a 2-core machine.
- `s_axis_tvalid_i` reaches `pslverr_o` through combinational logic (a
  TSCALE write is refused when a first beat is accepted in the same cycle).
  The path meets timing with the port budgets of `syn/kt_top.sdc`.
