# Sibuyan-ROC

Sibuyan-ROC is the digital readout periphery of a 384 x 384 hybrid pixel
detector chip, written in SystemVerilog for IHP SG13G2 at 80 MHz. It takes
triggers on an 8-bit command port, reads the triggered regions from 48
core-column buses in 8 groups, builds events in trigger order, encodes them
with plain or binary-tree hit maps and ToT, packs the streams into 64-bit
blocks and deals them over one to four 1.28 Gb/s lanes, merged with the
blocks of up to three neighbor chips.

```
 i_hit_or ─► self_trigger ──┐       timestamp (free-running) ─► trigger_mgr, regs
                            ▼
 i_cmd ─► cmd_decoder ─► trigger_mgr ──(ITAG)──► matrix strobe, 8 x col_seq
               │              ▲ retire
               ▼              │
             regs             │        48 column buses
               │              │               │
               │              │               ▼
               │              │         8 x col_seq ─► 8 x eoc_buffer (SRAM)
               │              │                              │
               │              └──────── event_builder ◄──────┘
               │                             │
               │   hitmap_encoder ◄──────────┤
               │        │                    ▼
               ├◄─ counts ─────────── tot_hist (SRAM)
               │        │
               │        ▼
               │   tot_packer ─► stream_assembler ─► block_splitter
               │                                          │
               └─ read-back ──────────► lane_distributor ◄┘
                                              │  ▲
                                              │  └── 3 x agg_input ◄─ i_agg (neighbor lanes)
                          lanes 0..3 ◄─ 4 x lane_framer + link_pattern
 power_ctrl: one clock gate per branch (35 branches)
 status_capture: status events registered on the free-running clock
```

## Features

- Command port with sync lock, triggers with 8-bit tags, register read and
  write, clear, and error counting.
- 64 triggers in flight, with ITAGs handed out and retired in trigger order,
  and the pointers and tag table triplicated.
- Eight column sequencers that probe six columns at once, read only the
  columns with hits, and time out a stalled column without losing the others.
- Eight end-of-column buffers, each three 256 x 64 SRAM macros behind one
  wrapper, with write combining, a twelve-entry ring that the builder reads
  in place, and a committed pointer.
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
- Link test patterns on the lanes that `LANES` selects, set by the
  `LINK_TEST` and `LINK_WORD` registers: PRBS7, PRBS15, PRBS23 and PRBS31
  (64 steps per block), a clock pattern, a fixed 16-bit word and a block
  counter, each after a test-start control block, with format markers at
  the stop and a one-bit error injection. Data, read-back blocks and
  triggers wait behind the stopped deal and leave after the test.
- A self-triggered mode: the 48 hit-or inputs, masked by column group, make
  candidates with a dead time of 2 to 255 cycles, each of which strobes the
  matrix exactly `SELF_TRIG_DELAY` cycles (4 to 1023) after its pulse,
  through a 1,024-bit delay ring, with its own 8-bit tag. Trigger commands
  are refused while the mode is on.
- A 16-bit timestamp counter on the free-running clock, triplicated and
  loaded by `TIMESTAMP`. Every event records the count of its pulse (or of
  the crossing a trigger command selects) in the trigger table, and
  `FORMAT.TIMESTAMP` puts it into the stream after each event's tag.
- An aggregation input for up to three neighbor chips of this design, each
  on one of its own lanes (`i_agg_valid`, `i_agg_data`, `i_agg_ctrl`). Each
  input drops idle blocks, forwards data blocks and, under a type byte of
  its own, the neighbor's read-back blocks and format markers, drops a
  neighbor link test, and waits after reset or an enable rise for a
  read-back or marker and then a stream start. An eight-block FIFO per input
  feeds the deal ahead of our own blocks, round robin over the inputs, with
  one of our blocks in every four while ours wait. A neighbor stream that
  meets a full FIFO is dropped to its next start, and one whose head was
  forwarded ends with a stream-cut control block. Neighbor blocks are dealt
  only while our format has chip ID, and a format change that turns it off
  deals them first. `AGG_CTRL` enables each input, and `AGG_FORWARDED`,
  `AGG_DROPPED` and `AGG_ERRORS` count per input.
- A ToT histogram for calibration: for each region of a 256-region window
  set by `HIST_FIRST`, 16 saturating 12-bit counters of the ToT values of
  the hit pixels that leave in the stream, counted while `HIST_CTRL.ENABLE`
  is set and read out through `HIST_ADDR` and `HIST_DATA` read-back blocks
  that carry the row and bin of their counter. It holds three SRAM macros
  and counts one region every two cycles.

The specification is `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, and the design-review findings with their tests
are in `doc/design_review.rst`. The register map for software is
`sw/sby_regs.h`.

## Build and test

The test command is:

```
make lint elab test mutants formal coverage
```

`.ci/run` installs what is missing and runs these six targets one at a time,
so that one failing stage does not stop the others, and ends with one line
`N passed, N failed` over every check.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/sby_sim.f`), waivers in `rtl/sby_lint.vlt`, and slang on the top-level testbench |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets (`syn/elab.ys`) |
| `make test` | the C model self-test, the unit testbenches under `dv/unit` and the top-level tests of `dv/tests/top_tests.txt`, each run once on models built with line, branch and cover-point coverage. The top-level models compile their per-cycle code at -O1 and the unit models at -O0, because a top-level test runs about seven times as fast at -O1 and a unit test is shorter than its build. The tests of a model start as soon as it is built, the longest top-level tests first. Test tasks carry `/*verilator no_inline_task*/`, so the top-level testbench compiles as many files in parallel; tasks that force a signal, their callers and functions called from `always` blocks stay inlined |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to a copy of the RTL, never to the product) against the tests named there; the rows of `dv/mutants/equivalent.txt` run their equivalence proofs instead, and the rows of `dv/mutants/waived.txt` are not run. It passes when every row is killed or proved equivalent, with at most two waived, each with a reason. `make mutants MUTANTS="M31 M54"` runs a subset, and the limit on waivers still holds over the whole table |
| `make formal` | SymbiYosys checks under `dv/formal`, in parallel, each with its proof kind and depth. A task still running after 600 s is stopped and fails |
| `make coverage` | reads the runs of `make test`: line and branch coverage of the RTL and the cover points of `doc/test_plan.rst`; fails below 90 % or on an unhit point that `dv/coverage/exclusions.txt` does not list with its reason |
| `make synth` | whole-block synthesis in the OpenROAD flow for IHP SG13G2, one unit at a time, with cells per unit, the triplication count, and slow-corner timing before and after buffering (outside CI) |
| `make netlist-sim` | the netlist of the last `make synth` started from X in Icarus, then top-level tests (the upset test among them) on the netlist under Verilator, every net traced (outside CI) |
| `make power` | OpenSTA power of the synthesized netlist from netlist-simulation VCDs at 1e-6 and 1e-3; fails below 90 % of cell pins annotated from the VCD (outside CI) |
| `make unit-timing` | each unit synthesized alone and timed at the slow corner against the port budgets of `syn/constraint.sdc`, with each port sorted into registered or through logic and given its minimum delay (`syn/unit_timing.tcl`), then buffered and sized by OpenROAD as in `make synth` (`syn/repair_timing.tcl`) and timed again, failing on a negative slack after sizing, then the checks that every connection through logic on both sides fits its pair of budgets and that on every connection between units the driver's hold time covers the receiver's input minimum plus the skew allowance (`syn/port_budgets.py`) (outside CI) |
| `make pnr` | layout in the OpenROAD flow, unit by unit from one config and SDC (`syn/pnr_config.mk`, `syn/constraint.sdc`), every unit at full size, the event builder with its eight column groups. `syn/pnr_report.py` reads the flow's own metrics and final report: router DRC count, worst setup and hold slack at the slow and fast corners (extracted parasitics, propagated clocks), supply grids joined, and clock latency to flops and SRAM macros. It fails on a DRC violation, a negative slack, an open supply grid or a layout timed against another SDC. `syn/pnr.sh --signoff [--sdc FILE]` re-runs the flow's final report on finished layouts (outside CI) |
| `make flop-counts` | regenerates `dv/tb/sby_flop_counts.svh`, the flops per clock branch; `make test` fails if it is stale |

Tools: Verilator 5, slang, Yosys with read_slang, gcc, SymbiYosys and eqy.
The OpenROAD flow with the IHP SG13G2 kit and Icarus Verilog are needed for
`synth`, `netlist-sim`, `power`, `pnr` and `unit-timing`. The test plan
with its cover points is `doc/test_plan.rst`, and the timing budgets are in
`doc/timing.rst`.

## Measured results

Figures from one run of each target on this repository. Simulation
figures come from the fixed seeds of `dv/tests/top_tests.txt` and the unit
testbenches.

| figure | result | target | measured by |
|---|---|---|---|
| Empty-event latency, idle chip, one lane, counted from the trigger command's last symbol to the cycle in which a serializer takes the event's first block | 24 cycles | at most 64 | `make test` (`top_empty_event`) |
| Empty-event latency, idle chip, four lanes | 24 cycles | at most 64 | `make test` (`top_empty_event`) |
| Payload utilization, four lanes, 1e-3 random clusters, plain. The figure is the payload bits of our data blocks (NS, chip ID and padding excluded) over 64 bits of every block the serializers take, idle blocks included, within the window | 98.4 % | at least 90 % | `make test` (`top_utilization`) |
| Payload utilization, four lanes, 1e-3 random clusters, binary tree | 98.1 % | at least 90 % | `make test` (`top_utilization`) |
| Payload utilization, four lanes, 1e-3, one cluster size at a time (1, 2, 3, 5, 10 along eta and phi), plain | 98.2 % (size 10 along eta) to 98.4 % | reported | `make test` (`top_utilization_single_sizes`) |
| Payload utilization, four lanes, 1e-3, one cluster size at a time, binary tree | 89.2 % (size 1, phi) and 90.1 % (size 1, eta); along eta 94.0 to 96.8 % for sizes 2 to 10; along phi 98.3 to 98.4 % (sizes 2 to 10) | reported | `make test` (`top_utilization_single_sizes`) |
| Column readout pace, 1e-3 random clusters, 8 windows of 32 triggers every 3 cycles | 13.40 cycles per event and group, against 15.29 for 3 + regions + columns with hits; no event more than 1 cycle over its own figure | each event within its figure + 2 cycles | `make test` (`top_readout_pace`) |
| Encoder rate, four lanes, binary tree, ToT off, clusters of 2 to 10, builder backlog waiting | 2.96 regions per cycle along eta, 2.73 along phi (the output held the encoder in 31 % of the phi window) | at least 2.0 | `make test` (`top_encoder_rate`) |
| Clock-enabled flops, 1e-6, 1 MHz triggers, one lane, histogram ENABLE clear | 3.52 % of 40,684 flops (the 171 flops on the free-running clock, the status capture and the timestamp counter among them, count in every cycle; the builder's branch now wakes for one cycle at each allocation to load the select's pointer register) | at most 15 % | `make test` (`top_power_low_occ`) |
| Clock-enabled flops, 1e-6, 1 MHz triggers, four lanes, histogram ENABLE clear | 3.52 % of 40,684 flops | at most 15 % | `make test` (`top_power_low_occ_four_lanes`) |
| Clock-enabled flops, 1e-6, 1 MHz triggers, one lane, histogram ENABLE set | 3.56 % of 40,684 flops | reported | `make test` (`top_hist_power_enabled`) |
| Clock-enabled flops, self-triggered mode, 1e-6, a self-trigger every 77.7 cycles | 7.08 % of 40,684 flops | reported | `make test` (`top_st_power_low_occ`) |
| Self-triggered mode, one pulse on an idle chip, `SELF_TRIG_DELAY` 171 | strobe exactly 171 cycles after each pulse, first block taken 198 to 204 cycles after the pulse (27 to 33 after the strobe) | strobe at the pulse plus the delay | `make test` (`top_st_single_pulse`) |
| Longest pulse-to-lane time of a self-triggered event | 2,761 cycles (`top_st_cmd_refused`), 2,722 with random clusters at one lane | within 32,768 cycles | `make test` (every `top_st_` test prints its own) |
| Three neighbors at full rate on four lanes, our chip at 1e-3 with triggers at saturation | no cut and no block dropped: 3,712, 5,832 and 8,632 neighbor blocks forwarded, 512 neighbor events and our 100 events (15,064 hits) reproduced, 1,101 of our triggers refused and counted in `TRIG_REFUSED`; one of our blocks after at most three neighbor blocks while ours waited | no cut, every chip's hits reproduced | `make test` (`top_agg_full_rate_1e3`) |
| Two full-rate neighbors on one lane | 34 and 44 streams cut, `AGG_DROPPED` 429 and 430 as the C model counts them, every block of our streams dealt after exactly three neighbor blocks, a read answered 15 cycles after its command and the `LANES` write taken; on four lanes no drop | as specified | `make test` (`top_agg_share_one_lane`) |
| Neighbor block from input port to lane on an idle chip | 3 cycles on every input, one and four lanes, read-back and data blocks, at each serializer phase | 3 cycles, as the specification states | `make test` (`top_agg_latency_idle`) |
| Clock-enabled flops, 1e-6, 1 MHz triggers, one lane, aggregation | 3.404 % of 40,684 without neighbor traffic, 3.391 % with busy neighbor ports and every enable clear (the six branches off throughout), 4.214 % with three inputs enabled and neighbors at 1e-6 (same window and stimulus for the three) | not above the figure without neighbors when every enable is clear | `make test` (`top_agg_power`) |
| Payload utilization, four lanes, histogram ENABLE set | 98.3 % plain and 97.8 % binary tree at 1e-3 random clusters with the window at region 0; 64.2 % with the calibration workload (256 regions of the window in every event), where the histogram's one region every two cycles holds the readout to 0.500 regions of the window per cycle | reported | `make test` (`top_hist_utilization_enabled`) |
| ToT histogram, regions per cycle into a full window | 0.496 (seed 1, 170 regions in 343 cycles, every gap between counts 2 cycles) | one region every two cycles | `make test` (`unit_tot_hist`) |
| ToT histogram against the C model, all 4,096 counters, `HIST_REGIONS` and `SATURATED` | no mismatch in the 28 `top_hist_` tests of seed 1 and the lane change of seed 3 (random clusters with the window at 0, in the middle and at 8960, calibration at one and four lanes, ToT off, hit limit, saturation, window edges, read-back drops, clears, resets, link test and lane change in a scan, and a `HIST_REGIONS` write, an `ENABLE` fall, a `HIST_FIRST` write and a `CLEAR` swept cycle by cycle over the counting of 13 regions); about 320,000 checks per seed of the unit test | no mismatch | `make test` (`top_hist_*`, `unit_tot_hist`) |
| `HIST_DATA` read back-to-back (one every 3 cycles), one lane | 1,020 of 4,096 reads dropped and counted in `READBACK_DROPPED`, every block filed by its row and bin, the missing counters read again; 2,843 of 4,096 dropped behind a data backlog | every counter read, none misfiled | `make test` (`top_hist_read_back_to_back`, `top_hist_read_backlog`) |
| Registers' clock request | leaves flops: every term of `o_clk_req` is a flop in the registers or in the unit that drives it. With the self-triggered mode's terms the OR tree is six gates deep, so the request has 6.0 ns (5.0 ns missed by 0.086 ns in layout from `i_status_any`); `sby_regs` +1.134 ns after sizing on `i_addr` to `o_hist_rd` | from flops | `make unit-timing`, `make pnr` |
| Clock-enabled flops, 1e-3, 1 MHz triggers, four lanes | 29.8 % of 40,684 flops | none | `make test` (`top_power_high_occ`) |
| Link test start and stop on an idle chip, one and four lanes, each test lane of four setups | test-start block presented in S + 2 on every test lane; marker in T + 2 on a lane without a pattern, and in the cycle after the pattern block presented in T + 1 is taken on a test lane (T + 2 to T + 5); the distributor's clock off before the write | S + 2 and T + 1, as the specification states | `make test` (`top_link_start_stop_idle`) |
| Link pattern blocks checked block by block against the model, codes 1 to 7 on one, two and four lanes with serializer stalls | 2,119, 4,302 and 8,749 blocks, at least 301 per code and lane, no mismatch | no mismatch | `make test` (`top_link_patterns_one_lane`, `_two_lanes`, `_four_lanes`) |
| Injected bit errors counted against the model | 3 and 2 flips on two lanes, two writes on a held lane merged into one, none outside a test; 7, 6, 6 and 7 flips on four lanes with held serializers | as the model predicts | `make test` (`top_link_inject`, `top_link_inject_held`) |
| Empty-event latency after a stop while a test lane outside the format is held for 3,431 cycles | 27 cycles | at most 64 | `make test` (`top_link_outside_format`) |
| Clock-enabled flops during a four-lane PRBS31 test, 1e-6, 1 MHz triggers | 41.6 % of 40,684 flops (81 triggers accepted, 251 refused, because nothing leaves during a test and the stages behind the stopped deal hold data) | none | `make test` (`top_link_power_prbs31`) |
| Hits reproduced by the C decoder in the fixed-seed regression | 58,881 | tens of thousands | `make test` (`top_regression`) |
| Binary-tree against plain event size, cluster size 2 to 10, 1e-5 to 1e-2 | tree smaller at all 16 points | tree never larger | `make test` (`top_tree_vs_plain`) |
| Binary-tree against plain event size, cluster size 2 to 10, 1e-6 | tree smaller at all 4 points (40 events with hits per point) | tree never larger | `make test` (`top_tree_vs_plain_low_occ`) |
| Triggers in flight with the output held | 64 accepted, the 65th and 66th refused, all 64 out in trigger order after release, at one and four lanes | 64 | `make test` (`top_in_flight_held`) |
| Lane-count change 4 to 1 and 1 to 4 with 64 in flight | `IN_FLIGHT` reads 64 on both sides of the LANES write, a trigger between them refused, every hit reassembled after 30 % serializer stalls | 64 in flight | `make test` (`top_lane_change_64`) |
| Units busy at a clear with 40 in flight | 15 of 15 units busy in at least one of 21 clears; every event in flight left as a prefix with the marker or as tag and marker, in order | every unit | `make test` (`top_clear_busy_units`) |
| Overflow of a 576-region segment behind a held builder | 396 regions kept, EOC_OVERFLOW +180, as predicted from the specified capacity | as specified | `make test` (`top_eoc_overflow_held`) |
| Event builder, regions per cycle, mixed segments, views refilled at once | 3.94 over seeds 1 to 3 (2.95 to 3.08 when each group refills two entries per cycle, as the EoC buffer does, since the select sees each allocation a cycle later) | well above 2.3 | `make test` (`unit_event_builder`) |
| EoC buffer, rows read per cycle with the builder always popping | 1.0 | 1.0 | `make test` (`unit_eoc_buffer`) |
| EoC buffer, drains of 120, 255 and 380 regions from a full store at four pops per cycle | one cycle with an empty view per drain, 0.92 to 0.97 rows read per cycle | at most one empty cycle | `make test` (`unit_eoc_buffer`) |
| Line and branch coverage of the RTL (Verilator's points) | 99.7 % (514 of 516 lines, 617 of 618 branches, simulation-only assertion sections of the EoC buffer and SRAM wrapper excluded; the pattern generator's unreachable default, one branch of the builder's order checker and the registers' branch for a write to an aggregation counter are not hit) | 90 % | `make coverage` |
| Test plan cover points | 516 of 516 hit, none excluded | all hit or listed | `make coverage` |
| Planted faults | 69 of 73 killed, 3 proved equivalent and 1 waived, none survived (28 rows of the first draw, 10 over the link test lines, 10 over the histogram, the registers' new lines, the status capture and the top's fork, 12 over the self-triggered mode, 1 over the select's per-start slot decode and 14 over the aggregation input, less M34 and M35, whose lines are gone). M25 left the table when the select line it planted was replaced. M06 is proved equivalent by Yosys `equiv_induct`, M31 and M54 by eqy, and M53 is waived | all killed or proved equivalent, at most two waived, each with a reason | `make mutants` |
| Formal checks | 44 of 44 tasks pass (14 unbounded proofs, 14 bounded at depth 4 to 40, 16 covers), the self-trigger unit's three tasks, the timestamp counter's two and the aggregation input's two among them | all pass | `make formal` |
| CI wall time, `.ci/run` on a clean clone, empty HOME | 20.8 minutes on the 8 cores with no other heavy job (lint 14 s, elab 10 s, test 453 s, mutants 435 s, formal 295 s, coverage 43 s) and 49.7 minutes on two of them under `taskset` (test 1,208 s, mutants 1,146 s, formal 578 s), 358 passed, 0 failed each time | at most 30 minutes (8 cores), under 100 minutes (2 cores) | `.ci/run` |
| Whole block: cells, flops, area | 311,053 cells, 37,093 flops, 7.26 mm^2 with 2.52 mm^2 of SRAM (27 macros, three of them the histogram's) | 27 macros, about 2.5 mm^2 of SRAM | `make synth` |
| Event builder and the eight EoC buffers (without SRAM) | 145,853 cells (24,683 and 121,170). The EoC buffers' standard-cell area fell from 1,862,291 to 1,845,941 um^2 with the empty flag that leaves out the open row, while their cell count rose by 11,542 | under 140,000 | `make synth` |
| Whole block: worst setup slack at 12.5 ns, slow corner, after buffering and sizing (31,303 buffers), before placement | +3.875 ns (column status ITAGL to abort), no failing endpoint, reset +5.266 ns (zero wire length, ideal clock) | at least 0 | `make synth` |
| Triplicated flops left after synthesis | 5,094 = 3 x 1,698 protected bits (the timestamp table's 1,024 bits, the counter's 16, the self-triggered registers' 28 and `AGG_CTRL`'s 3 among them) | 3 per bit | `make synth` |
| Per-unit worst setup slack at 12.5 ns, slow corner, with the port budgets of `syn/constraint.sdc`, after buffering and sizing (zero wire length, ideal clock, reset timed) | met: 19 of 19 units, from +0.061 ns (EoC buffer, pop to the ring's view flops, with the SRAM's slow Liberty) to +5.82 ns (block splitter). Next are the lane distributor at +0.52 ns (reset to lane power-down), the power controller at +0.58 ns and the lane framer at +0.73 ns. The event builder shows +0.980 ns on its path from the view to the pop, the aggregation input +1.31 ns (FIFO head to `o_data`), the self-trigger unit +5.75 ns, the timestamp counter +1.16 ns, the trigger manager +1.29 ns, the ToT histogram +1.71 ns and the registers +1.29 ns. Before sizing, with the reset cut, the EoC buffer shows +0.134 ns, the event builder +0.751 ns, and the other 17 units +0.57 to +5.81 ns | at least 0 | `make unit-timing` |
| Connections through logic on both sides of a unit boundary | 67, each within 11.5 ns of driver plus receiver budget, or 11.0 ns through an OR in `sby_top` (the histogram's fork of the builder's handshake and the aggregation inputs' FIFO heads, pops and count strobes among them). The check counts each bus once at its ordering fields' budget, so the EoC view's payload pair (7.5 and 4.0 ns) is summed in the SDC alone | all | `make unit-timing` |
| Minimum delays on connections between units, driver hold against receiver input minimum plus 0.1 ns skew | 154 connections, 150 at 0.3 ns hold and 0.2 ns minimum, the EoC view's ordering fields, valids and empty flag at 0.9 and 0.8 ns and the builder's pop at 0.7 and 0.6 ns, all hold. The view's payload pair (1.2 and 1.1 ns) is set by bit in the SDC and not seen by the check, which reads each bus once | all | `make unit-timing` |
| Netlist from X in Icarus, control outputs known after reset; top tests on the netlist | every control output known in the 64 cycles after 8 reset cycles, no lane data bit unknown; `empty_event`, `boundary_63` and `upsets` (with the upsets of the timestamp counter and table) pass on the netlist (seed 1) | all known, one test passes | `make netlist-sim` |
| Power, typical corner, before placement, 4,000-cycle window, histogram ENABLE clear | 7.33 mW at 1e-6 and 1 MHz triggers (6.33 sequential, 0.53 combinational, 0.46 clock, 0.01 SRAM), 50.6 mW at 1e-3 (38.6, 8.76, 2.86, 0.40), 100 % of 1,102,402 cell pins annotated from the VCD | reported | `make power` |
| Layout, unit by unit, 12.5 ns, slow and fast corners, unit budgets and minimum delays of `syn/constraint.sdc` | not passed: the EoC buffer misses fast hold by 0.292 ns on its view outputs, with setup met; the event builder (eight column groups) and the column sequencer pass on the current RTL, and every other unit keeps its passing row (tables below, known issues) | every unit passes | `make pnr` |

The cells per unit of the last `make synth` (typical-library areas) are below. It ran on `763909f`, whose `rtl/` tree differs from the current one only in comments, and `make netlist-sim` and `make power` ran on its netlist.

| unit | instances | cells | share | flops | standard-cell area um^2 |
|---|---|---|---|---|---|
| EoC buffer (without its SRAM) | 8 | 121,170 | 39.0 % | 16,472 | 1,845,941 |
| stream assembler | 1 | 45,701 | 14.7 % | 2,540 | 579,198 |
| trigger manager (with the timestamp table) | 1 | 35,336 | 11.4 % | 4,667 | 642,101 |
| event builder | 1 | 24,683 | 7.9 % | 1,676 | 304,688 |
| column sequencer | 8 | 20,701 | 6.7 % | 1,720 | 297,607 |
| skid buffer | 4 | 10,391 | 3.3 % | 2,570 | 208,442 |
| ToT histogram (without its SRAM) | 1 | 9,428 | 3.0 % | 1,231 | 153,536 |
| aggregation input | 3 | 8,038 | 2.6 % | 1,806 | 161,850 |
| lane framer (with its pattern generator) | 4 | 7,897 | 2.5 % | 812 | 116,596 |
| self-trigger unit | 1 | 6,791 | 2.2 % | 1,099 | 114,873 |
| registers | 1 | 6,166 | 2.0 % | 742 | 93,383 |
| ToT packer | 1 | 5,896 | 1.9 % | 614 | 88,547 |
| hit-map encoder | 1 | 5,320 | 1.7 % | 658 | 84,080 |
| lane distributor | 1 | 1,959 | 0.6 % | 241 | 30,180 |
| block splitter | 1 | 535 | 0.2 % | 73 | 8,347 |
| timestamp counter | 1 | 501 | 0.2 % | 48 | 6,831 |
| status capture | 1 | 214 | 0.1 % | 87 | 5,583 |
| command decoder | 1 | 203 | 0.1 % | 37 | 3,638 |
| power controller | 1 | 111 | 0.0 % | 0 | 1,765 |
| glue logic in `sby_top` | 1 | 12 | 0.0 % | 0 | 112 |

The EoC buffers now hold most of the cells. Each keeps the 12 entries that
the builder reads in a ring with four 12:1 view muxes, where the builder
used to hold six entries per group behind a five-way mux for every pop
count. The earlier 535,256 cells came from one flat ABC mapping of the whole
block, which duplicates far more logic than a mapping per unit.

The layouts of `make pnr` (extracted parasitics, propagated clocks, slacks
in ns). Each row gives the RTL commit it was laid out from, the SDC it was
signed off against, by the first eight digits of the SDC's SHA-1 as
`syn/pnr.sh` records them, and the hold margin of its repair. The release
candidate is `a6ea4b2`, whose RTL is that of `775780d`: against `765137a`
only the event builder's select changed. Its SDC is `fcd143b5`, which
differs from `f01648b3` only in the EoC buffer's SRAM hold uncertainty. The
rows laid out from `e1f5f40` cover units whose RTL has not changed since
(the package gained only the histogram's constants and read-back field,
which these units do not use). A unit whose RTL and port budgets have not
changed since its layout keeps its row with the SDC it was signed off
against:

| unit | cells | core side um | setup slow | hold slow | setup fast | hold fast | run time | RTL | SDC | hold margin | verdict |
|---|---|---|---|---|---|---|---|---|---|---|---|
| registers (clock request from flops, histogram registers) | 4,674 | 380 | +0.18 | +0.37 | +1.26 | +0.14 | 45 min | 765137a | f01648b3 | 0.2 | pass |
| status capture | 516 | 130 | +3.37 | +0.55 | +4.03 | +0.07 | 3 min | 765137a | f01648b3 | 0.1 | pass, second attempt (the first stopped at the buffer cap of the hold repair at 0.2 ns) |
| power controller (28 branches) | 185 | 130 | +0.21 | +0.34 | +0.68 | +0.25 | 1 min | 765137a | f01648b3 | 0.2 | pass |
| lane distributor | 2,296 | 250 | +0.57 | +0.28 | +0.83 | +0.05 | 14 min | 765137a | f01648b3 | 0.2 | pass |
| skid buffer | 43 | 130 | +0.50 | +0.26 | +1.38 | +0.20 | 1 min | 765137a | f01648b3 | 0.2 | pass |
| lane framer (with its pattern generator) | 2,396 | 320 | +0.42 | +0.29 | +0.77 | +0.06 | 24 min | 765137a | f01648b3 | 0.2 | pass |
| command decoder | 312 | 130 | +0.75 | +0.34 | +2.07 | +0.18 | 2 min | 765137a | f01648b3 | 0.2 | pass |
| block splitter | 927 | 140 | +4.36 | +0.24 | +5.32 | +0.19 | 7 min | 765137a | f01648b3 | 0.2 | pass |
| column sequencer | 3,731 | 340 | +2.62 | +0.34 | +4.97 | +0.16 | 41 min | 765137a | f01648b3 | 0.2 | pass |
| stream assembler | 33,369 | 1,320 | +0.24 | +0.46 | +4.34 | +0.19 | 1 h 48 | e1f5f40 | f01648b3, laid out against 449ec7b2 | 0.2 | pass |
| EoC buffer, three SRAM macros, registered view | 20,054 | 1,320 | -0.118 | -0.034 | +1.287 | -0.136 | 1 h 31 | 765137a | fcd143b5 | 0.2, SRAM pins 0.45 | FAIL, pop input and SRAM data pins (known issues); earlier runs -0.27 (e1f5f40, 449ec7b2, margin 0.45) and -0.33 (0.4 ns setup margin in the repair), each with hold met, and one that did not finish |
| ToT histogram, three SRAM macros | 14,417 | 990 | +0.08 | +0.51 | +1.25 | +0.24 | 54 min | 765137a | f01648b3 | 0.4 | pass, second attempt (the first, with the repair at 0.2 ns, missed slow-corner hold by 0.07 ns on an SRAM data pin: 12,831 cells, +0.30, -0.07, +1.25, +0.01; an earlier run was stopped in routing with no figure) |
| event builder, eight column groups | 30,973 | 1,740 | -0.163 | +0.454 | +1.309 | +0.190 | 1 h 53 | 775780d | fcd143b5 | 0.2 | FAIL, view to the beat register, view to pop +0.24 (known issues); on 765137a -0.191 on view to pop (30,292 cells, 2 h 52), and one run that did not finish |
| ToT packer | 9,554 | 710 | +0.30 | +0.47 | +1.01 | +0.13 | 1 h 32 | 765137a | f01648b3 | 0.2 | pass |
| trigger manager | 14,548 | 870 | +0.19 | +0.49 | +1.22 | +0.20 | 2 h 17 | 765137a | fcd143b5 | 0.2 | pass |
| hit-map encoder | 9,227 | 710 | +2.18 | +0.46 | +3.04 | +0.11 | 1 h 19 | 765137a | fcd143b5 | 0.2 | pass |

The self-triggered mode, which landed after the candidate, changes the
trigger manager, the registers, the event builder, the stream assembler, the
lane distributor, the power controller, the status capture and the top, and
adds the self-trigger unit and the timestamp counter. After it the select
decodes the next event's slots per start (`0a17bf3`), and the SDC gives the
registers' clock request 6.0 ns, the trigger manager's pointers 2.8 ns with
8.7 ns for their receivers, and the table's read data 6.9 ns in the manager
and 4.6 ns in the builder. The units below are those whose RTL or budgets
changed since the candidate, signed off against the current SDC
`da13b136` with `syn/pnr.sh --signoff` after their layouts (the layouts ran
against `29d70f06`, `54520155` or `7794834c`, which differ only in those
budgets). The mode's units were laid out from a commit whose `rtl/` tree is
that of `cd96305`, and the RTL commits after `0a17bf3` change no synthesized logic.
Every other unit keeps its row above, since its RTL and budgets have not
changed:

| unit | cells | core side um | setup slow | hold slow | setup fast | hold fast | run time | RTL | SDC | hold margin | verdict |
|---|---|---|---|---|---|---|---|---|---|---|---|
| trigger manager (timestamp table) | 43,573 | 1,530 | +0.106 | +0.612 | +1.880 | +0.244 | 1 h 49 | cd96305 | da13b136 | 0.2 | pass after the pointer and read-data budget moves. Against the SDC of its layout it missed by 0.251 ns on the table read path, and its global route had shown -0.51 ns on `o_alloc_ptr`. An earlier run was stopped in routing with no figure |
| stream assembler | 37,697 | 1,660 | +0.823 | +0.461 | +4.370 | +0.190 | 2 h 10 | cd96305 | da13b136 | 0.2 | pass (an earlier run was stopped in routing with no figure) |
| event builder, eight column groups | 31,427 | 1,790 | -0.454 | +0.454 | +1.322 | +0.188 | 1 h 54 | 0a17bf3 | da13b136 | 0.2 | FAIL, `i_alloc_ptr` to `o_pop` and view to the beat register (known issues); -0.318 against the SDC of the layout |
| registers (self-trigger registers, timestamp read) | 5,656 | 410 | +0.124 | +0.397 | +1.273 | +0.114 | 28 min | cd96305 | da13b136 | 0.2 | pass, second attempt (the first missed by 0.086 ns with the request at 5.0 ns) |
| column sequencer | 3,719 | 340 | +2.567 | +0.345 | +4.635 | +0.140 | 23 min | 2cec1b7 | da13b136 | 0.2 | pass |
| EoC buffer, three SRAM macros | 20,054 | 1,320 | -0.118 | -0.034 | +1.287 | -0.136 | 1 h 31 | 765137a | da13b136 | 0.2, SRAM pins 0.45 | FAIL, the candidate's layout signed off again with the same figures (known issues) |
| self-trigger unit | 8,668 | 500 | +4.544 | +0.460 | +6.789 | +0.137 | 1 h 03 | cd96305 | da13b136 | 0.2 | pass |
| timestamp counter | 661 | 140 | +0.161 | +0.321 | +1.234 | +0.141 | 7 min | cd96305 | da13b136 | 0.2 | pass |
| power controller (29 branches) | 198 | 130 | +0.234 | +0.354 | +0.693 | +0.253 | 2 min | cd96305 | da13b136 | 0.2 | pass |
| status capture | 534 | 130 | +3.206 | +0.293 | +3.991 | +0.069 | 4 min | cd96305 | da13b136 | 0.1 | pass |
| lane distributor | 2,421 | 250 | +0.402 | +0.256 | +0.799 | +0.073 | 20 min | cd96305 | da13b136 | 0.2 | pass |

The layouts of the select's pointer register and of the aggregation input
(the `rtl/` tree of `bd61a2d` for the builder and the EoC buffer, whose
files the aggregation input did not change, and of `9f913ca` for the rest):

| unit | cells | core side um | setup slow | hold slow | setup fast | hold fast | run time | RTL | SDC | hold margin | verdict |
|---|---|---|---|---|---|---|---|---|---|---|---|
| event builder, eight column groups | 30,895 | 1,790 | -0.072 | +0.462 | +1.484 | +0.187 | 1 h 43 | bd61a2d | 88d475a7 | 0.2 | FAIL, view ITAGL to the select's beat register with no hold delay cell on it; the first layout of the register (30,813 cells, SDC 3b8e96ba) missed by 0.257 ns behind three hold delay cells on the segment-end register, which the view's 0.8 ns minimum removed |
| EoC buffer, three SRAM macros | 21,103 | 1,320 | -0.061 | +0.194 | +1.374 | -0.276 | 1 h 34 | 9f913ca | 182c4b2c | 0.2, SRAM pins 0.45 | FAIL, `i_pop` to the ring's view flops, and the view's 0.9 ns hold at the fast corner on an ITAGL bit; the first layout on this plan (21,435 cells, SDC e988d8d8) missed by 0.077 ns (pop behind a 0.63 ns hold cell) and 0.200 ns of payload hold; two more were stopped after their global routes (-0.10 and -0.06 ns on the payload) |
| aggregation input | 3,733 | 350 | +0.443 | +0.449 | +1.964 | +0.175 | 26 min | 9f913ca | 182c4b2c | 0.2 | pass |
| lane distributor (third source) | 2,949 | 270 | +0.293 | +0.278 | +0.738 | +0.120 | 37 min | 9f913ca | 182c4b2c | 0.2 | pass |
| registers (aggregation registers and counters) | 6,936 | 460 | +0.185 | +0.453 | +1.256 | +0.107 | 44 min | 9f913ca | 182c4b2c | 0.2 | pass |
| power controller (35 branches) | 238 | 130 | +0.235 | +0.371 | +0.693 | +0.260 | 1 min | 9f913ca | 182c4b2c | 0.2 | pass |
| status capture | 592 | 130 | +3.140 | +0.315 | +3.968 | +0.071 | 4 min | 9f913ca | 182c4b2c | 0.1 | pass |

The layouts of the current RTL (the EoC buffer's empty flag without the open
row and its chip select blocked in reset, the column sequencer's closed-lap
flop), against the current SDC `182c4b2c`. The EoC buffer's and the event
builder's clock port is placed on the edge nearest their flops
(`syn/pnr_io_clock.tcl`). The `rtl/` tree of `84b0f6a` differs from that of
`6ed736c` and `04e751e` only in comments:

| unit | cells | core side um | setup slow | hold slow | setup fast | hold fast | run time | RTL | SDC | hold margin | verdict |
|---|---|---|---|---|---|---|---|---|---|---|---|
| column sequencer (closed-lap flop) | 3,744 | 340 | +2.668 | +0.372 | +4.765 | +0.157 | 35 min | 04e751e | 182c4b2c | 0.2 | pass |
| EoC buffer, three SRAM macros | 20,963 | 1,320 | +0.427 | +0.128 | +1.530 | -0.292 | 32 min | 84b0f6a | 182c4b2c | 0.2, SRAM pins 0.45 | FAIL, fast hold of the view outputs, 0.90 ns required and 0.61 ns reached on `o_ent[95]` with no delay cell on it (known issues). The first layout of this RTL, with the clock port at a corner (20,378 cells, 47 min), missed by 0.068 ns of slow setup (`i_pop` behind a 0.59 ns hold delay cell) and 0.291 ns of fast hold |
| event builder, eight column groups | 30,902 | 1,790 | +0.057 | +0.466 | +1.457 | +0.189 | 2 h 04 | 84b0f6a | 182c4b2c | 0.2 | pass, worst path from the view (`i_ent`) to `o_pop`. Its RTL has not changed since `bd61a2d`, whose layout with the clock port at a corner missed by 0.072 ns; its global route showed -0.21 ns against -0.05 ns with the port placed |

The global routes were read before detailed routing and had no overflow (EoC buffer 10.1 %, event builder 12.9 % of the routing resources). The EoC buffer's outputs that must hold 0.9 ns or more after its clock port are repaired before detailed routing, on global-route parasitics that put its ring flops' clock at 0.69 ns at the fast corner, where the extracted wires give 0.40 ns.

The builder's global route used 12.8 % and the EoC buffer's 10.9 % of the
routing resources, with no overflow. In the EoC buffer's layout the global
router's antenna repair ran without GRT-0183 and left no violation, but the
detailed router still found some on the real wires, so diodes came after the
last hold repair again.

Their global routes were read before detailed routing and had no overflow
(trigger manager 10.9 %, stream assembler 9.4 %, event builder 12.3 %,
registers 11.2 % of the routing resources).

Earlier layouts that no longer sign anything off: the registers before the
status capture (-0.04 ns slow setup on `i_hit_limit_trunc` to `o_clk_req`
after two attempts), the event builder at two column groups (15,763 cells,
+0.33 ns slow setup on the view-to-pop path's earlier 5.5 ns budget), the
EoC buffer before its view was registered (21,672 cells, -0.22 ns slow
setup on its pop input), and the stream assembler's layout against SDC
`511585a6`, whose minimum delays did not compose. Every global route of
this run had no overflow (the stream assembler 11.8 % of its routing
resources, the EoC buffer 10.9 %, the event builder 11.9 %, the lane
framer 9.8 %), so the long detailed routing comes from Metal2 spacing and
shorts in the router's first passes, not from global congestion.

Every passing unit is routed with no unrouted net and no router DRC
violation, and so is the EoC buffer. The EoC buffer's macros sit in a 40 um
halo and join VDD!, VDDARRAY! and VSS! from Metal4 by Metal5 stripes. The
trigger manager, the stream assembler and the event builder are laid out at
0.30 core utilization and 0.42 placement density, which removed their
router congestion. The cells are those of the routed layout with signal
pins, so fill and tap cells are not counted.

Timing composes as follows. Each unit is timed alone against one SDC, in
which a port's budget is the time the unit's own logic may use on it. For
every connection that passes through logic in both units, the two budgets
add up to at most 12.5 ns less a 1.0 ns wire margin (0.5 ns less again
through the OR of a shared clock request in `sby_top`). Each layout starts
its clock at the unit's clock port, so the unit's own insertion delay is
already inside its budgets. The block therefore meets 12.5 ns at the slow
corner when every unit passes, every wire between units fits its margin, and
the top-level clock tree is balanced at the unit clock ports within the skew
that `doc/timing.rst` ("Clock skew between units") allows. `doc/timing.rst`
lists the connections and their budgets.

The formal checks, with their kind, size and depth:

| check | tasks, kind and depth | size |
|---|---|---|
| trigger manager | `prove` unbounded (k-induction, depth 3) with both trigger sources, the refusal of commands while `SELF_TRIG.ENABLE` is set or a self-trigger is due, and the timestamp stored beside the tag; `reset` bounded at depth 6, `cover` at depth 10, `cover_full` fills all 64 ITAGs and reaches the refusal of the next trigger and two refusals in one cycle (depth 68) | full |
| self-trigger unit | `prove` unbounded (k-induction, depth 2) against a reference built from the ports and a shift register of candidates: the candidate rule with its dead time, exactly one request per candidate exactly in its due cycle and in order, none without a candidate, nothing left after a clearing write or reset, the tag; `spacing` bounded at depth 40 (past two rings): requests at least the dead time apart; `cover` at depth 40 | 32-bit ring for `prove` and `cover`, 16-bit for `spacing` |
| timestamp counter | `prove` unbounded (pdr) with upsets in one copy, `cover` at depth 8 | full |
| TMR register | `prove` unbounded (pdr), `cover` at depth 8 | full |
| lane distributor | `prove` and `readback` unbounded (pdr), with the three neighbor sources as free inputs: our data and read-back blocks in order, none lost or duplicated, each input's followed block dealt once and in order, no neighbor block dealt while the deal has chip ID off, every waiting neighbor block and owed cut dealt before the markers of a chip-ID-off change, and one of our blocks dealt within four deals while ours wait; `readback` also includes a format change that reaches the new deal within 5 cycles in which the framers it needs show ready and no neighbor block is dealt; `track` unbounded (k-induction, depth 3), `cover` at depth 24 | full |
| aggregation input | `prove` unbounded (pdr): forwarded blocks leave the FIFO in arrival order, none duplicated or invented, a cut only after a forwarded prefix whose next block was dropped, at most one cut per stream, none after a stream whose first block was dropped, no data before the start rule is met, no FIFO overflow, and the counts and clock request against a reference in the harness; `cover` at depth 24 (a cut, a neighbor link test, a full FIFO) | FIFO of 4 entries, input 1, both branches on one clock; at 8 entries pdr did not finish in 25 minutes and bmc found nothing to depth 16 (not in `make formal`) |
| command decoder | `prove` unbounded (pdr), `cover` at depth 12 | full |
| EoC buffer | `bmc` bounded at depth 9 | full |
| EoC buffer | `deep_order` and `deep_rest` bounded at depth 11, past the SRAM round trip (step 10); `overflow` and `overflow_no_trunc` bounded at depth 14 and 16, with real drops; covers at depth 12 and 14 | 4 rows, 2 flag rows, 3 ring entries |
| EoC entry ring | `prove` unbounded (k-induction, depth 2): one-hot head, tail at the head plus the count, arrival order in the slots, held count; `prove_view` unbounded (k-induction, depth 2): view a valid prefix from the head, pops in arrival order, a watched entry unchanged from its append to its pop, assuming the invariants of `prove`; `cover` at depth 16; clear and reset in any cycle | full, 12 entries |
| event builder | `order` bounded at depth 9: regions in ccol and qrow order within an event, events in ITAG order, nothing after a stream end in a beat; `order_clear` the same with clears in any cycle, bounded at depth 9; `once` bounded at depth 9: a chosen entry leaves at most once and before its event ends; `progress` bounded at depth 14: with the output ready and the next event complete, the output is empty at most 2 cycles in a row; `cover` at depth 9 | select with 2 groups |
| event builder, hit-limit stage | `limit` unbounded (k-induction, depth 3) against a reference with a per-event hit counter: dropped regions, truncation flags, configuration snapshot, handshake, no beat with two streams; `limit_wide` bounded at depth 4 for every 16-bit limit; `limit_cover` at depth 5 | hit limits 0 to 31 in the proof, no clear |
| ToT histogram | `prove` unbounded (k-induction, depth 2) with twelve invariants on the unit's registers; `bmc` bounded at depth 11: for a watched row and bin a `HIST_DATA` read returns the saturating count of the regions counted into it, with clear and reset in any cycle; `control` bounded at depth 24 with the SRAM's read data left free; `cover` at depth 24 | 2 rows, 2-bit counters |
| event builder, mark stage | `mark` unbounded (k-induction, depth 3): islast, isneighbor and first in ccol against a reference with the previous surviving region, across beats, the retire count and the hit-limit strobe; `mark_cover` at depth 5 | no clear |

Every formal property except the entry ring's arrival-number checks also
runs as a concurrent assertion in simulation. Those number the entries
through a field that only the formal harness writes, and in simulation the
ring compares its view and count with a queue model of the appended entries
instead.
Those of the trigger manager, TMR register and EoC buffer are written in the
assertion section of each module. The command decoder's and the event
select's are kept once, in `sby_cmd_decoder_check` and
`sby_event_order_check`, which hold each property in both forms and are
instantiated in the formal harness and in the module's assertion section.
The lane distributor's checker and the hit-limit and mark checkers live
under `dv/formal` and are bound into every top-level test (and the builder's
unit test) by `dv/tb/sby_tb_bind_lane_distributor.sv` and
`dv/tb/sby_tb_limit_bind.sv`. The histogram's checker is bound the same way
by `dv/tb/sby_tb_bind_tot_hist.sv`. `doc/microarchitecture.rst` maps each lane
distributor property to its twin.

## Release 1.0

Release 1.0 is not declared, because the EoC buffer still misses its
layout (known issues). The current RTL changes the EoC buffer's empty flag
and chip select and the column sequencer's rule for late answers and beats.
Both units and the eight-group event builder were laid out again against
the current SDC `182c4b2c`, the EoC buffer and the builder with their clock
port on the edge nearest their flops (`syn/pnr_io_clock.tcl`). These were
run on the current RTL:

| check | result |
|---|---|
| `make unit-timing` | 19 of 19 units met, 67 connections through logic and 154 minimum-delay pairs ok |
| `make synth` | 311,053 cells, 27 macros, +3.875 ns before placement |
| `make netlist-sim` | control outputs known after reset, `empty_event`, `boundary_63` and `upsets` pass on the netlist |
| `make power` | 7.33 mW at 1e-6, 50.6 mW at 1e-3 |
| `make formal` | 44 of 44 tasks pass, the EoC buffer's and the select's with the empty flag that leaves out the open row |
| `make pnr` | the event builder and the column sequencer pass; the EoC buffer misses fast hold by 0.292 ns; every other unit keeps its passing row, since its RTL and budgets have not changed |

Against "all features, no known data corruption or hang": every feature of
the first release, the link test patterns, the ToT histogram, the
self-triggered mode and the aggregation input are built and tested at the
top, and no known issue below is a data corruption or a hang. The EoC
buffer's layout miss is the item that stands against the release.

## Known issues

Each line is a missed target, a check not yet run, a feature not yet built
or a weakness found, with its reason. No test is in
`dv/tests/known_failures.txt`.

- Layout. `make pnr` does not pass, so release 1.0 is not declared. The
  EoC buffer misses fast hold by 0.292 ns on its view outputs (SDC
  `182c4b2c`), which must hold 0.9 ns (1.2 ns for the payload bits) after
  its clock port, with setup met at +0.427 ns. Its hold repair runs before
  detailed routing, on global-route parasitics that put the ring flops'
  clock 0.29 ns later at the fast corner than the extracted wires do, so
  those outputs get no delay cell. The first layout of the current RTL also
  missed slow setup by 0.068 ns on `i_pop` behind a hold delay cell, which
  the clock port on the edge nearest the flops removed. Delay cells placed
  after detailed routing on extracted parasitics were tried outside the
  flow: the router's second pass could not read back some of its own
  pin-access shapes (DRT-1010), and with those nets cleared it started with
  over 200,000 violations, so no such step is in the flow. A hold repair on
  extracted parasitics, or a registered boundary between the builder and
  the EoC buffer, is the next step.
- CI wall time depends on the machine's speed at the time. Runs of the same
  tests on these 8 cores have taken 1.5 to 1.9 times as long as others in
  every stage, the single-threaded lint included, so a slow run could take
  the 20.8 minutes measured to more than the 30 minutes of the target. The
  cause of the variation was not found.
- The trigger manager's layout passes with +0.106 ns only after two budget
  moves toward it. Its table with the timestamps gives a 1,530 um core and
  about 1.05 ns of clock latency at the slow corner, which counts against
  its voted outputs. The table read's through path has 12.5 - 3.0 - 5.6 =
  3.9 ns and the pointers 2.8 ns. A denser core or a registered read would
  give it room. Neither was tried.
- The event builder's path from the EoC view to the pop (`i_ent_valid` and
  `i_ent` to `o_pop`) is its critical loop. In `make unit-timing` it shows
  +0.751 ns on the ABC netlist and +0.980 ns after buffering, and its
  eight-group layout keeps +0.057 ns on it, the layout's worst setup slack.
- `make synth` puts the event builder and the eight EoC buffers at 145,853
  cells, above the 140,000 of their target, although the EoC buffers'
  standard-cell area fell by 16,350 um^2. Each buffer has 1,443 more cells
  than in the run before the empty flag left out the open row, while its
  netlist in `make unit-timing` has 942 fewer, so the rise comes from the
  mapping of the whole-block run.
- `top_reset_short_gate_off` catches a chip select that fires at a reset
  edge only with one-cycle resets, and not with every one of them, since
  it depends on the serializer's phase. Each run has 20 of them. Seeds 1
  and 2 failed on the RTL with that fault, and another seed may pass on
  it. `top_watermark_high_random` seed 1 passed on the RTL with the hang
  at a watermark of 384 and above, and seeds 2 and 3 failed on it.
- The C model does not predict `COL_ERRORS`. The tests of wrong and late
  ITAGLs (`top_col_*_after_*`, `top_col_beats_across_reset`) count the
  beats they send at the ports and take the expected counts from the
  specification's rules.
- The scoreboard's check that a refusal comes only with 64 in flight counts
  an event as in flight until its stream's last block is decoded, which is
  later than its retirement at the builder. A design that refused at 60 to
  63 in flight behind held serializers could pass it, and acceptances above
  64 are not checked there. Only `top_refuse_retire`, `top_st_refuse_retire`
  and the `IN_FLIGHT` reads of `top_st_cmd_refused` pin the exact limit.
- `top_st_enable_clear_pulse` checks the self-trigger branch's clock off
  only from W + 4 after the `ENABLE` clear, so up to three extra clocked
  cycles would pass it.
- The refusals taken from the output by tag and timestamp run only when every
  event of a test carries its timestamp, so they do not run in
  `top_st_format_ts_backlog` or `top_st_reset_mid_run`. Each test prints
  whether they ran.
- The EoC buffer's pop input has 2.2 ns and its registered view 2.4 ns. The
  view keeps room for the clock latency of the buffer's layout (0.75 to
  0.91 ns at the slow corner in its last run), its output wire and hold
  delay, and its last run keeps +0.33 ns on the view's outputs. `make
  unit-timing`, which has no clock latency, shows +0.061 ns on the pop
  input (to the ring's view flops) after sizing. ABC maps the empty flag
  that leaves out the open row onto a deeper pop path, which took 0.31 ns
  of the +0.374 ns it showed before, although the buffer has 942 fewer
  cells before sizing.
- The SDC picks the payload bits of the EoC view (`o_ent`, `i_ent`) by their
  offsets in the 100-bit `sby_entry_t`. A change of that struct's field
  order must be carried into the SDC by hand, and no check ties the two.
- Whole-block timing is before placement, with zero wire length and an
  ideal clock (no clock tree, no gating-cell delay), so placement will use
  part of the +3.875 ns. The figure `make synth` prints before buffering is
  not a timing result. The cell count depends on how ABC is split (535,256
  cells flat for an earlier RTL, 311,053 one unit at a time now). Between
  two runs of `make synth` the units whose RTL had not changed moved by up
  to 624 cells (the ToT histogram), so a cell count holds for its own run.
- Unit timing is before placement, without wire load or clock latency. It
  times the reset input only after sizing, when the reset is buffered. In
  layout a unit's own clock latency counts against its outputs.
- There is no top-level clock tree and no extracted wire between units.
  `doc/timing.rst` ("Clock skew between units") states the room the budgets
  leave, 0.1 ns of skew between unit clock ports on each connection, and
  the tree must be balanced at the unit clock ports, with a delay on the
  ungated branches of the command decoder, the timestamp counter and the
  status capture that matches the gate. No run checks this. The
  composition of the wire margins from the layouts' clock
  insertion delays was dropped with the home-made sign-off scripts, and so
  was the open-net check on the extracted parasitics, so an open inside a
  routed net is caught by nothing (the flow's LVS is not run). The stock
  latency report covers flops and SRAM macros only, so the power
  controller's gate delay (0.61 to 0.67 ns at the slow corner in the earlier
  sign-off) is no longer measured.
- The minimum delays compose on every connection between units (driver
  hold at least the receiver's input minimum plus 0.1 ns of skew), and
  `make unit-timing` checks all 154 connections. The block's own inputs
  assume 0.2 ns, so the matrix, the command source and the serializers must
  hold their data 0.3 ns after the edge at our clock port. Nothing checks
  that side, because there is no top-level layout.
- The event builder's retire count moved 1.0 ns of its pair's budget from
  the trigger manager, because the builder's path from `i_ready` had only
  1.0 ns and showed +0.02 ns after clock tree synthesis in an earlier
  layout.
- `doc/timing.rst` lists `o_alloc_ptr`, `o_retire_ptr` and `o_cfg` with the
  connections, but `make unit-timing` finds no path through logic on both
  sides of them.
- The EoC buffer's clock request does not read the pop input, which comes
  too late from the event builder for the gate. Its clock therefore runs
  while the entry ring holds entries or rows are stored, even when the
  builder does not pop. At 1e-3, 31.2 % of flops are clock-enabled.
- The lane distributor forces the lanes' power-down from the reset input
  within the cycle, so `o_lane_pd` has a path from `i_rst_n` and a 4.0 ns
  budget.
- `make netlist-sim` and `make power` run on the netlist before placement,
  with no clock tree and no timing, three tests and one power window of
  4,000 cycles on seed 1. The VCD time stamps are divided by 4 to the
  12.5 ns period, because the testbench clock runs at 50 ns. The Verilator
  build of the netlist takes about 45 minutes, and Verilator alone holds
  10.2 GB while it converts the netlist, so it runs only outside CI. Beside
  other simulation builds it was stopped once by the kernel's out-of-memory
  handler.
- The EoC buffer's full-size formal check is bounded at depth 9, which does
  not fill its 12-entry ring. Its deep checks run at a reduced size (three
  ring entries), start the data registers at zero and allow no clear and no
  reset after the first. Random initial data, clear and reset are checked
  only at full size to depth 9. The ring alone is proved unbounded at full
  size.
- The event builder's select proofs are bounded (depth 9, and 14 for
  progress), at 2 groups with at most 2 or 3 events in the select, a
  constant configuration and no clear except in `order_clear`. In
  simulation the progress property counts only while every EoC buffer's
  empty flag is high, which leaves out an open combining row, with a bound
  of 2 cycles, and the rule that a followed flag-only
  entry ends its event truncated is reached in formal only.
- The hit-limit and mark proofs drive no clear (clears are checked in
  simulation only), prove the hit limit unbounded for limits 0 to 31 and
  bounded at depth 4 for larger ones, hold ToT (and, for the mark stage, the
  hit map) at zero, and name RTL registers in their induction lemmas. Their
  checkers are stricter than the specification: they expect exactly one beat
  of latency in the hit-limit stage and one hit-limit strobe per cycle while
  one is owed, so a legal RTL change can break them.
- The specified overflow capacity of 396 regions per group is exact only
  with the builder held in an older event. `top_eoc_overflow_oldest`, where
  the builder drains the segment itself, checks the specified lower bound
  and the prefix rule. It also compares EOC_OVERFLOW with the regions missing
  from the output, which is a comparison of two design outputs. The 396
  figure includes the EoC buffer's 12-entry ring.
- M06 is proved equivalent with Yosys `equiv_induct` on `sby_event_select`,
  not with eqy, because eqy cuts its partitions at matched flops and cannot
  relate `started_r` and `last_r`. The base case rests on both copies
  leaving reset in the same state.
- M53 is waived. It inverts the ring-size guard of `sby_self_trigger`,
  which at the shipped 1,024-bit ring only selects a generate block holding
  an elaboration `$error`. The simulation build keeps that `$error` as a
  warning under `-Wno-fatal`, the logic is unchanged and a build error is no
  kill, so no test can catch it.
- `make mutants` builds each testbench once with every planted line behind
  a run-time select, so a mutant's copy is not an exact one-line build. Each
  copy must pass its tests with no mutant selected before its kills count.
- At 1e-6 each point of `top_tree_vs_plain_low_occ` rests on 40 events with
  hits. `top_encoder_rate` reads the encoder's ports, so it does not run on
  the netlist.
- The simulation twins of the lane distributor's tracking properties follow
  every seventh accepted block, and cannot check that its data appears
  nowhere else, because simulation payloads are not unique. No planted fault
  made `a_tracked` fail first in simulation. The formal-only assumptions on
  the proof's free inputs have no simulation form, and the checkers' cover
  properties are not read by `make coverage`.
- `top_readback_full_meet`, `top_write_meets_wait` and
  `top_in_flight_meets_trigger` drive the three timed meetings of
  `doc/interface.rst`. The leave of a block from the read-back queue and the
  retirement of an ITAG are not seen at the ports, so these tests find the
  meeting cycle from their sweeps. The read-back test knows it only to one
  of two adjacent cycles. The retirement cycle is taken from the refusal of
  a 65th trigger, assuming identical trials retire in the same cycle. A read
  of IN_FLIGHT cannot sample 3 cycles before to 1 cycle after the strobe of
  the trigger next to it on the command port, so only the last two cycles of
  a strobe's window are checked. `top_write_meets_wait` still allows 3
  cycles for the abort after a COL_TIMEOUT write and the read after an
  EOC_WATERMARK write. `top_timeout_write_exact`,
  `top_watermark_write_exact`, `top_watermark_raise` and
  `top_service_period_raise` check the exact cycles and outcomes that the
  specification now gives for raises and lowerings. `top_watermark_raise`
  also writes EOC_WATERMARK around the last beat of a column read, which
  checks the cycle in which a region from a column bus starts to count in
  the free count. Its expected read cycles rest on the rule that the next
  column's read can go in the cycle of the current column's last beat, which
  the interface specification ("Column bus") now states. The case leaves the
  free count's rules for the end of a segment unchecked.
- The meeting tests were mended after planted faults on copies of the RTL:
  clear_meets now fails when no gap puts the clear in the strobe's cycle, col_error_idle requires the group's branch to be gated before each
  error, sync_cuts reads a register after a cut write, readback_lane_change
  has read-back blocks fall due while markers wait, and format_snapshot has
  a FORMAT write land inside an open stream of six events. That last trial
  reaches a beat of its own only for this seed's event lengths. The reach
  checks of col_error_idle and readback_lane_change read design names
  (`u_power_ctrl.o_en`, `u_gls_probe.branch_en` on the netlist,
  `u_lane_distributor.change_r`), so readback_lane_change fails on the
  netlist by design.
- On a clear, `sby_event_order_check` restarts from what it has seen leave
  the builder, and `order_clear` checks order across clears only with the
  later stages left out, bounded at depth 9 (about six cycles of output),
  with no trigger allocated in a clear's cycle. `top_clear_event_end`
  reaches a clear in the cycle of an event's last beat and compares the
  first region after a clear with those sent before it, but it reads the
  builder's output handshake, so it fails on the netlist by design, and no
  planted fault made its clear-specific checks fail first (the scoreboard or
  an RTL assertion caught each). The checker's cover of a followed entry
  seen to its event's end exists only in formal, and no cover task drives a
  clear.
- The lane distributor's `a_change_progress` counts only the cycles in which
  every framer that a pending format change still needs shows ready, and
  requires the new deal by the fifth of them. It says nothing about a change
  whose needed framers are never ready together. Its cover at the bound,
  `c_change_at_bound`, is reached only by the formal cover task.
  `a_ready_without_block` compares ready, while no block is shown, with the
  checker's own record of open changes, read-back blocks owed and framer
  room. It holds the distributor to its exact choice there, so a legal
  change of that choice would fail it.
- Planted faults in the shared input-order tracker of the hit-limit and mark
  checkers (`fv_input_order`) were caught only in the induction step of
  `limit` and `mark`, which counts as a failure, never as a base-case trace.
  `limit_wide` and the covers caught neither, and a fault that loosens the
  order rule passed `unit_event_builder`.
- Binary-tree mode with one cluster size at a time reaches 89.2 % payload
  utilization for single pixels along phi and 90.1 % along eta, and 94.0 to
  98.4 % for sizes 2 to 10, with at least 31 events waiting, so a stage
  ahead of the lanes limits the single-pixel workloads. Which stage was not
  measured. The 90 % target is for random clusters, which reach 98.1 %.
- `top_readout_pace` runs at the nominal two-cycle column latency with no
  beat gaps and EOC_WATERMARK 16. Its bound is 3 + regions + columns with
  hits per event and group, with 2 cycles of testbench slack.
- `top_clear_busy_units` and its cover points read internal handshakes of
  `sby_top`, so they do not run on the netlist. A unit counts as busy when
  its valid is high, a probe is owed, a read is open or a framer is not
  empty, so a stalled handshake is not told apart from a flowing one. The
  earlier clear tests never find the lane distributor busy at a clear.
- `top_utilization_single_sizes` keeps 32 events waiting rather than sending
  triggers at saturation, to keep its drain short, and takes about 3 minutes
  on the coverage model.
- In simulation there is no upset input, so the assertion twins of the TMR
  register's upset properties check the count against the disagree flags.
- The EoC buffer's unit testbench takes region contents, allocation
  distances and its random-traffic phases from `+SEED`, but the segment
  lengths of its directed phases are fixed. Its throughput and drain figures
  were the same for seeds 1 to 3.
- The abort rule for the younger of two outstanding probes (the first cycle
  past the bound in which no column of the older probe is aborted) was
  stated in `doc/interface.rst` from the RTL's rule of one abort ITAGL per
  cycle. `top_probe_younger_abort` drives it with slips of 0, 1 and 2 cycles,
  but no test sends a late answer after the younger probe's abort.
- `.ci/run` installs missing tools with apt, but sby, eqy and slang are not
  Debian packages, so a machine without them stops with "required tool ...
  is not available".
- Later work from the requirements is not built: parity on the EoC buffers
  and a fine-time field.
- The aggregation input's unbounded proof runs at a FIFO of four entries
  with input 1 only. At eight entries pdr did not finish in 25 minutes and
  bmc found nothing to depth 16, which is not part of `make formal`. The
  harness's reference for the counts and the clock request was written from
  the same rules as the RTL, and the unit's clock-request assertions hold
  only vacuously in gated simulation, so they are checked in the proof
  alone.
- After reset our format has chip ID off, so the deal is closed to
  neighbors. A `FORMAT` write that turns chip ID on opens it only when one
  stream of ours has passed, so software sends a trigger after enabling
  chip ID. Blocks that arrive before that are dropped and counted.
- A neighbor format marker dropped at a full FIFO leaves the receiver
  decoding that neighbor in its old format until the next marker gets
  through. The C model flags such streams and does not compare their
  contents. A neighbor reset in mid-stream leaves its open stream forwarded
  without a cut, since the input sees no drop.
- With its enable cleared while it forwards a stream, an input keeps its
  port branch on until the neighbor's next stream start, indefinitely if the
  neighbor falls silent. A cut that becomes owed after a chip-ID-off drain
  waits in its FIFO and keeps the distributor's branch clocked for as long
  as our format has chip ID off. If our chip ID changes while chip ID stays
  on, blocks already in the FIFOs were checked against the old ID.
- The testbench checks each input's forwarded blocks by value and in order
  against the C model, so it cannot check the round robin between inputs,
  which is not visible at the ports. Outcomes that depend on FIFO room near
  a clear with a cut owed are bounded, not predicted: `AGG_DROPPED` must lie
  between the blocks missing and that plus the blocks whose fate the clear
  left open. A reset epoch gets an order check only. The own share is
  asserted in `top_agg_share_one_lane` and printed by the others.
- The histogram's formal checks run at 2 rows and 2-bit counters. The
  unbounded proof rests on twelve invariants that name the unit's registers,
  so a rename must be carried into the harness and the bind. In simulation
  the bound checker watches row 0, bin 0, which some tests never count into.
  `o_saturated` is checked to come with its count and with a saturation of
  the watched counter, not to stay low otherwise.
- `top_hist_chip_clear` needs at least one region of a cleared event handed
  on after the clear, and seed 3 of it gets only one, so another seed may
  fail for want of the case rather than for a fault. `top_hist_regs` makes
  the same run for every seed. `top_hist_gating_wake`,
  `top_hist_regions_clear_in_flight`, `top_hist_first_mid_scan`,
  `top_hist_read_during_walk` and `top_hist_read_pipeline_exact` compare
  with the test's own rules from the specification, not with the C model.
- Most histogram meeting tests read the builder's output handshake in
  `sby_top` to know the cycle in which a region was handed on, so they fail
  on the netlist by design. Only `top_hist_regs` and
  `top_hist_disabled_no_hold` read the ports alone. The review case of a
  `HIST_REGIONS` write at t and a `CLEAR` at t + 3 cannot be driven, since a
  write takes 7 symbols, so the test issues the two writes back to back in
  both orders. `HIST_REGIONS` saturating at `16'hFFFF` is not tested.
- With `HIST_CTRL.ENABLE` set, a window that every event fills holds the
  readout to the histogram's one region every two cycles, as specified, so
  the calibration workload reaches 64.2 % payload utilization at four lanes.
  The utilization, encoder-rate and clock-enabled targets are measured with
  `ENABLE` clear.
- During a link test with triggers running, the stages behind the stopped
  deal hold data and keep their clocks on, so 43.6 % of flops are
  clock-enabled in a four-lane PRBS31 test at 1e-6, and the trigger table
  fills and refuses triggers. A test is meant for a chip without data taking.
- The lane monitor predicts each test lane's flips and test lanes from the
  register writes, taking the cycle in which the register holds the value
  as the start. A start delayed by pending format markers with an
  `INJECT` or a `LANES` write before it would be mispredicted, and no
  test drives that case. A pattern block sent before its test-start block is
  caught only if it equals the first or second block of that setting.
- The lane distributor's formal checks follow block kinds, not pattern
  content: the PRBS values, the counter, the fixed word and the block that
  a flip lands on are checked in simulation only. No property bounds the
  time for a test lane outside the format to send its marker and power
  down.
- A test-start block or marker that is queued but not yet taken is not seen
  at the ports, so the tests force the cases of a start block not yet
  queued only by filling the framers. No test drives an `INJECT` that
  meets a pending stop marker.
