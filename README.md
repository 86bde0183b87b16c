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
make lint elab test mutants formal
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/sby_sim.f`), waivers in `rtl/sby_lint.vlt` |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets (`syn/elab.ys`) |
| `make test` | the C model self-test, the unit testbenches under `dv/unit` and the top-level tests of `dv/tests/top_tests.txt` |
| `make mutants` | the 30 planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the RTL) against the tests named there |
| `make formal` | SymbiYosys checks under `dv/formal`, each with its proof kind and depth |
| `make coverage` | line and branch coverage of the RTL over every test (outside CI) |
| `make synth` | synthesis in the OpenROAD flow for IHP SG13G2, with the triplication count (outside CI) |
| `make unit-timing` | each unit synthesized alone and timed at the slow corner (outside CI) |
| `make flop-counts` | regenerates `dv/tb/sby_flop_counts.svh`, the flops per clock branch; `make test` fails if it is stale |

Tools: Verilator 5, slang, Yosys with read_slang, gcc. SymbiYosys and the
OpenROAD flow with the IHP SG13G2 kit are needed for `formal` and `synth`.

## Measured results

Figures from one run of each target on this repository. Simulation
figures come from the fixed seeds of `dv/tests/top_tests.txt` and the unit
testbenches. Synthesis figures are before placement.

| figure | result | target | measured by |
|---|---|---|---|
| Empty-event latency, idle chip, one lane | 27 cycles | at most 64 | `make test` (`top_empty_event`) |
| Empty-event latency, idle chip, four lanes | 24 cycles | at most 64 | `make test` (`top_empty_event`) |
| Payload utilization, four lanes, 1e-3 random clusters, plain | 98.1 % | at least 90 % | `make test` (`top_utilization`) |
| Payload utilization, four lanes, 1e-3 random clusters, binary tree | 95.4 % | at least 90 % | `make test` (`top_utilization`) |
| Clock-enabled flops, 1e-6, 1 MHz triggers, one lane | 3.77 % of all flops | at most 15 % | `make test` (`top_power_low_occ`) |
| Clock-enabled flops, 1e-3, 1 MHz triggers, four lanes | 31.0 % of all flops | none | `make test` (`top_power_high_occ`) |
| Hits reproduced by the C decoder in the fixed-seed regression | 58,881 | tens of thousands | `make test` (`top_regression`) |
| Binary-tree against plain event size, cluster size 2 to 10, 1e-5 to 1e-2 | tree smaller at all 16 points | tree never larger | `make test` (`top_tree_vs_plain`) |
| Event builder, regions per cycle, mixed segments, views refilled at once | 3.40 (3.29 when each group refills two entries per cycle, as the EoC buffer does) | well above 2.3 | `make test` (`unit_event_builder`) |
| EoC buffer, rows read per cycle with the builder always popping | 1.0 | 1.0 | `make test` (`unit_eoc_buffer`) |
| Line and branch coverage of the RTL (Verilator's points) | 99.7 % (643 of 645) | 90 % | `make coverage` |
| Planted faults killed | 28 of 30 killed, 2 waived as equivalent (`dv/mutants/waived.txt`) | all, at most two waived | `make mutants` |
| Formal checks | 15 of 15 tasks pass (6 unbounded proofs, 4 bounded at depth 6 to 24, 5 covers) | all pass | `make formal` |
| Whole block: cells, area (before the skid buffers) | 401,472 cells, 6.78 mm^2 with 2.24 mm^2 of SRAM | none | `make synth` |
| Whole block: worst setup slack at 12.5 ns, slow corner (before the skid buffers) | -82.8 ns | at least 0 | `make synth` |
| Triplicated flops left after synthesis | 1,743 = 3 x 581 protected bits | 3 per bit | `make synth` |
| Per-unit worst setup slack at 12.5 ns, slow corner | event builder -1.40 ns; every other unit met, from +2.37 ns (column sequencer) to +8.01 ns (command decoder), EoC buffer +4.35 ns with the SRAM macro as a black box | at least 0 | `make unit-timing` |

## Known issues

Each line is a missed target, a check not yet run, a feature not yet built
or a weakness found, with its reason. No test is in
`dv/tests/known_failures.txt`.

- Timing. The whole block was synthesized once, before the skid buffers went
  in, with a worst setup slack of -82.8 ns at the slow corner (`make
  synth`), on a ready chain that ran from the assembler back into the EoC
  buffers. The skid buffers cut that chain. A per-unit run (`make
  unit-timing`) then found the event builder's select stage at -11.67 ns; it
  was restructured with a queue per group and a parallel group pick, and now
  misses by 1.40 ns, on a path from its head ITAG compare through the pick
  into the queue's shift mux. Every other unit meets 12.5 ns alone. This was
  the first of two attempts at the clock. The whole block has not been
  synthesized again since.
- Area. The block synthesizes to about 400,000 cells, about four times the
  expected size. The eight EoC buffers (write queue, prefetch and their
  realignment) take about half of the logic.
- Synthesis run time. The flow's synthesis step took 39 minutes, nearly all
  of it in ABC.
- `make pnr` is not built, so no layout, routing, hold or DRC figure exists.
  The synthesized netlist has not been simulated (one top-level test, and a
  start from X in Icarus), and the upset test has not been repeated on it.
- `make power` is not built: the OpenSTA power figures from a simulation VCD
  at 1e-6 and 1e-3 are missing. The clock-enabled flop fraction is measured.
- Coverage counts Verilator's line and branch points, which are coarse (645
  points for the whole RTL). The test plan's cover points are not yet
  written as covergroups or cover properties. Two branches of the sequencer
  are not reached: its timer saturating at 255 cycles and its error count
  saturating at 7 in one cycle.
- The sequencer reports at most 7 dropped answers and beats per cycle, so
  COL_ERRORS undercounts when more than 7 columns misbehave in one cycle.
- The EoC buffer's write queue relies on the sequencer never writing a
  region in the cycle after a segment end (the column latency guarantees
  it). A faster column would let a burst of truncated ends drop a region
  that fits, flagged and counted.
- Formal. The EoC buffer's formal check is a bounded proof at depth 9, which
  ends before a row makes the round trip through the SRAM macro; 64 triggers
  in flight is reached only by the unbounded proof, not by a cover trace.
- The top-level testbench does not pass slang, because the design package
  and the testbench package define some of the same names. Verilator builds
  it.
- The scoreboard predicts an overflow cause coarsely (a segment over 500
  regions or a watermark below 192), and compares each stream against every
  hit limit written during the test, because format markers do not carry the
  hit limit.
- Later work from the requirements is not built: per-region ToT histograms,
  a self-triggered mode, the aggregation input, parity on the EoC buffers, a
  PRBS generator and a fine-time field.
