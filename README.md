# Sibuyan-ROC

Sibuyan-ROC is the digital readout periphery of a 384 x 384 hybrid pixel
detector chip, written in SystemVerilog for IHP SG13G2 at 80 MHz. It takes
triggers on an 8-bit command port, reads the triggered regions from 48
core-column buses in 8 groups, builds events in trigger order, encodes them
with plain or binary-tree hit maps and ToT, packs the streams into 64-bit
blocks and deals them over one to four 1.28 Gb/s lanes.

```
 i_cmd ─► cmd_decoder ─► trigger_mgr ──(ITAG)──► matrix strobe, 8 x col_seq
                │              ▲ retire
                ▼              │
              regs ◄───────────┼──────────── read-back ─────────────────┐
                               │                                        │
 48 column buses ─► 8 x col_seq ─► 8 x eoc_buffer (SRAM) ─► event_builder
                                                               │        │
     hitmap_encoder ─► tot_packer ─► stream_assembler ─► block_splitter │
                                                               │        │
                    lanes 0..3 ◄─ 4 x lane_framer ◄─ lane_distributor ◄─┘
 power_ctrl: one clock gate per branch (27 branches)
```

## Features

- Command port with sync lock, triggers with 8-bit tags, register read and
  write, clear, and error counting.
- 64 triggers in flight, with ITAGs handed out and retired in trigger order,
  and the pointers and tag table triplicated.
- Eight column sequencers that probe six columns at once, read only the
  columns with hits, and time out a stalled column without losing the others.
- Eight end-of-column buffers, each three 256 x 64 SRAM macros behind one
  wrapper, with write combining, a three-row prefetch and a committed pointer.
- An event builder that merges the groups' segments in trigger order, four
  regions per beat, with stream admission, a configuration snapshot per
  stream, the hit limit, islast and isneighbor.
- Plain and binary-tree hit maps, ToT on or off, chip ID, 1 to 16 events per
  stream, truncation marker, NS bit and zero padding.
- One, two or four lanes chosen at run time, with format markers,
  register read-back blocks, idle blocks, serializer backpressure and lane
  power-down.
- Clock gating on every branch through one wrapped gating cell, and
  triplicated configuration registers with voting and upset counting.

The specification is `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, and the design-review findings with their tests
are in `doc/design_review.rst`. The register map for software is
`sw/sby_regs.h`.

## Build and test

The test command is:

```
make lint elab test mutants formal coverage
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/sby_sim.f`), waivers in `rtl/sby_lint.vlt`, and slang on the top-level testbench |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets (`syn/elab.ys`) |
| `make test` | the C model self-test, the unit testbenches under `dv/unit` and the top-level tests of `dv/tests/top_tests.txt` |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the RTL) against the tests named there |
| `make formal` | SymbiYosys checks under `dv/formal`, each with its proof kind and depth |
| `make coverage` | line and branch coverage of the RTL and the cover points of `doc/test_plan.rst` over every test; fails below 90 % or on an unhit point that `dv/coverage/exclusions.txt` does not list with its reason |
| `make synth` | synthesis in the OpenROAD flow for IHP SG13G2, with the triplication count and slow-corner timing (outside CI) |
| `make netlist-sim` | the netlist of the last `make synth` started from X in Icarus, then top-level tests (the upset test among them) on the netlist under Verilator (outside CI) |
| `make power` | OpenSTA power of the synthesized netlist from netlist-simulation VCDs at 1e-6 and 1e-3 (outside CI) |
| `make pnr` | layout in the OpenROAD flow, unit by unit from one config and SDC (`syn/pnr_config.mk`, `syn/constraint.sdc`), with routing, DRC and slow and fast corner slack per unit (outside CI) |
| `make unit-timing` | each unit synthesized alone and timed at the slow corner (outside CI) |
| `make flop-counts` | regenerates `dv/tb/sby_flop_counts.svh`, the flops per clock branch; `make test` fails if it is stale |

Tools: Verilator 5, slang, Yosys with read_slang, gcc, SymbiYosys. The
OpenROAD flow with the IHP SG13G2 kit and Icarus Verilog are needed for
`synth`, `netlist-sim`, `power`, `pnr` and `unit-timing`. The test plan
with its cover points is `doc/test_plan.rst`.

## Measured results

Figures from one run of each target on this repository. Simulation
figures come from the fixed seeds of `dv/tests/top_tests.txt` and the unit
testbenches. Synthesis figures are before placement.

| figure | result | target | measured by |
|---|---|---|---|
| Empty-event latency, idle chip, one lane | 24 cycles | at most 64 | `make test` (`top_empty_event`) |
| Empty-event latency, idle chip, four lanes | 24 cycles | at most 64 | `make test` (`top_empty_event`) |
| Payload utilization, four lanes, 1e-3 random clusters, plain | 98.1 % | at least 90 % | `make test` (`top_utilization`) |
| Payload utilization, four lanes, 1e-3 random clusters, binary tree | 95.4 % | at least 90 % | `make test` (`top_utilization`) |
| Clock-enabled flops, 1e-6, 1 MHz triggers, one lane | 4.03 % of 31,267 flops | at most 15 % | `make test` (`top_power_low_occ`) |
| Clock-enabled flops, 1e-3, 1 MHz triggers, four lanes | 32.5 % of 31,267 flops | none | `make test` (`top_power_high_occ`) |
| Hits reproduced by the C decoder in the fixed-seed regression | 58,881 | tens of thousands | `make test` (`top_regression`) |
| Binary-tree against plain event size, cluster size 2 to 10, 1e-5 to 1e-2 | tree smaller at all 16 points | tree never larger | `make test` (`top_tree_vs_plain`) |
| Event builder, regions per cycle, mixed segments, views refilled at once | 3.40 (3.29 when each group refills two entries per cycle, as the EoC buffer does) | well above 2.3 | `make test` (`unit_event_builder`) |
| EoC buffer, rows read per cycle with the builder always popping | 1.0 | 1.0 | `make test` (`unit_eoc_buffer`) |
| Line and branch coverage of the RTL (Verilator's points) | 100 % (303 of 303 lines, 364 of 364 branches, simulation-only assertion sections excluded) | 90 % | `make coverage` |
| Test plan cover points | 366 of 369 hit, 3 listed in `dv/coverage/exclusions.txt` with their reason | all hit or listed | `make coverage` |
| Planted faults killed | 28 of 30 killed, 2 waived as equivalent (`dv/mutants/waived.txt`) | all, at most two waived | `make mutants` |
| Formal checks | 15 of 15 tasks pass (6 unbounded proofs, 4 bounded at depth 6 to 24, 5 covers) | all pass | `make formal` |
| Whole block: cells, area | 535,256 cells, 8.27 mm^2 with 2.24 mm^2 of SRAM (netlist before the EoC area cut and the builder's head flags) | none | `make synth` |
| Whole block: worst setup slack at 12.5 ns, slow corner, before buffering | -75.7 ns (same netlist) | at least 0 | `make synth` |
| Triplicated flops left after synthesis | 1,743 = 3 x 581 protected bits | 3 per bit | `make synth` |
| Netlist from X in Icarus, control outputs known after reset; top tests on the netlist | 118 of 118 control output bits known; `empty_event`, `boundary_63` and `upsets` pass (same netlist) | all known, one test passes | `make netlist-sim` |
| Power, typical corner, before placement, 4,000-cycle window | 7.94 mW at 1e-6 and 1 MHz triggers, 55.4 mW at 1e-3 (same netlist, activity partly estimated, see known issues) | reported | `make power` |
| Per-unit worst setup slack at 12.5 ns, slow corner | every unit met, from +1.79 ns (event builder) to +8.01 ns (command decoder); EoC buffer +4.37 ns with the SRAM macro as a black box | at least 0 | `make unit-timing` |
| Layout, unit by unit, 12.5 ns, slow and fast corners | 7 of 14 units routed with no DRC violation and positive setup and hold slack (power controller, command decoder, registers, lane framer, lane distributor, block splitter, skid buffer); 7 not yet laid out | every unit passes | `make pnr` |

## Known issues

Each line is a missed target, a check not yet run, a feature not yet built
or a weakness found, with its reason. No test is in
`dv/tests/known_failures.txt`.

- Timing of the whole block. The last whole-block synthesis (before the EoC
  buffer's area cut and the event builder's head flags) shows a worst setup
  slack of -75.7 ns at the slow corner (`make synth`). Three unbuffered nets
  of fanout 522 to 1,025 in the stream assembler give 72 ns of that path,
  because the flow's synthesis inserts no buffers. Inside that netlist the
  event builder ends at -37.7 ns, the EoC buffer at -25.8 ns, the registers
  at -2.95 ns and the sequencer at -0.89 ns, with the same cause. These
  figures come from an OpenSTA query that is not a make target. The block
  has not been timed after buffering and placement. Every unit meets 12.5 ns alone
  at the slow corner (`make unit-timing`); the event builder did so at the
  second attempt, with registered head flags per queue entry and unary
  region counts in its walk.
- Area. The block synthesizes to 535,256 cells (8.27 mm^2, of which 2.24 mm^2 is SRAM) in the last whole-block run, well past the architecture's
  estimate. The EoC buffers were cut by a third (one buffer from 194,707 to
  130,627 um^2 of standard cells, with `syn/unit_timing.sh`'s mapping and
  `stat -liberty`), and their flops are now half of their area.
- Synthesis run time. The flow's synthesis step takes about 50 minutes on a
  loaded machine, nearly all of it in ABC.
- Layout. `make pnr` does not pass yet. Seven of the 14 units are routed with no DRC
  violation and positive setup and hold slack at both corners. The trigger
  manager's and the ToT packer's layouts had not finished (the trigger
  manager's router still had 6,603 violations after its second pass); the
  sequencer, hit-map encoder, stream assembler, event builder and EoC buffer
  have not been laid out. The EoC buffer's macro power grid was tried on a
  one-macro floorplan only. The power controller's gated clock outputs are
  timed as data outputs when it is laid out alone, and the skid buffer is
  laid out with its one-bit default type. The registers were laid out before their
  counter increments were widened to count every column error.
- Netlist simulation and power were last run on a netlist synthesized before
  the EoC buffer's area cut and the event builder's head flags (535,256
  cells), and have not been repeated on the current RTL. On that netlist
  `make netlist-sim` passed: every control output known after reset from X
  in Icarus, and `top_empty_event`, `top_boundary_63` and `top_upsets` under
  Verilator. `make power` gave 7.94 mW at 1e-6 and 55.4 mW at 1e-3 (typical
  corner, 4,000-cycle window, before placement, no clock tree). Only 9 % of
  the cell pins took their activity from the VCD, because Verilator leaves
  names that begin with an underscore out of the trace, so most
  combinational activity is OpenSTA's estimate. Building the netlist model
  with `--trace-underscore` should close that gap.
- The netlist upset test forces flops by their synthesized names, so a
  change of the flow's naming stops its build (it cannot pass silently).
- Three cover points of the test plan, the overflow truncation causes, are
  listed in `dv/coverage/exclusions.txt`. Their stimulus runs in
  `top_eoc_overflow_oldest` and `top_cut_to_tag`, but the cover monitor takes
  an event's cause when the event is decoded, before the scoreboard predicts
  overflow at its end-of-test check, so they are not counted.
- Formal. The EoC buffer's formal check is a bounded proof at depth 9,
  which ends before a row makes the round trip through the SRAM macro
  (depth 14 did not finish in 15 minutes). The two-row bound of its write
  queue rests on an argument, assertions in simulation and bounded proofs
  at depth 12 and 24. 64 triggers in flight is reached only by the
  unbounded proof, not by a cover trace.
- With the lanes running, a 576-region segment does not overflow its
  buffer, because the builder drains the oldest segment while it is still
  being written. The specification does not say whether it may, so
  `top_eoc_overflow_oldest` accepts either outcome, and the EOC_OVERFLOW
  count is checked against the regions missing from the output rather than
  predicted.
- The lane distributor computes its ready from block data that is not reset
  while its input valid is low. It has no effect on a handshake today.
- CI time. Instrumented coverage runs are 2.5 to 4 times slower than those
  of `make test`, and CI with coverage took 46 minutes here on a machine that was also
  running a synthesis and two layouts.
- Later work from the requirements is not built: per-region ToT histograms,
  a self-triggered mode, the aggregation input, parity on the EoC buffers, a
  PRBS generator and a fine-time field.
