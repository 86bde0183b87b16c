Sibuyan-ROC test plan
=====================

We verify the block from the interface specification at two levels. The
top-level testbench (``dv/tb``) drives ``sby_top`` through its ports with a
command driver, a pixel-matrix model that answers the 48 column buses, and
one serializer model per lane. Its scoreboard rebuilds the dealt sequence
from the lanes, decodes every stream with the C decoder, checks each event
against the hits that were injected for its trigger, and compares each stream
bit for bit with the C encoder. Five units (EoC buffer, event builder,
hit-map encoder, stream assembler, ToT histogram) also have testbenches of
their own under ``dv/unit``.

Every test runs in ``make test``. A top-level test is named ``top_<name>``
after its line in ``dv/tests/top_tests.txt`` (one run per listed seed), and a
unit test ``unit_<unit>`` (three seeds each).

Cover points
------------

The cover points are in ``dv/tb/sby_tb_cover.sv``, which ``tb_top``
instantiates on the top's ports. They sample those ports and the
testbench's transactions: the streams, events and regions that the C decoder
rebuilds, the truncation causes that the scoreboard predicts from the
stimulus, and the read-back bookkeeping. Only ``clear_stages_cg`` looks
inside the design. It reads the valid signals between the unit instances of
``sby_top``, which the netlist does not keep.

``make coverage`` builds every testbench with Verilator's ``--coverage-user``
besides line and branch coverage, runs every test of ``make test`` and
merges the counts. A bin is named ``covergroup.coverpoint.bin`` (a cross bin
``a_x_b``) and a cover property by its label. The run fails when the RTL's
line and branch coverage is below 90 %, or when a bin or property is never hit
and is not listed in ``dv/coverage/exclusions.txt``. A line there is either
``<file> <first>-<last> <reason>`` for RTL lines or ``cover <name> <reason>``
for a cover point.

A few terms are derived from the ports and are used in the tables below:

* A trigger command whose last symbol is in cycle t is accepted when
  ``o_mat_trig`` is seen in cycle t + 2, and refused otherwise.
* Outstanding triggers are accepted triggers whose events the decoder has not
  yet completed. A backlog is at least four of them.
* The chip is busy when the column bus carried a probe, read or beat, or a
  lane a non-idle block, in the last 32 cycles.
* A serializer stall is a non-idle block held for four cycles with ready low.
  Ready comes once every four cycles, so a slot was skipped.
* The truncation cause is the scoreboard's prediction from the stimulus:
  overflow, timeout (an answer or beat later than the timeout), column error
  (an injected bus fault) or clear. A truncated event with none of these is
  counted as cut by the hit limit.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - tests
     - cover points
   * - Command port, sync lock, every symbol
     - ``top_cmd_errors``, ``top_cmd_cut_read``, ``top_regs``, every top test
     - ``command_symbols_cg``
   * - Command errors and relock
     - ``top_cmd_errors``, ``top_cmd_cut_read``, ``top_regs`` (saturation)
     - ``command_errors_cg``
   * - Triggers, ITAGs, 64 in flight and refusal
     - ``top_burst_64``, ``top_refuse_retire``, ``top_in_flight_held``,
       ``top_reset_mid_traffic``, ``top_col_stall`` (ITAGL reuse),
       ``top_in_flight_meets_trigger``
     - ``triggers_cg``, ``in_flight_cg``
   * - Register map, clamping, read-only and unmapped addresses
     - ``top_regs``, ``top_register_fields``
     - ``register_access_cg``, ``register_clamps_cg``
   * - Counters
     - ``top_regs``, ``top_cmd_errors``, ``top_burst_64``, ``top_col_stall``,
       ``top_col_errors``, ``top_eoc_overflow``, ``top_counter_race``,
       ``top_upsets``, ``top_counter_clear``
     - ``counters_cg``
   * - Read-back queue and service period
     - ``top_service_period``, ``top_regs``, ``top_readback_full_meet``,
       ``top_write_meets_wait``, ``top_service_period_raise``
     - ``readback_cg``, ``lane_blocks_cg``
   * - Column bus: probes, reads, beats, checks and timeout
     - ``top_probe_overlap``, ``top_last_column_hit``, ``top_col_stall``,
       ``top_col_errors``, ``top_col_answer_errors``, ``top_cut_to_tag``,
       ``top_counter_race``, ``top_random_occ``, ``top_write_meets_wait``,
       ``top_readout_pace``, ``top_timeout_write_exact``,
       ``top_probe_younger_abort``, ``top_col_wrong_itag_after_reset``,
       ``top_col_beats_across_reset``, ``top_col_late_after_clear``,
       ``top_col_late_after_lap``
     - ``column_requests_cg``, ``column_answers_cg``, ``column_beats_cg``,
       ``column_events_cg``
   * - Watermark and EoC overflow
     - ``top_eoc_overflow``, ``top_eoc_overflow_oldest``,
       ``top_eoc_overflow_held``, ``top_cut_to_tag``, ``top_write_meets_wait``,
       ``top_watermark_write_exact``, ``top_watermark_raise``,
       ``top_watermark_raised_mid``, ``top_watermark_384_idle``,
       ``top_watermark_high_random``, ``unit_eoc_buffer``
     - ``truncation_cg``, ``counters_cg``
   * - Event order, regions, islast and isneighbor
     - every top test, ``unit_event_builder``
     - ``events_cg``, ``regions_cg``
   * - Plain and binary-tree hit maps, ToT on and off
     - ``top_full_region``, ``top_random_occ``, ``top_tree_vs_plain``,
       ``top_tree_vs_plain_low_occ``, ``top_encoder_rate``,
       ``unit_hitmap_encoder``
     - ``regions_cg``, ``streams_cg``
   * - Streams: events per stream, tags, NS, chip ID, padding
     - ``top_backlog_n``, ``top_backlog_n_sweep``, ``top_boundary_63``,
       ``top_chipid_multiblock``, ``top_format_backlog``,
       ``unit_stream_assembler``
     - ``streams_cg``, ``events_cg``
   * - Hit limit and truncation marker
     - ``top_regs``, ``top_format_backlog``, ``top_clear_mid``,
       ``top_col_stall``, ``top_col_errors``, ``top_eoc_overflow``,
       ``top_cut_to_tag``, ``top_hit_limit_ccol``
     - ``truncation_cg``
   * - Lanes: deal, idle blocks, backpressure
     - ``top_lane_change``, ``top_utilization``, ``top_random_occ``,
       ``top_utilization_single_sizes``
     - ``lane_blocks_cg``, ``lane_stalls_cg``
   * - Format change, markers and lane power-down
     - ``top_format_backlog``, ``top_lane_change``, ``top_lane_change_64``
     - ``format_changes_cg``, ``lane_power_cg``
   * - Link test patterns, pattern changes and INJECT
     - ``top_link_patterns_one_lane``, ``top_link_patterns_two_lanes``,
       ``top_link_patterns_four_lanes``, ``top_link_inject``,
       ``top_link_pattern_change``, ``top_link_word_change``
     - ``link_tests_cg``, ``link_injects_cg``
   * - Link test starts and stops, changes, injection, and the data,
       registers, clear and reset during a test
     - ``top_link_start_stop_idle``, ``top_link_in_stream``,
       ``top_link_held_block``, ``top_link_restart_held``,
       ``top_link_outside_format``, ``top_link_inject_held``,
       ``top_link_change_stalls``,
       ``top_link_lanes_write``, ``top_link_clear``, ``top_link_reset``,
       ``top_link_readback_full``, ``top_link_stop_before_start``,
       ``top_link_start_meets_markers``
     - ``link_cases_cg``
   * - ToT histogram registers, counts read back, clear and walk, and the
       meetings of its requests
     - ``top_hist_regs``, ``top_hist_gating_wake``,
       ``top_hist_regions_clear_in_flight``, ``top_hist_first_mid_scan``,
       ``top_hist_chip_clear``, ``top_hist_link_test``,
       ``top_hist_lane_change``, ``top_hist_reset_mid_walk``,
       ``top_hist_reset_mid_scan``, ``top_hist_disabled_no_hold``,
       ``top_hist_read_during_walk``, ``top_hist_read_pipeline_exact``,
       ``top_hist_write_sweep``, ``top_hist_read_drops_scan``,
       ``top_hist_reset_first_write``, ``top_regs``
     - ``hist_cases_cg``, ``hist_control_cg``, ``hist_readbacks_cg``,
       ``register_access_cg``, ``register_clamps_cg``
   * - ToT histogram counts against the model: random clusters with the
       window at region 0, in the middle and at 8960, the calibration
       workload at one and four lanes, ToT off, the hit limit, saturation,
       window edges, and the whole histogram read back-to-back at one lane
       and behind a data backlog with the dropped reads read again
     - ``top_hist_random_first0``, ``top_hist_random_middle``,
       ``top_hist_random_last``, ``top_hist_calibration_one_lane``,
       ``top_hist_calibration_four_lanes``, ``top_hist_tot_off``,
       ``top_hist_hit_limit``, ``top_hist_saturate``,
       ``top_hist_window_edges``, ``top_hist_read_back_to_back``,
       ``top_hist_read_backlog``, ``unit_tot_hist``
     - ``hist_readbacks_cg``
   * - Clear
     - ``top_clear_mid``, ``top_clear_meets``, ``top_clear_table_full``,
       ``top_clear_busy_units``, ``top_clear_event_end``
     - ``clears_cg``, ``strobe_with_clear``, ``clear_stages_cg``
   * - Reset and the first cycles after it
     - ``top_reset_mid_traffic``, ``top_cmd_errors``,
       ``top_reset_short_gate_off``, every top test
     - ``resets_cg``, the reset cover properties
   * - Clock gating and upsets
     - ``top_power_low_occ``, ``top_power_low_occ_four_lanes``,
       ``top_power_high_occ``, ``top_upsets``, ``top_reset_short_gate_off``
     - none at the ports (``counters_cg`` for SEU_CORRECTED)
   * - Self-triggered mode, timestamps and their meetings
     - the tests under "Self-triggered mode" below
     - ``st_cases_cg``, ``register_access_cg``, ``register_clamps_cg``
   * - Aggregation input: filter, start rule, data states, stream cuts,
       enable changes, the deal and the own share, changes of our format,
       reset, clear and power
     - the tests under "Aggregation input" below
     - ``agg_cases_cg``, ``register_access_cg``, ``register_clamps_cg``,
       ``counters_cg``

The measured targets are checked by the tests below and reported in the
README. They are not cover points.

.. list-table::
   :header-rows: 1
   :widths: 35 30 35

   * - target
     - tests
     - the test fails when
   * - Empty-event latency on an idle chip
     - ``top_empty_event``
     - more than 64 cycles pass from the trigger command's last symbol to the
       cycle in which a serializer takes the event's first block
   * - Payload utilization with four lanes at 1e-3
     - ``top_utilization``
     - utilization is below 90 % or a hit is lost
   * - Encoder rate when the lanes do not limit
     - ``top_encoder_rate``
     - fewer than 2.0 regions per cycle pass the encoder's input handshake
       inside ``sby_top``, over a 4,000-cycle window with at least 8 events
       outstanding, for clusters along phi and along eta
   * - Clock-enabled flops at 1e-6
     - ``top_power_low_occ``, ``top_power_low_occ_four_lanes``
     - more than 15 % of the flops are enabled per cycle on average
   * - Tree against plain event size
     - ``top_tree_vs_plain``, ``top_tree_vs_plain_low_occ``
     - a binary-tree event is larger than the plain one for cluster size 2
       or more at any occupancy point

``top_encoder_rate`` first checks that the stimulus needs less than 90 % of
the lanes' payload, so that the lanes do not limit the rate. Because it
reads the encoder's handshake inside the design, it is not run on the
netlist.

Two more figures are measured and printed beside the targets. They have no
requirement of their own.

.. list-table::
   :header-rows: 1
   :widths: 35 30 35

   * - figure
     - test
     - the test fails when
   * - Column readout pace at 1e-3, cycles per event and group
     - ``top_readout_pace``
     - one event costs a group more than 3 + its regions + its columns with
       hits in that group, plus 2 cycles
   * - Payload utilization of each cluster size (1, 2, 3, 5, 10) alone,
       along eta and along phi, plain and binary tree, four lanes, 1e-3
     - ``top_utilization_single_sizes``
     - a hit, the event order or the NS rule is wrong, a trigger is refused,
       or fewer than 8 events are outstanding in a window (no figure is
       checked)
   * - Clock-enabled flops during a four-lane PRBS31 test at 1e-6, one
       trigger per 80 cycles on average
     - ``top_link_power_prbs31``
     - the test does not span the 24,000-cycle window, or an event, a
       refusal or a lane check is wrong after the stop (no figure is
       checked)

During a link test no event leaves, so in ``top_link_power_prbs31`` the
trigger table fills after about 64 triggers and the later ones are refused.
The figure is therefore that of a full table waiting behind the test. The
test stops when the window closes, and the events leave after it.

The readout pace is read at the column-bus ports. An event's cost in a group
runs from its trigger strobe, or from the group's last status answer or beat
of the event before if that is later, to the group's last status answer or
beat of the event. The bound is the figure "3 + regions + columns with hits"
per event, counted from the injected hits of that group. The two cycles of
slack cover the cycle between strobe and probe and one registered decision.
Each window sends 32 triggers, one every three cycles, on idle groups with
EOC_WATERMARK at 16. The windows are drawn so that no group needs more than
the 384 slots the buffer shows less the watermark, so no read waits for the
output. ``top_utilization_single_sizes`` keeps 32 events outstanding and
counts payload over a 2,500-cycle window after 500 cycles of each point.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - case
     - test
     - cover point
   * - Empty event
     - ``top_empty_event``
     - ``events_cg.regions_x_truncated.empty_x_whole``
   * - Stream ending exactly on a 63-bit boundary
     - ``top_boundary_63``
     - ``streams_cg.boundary_x_chipid.exact_x_off``
   * - Stream ending exactly on a 61-bit boundary with chip ID
     - ``top_boundary_63``
     - ``streams_cg.boundary_x_chipid.exact_x_on``
   * - Full 16-pixel region in tree mode (a 30-bit tree)
     - ``top_full_region``
     - ``regions_cg.mode_x_hits.tree_x_full``
   * - Chip ID with a multi-block event
     - ``top_chipid_multiblock``
     - ``streams_cg.chipid_single_event.multi_block``
   * - Lane-count change while a trigger backlog waits
     - ``top_lane_change``
     - ``format_changes_cg.backlog_lane_change.waiting``
   * - Lane-count change 4 to 1 and 1 to 4 with exactly 64 triggers in
       flight behind held serializers, IN_FLIGHT read on both sides of the
       LANES write and a trigger between them refused, then 30 % serializer
       stalls
     - ``top_lane_change_64``
     - ``format_changes_cg.backlog_lane_change.waiting``,
       ``in_flight_cg.count.full``
   * - Clear with 40 triggers in flight while each unit holds work, 9 clears
       behind held serializers from 6 to 120 cycles after the last trigger,
       and 12 after their release with 0 to 40 idle symbols before the
       IN_FLIGHT read and the clear, at one and four lanes
     - ``top_clear_busy_units``
     - ``clear_stages_cg.stage``
   * - Stream closed before N events
     - ``top_empty_event`` and most others
     - ``streams_cg.closed_early.early``
   * - 64 triggers in flight and the 65th refused
     - ``top_burst_64``, ``top_refuse_retire``, ``top_in_flight_held``
     - ``in_flight_cg.count.full``, ``triggers_cg.decision.refused``
   * - Counter write and increment in one cycle
     - ``top_counter_race``
     - ``column_events_cg.kind.two_beats_in_group`` (the increment's cause)
   * - Access in the first cycle after reset
     - ``top_reset_mid_traffic``, every top test
     - ``sync_first_after_reset``, ``command_second_after_reset``,
       ``block_first_after_reset``
   * - Reset of 1 to 4 cycles placed 50 to 150 cycles after the first of
       up to 20 triggers at 2e-4 on one lane, then sync, 10 to 310 idle
       cycles and GATE_EN cleared, then 20 triggers and reads with gating
       off. Each run has 35 such resets, 20 of one cycle (five at each
       phase of the lane's four-cycle takes), and every second one has a
       POWER read right after sync
     - ``top_reset_short_gate_off``
     - ``resets_cg``, ``sync_first_after_reset``,
       ``command_second_after_reset``
   * - Write and read of one register back to back, in both orders and
       with two writes between, for every configuration register, a
       counter and two read-only registers, and writes that land while the
       read-back blocks of the same registers wait
     - ``top_write_read_back_to_back``
     - ``register_access_cg.read``, ``register_access_cg.written``
   * - Clear 0 to 3 cycles after a trigger (the strobe and the clear in one
       cycle) or before one, clear during a readout, and reads and writes
       right before and after a clear, idle and with a backlog
     - ``top_clear_meets``
     - ``strobe_with_clear``, ``clears_cg``
   * - Upset of a FORMAT copy from two cycles before to two cycles after the
       cycle of a write, and around the cycle in which a read samples FORMAT
     - ``top_upset_meets_write``
     - ``counters_cg.counted`` (SEU_CORRECTED)
   * - SEU_CORRECTED write one edge before, on and one edge after the edge
       that counts an upset, measured first with reads
     - ``top_seu_counter_race``
     - ``counters_cg.counted`` (SEU_CORRECTED)
   * - Read-back blocks waiting across a change from 4 to 1, 1 to 4 and 2 to
       4 lanes
     - ``top_readback_lane_change``
     - ``lane_blocks_cg.lane_x_kind``, ``format_changes_cg.lanes_change``
   * - FORMAT and LANES changed and changed back before one admission, one
       change while the builder is held, and a FORMAT write swept across the
       admission of a stream on an idle chip
     - ``top_format_snapshot``
     - ``format_changes_cg``
   * - Sync cutting a trigger, a read and a write, each followed at once by
       a command that must act
     - ``top_sync_cuts``
     - ``command_errors_cg.kind``
   * - Status answer and region beat of one column in one cycle
     - ``top_answer_meets_beat``
     - ``answer_and_beat_in_group``
   * - Clear with 64 triggers in flight behind held serializers, and two
       triggers right after it
     - ``top_clear_table_full``
     - ``clears_cg``, ``triggers_cg.decision``
   * - One status answer or beat for an ITAGL not yet allocated, on an idle
       group with clock gating on, in four groups
     - ``top_col_error_idle``
     - ``column_answers_cg.kind``, ``column_beats_cg.kind``
   * - Clear of an end-of-column buffer 0 to 4 cycles after the first pop
       of four from a full view with rows in the SRAM, and in every cycle
       from a row's closing write to its entry into the store, with a write
       in the clear cycle
     - ``unit_eoc_buffer``
     - none (unit test)
   * - Drain of an end-of-column buffer from a full store at four pops per
       cycle, with at most one cycle per drain that shows no entry while
       the buffer is not empty
     - ``unit_eoc_buffer``
     - none (unit test)

Full buffers and a full trigger table
-------------------------------------

These tests fill one group's end-of-column buffer, or the trigger table,
behind held serializers. The group capacity of the specification (396
regions) predicts an overflow exactly only while the builder is held in an
older event with no region in the group, so ``top_eoc_overflow_held`` sets
up that case. In every test the scoreboard checks that an overflowed
segment keeps a prefix of its regions in ccol and qrow order.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected at the ports
   * - ``top_eoc_overflow_held``
     - EOC_WATERMARK 0, serializers held for 2,500 cycles, one event with
       192 regions in each of ccol 7 and 13, then one with 192 regions in
       each of ccol 1 to 3 and 5 in ccol 30
     - the second event keeps ccol 1 and 2 and qrow 0 to 11 of ccol 3, its
       ccol 30 regions and the marker, EOC_OVERFLOW counts 180, and the
       first event is whole
   * - ``top_eoc_overflow_oldest``
     - two lanes held for 1,500 cycles, one event with 192 regions in each
       of ccol 1 to 3 and 5 in ccol 30 (after a 384-region segment that
       must stay whole)
     - at least 396 regions of group 0 are kept, EOC_OVERFLOW counts at
       most 180 and exactly the regions missing, the marker is present
       exactly when one is missing, and ccol 30 is whole
   * - ``top_in_flight_held``
     - one lane, then four, serializers held behind an event of more than
       10,000 bits, 64 triggers back to back, a 65th at once and a 66th
       1,000 cycles later
     - both extra triggers are refused, IN_FLIGHT reads 64 while held,
       TRIG_ACCEPTED counts 64 and TRIG_REFUSED 2 per round, and after
       release every event leaves in trigger order

Wrong and late ITAGLs
---------------------

A reset keeps no record of the ITAGLs before it, so right after reset a
beat for an ITAGL that the group has not closed since is counted, in either
half of the ITAGL range. Once the group has closed an ITAGL, or a clear has
passed it, a late beat for it is dropped without a count and flags nothing.
For these tests the matrix model can put one beat with a chosen ITAGL into a
gap of a read, one qrow above the read's last beat, and place single beats
on an idle column. It can also send the beats that a column would have sent
in the two cycles after ``o_mat_clear`` (a reset or a clear command), as
beats that were already launched. The tests count those beats at the ports
and take the expected counts from the rules above.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected at the ports
   * - ``top_col_wrong_itag_after_reset``
     - right after reset, trigger 0 (ITAGL 0) with qrows 20, 23, 26 and 29
       in ccol 9, read with gaps, and in the gap after qrow 20 one beat of
       qrow 21 with ITAGL 88 (seed 1), 64 (seed 2) or 127 (seed 3)
     - COL_ERRORS reads 1 and COL_TIMEOUTS 0, the event carries the marker
       and keeps its four regions, and the later events are whole
   * - ``top_col_beats_across_reset``
     - ITAGLs 0 to 59 empty and retired, then ITAGLs 60 to 79, each with
       one column in group ITAGL mod 8, and a one-cycle reset while ITAGLs
       60 to 67 each drain 80 regions, so that 16 launched beats of these
       ITAGLs arrive in the two cycles after it. Then 70 triggers at 1e-3
     - COL_ERRORS, read after those beats, equals the number of beats seen.
       COL_TIMEOUTS reads 0, and after the 70 triggers COL_ERRORS has not
       moved and every event is whole
   * - ``top_col_late_after_clear``
     - the same drains with ITAGLs 30 to 49 and a clear in place of the
       reset, then ITAGLs 50 to 53 in ccol 15. Late beats on the idle ccol
       15 for ITAGL 52 (closed after the clear) and 32 (cleared), and in
       gaps of the reads of ITAGLs 54 and 55 for ITAGLs 53 and 32. There
       are 56 triggers since reset, fewer than a lap
     - COL_ERRORS reads 0 after the launched beats and after every late
       beat, and every event after the clear is whole
   * - ``top_col_late_after_lap``
     - six triggers in ccol 15 and late beats for ITAGLs 5 and 2 on the
       idle group, then 64 more triggers (70 since reset) and late beats for
       ITAGLs 69 and 30, then late beats for ITAGLs 69 and 20 in gaps of the
       reads of ITAGLs 70 and 71
     - COL_ERRORS reads 0 after every late beat, and the events read with a
       late beat in a gap are whole

Watermark at 384 and above
--------------------------

Above 384 the watermark lets only the oldest trigger start a read, and at
384 a younger trigger's read starts only while its group shows all 384 slots
free. These tests set such a value while younger triggers are part way
through their readout, and every event must still leave in trigger order.
After the last command of a trial, IN_FLIGHT is read every 40 cycles, and
the test fails when a read finds events in flight and no data block has come
for more than 2,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected at the ports
   * - ``top_watermark_raised_mid``
     - one lane, EOC_WATERMARK 325, four triggers three cycles apart with
       46 regions in ccol 18, then one to three in ccol 38, then two in
       ccol 39 and one in each of ccol 15 and 16, then one in each of ccol 1
       to 4 and 20. A write of 509, 384, 385, 448 or 512 holds from 7 to 12
       cycles after the fourth strobe, one trial per value and cycle
     - every event leaves, whole and in trigger order. At least one write
       holds after the fourth event's read of ccol 1 and before its read of
       ccol 4. Above 384, no read of the fourth event in group 0 under the
       new value comes before the third event's last read in group 2
   * - ``top_watermark_384_idle``
     - the same four triggers after EOC_WATERMARK 384 is written on the
       idle chip, with one, two and three regions in ccol 38, then after 450
       and after 512
     - every event leaves, whole and in trigger order
   * - ``top_watermark_high_random``
     - one lane, 24 rounds of 4 to 12 triggers of random clusters at an
       occupancy of 1e-4, 3e-4 or 1e-3, with 0 to 11 idle symbols between
       them and a random hit-map mode and EVENTS_PER_STREAM. A round
       starts with EOC_WATERMARK from 200 to 383 (384 in every fourth
       round), and a value from 384 to 512 is written before a random
       trigger or after the last. Seeds 1 to 3
     - every event of a round leaves before the next round starts, every
       hit is decoded exactly once, and COL_TIMEOUTS, COL_ERRORS and
       EOC_OVERFLOW read 0

Requests that meet
------------------

Three outcomes of the specification's table of meeting requests depend on
the exact cycle of the meeting, so each has a directed test that places the
meeting on that cycle and sweeps the offset over the cycles around it. The
meeting cycle of a read-back block or a retirement is not seen at the ports.
These tests therefore find it from the outcomes of the sweep and fail when
it is not inside the sweep. They use no cover point of their own.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected at the ports
   * - ``top_readback_full_meet``
     - one lane held, eight reads fill the framer (two blocks) and the
       queue (four), then one ready in cycle P and one read judged from
       P - 3 to P + 8, one trial per cycle, seeds 1 and 2
     - the first six reads are answered with their address and data and
       the last two are not, the swept read is dropped before P and taken
       from some cycle on with one change inside the sweep, and
       READBACK_DROPPED counts exactly the unanswered reads of each trial
   * - ``top_write_meets_wait``
     - SERVICE_PERIOD lowered from 40 to 25, to 5, and to the count of
       data blocks less one, equal to it and plus one, while a read-back
       block waits behind a backlog on one held lane
     - the read-back block follows the new SERVICE_PERIOD of data blocks
       after the previous read-back block, or, when the count already
       reaches it, follows at once the data blocks already counted
   * -
     - COL_TIMEOUT written while ccol 10 holds its status answer: 100 to 20
       at 40 cycles after the probe, 100 to 50 at 20, 40 to 100 at 20, and
       100 to 30 landing 27 to 33 cycles after the probe
     - the abort of ccol 10 no earlier than the new bound or the cycle the
       value holds from, whichever is later, and at most 3 cycles after it,
       COL_TIMEOUTS +1 and the marker with every other region kept; no
       abort and a whole event when the raised bound covers the answer
   * -
     - EOC_WATERMARK lowered to 0 while the read of ccol 4 waits behind 330
       regions of an older event in group 0, lanes held
     - the read of ccol 4 within 3 cycles of the cycle from which the new
       value holds, and both events whole
   * - ``top_in_flight_meets_trigger``
     - IN_FLIGHT read sampling 4 to 7 cycles before and 2 to 7 cycles
       after a strobe, the oldest trigger held
     - the count before the strobe when sampled before it, either count in
       the strobe's cycle and the three after, the new count later
   * -
     - 64 triggers, the oldest released in cycle A and the next held to
       about A + 45, IN_FLIGHT read in every cycle from A - 2 to A + 42
       over three trials, and a 65th trigger decided in each cycle around
       the change
     - the retirement cycle R is the last decision cycle that refuses the
       65th trigger, IN_FLIGHT reads 64 before R, 63 or 64 from R to
       R + 3, and 63 after

The tests below hold the same meetings to the exact outcome, and use no
cover point of their own either. Where the specification fixes a cycle only
from one side, the test checks that side and prints the cycle it saw. A column that has waited k cycles in cycle
probe + k is compared with the COL_TIMEOUT in force in that cycle, the new
one from the cycle after the write is applied (two cycles after its last
symbol). An answer in that cycle is taken when k is at most the value in
force and the column has not missed before. The column misses at the end of
the first cycle in which k reaches the value in force with no answer, and
an answer in the first cycle that a lowered value applies to a longer wait
is cut.

``top_clear_event_end`` reads the builder's output handshake and the clear
net of ``sby_top``, as ``clear_stages_cg`` reads the valid signals, because
neither is seen at the ports. A beat taken in the cycle in which the clear
reaches the units counts as sent before it.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected
   * - ``top_clear_event_end``
     - an event of 15 regions (a run of 8 in ccol 7, 4 in ccol 8, and 3 in
       ccol 20, which answers its probe 28 cycles after it) and one of 5
       behind it, then a clear 0 to 79 cycles after the second trigger, one
       trial per cycle
     - an event that ended before the clear, or in its cycle, is whole and
       has no marker; the event being sent keeps the regions sent before
       the clear, then exactly the next region of the same ccol with islast
       when the last one sent had islast clear, or nothing when it had
       islast set, then the marker; an event not started is its tag and the
       marker; every event holds a prefix of its regions with none
       repeated. An event whose last part the builder hands on in the
       clear's cycle is whole, without the marker and with nothing sent
       after the clear. At least one clear must meet a beat that ends an
       event, one must close a ccol and one must come after a closed ccol
   * - ``top_timeout_write_exact``
     - ccol 10 answers its probe in the last cycle the bound allows and in
       the cycle after it, for COL_TIMEOUT raised from 20 to 40 in the
       last cycle of the old bound and one cycle later, lowered from 100 to
       50 early in the wait, and lowered from 100 to 30 one cycle before
       the wait reaches 30, in that cycle, and one and two cycles after it
     - the answer in the last cycle is taken with no abort, a whole event
       and COL_TIMEOUTS +0; the answer a cycle later is cut, with the abort
       in exactly the first cycle t + n with n above the COL_TIMEOUT in
       force, or equal to it and no answer, COL_TIMEOUTS +1 and the marker
       with the other ccols whole
   * - ``top_probe_younger_abort``
     - two probes outstanding in group 0 (the second trigger three cycles
       after one with 48 regions in ccol 1): the younger probe's ccol 2
       answer held past COL_TIMEOUT 20; the older probe's ccol 2 held with
       the younger answer queued behind it; both held while COL_TIMEOUT is
       lowered from 255 to 20; the same with the older probe's ccol 1
       stalled after its first beat; the younger answer in the last cycle
       the bound allows and one cycle later
     - every abort (column, ITAGL, cycle) exactly as the timeout rule gives
       it, the younger probe's abort in the first qualifying cycle in which
       no column of the older probe is aborted (a slip of 0, 1 and 2
       cycles), no abort for the answer in the last allowed cycle,
       COL_TIMEOUTS by the aborts, the marker on each event with an abort
       and every region of the other columns delivered
   * - ``top_watermark_write_exact``
     - EOC_WATERMARK lowered to 0 while the read of ccol 4 waits behind 330
       regions of an older event in group 0, lanes held, three times, once
       after a raise to 512 during the wait
     - no read of ccol 4 during the raise, and the read in exactly the
       first cycle in which 0 is in force; both events whole
   * - ``top_service_period_raise``
     - SERVICE_PERIOD raised from 10 to 11, 12 and 30, and from 20 to 60,
       while a read-back block waits behind a backlog on one held lane and
       fewer data blocks than the old period are counted
     - the read-back block follows exactly the new SERVICE_PERIOD of data
       blocks after the previous read-back block, so the count is kept
       across the write
   * - ``top_watermark_raise``
     - four lanes, SERVICE_PERIOD 1, EOC_WATERMARK raised from 192 to 400
       while the read of ccol 4 waits behind 330 regions of an older event,
       then a third event with regions in ccol 31 only; IN_FLIGHT read
       every six cycles after the lanes are released. Then, with the lanes
       holding the builder in an event of 768 regions in groups 1 to 4, a
       segment of 200 or 201 regions stored in the empty group 0 and
       EOC_WATERMARK raised from 0 to its free count (196 or 194) or one
       above, before a trigger with regions in ccol 4. Last, with 200
       regions stored and EOC_WATERMARK 196, an event with 10 regions in
       ccol 1 (last beat in cycle t) and 3 in ccol 2, and a write of 187 or
       186 whose last symbol is swept from t - 3 to t + 3
     - no read while the lanes are held; ccol 4 read no earlier than 3
       cycles before the last sample that still counts the oldest event,
       and ccol 31 no earlier than 3 cycles before the last sample that
       counts two. At the free count the read of ccol 4 goes while the
       lanes are held, one above it waits for the release. In the sweep,
       ccol 2 is read in exactly the first cycle from t in which the free
       count (each beat counted from two cycles after it) reaches the value
       in force, or not in the 80 cycles after t while the lanes are held;
       every event whole

Link test starts, stops and meetings
------------------------------------

These tests place the starts, stops, changes and injections of a link test
on the cycles that the specification names, with the chip idle, inside a
stream, and against held serializers. A testbench record of the lanes
gives, per lane, every block other than idle with the cycle in which the
lane starts to present it and the cycle in which it is taken, and the
cycles of every change of ``o_lane_pd``. The expected pattern blocks come
from a generator written in the test from the specification's definitions,
checked against the blocks that the specification quotes. Every test also
runs the scoreboard, so every hit is rebuilt through the receiver model.

The cycle of a write is taken from the command port. A write whose last
symbol is in cycle t is applied at the second edge after it, so the
register holds the value from cycle t + 2. This is S for a start on an idle
chip, T for a stop, C for a change and A for an injection.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected at the ports
   * - ``top_link_start_stop_idle``
     - idle chip (no column, trigger or lane activity for 40 cycles),
       starts and stops at one lane, four test lanes with one lane in
       effect, four lanes in effect, and one test lane with four in effect
     - the distributor clock off before the write; every test-start block
       presented in S + 2 with the code and LINK_WORD; a powered-down test
       lane with ``o_lane_pd`` low from S + 1; the first two PRBS7 blocks
       as quoted; a test lane's last pattern block is the one presented in
       T + 1 and its marker follows the cycle that block is taken; a lane
       without a pattern presents its marker in T + 2; a test lane outside
       the format powers down only after its marker is taken
   * - ``top_link_in_stream``
     - four lanes held while 20 triggers build a stream, a PRBS15 test
       written, 60 more triggers and four reads, then the lanes released
     - at most two data blocks after S before each test-start block;
       TRIG_REFUSED equals the refusals seen at the ports (at least one);
       the read-backs after every marker and in order; a stream with
       blocks on both sides of the test
   * - ``top_link_held_block``
     - four lanes in effect, lane 2 held with a data block, LANES = 1
       written, a PRBS23 test on lane 0, a stop, lane 2 released 300
       cycles later
     - the test on lane 0 only; lanes 1 to 3 send at most their held
       blocks and a four-lane marker; lane 2's held block before its
       marker; every hit rebuilt
   * - ``top_link_restart_held``
     - as ``top_link_held_block``, with a PRBS7 test written right after
       the stop while lane 2 still holds two data blocks, lane 2 released
       200 cycles later, then a second stop
     - no second test-start block while lane 2 holds; after release, lane
       0 sends it right after its marker and only after lane 2 took a held
       block; lanes 1 to 3 send one marker per test, with nothing between,
       and the second in T + 2
   * - ``top_link_outside_format``
     - two lanes in effect, LANES = 4, a PRBS31 test, LANES = 2 during it,
       lane 3 held from before the stop for about 3,500 cycles
     - an empty event within 64 cycles of its trigger after the stop, and
       IN_FLIGHT 0 while lane 3 holds; lane 3's marker only after release
       and its power-down after the marker is taken; lanes 2 and 3 low
       power-down from S + 1
   * - ``top_link_inject_held``
     - INJECT outside a test; four single injections in a PRBS7 test,
       spaced to fall on every serializer phase; two injections ten cycles
       apart while lane 2 is held; one while lane 1 is held, then a stop;
       INJECT with a change to the clock pattern
     - nothing outside a test; bit 63 inverted on exactly the pattern
       blocks that a lane starts to present from A + 1 on, one per set
       flag, so one flip on lane 2 for the two writes; no flip on lane 1
       before its marker; no flip after the change; LINK_TEST reads the
       code alone
   * - ``top_link_change_stalls``
     - fixed-word test with 30 % serializer stalls, LINK_WORD changed,
       written again with the same word, a change to PRBS7, LINK_WORD
       changed under PRBS7, a change to the block counter
     - one test-start block per change with the code and word held in C,
       none for the same word or for LINK_WORD under PRBS7, each new
       pattern from its seed, the last block of the old setting the one
       presented in C (or in C + 1 after a take in C)
   * - ``top_link_lanes_write``
     - a test on lane 0 with LANES = 4 written during it, then a test on
       four lanes with LANES = 1 written during it, triggers in both
     - lanes 1 to 3 stay powered down in the first test; the first stream
       after it brings the four-lane marker; all four lanes keep their
       pattern in the second test, and one lane is in effect after it
   * - ``top_link_clear``
     - a PRBS23 test on four lanes, 20 triggers at 1e-3 and a read, a
       clear, five more triggers, the stop
     - ``o_mat_clear`` during the test; every data and read-back block
       after the test; the 20 events whole, then at most one cut, then at
       least 15 tag-and-marker events; the later events whole
   * - ``top_link_reset``
     - a reset of one cycle, and of six, during a test with lane 1 held,
       then sync, a read of LINK_TEST, a LINK_WORD write and read and a
       LINK_TEST write
     - LINK_TEST reads 0 and LINK_WORD the new word; no marker and no block
       on lanes 1 to 3 after the reset; lane 0 sends the read-backs, then
       the new test on lane 0 alone
   * - ``top_link_readback_full``
     - six reads during a PRBS7 test on four lanes
     - the first four answered after the test, the last two dropped, and
       READBACK_DROPPED reads 2
   * - ``top_link_stop_before_start``
     - all serializers held, a test started and stopped 20 cycles later;
       then framers filled with data blocks, a test started and stopped
     - each lane sends its held test-start block and then the marker; with
       two data blocks held, each lane sends them and the marker alone
   * - ``top_link_start_meets_markers``
     - four lanes in effect and held, eight one-block streams filling the
       framers, LANES = 1 and a ninth stream, then a test written and the
       lanes released
     - every lane sends its two data blocks and the one-lane marker, lane 0
       then its test-start block and the test, lanes 1 to 3 power down, and
       the ninth stream leaves after the test

ToT histogram registers and meetings
------------------------------------

These tests check the histogram's registers and every row of the
specification's table of meeting requests that names the histogram. The
expected counts come from a model of the specification in the test: a
region is counted when the builder hands it on in a cycle in which ENABLE is
held and its number lies in the window held in that cycle, and a clear
strobe in cycle c erases every region handed on up to and including c. The
cycle of a write is taken from the command port, so a write whose last
symbol is in cycle t holds from t + 2, which is also the clear strobe c.

The cycle in which the builder hands a region on is not seen at the ports.
Like ``top_clear_event_end``, these tests read the builder's output
handshake in ``sby_top``, and each test checks that the regions handed on
are exactly the decoded regions, in stream order. They are not run on the
netlist. Where ENABLE is set for a whole scan, the tests also compare the
histogram with that of the decoded streams and with the shared C model,
which needs no internal signal. Each test reads the whole histogram (4,096
reads, one every four cycles) once ``HIST_STATUS.BUSY`` is low, and checks
``HIST_REGIONS`` and ``SATURATED`` with the counts. The same model checks
that, with ENABLE held, no beat is handed on in the 256 cycles after a clear
strobe or in the 256 cycles after a reset.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected
   * - ``top_hist_regs``
     - reads during the walk after reset, writes above the ranges and with
       bits outside the fields, writes to ``HIST_DATA`` and ``HIST_STATUS``,
       ``HIST_DATA`` reads across 4095, a ``HIST_ADDR`` write between two
       ``HIST_DATA`` reads back to back, a ``HIST_DATA`` read and another
       read one cycle apart in each of the four serializer phases, twelve
       reads three cycles apart on four lanes, two ``HIST_DATA`` reads
       against a full read-back queue, and 257 events of one region with 16
       hits of ToT 7
     - reset values with ``BUSY`` during the walk; 8960 and 4095 stored
       for larger words; CLEAR reads 0; read-only writes change nothing;
       every ``HIST_DATA`` block carries the row and bin it read, and
       ``HIST_ADDR`` steps once per block, 4095 to 0; the write overwrites
       the step and the next read starts from it; a ``HIST_DATA`` block is
       presented where another read's block is for a last symbol one cycle
       later; blocks in command order; the dropped reads do not step and
       ``READBACK_DROPPED`` counts two; the counter reads 4080 with
       ``SATURATED`` clear after 255 events, 4095 with it set after 256, and
       ``SATURATED`` survives writes of ``HIST_STATUS`` and ``HIST_REGIONS``
       until the walk of a clear
   * - ``top_hist_gating_wake``
     - gating on; a ``CLEAR`` write with the branch off in the cycle before
       the strobe; an ENABLE write placed so that an event's first beat
       comes 2 cycles before to 2 cycles after the cycle in which ENABLE is
       first held, from the latency measured on the idle chip; ``CLEAR``
       and ENABLE written back to back with an event waiting
     - ``BUSY`` after the clear and all counts zero; every region handed on
       with ENABLE held counted, one trial with the first beat in exactly
       that cycle and the branch off before it; the waiting event handed on
       in exactly c + 257 and all of it counted
   * - ``top_hist_regions_clear_in_flight``
     - a dense scan in ccol 10 at four lanes that holds the builder; a
       ``HIST_REGIONS`` write and a ``CLEAR`` as the next command, a second
       ``CLEAR`` 100 cycles later, ENABLE cleared while triggers continue,
       then the same with ``CLEAR`` first
     - a hand-on in the 8 cycles before each strobe; the histogram,
       ``HIST_REGIONS`` and ``SATURATED`` as the model gives them, so the
       regions in flight are counted and erased; the first hand-on after
       the walk before the second ``CLEAR`` plus 256 cycles
   * - ``top_hist_first_mid_scan``
     - scans on an idle chip before and after a ``HIST_FIRST`` write, then a
       write that lands between hand-ons of a dense scan, the old and new
       windows overlapping and regions outside both
     - every histogram as the model gives it; at the ports, the counts the
       scan adds are those of a prefix of its decoded regions in the old
       window and the rest in the new one, and the model's split lies in
       the range of splits that fit
   * - ``top_hist_chip_clear``
     - three chip clears, each while the builder hands on, followed at once
       by reads of a counter with a count, ``HIST_STATUS``, ``HIST_FIRST``
       and ``HIST_CTRL``
     - the counter keeps its count, the registers their values and
       ``SATURATED`` stays clear; at least one region of a cleared event
       handed on after the clear; the histogram equals that of the decoded
       streams and the model's
   * - ``top_hist_link_test``, ``top_hist_lane_change``
     - a PRBS7 test of 600 cycles and a PRBS15 test during a dense scan;
       LANES changed three times during one, once with the serializers held
     - nothing lost or counted twice: the histogram equals that of the
       decoded streams and the model's
   * - ``top_hist_reset_mid_walk``, ``top_hist_reset_mid_scan``
     - a reset of three cycles during the walk of a clear, and of one cycle
       while the builder hands on, after counts in all 256 rows; sync in the
       first cycle after the reset and reads one idle symbol apart, then
       ``HIST_DATA`` reads of five rows that held counts
     - ``BUSY`` set, the registers at reset values and ``HIST_ADDR`` at 1
       after the first read, which samples in the fourth cycle; every row
       reads 0 inside the walk; ``BUSY`` read 8 cycles before the end of
       the walk and clear 8 cycles after it; a scan with ENABLE at its reset
       value counts nothing, and the next scan matches the model
   * - ``top_hist_disabled_no_hold``
     - one dense stimulus at four lanes run three times from a reset on the
       same serializer phase: with ``HIST_FIRST`` 0 and ``HIST_CTRL`` 0,
       with the window over the dense ccol and ``CLEAR`` written during the
       traffic, and with ENABLE set
     - the first two runs take every data block in the same cycle with
       ``HIST_REGIONS`` 0, and the third run is slower, so a hold would have
       been seen
   * - ``top_hist_read_during_walk``
     - counts in all 256 rows, then a ``CLEAR`` followed by ``HIST_DATA``
       reads of rows 255, 254, 128 and 0 and 30 more reads, all sampling
       inside the walk
     - every read returns 0 with the row and bin it read, ``HIST_ADDR``
       steps for each, across 4095 to 0, and the histogram is zero after the
       walk
   * - ``top_hist_read_pipeline_exact``
     - region R with ToT 0 to 15 on its 16 pixels, so that each R counted
       adds 1 to every bin of its row; a sweep of one read sampling 13 to
       110 cycles after a trigger of 10 other regions in the window and
       three triggers of R, per cycle once for ``HIST_REGIONS`` and once for
       ``HIST_DATA``; then 240 triggers of R with ``HIST_REGIONS`` and
       ``HIST_DATA`` read in turn between them
     - the hand-ons of every trial in the same cycles up to r; for every
       sampling cycle r, ``HIST_DATA`` holds exactly the R among the first n
       counted,
       with n the ``HIST_REGIONS`` read sampling in r + 1; in the workload
       each ``HIST_DATA`` value is the R count of a number of regions
       between the ``HIST_REGIONS`` reads around it, and never falls
   * - ``top_hist_write_sweep``
     - the events of the sweep above (ten regions, then three of R), with
       one command per trial placed so that it samples or is first held in
       cycle s, for every s from 18 cycles after the first trigger until
       four offsets in a row find every region counted: a ``HIST_REGIONS``
       read, a ``HIST_REGIONS`` write, ENABLE cleared, a ``HIST_FIRST``
       write that leaves four regions outside the new window, and a
       ``CLEAR``
     - with R(s) the read's value and T = 13, ``HIST_REGIONS`` reads T -
       R(s) after the write, the regions handed on before s after ENABLE is
       cleared, those of each window after the ``HIST_FIRST`` write, and
       those handed on after s after the ``CLEAR``; no beat in the 256
       cycles after the strobe; at least one write on an increment, one
       ENABLE fall and one ``CLEAR`` with regions taken and not yet counted;
       rows 5 to 100 as the C model gives them before every ``CLEAR``, and
       the whole histogram at the end
   * - ``top_hist_read_drops_scan``
     - one lane, a dense scan in ccol 10 behind a data backlog, and six
       ``HIST_DATA`` reads after each of 30 triggers, all sampling while the
       builder hands on
     - some reads dropped; the blocks name consecutive counters from the
       written ``HIST_ADDR``, ``READBACK_DROPPED`` counts the rest and
       ``HIST_ADDR`` ends at the first counter not returned; no value above
       the final count; the histogram as the model of the hand-ons, the C
       model and the decoded streams give it
   * - ``top_hist_reset_first_write``
     - a reset of one cycle while the builder hands on, then sync and a
       ``CLEAR`` with ENABLE as the first command, a ``HIST_FIRST`` write,
       two reads and dense triggers at once; a reset of three cycles in the
       walk of a clear, then a ``HIST_ADDR`` write, a ``HIST_DATA`` read, a
       ``HIST_FIRST`` write and ENABLE as the first commands
     - ``BUSY`` and the written values read back; the ``HIST_DATA`` read
       returns 0 for the written row and bin and steps ``HIST_ADDR``; the
       first beat handed on in exactly e + 256, with e the first cycle
       after reset, so the ``CLEAR`` in the walk adds nothing; the histogram
       as the C model and the decoded streams give it

The sweep of ``top_hist_read_pipeline_exact`` pins the inclusion rule to the
cycle: a read that missed a region counted in its sampling cycle, or took
one counted a cycle later, reads one less or one more than the
``HIST_REGIONS`` read of the next trial allows. It relies on the idle chip
repeating its timing, which the test checks from the hand-ons up to the
sampling cycle, because a ``HIST_DATA`` read delays the counting after it. A
trial whose hand-ons moved is run again, at most four times. It cannot
see the cycle in which a region is counted, only that cycle as
``HIST_REGIONS`` shows it. The workload only brackets each read between
two ``HIST_REGIONS`` reads three and six cycles away, so there it shows that
a read never holds part of a region, never loses or repeats one, and lags
the count by at most those cycles.

``top_hist_write_sweep`` relies on the same repetition, because R(s) comes
from another trial than the write it checks. The hand-ons of a read or a
``HIST_REGIONS`` trial must repeat the first trial's in full, and those of
the other trials up to s. A write held in s loses an increment at the edge
that ends s - 1, which R(s) still holds, so T - R(s) is exact. The other
three commands are checked against the hand-ons of their own trial, and the
C model is given the regions that each rule counts, including those of
trials that were run again. A trial ends only once all 13 regions have been
handed on, because ``BUSY`` is low between the end of a walk and the first
beat after it.

The split that ``top_hist_first_mid_scan`` finds at the ports is a range,
because regions outside both windows, or with the same counts in both, can
move across it without a change. ``top_hist_disabled_no_hold`` compares
data blocks only. The read-back blocks of its ``HIST_DATA`` reads are the
same in all runs but the third.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - sampled
   * - ``hist_cases_cg.kind``
     - a ``HIST_DATA`` read during a scan, dropped with the queue full, and
       sampling inside a walk; a ``HIST_ADDR`` write as the next command
       after a ``HIST_DATA`` read, and the reverse; a ``HIST_FIRST`` write,
       ENABLE cleared, a ``CLEAR``, a ``HIST_REGIONS`` write, a link test
       start, a LANES write and a chip clear, each during a scan; a
       ``CLEAR`` inside a walk; a reset inside a walk and during a scan
     - every command, clear strobe, dropped read and reset
   * - ``hist_control_cg.kind``
     - ENABLE rising and falling, a ``CLEAR`` with ENABLE clear and with
       ENABLE set, a ``CLEAR`` on an idle chip
     - every cycle in which a ``HIST_CTRL`` write is first held
   * - ``hist_readbacks_cg``
     - a ``HIST_DATA`` count of 0, 1 to 4094 and 4095, a ``HIST_DATA``
       block of row 0 bin 0 after one of row 255 bin 15, ``HIST_STATUS``
       with ``BUSY`` and with ``SATURATED``
     - every read-back block taken

For these points a scan is ENABLE held with triggers outstanding, which is
how the ports show regions that may be taken. ENABLE is the value held from
two cycles after a ``HIST_CTRL`` write. A walk is taken as the 256 cycles
from the cycle after a clear strobe, or from the first cycle after reset,
and a clear strobe inside it counts as a ``CLEAR`` inside a walk. The walk
can start later when regions are still being counted, so a read just after
the walk of such a clear can be sampled as inside it. A read is dropped when
a later read-back block comes before its own, as the scoreboard finds.

Command port and triggers
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - sampled
   * - ``command_symbols_cg.symbol``
     - sync and any other symbol while unlocked, idle, sync, trigger, read,
       write and clear as a header, data symbol inside a command
     - every symbol outside reset
   * - ``command_symbols_cg.nibble``
     - each nibble 0 to 15
     - every data symbol
   * - ``command_errors_cg.kind``
     - invalid symbol as a header, data symbol as a header, command cut by a
       header, command cut by sync (relock), invalid symbol inside a command
     - every command error
   * - ``command_errors_cg.cut_command``
     - trigger, read, write
     - the command that was cut
   * - ``triggers_cg.decision``
     - accepted, refused
     - two cycles after each decoded trigger
   * - ``triggers_cg.itagl``
     - ITAGL 0, 63, 64 and 127 (both laps and the wrap)
     - every accepted trigger
   * - ``triggers_cg.fastest_rate``
     - a trigger three cycles after the previous one
     - every accepted trigger
   * - ``in_flight_cg.count``
     - 0, 1 to 63, 64
     - every read-back of IN_FLIGHT

Registers and read-back
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - sampled
   * - ``register_access_cg.read``
     - each of the 42 mapped addresses, unmapped (0x0A, 0x0F, 0x1B, 0x1E,
       0x25 to 0x27, 0x2B, 0x2F and 0x33 up)
     - every decoded read
   * - ``register_access_cg.written``
     - each of the 18 configuration registers and 19 counters, read-only,
       the histogram's read-only ``HIST_DATA`` and ``HIST_STATUS``,
       unmapped
     - every decoded write
   * - ``register_clamps_cg.kind``
     - FORMAT, POWER and HIST_CTRL with bits outside their fields, LANES 3,
       EVENTS_PER_STREAM 0, above 16 and above its 5-bit field, COL_TIMEOUT
       below 4, EOC_WATERMARK above 512, SERVICE_PERIOD 0, HIST_FIRST above
       8960, HIST_ADDR above 4095, SELF_TRIG_DELAY below 4 and above 1023,
       SELF_TRIG_DEAD below 2 and above 255, AGG_CTRL with bits outside its
       field
     - every write that stores a value other than the one written
   * - ``counters_cg.counted``
     - each of the 19 counters read above zero
     - every read-back block
   * - ``counters_cg.saturated``
     - a counter read as 0xFFFF
     - every read-back block of a counter
   * - ``readback_cg.kind``
     - read-back blocks back to back, a read-back block sent with a backlog,
       a read dropped with the queue full
     - every read-back block and every dropped read

Column bus
----------

Each status answer is matched with the oldest probe its column still owes,
and each beat with the read of its group. Aborts and clears remove what
they cancel.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - sampled
   * - ``column_requests_cg.probe_group``
     - each group 0 to 7
     - every probe
   * - ``column_requests_cg.second_probe``
     - a probe within two cycles of the group's previous one
     - every probe
   * - ``column_requests_cg.read_column``
     - each column 0 to 47
     - every read
   * - ``column_answers_cg.kind``
     - two cycles after the probe, later, wrong ITAGL, with no probe owed
       (after an abort or clear)
     - every status answer
   * - ``column_answers_cg.hits``
     - no hits, hits
     - every status answer
   * - ``column_beats_cg.kind``
     - first beat two cycles after the read, first beat later, next beat,
       beat after a gap, beat from a column not being read, wrong ITAGL, qrow
       not above the previous one, beat after its column was aborted
     - every region beat
   * - ``column_beats_cg.qrow``, ``last_beat``
     - qrow 0, 1 to 190 and 191, last beat
     - every accepted beat
   * - ``column_events_cg.kind``
     - status answer and beat in one group and cycle, beats of two columns of
       one group in one cycle, abort outside a clear (a timeout)
     - every cycle

Streams, events and regions
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - sampled
   * - ``streams_cg.events``
     - 1 to 16 events
     - every decoded stream
   * - ``streams_cg.closed_early``
     - fewer events than the smallest EVENTS_PER_STREAM of the test
     - every decoded stream
   * - ``streams_cg.mode``, ``lanes``, ``mode_x_lanes``
     - plain and tree with ToT on and off, crossed with 1, 2 and 4 lanes
     - every decoded stream
   * - ``streams_cg.blocks``, ``chipid``, ``chipid_x_blocks``
     - 1, 2 and 3 or more blocks, with chip ID on and off
     - every decoded stream
   * - ``streams_cg.chip_id``
     - chip ID 0 to 3
     - every stream with chip ID
   * - ``streams_cg.boundary_x_chipid``
     - payload ending exactly on a block, with and without chip ID
     - every stream of two or more blocks
   * - ``streams_cg.chipid_single_event``
     - one event over two or more blocks with chip ID
     - every decoded stream
   * - ``events_cg.tag_field``
     - 8-bit trigger tag, internal tag
     - every decoded event
   * - ``events_cg.regions_x_truncated``
     - 0, 1, 2 to 15 and 16 or more regions, whole and truncated
     - every decoded event
   * - ``truncation_cg.cause_x_marker``
     - overflow, timeout, column error, hit limit and clear, with the marker
       after the tag or after a region
     - every truncated event once the scoreboard has checked its stream,
       once per predicted cause
   * - ``regions_cg.mode_x_hits``
     - 1, 2 to 15 and 16 hit pixels, plain and tree
     - every decoded region
   * - ``regions_cg.ccol``, ``qrow``, ``neighbor``
     - ccol 1, 2 to 47 and 48, qrow 0, 1 to 190 and 191, qrow sent and
       neighbor
     - every decoded region
   * - ``regions_cg.tot``
     - a ToT of 0, of 15, and both in one region
     - every region with ToT on

Lanes
-----

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - sampled
   * - ``lane_blocks_cg.lane_x_kind``
     - each lane with a first data block (NS), a later data block, an idle
       block, a read-back block and a format marker
     - every block taken
   * - ``lane_stalls_cg.lane``
     - each lane
     - every serializer stall
   * - ``lane_power_cg.lane_x_edge``
     - lanes 1 to 3 powered up and powered down
     - every change of ``o_lane_pd``
   * - ``format_changes_cg.lanes_change``
     - old against new lane count (1, 2, 4)
     - every format marker on lane 0
   * - ``format_changes_cg.backlog_lane_change``
     - a lane-count change with a backlog
     - every format marker on lane 0
   * - ``format_changes_cg`` field changes
     - hit-map mode, ToT enable and chip-ID enable changed
     - every format marker on lane 0

Link test patterns
------------------

The lane monitor of the testbench checks every test in every top test. On
each lane it finds the test-start block, compares every pattern block with
the C model's block of that code and word, counted from the start block, and
ends the test at the lane's format marker. It predicts each flip from the
INJECT writes and the cycles in which the pattern blocks start to be
presented, so a flip on the wrong block fails at once. A PRBS test also runs
the C model's self-synchronizing checker, which must count three errors per
flip. Test blocks are kept from the reassembler, and the marker that ends a
test goes to it as a marker that keeps the format.

The monitor fails the test on an idle or read-back block between a start
block and its marker, on a start block with stray bits or a setting that the
registers did not hold, on a start block after the marker that closed the
lane's test, and on a data block equal to the first pattern blocks of the
running test before its start block. A lane left between its start block and
its marker at the end of a test also fails.

The tests run on an idle chip, with one stream before and six events after
each test, so the deal is checked to restart at lane 0. On every start and
stop they also check the idle-chip timing: each test lane presents its
start block in cycle S + 2, and its marker right after the serializer takes
the pattern block that it presents in cycle T + 1.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - test
     - stimulus
     - checked
   * - ``top_link_patterns_one_lane``, ``top_link_patterns_two_lanes``,
       ``top_link_patterns_four_lanes``
     - each code 1 to 7 in turn with a random LINK_WORD, 30 % serializer
       stalls, stopped after 300 pattern blocks on every test lane
     - every pattern block, one start block and one marker per lane and
       code, no flip
   * - ``top_link_inject``
     - PRBS31 on two lanes, one INJECT, then two INJECT writes ten cycles
       apart while lane 1 is held, a LINK_TEST read during the test, then
       INJECT outside a test followed by a PRBS7 test
     - three flips on lane 0 and two on lane 1, each on the predicted
       block, the read-back block after the test with the code and INJECT
       as 0, nothing at all on INJECT outside a test and no flip after it
   * - ``top_link_pattern_change``
     - PRBS15, PRBS23, PRBS15 with INJECT, block counter, a LINK_WORD write
       during the counter, then fixed word, four lanes, 30 % stalls
     - five start blocks per lane, each pattern from its seed, the fixed
       word from the LINK_WORD write made during the counter, no flip
   * - ``top_link_word_change``
     - fixed word on four lanes with 30 % stalls, a new word, the same word
       again, then two words written while every serializer is held
     - a new start block per lane for each new word and none for the same
       word, the test ends on the newest word, LINK_WORD reads it back

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - sampled
   * - ``link_tests_cg.pattern_x_lanes``
     - each pattern code 1 to 7 with one, two and four test lanes
     - every test lane at the end of a setting with pattern blocks
   * - ``link_injects_cg.writes``
     - INJECT outside a test, one INJECT write on a flipped block, and two
       writes merged on one
     - every INJECT write outside a test and every flipped block
   * - ``link_cases_cg.kind``
     - a stop while a lane outside its test holds a data block with ready
       low, a test-start block on a lane outside the format in effect, a
       test-start block after a format-change marker that came while the
       start waited
     - every cycle, at the ports

For ``link_cases_cg`` a lane is in a test from its test-start block to its
next format marker. The format in effect is that of the last marker taken
on lane 0. The stop is the first cycle in which LINK_TEST holds off again
after a write, two cycles after its last symbol. A start waits from the
first cycle in which LINK_TEST holds a code until a test-start block is
presented, and a marker that changes the format during that wait makes the
third bin.

Clear and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - sampled
   * - ``clears_cg``
     - triggers outstanding or none, chip busy or quiet
     - every decoded clear
   * - ``strobe_with_clear``
     - ``o_mat_trig`` and ``o_mat_clear`` in one cycle
     - every cycle
   * - ``clear_stages_cg.stage``
     - each unit busy: trigger table (triggers in flight), column buses (a
       probe owed or a read open), sequencer write to the EoC buffer, EoC
       entries shown to the builder, and the valid of every handshake from
       the builder through the skid buffers, encoder, packer, assembler,
       splitter and distributor, and a framer that is not empty
     - every clear, in the cycle in which the units see it
   * - ``resets_cg``
     - triggers outstanding or none, chip busy
     - the first cycle of every reset
   * - ``command_straddles_reset``
     - a symbol other than idle in the last reset cycle, then a data symbol
     - every cycle
   * - ``sync_first_after_reset``
     - sync in the first cycle after reset
     - every cycle
   * - ``command_second_after_reset``
     - a trigger, read or write header right after that sync
     - every cycle
   * - ``block_first_after_reset``
     - a block taken on lane 0 in the first cycle after reset
     - every cycle
   * - ``answer_and_beat_in_group``
     - a status answer and a beat in one group and cycle
     - every cycle

Every top test that clears prints, at its end, the units that were busy at
each of its clears, from the same signals as ``clear_stages_cg``.
``top_clear_busy_units`` fails unless its own clears find every unit busy
at least once.

Self-triggered mode
-------------------

In these tests the matrix model runs in its self-triggered mode. It puts a
pulse on ``i_hit_or`` for every column with a hit in a cycle, keeps the hits
in a latency buffer of L cycles, and a strobe in cycle T marks the hits of
cycle T - L. L follows the stored ``SELF_TRIG_DELAY``. The scoreboard steps
the C predictor in every cycle with the pulses and the register values, and
a second set of the same cycle rules in the testbench must agree with it on
every candidate, due cycle, tag and timestamp. A due self-trigger with no
strobe is a refusal, whose hits must be absent. Refusals of both kinds are
counted against ``TRIG_REFUSED`` and acceptances against ``TRIG_ACCEPTED``
at the end of every test, and every test prints the longest pulse-to-lane
time and fails above 32,768 cycles.

Two checks do not rely on the predictor. The matrix model requires every
strobe that no trigger command can own (none decided in the cycle before,
or one that ``ENABLE`` refused) to mark a cycle with a pulse in an enabled
group while ``ENABLE`` was set. When every event of a test carries its
timestamp, the scoreboard also finds each decoded event's candidate by tag
and timestamp, and the candidates that no event carries must be exactly the
due self-triggers without a strobe, as many as ``TRIG_REFUSED`` counts for
them. Each test prints whether that check ran.

The tests that place a command on a cycle queue it behind idle symbols and
take its last symbol s from the queue, so a write is held from W = s + 2, a
trigger command is decided in s + 1 and a clear gives ``o_mat_clear`` in
s + 1. Pulses are then placed relative to that cycle. Each of these tests
also keeps the strobe cycles it expects and compares them with every
``o_mat_trig`` seen, and compares the timestamp of each decoded event with
its own counter model (0 in the first cycle after reset, V from the cycle in
which a load of V is held).

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected at the ports
   * - ``top_st_single_pulse``
     - one pulse on an idle chip in ccol 1, 48 and a random one, random
       delay
     - the strobe in P + D, the event with its hit and timestamp C(P), and
       the latency from the pulse and from the strobe to the lane
   * - ``top_st_random``
     - random clusters at 1e-5 to 1e-3, one candidate per 80 cycles on
       average, at one and four lanes, tree mode and ToT off by plusargs
     - every hit of an accepted cycle once, with its timestamp
   * - ``top_st_dead_spacing``
     - clusters at the dead-time spacing for DEAD 2, 3, 7 and 16, with an
       extra hit cycle at P + DEAD in every third gap
     - candidates exactly DEAD + 1 apart, the extra cycles ignored
   * - ``top_st_dead_spacing_sweep``
     - the bursts of ``top_st_dead_spacing`` for DEAD 2, 3, 7 and 16 in one
       run, at one lane, four lanes in tree mode, four lanes with ToT off
       and one lane in tree mode with ToT off (seeds 1 to 4)
     - as ``top_st_dead_spacing`` for every DEAD, with no refusal
   * - ``top_st_group_mask``
     - pulses in masked and unmasked groups, alone and in one cycle
     - a candidate only with an unmasked pulse, and its event holds the
       hits of the masked group too
   * - ``top_st_dead_edges``
     - pulses at P + 1, P + DEAD and P + DEAD + 1, with DEAD written as 2,
       16, 255, 0, 1, 300, 0xFFFF and 3
     - the first two ignored, the third a candidate, stored values 2 and 255
       for the words outside the range
   * - ``top_st_delay_range``
     - ``SELF_TRIG_DELAY`` written as 0, 4, 3, 1023, 1024, 0xFFFF, 5 and 1,
       read back and run
     - the nearest legal value, every strobe in P + D
   * - ``top_st_burst_delay_max``
     - nine pulses three cycles apart, a burst of 30 and one candidate every
       80 cycles, at the delay 1023 and at 4
     - every candidate strobes in its own cycle, none lost at the delay
   * - ``top_st_stall_refusals``
     - serializers held for 500 cycles and more, a pulse every five cycles
     - 64 in flight, the later self-triggers refused with their hits absent,
       ``TRIG_REFUSED`` equal to the missing strobes
   * - ``top_st_ring_depth``
     - delay 1023, 100 pulses 12 cycles apart, then 330 pulses three cycles
       apart (seed 2 at four lanes in tree mode)
     - at least 80 and then 300 candidates waiting at once in the testbench
       rules, every pulse a candidate that strobes in P + D or is refused
       with 64 in flight
   * - ``top_st_refuse_retire``
     - as ``top_refuse_retire`` with self-triggers: 64 pulses three cycles
       apart with the oldest event held by its status answer on ccol 20, the
       retirement time measured with ``IN_FLIGHT`` reads, then a 65th pulse
       decided from two cycles before to two after the retirement edge
     - 64 read in flight before the answer. The 65th is accepted when the
       retirement is at an earlier edge and refused when it is at the edge
       that ends its decision cycle or later, and ``TRIG_REFUSED`` equals the
       refusals
   * - ``top_st_enable_clear_pulse``
     - gating on, delay 4 and 128: ENABLE cleared with a pulse in W - 4 to
       W + 1, the branch checked off, ENABLE set again with no pulse, or with
       pulses in W - 1, W and W + 1, then ``SELF_TRIG_DELAY`` written again
       with pulses in W - 40 and W - 2
     - a strobe only for a pulse with P + 1 < W and P + D - 1 <= W. The
       self-trigger branch is off from W + 4 until the next write, and no
       strobe comes without a new pulse. The pulses in W - 1 and W are
       ignored and the one in W + 1 strobed, so no dead time was left. The
       pending candidate is dropped
   * - ``top_st_enable_clear_in_flight``
     - 26 self-triggers behind held lanes, then a command, a write that
       clears ENABLE and a command, with pulses due in W - 11, W and W + 33,
       and in W - 1, W + 1 and W + 6. Then five more commands, ENABLE set
       and one pulse
     - the command before the write refused and the one after it accepted.
       The candidates due by W strobe and the later one is dropped. The
       events leave in trigger order, self-triggers with tags 0 to 25, the
       commands, and the last self-trigger with tag 26
   * - ``top_st_write_unchanged``
     - delay 100, dead time 60, a pulse in every cycle from W - 130 to
       W + 129 around a write of SELF_TRIG, SELF_TRIG_DELAY and
       SELF_TRIG_DEAD with the values they hold, and around a TIMESTAMP
       write
     - for the three registers, the candidates due after W dropped, the
       pulses in W - 1 and W ignored and W + 1 the next candidate. For the
       TIMESTAMP write the train's candidates are kept, with the loaded
       count
   * - ``top_st_delay_write_due``
     - SELF_TRIG_DELAY written from 100 to 40, 40 to 100, 1023 to 4 and 4
       to 1023, each with a candidate due in W - 1, W or W + 1, an earlier
       candidate and a pulse in W + 1
     - the candidates due by W strobe in P + D0, the one due in W with the
       timestamp C(P) + D0 - D1, the one due in W + 1 dropped, the pulse in
       W + 1 strobed in P + D1, and every event's tag its index
   * - ``top_st_cmd_refused``
     - trigger commands with ENABLE set, alone and decided in the due cycle
       of a self-trigger. Then 64 in flight behind held lanes and twice a
       command decided in the due cycle of a refused self-trigger, 20
       commands in flight when ENABLE is set, with commands right before and
       right after the write, and ENABLE cleared and commands again
     - no strobe and no event for a refused command, and no event with the
       tag of one. ``TRIG_REFUSED`` counts every command and two per cycle
       with 64 in flight, and ``IN_FLIGHT`` reads 64. The command before the
       write is accepted and the one after it refused, and every event leaves
       in trigger order with C(t) + 1 - D
   * - ``top_st_timestamp_load``
     - delay 200, dead time 2, three TIMESTAMP loads (one of 0) with pulses
       150, 100 and 47 cycles before W, decisions in W - 2 to W + 4 (a
       strobe in W) and a pulse after W, and two loads in a row
     - strobes in P + D unchanged. A decision before W carries the old
       count, and one in W or later V + P - W. Each TIMESTAMP read returns
       the count of the cycle after its last symbol
   * - ``top_st_timestamp_wrap``
     - delay 100, a load 800 cycles below the wrap and pulses every 20
       cycles while the counter runs through it, then a load of 0xFF80 with
       candidates pending and pulses on both sides of the next wrap
     - at least four events just below and four just above the wraps, each
       with C(P) modulo 65,536, and TIMESTAMP read on both sides
   * - ``top_st_format_ts_backlog``
     - four events per stream behind held lanes, FORMAT.TIMESTAMP cleared,
       set and cleared while the backlog waits (seed 2 at four lanes in
       tree mode)
     - each stream in the format of its admission, both settings seen, and
       one lane-0 marker with the new bit 7 for every change between streams
   * - ``top_ts_triggered``
     - triggered mode, FORMAT.TIMESTAMP set, command triggers with
       ``SELF_TRIG_DELAY`` 1023 right after reset, 4, 128, 77 after a load of
       5, and 1023 after a random load, then triggers with the bit clear
     - C(t) + 1 - D for every event, wrapping below zero after reset, and no
       timestamp with the bit clear
   * - ``top_st_clear``
     - the clear's cycle measured on the idle chip, then strobes of
       self-triggers from three cycles before to three after
       ``o_mat_clear``, each with a second event 30 cycles earlier. Then 30
       events behind held lanes, a clear, and self-triggers due every 13
       cycles during its drain
     - ``o_mat_clear`` in the cycle after the clear symbol. A strobe up to
       the clear's cycle (in it at least once) gives a truncated event and a
       later one a whole event. The 30 events are truncated and every
       self-trigger of the drain is read out whole
   * - ``top_st_link_test``
     - 100 pulses 20 cycles apart during a PRBS7 test on lane 0
     - the first 64 strobe, each pulse strobes in P + D or is refused,
       ``TRIG_REFUSED`` equal to the pulses without a strobe (at least one),
       lane 0's test checked block by block to its marker, and every data
       block after it
   * - ``top_st_reset_mid_run``
     - candidates pending and events in flight at resets of 1, 5 and 1
       cycles, pulses in the last reset cycle and the first cycle after it,
       sync then, reads of SELF_TRIG and TIMESTAMP, in two rounds a SELF_TRIG
       write with ENABLE first and pulses in W - 1 and W + 2
     - no strobe after a reset but the one of W + 2. SELF_TRIG reads its
       reset value or the written one, TIMESTAMP the count from the first
       cycle after reset, and the tags after the last reset count from 0
   * - ``top_st_power_low_occ``
     - the mode on with dead time 2, a pulse cycle every 80 cycles on
       average (at least one cluster at 1e-6), the window of
       ``top_power_low_occ``
     - the fraction of clock-enabled flops and of the self-trigger branch
       printed, and every pulse strobed. There is no target for this mode
   * - ``top_upsets``
     - after its own upsets, one copy of the timestamp counter and one copy
       of the timestamp entry of a trigger in flight flipped for one edge
     - TIMESTAMP reads the count on both sides, the copies rewritten from
       the vote, SEU_CORRECTED one more for each, the event's timestamp
       unchanged
   * - ``top_st_upset_meets_load``
     - one copy of the counter flipped in the cycle before, in and after the
       edge that loads a TIMESTAMP write, and one copy of the timestamp
       entry of ITAG 5 flipped around the decision of the self-trigger that
       takes it
     - the copies equal, SEU_CORRECTED one more for each upset, TIMESTAMP
       reads the loaded count, and every event has the timestamp of the
       loaded count

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - tests
   * - ``st_cases_cg.kind`` pulses near a write
     - a pulse in W - 1 and in W of a SELF_TRIG write (the two pulses that
       a clearing write ignores)
     - ``top_st_enable_clear_pulse``
   * - ``st_cases_cg.kind`` clear
     - a self-trigger's strobe in the cycle of ``o_mat_clear``, and one while
       the events accepted before the last clear are still being decoded
     - ``top_st_clear``
   * - ``st_cases_cg.kind`` loads
     - a TIMESTAMP load held in a strobe cycle, and one with candidates
       pending
     - ``top_st_timestamp_load``, ``top_st_timestamp_wrap``
   * - ``st_cases_cg.kind.delay_write_pending``
     - a SELF_TRIG_DELAY write with candidates pending
     - ``top_st_enable_clear_pulse``
   * - ``st_cases_cg.kind.strobe_in_link_test``
     - a self-trigger's strobe while LINK_TEST holds a code
     - ``top_st_link_test``
   * - ``st_cases_cg.kind.format_ts_backlog``
     - a FORMAT write that changes TIMESTAMP with a backlog
     - ``top_st_format_ts_backlog``
   * - ``st_cases_cg.kind`` refusals
     - a trigger command due in the cycle of a self-trigger's strobe, and a
       command and a self-trigger both refused in one cycle
     - ``top_st_cmd_refused``
   * - ``st_cases_cg.kind`` dead time
     - a candidate DEAD + 1 cycles after the one before, and a pulse in the
       last cycle of a dead time
     - ``top_st_dead_edges``, ``top_st_dead_spacing``
   * - ``st_cases_cg.kind`` delay
     - a candidate with the delay 4 and one with 1023
     - ``top_st_delay_range``, ``top_st_burst_delay_max``,
       ``top_st_enable_clear_pulse``
   * - ``register_access_cg``, ``register_clamps_cg``
     - reads and writes of the four registers of the mode, SELF_TRIG_DELAY
       and SELF_TRIG_DEAD outside their ranges
     - ``top_st_delay_range``, ``top_st_dead_edges``,
       ``top_st_reset_mid_run``, ``top_st_timestamp_load``

For ``st_cases_cg`` a self-trigger's strobe is ``o_mat_trig`` with no
trigger command decided in the cycle before it. The candidates with their
pulse and strobe cycles come from the C predictor, and a candidate is
pending from its pulse to its strobe unless a clearing write was held after
its pulse. A write counts as held two cycles after its last symbol. A pulse
is a cycle with an ``i_hit_or`` bit high in an unmasked group.

Formal checks of the self-triggered mode
----------------------------------------

We prove ``sby_self_trigger`` at a reduced ring against a reference built
from its ports: the candidates of the ports, a shift register of them, and
counters of the cycles since the last candidate and since the last request.
The reference is kept in the unit's assertion section, where every property
also has a concurrent form, so the same rules are checked in every top-level
test at the full ring of 1,024 bits. The harness in ``dv/formal/self_trigger``
adds the invariants (``a_inv_*``) that close the induction. They are lemmas
of the proof and have no simulation form.

The task ``prove`` runs a ring of 32 bits with every delay of 4 to 31 and
every dead time of 2 to 255, and is unbounded (k-induction, depth 2). The
task ``spacing`` checks the unit's properties and ``a_request_spacing``
again at a ring of 16 bits and dead times of 2 to 5, bounded at depth 40,
which is past two ring lengths. ``cover`` runs the 32-bit ring at depth 40.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - property
     - holds in every cycle
     - simulation form
   * - ``a_candidate``
     - a candidate exactly when the port register holds a pulse of an
       unmasked group, ``ENABLE`` is set, more than the dead time has passed
       since the last candidate and no clearing write is held
     - ``a_candidate``
   * - ``a_dead_time``
     - no candidate within the dead time of the one before it
     - ``a_dead_time``
   * - ``a_due``
     - a request exactly when the shift register holds a candidate of
       D - 1 cycles before. Every candidate therefore gives one request, in
       its due cycle (strobe in P + D) and in candidate order, and no request
       comes without one. A clearing write or reset empties the shift
       register, so a candidate due after it gives none, while one due in
       the write's own cycle is still requested
     - ``a_due``
   * - ``a_request_spacing``
     - two requests are more than the dead time apart unless a clearing
       write or reset came between them
     - ``a_request_spacing``
   * - ``a_cleared``
     - port register, dead counter, ring and due flop empty after a clearing
       write or reset
     - ``a_write_clears``, ``a_reset_clears``
   * - ``a_tag``
     - the tag counts the requests since reset
     - ``a_tag_step``, ``a_tag_held``, ``a_reset_clears``
   * - ``a_write_misses_read``
     - a candidate is never written to the ring bit read in the same cycle
     - ``a_write_misses_read``
   * - ``a_clk_req``, ``a_off_empty``
     - the clock request, and an empty ring and dead counter while the
       branch is off
     - ``a_clk_req``, ``a_off_empty``

The timestamp counter is proved unbounded (``timestamp/prove``, pdr) with an
upset in any one copy: the count, ``o_event_ts`` and ``o_disagree``. The
first two run in simulation as ``a_count`` and ``a_event_ts``. The upsets are
placed by the proof script, so in simulation ``o_disagree`` is checked only
by ``a_repair`` and through the ``SEU_CORRECTED`` counts of ``top_upsets``. The trigger manager's proof covers both
trigger sources and the timestamp stored beside each tag.

Besides ``st_cases_cg``, the formal cover tasks below reach the meetings of
the mode at the units, several of which the top-level tests reach without a
cover point. Every cover is reached.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - meeting
     - cover point (task)
   * - pulse in s + 1 of a clearing write, judged in its held cycle
     - ``c_pulse_before_write`` (``self_trigger/cover``)
   * - self-trigger due in s + 2 of a clearing write
     - ``c_due_in_write`` (``self_trigger/cover``)
   * - ``SELF_TRIG_DELAY`` write with candidates pending
     - ``c_delay_write_pending`` (``self_trigger/cover``)
   * - ``SELF_TRIG_DEAD`` write during a dead time
     - ``c_dead_write_in_dead`` (``self_trigger/cover``)
   * - write of ``SELF_TRIG`` that leaves the stored value unchanged
     - ``c_write_unchanged`` (``self_trigger/cover``)
   * - pulses of masked and unmasked groups in one cycle, and of masked
       groups alone
     - ``c_masked_and_unmasked``, ``c_masked_only`` (``self_trigger/cover``)
   * - ``ENABLE`` cleared with self-triggers pending or in flight
     - ``c_enable_clear_pending`` (``self_trigger/cover``),
       ``c_command_behind_self`` (``trigger_mgr/cover``)
   * - ``ENABLE`` set with trigger commands in flight
     - ``c_enable_with_commands`` (``trigger_mgr/cover``)
   * - self-trigger with 64 in flight and a retirement in the same cycle
     - ``c_full_retire_refused`` (``trigger_mgr/cover_full_retire``, depth
       68)
   * - write of the timestamp counter and an upset of one copy in one cycle
     - ``c_upset_in_load`` (``timestamp/cover``)

Aggregation input
-----------------

The testbench models up to three neighbors. Each neighbor runs the C encoder
on its own workload from the matrix model's cluster generator, with its own
chip ID, format, format changes, read-back blocks and link tests, and sends
its blocks on one lane at the lane rate, with idle blocks between them and
optional gaps. A full-rate neighbor sends a block other than idle every four
cycles. The C decoder's receiver splits the dealt sequence of our lanes by
chip ID and by the forwarded types, discards a chip's open stream at its
stream cut, and rebuilds every event of every chip. Unless a test says
otherwise, every chip runs with chip ID enabled and a chip ID of its own,
and every test sends one trigger of ours after it enables chip ID, so that
the deal opens.

The scoreboard follows each input with the C model of the input, stepped
with the blocks on the port and the ``AGG_CTRL`` value held in each cycle.
The room in the FIFO and the cycle in which the deal opens or closes are not
seen at the ports. Where they decide an outcome, the scoreboard takes the
outcome from the lanes and checks that the rules allow it: a stream leaves
whole, as a prefix followed by its cut, or not at all, a cut comes only after
a forwarded prefix, and no block of an input leaves out of order or twice.
At the end of every test it reads ``AGG_FORWARDED``, ``AGG_DROPPED`` and
``AGG_ERRORS`` of every input and compares them with the counts that the
rules give for what the lanes carried, so every missing block is accounted
for. A test whose neighbor load stays within the specification's capacity
table for its lane count fails on any cut or drop.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected at the ports
   * - ``top_agg_one_neighbor``
     - one neighbor at 1e-3 on input 0, our chip at 1e-4, neighbor reads,
       format changes and a PRBS7 link test, and control blocks of types
       ``8'h00``, ``8'h05``, ``8'h92`` and ``8'hFF`` sent by the neighbor,
       at one, two and four lanes in plain and binary-tree mode
     - every neighbor block other than idle, test and pattern blocks
       forwarded in order with its forwarded type, no cut, every event of
       both chips whole, ``AGG_ERRORS`` equal to the control blocks of
       unknown type and ``AGG_DROPPED`` zero
   * - ``top_agg_two_neighbors``
     - neighbors on inputs 0 and 2 at 1e-3, our chip at 1e-4, at one, two and
       four lanes in plain and binary-tree mode. One neighbor sends a few
       streams with our chip ID
     - as ``top_agg_one_neighbor``, and every stream with our chip ID
       dropped whole and counted once in ``AGG_ERRORS`` and block by block
       in ``AGG_DROPPED``
   * - ``top_agg_three_neighbors``
     - neighbors on all three inputs, each with its own format changes and
       reads, at one, two and four lanes in plain and binary-tree mode
     - as ``top_agg_one_neighbor`` for every input, and the neighbor blocks
       dealt round robin over the inputs with a block waiting
   * - ``top_agg_full_rate_1e3``
     - three full-rate neighbors on four lanes, our chip at 1e-3 with
       triggers at the rate of ``top_utilization``
     - no cut and ``AGG_DROPPED`` zero on every input, every accepted event
       of ours whole and in order, our refused triggers counted in
       ``TRIG_REFUSED``
   * - ``top_agg_cut_readback``
     - one lane held until the FIFO of input 0 is full in the middle of a
       neighbor stream of 20 blocks, with a neighbor read-back block inside
       the dropped part, then the rest of the stream and a second stream.
       Then input 1 enabled during a neighbor stream, followed by a read-back
       block and the stream's tail
     - the first stream as a prefix, its cut and nothing of its tail, the
       read-back block forwarded or dropped by the room, the second stream
       whole, and the receiver discards the cut stream whole. On input 1
       nothing of the tail is forwarded and nothing of it is counted
   * - ``top_agg_cut_boundary``
     - a neighbor stream P that ends exactly on a block boundary, then
       stream Q whose first block finds the FIFO full behind a held lane,
       then stream R, and the same with the FIFO full at the second block
       of Q
     - P decoded whole, Q dropped whole with no cut and counted block by
       block, R whole. In the second case Q leaves as its first block and a
       cut ahead of R
   * - ``top_agg_enable_clear_mid``
     - ``AGG_CTRL`` bit cleared while a neighbor stream is in flight, with
       the write placed so that the next stream start is on the port in E -
       2, E - 1 and E. Then cleared while the input waits for a stream
       start, and cleared and set again in mid-stream
     - the stream in flight whole. A stream start on the port in E - 2 is
       forwarded with its stream whole, and the stream start after that is
       ignored. One in E - 1 or E is ignored. No block of the input follows
       the ignored stream start, nothing counts it, and both branches of the
       input are off once its FIFO is empty. Cleared and set again, the
       input goes on without the start rule
   * - ``top_agg_chipid_off``
     - two neighbors, two lanes held so that the FIFOs hold blocks and a
       stream is in flight, a ``FORMAT`` write that turns chip ID off and a
       trigger, the lanes released, then chip ID turned on again with a
       trigger
     - every neighbor block before our markers decodable in the old format,
       no neighbor block in the deal without chip ID, the neighbor blocks
       sent meanwhile dropped and counted, forwarding again from the first
       stream start after the deal with chip ID opens, behind any cut that
       waited
   * - ``top_agg_enable_during_test``
     - a neighbor runs a clock-pattern test and a PRBS7 test, and input 0
       is enabled during each. Then a neighbor test inside a forwarded
       stream
     - no pattern block forwarded, the marker that ends the test forwarded
       and counted, data from the next stream start. The stream that the
       test interrupts goes on after it, whole
   * - ``top_agg_reset_during_test``
     - our reset of 1 and of 6 cycles during a neighbor PRBS31 test, then
       sync, ``FORMAT`` with chip ID and a trigger, ``AGG_CTRL`` set and a
       read of any register
     - no pattern block forwarded, forwarding from the first read-back block
       or marker after the enable, and data from the next stream start
   * - ``top_agg_share_one_lane``
     - two full-rate neighbors on one lane with a backlog of ours, a
       ``LANES`` write to four lanes and a read during it
     - cuts counted and every cut stream discarded, at least one block of
       ours in every four dealt blocks while ours wait, our stream ends, the
       ``LANES`` write takes effect and the read is answered
   * - ``top_agg_latency_idle``
     - on an idle chip at one and four lanes, a one-block neighbor stream
       and a read-back block on each input, at each phase of the serializer
     - each presented on a lane within the latency that the specification
       gives
   * - ``top_agg_reset_mid``
     - resets of 1 and 5 cycles with full FIFOs, cuts owed and blocks on
       the ports in the last reset cycle and the first cycle after it, then
       chip ID enabled with a trigger and the inputs enabled again
     - no block from before the reset on a lane, ``AGG_CTRL`` and the nine
       counters read 0, and every input waits for the start rule
   * - ``top_agg_clear_mid``
     - a clear with neighbor blocks in every FIFO, a cut owed and streams
       in flight, at one and four lanes
     - our events cut by the clear as usual, every neighbor block forwarded
       and dealt as without the clear, and the counters unchanged by it
   * - ``top_agg_reset_first_cycle``
     - blocks on every input port in the first cycle after reset, then sync
       and an ``AGG_CTRL`` write as early as possible, with a read-back
       block on the port in the first cycle E that the register holds it
       and a stream start in E - 1
     - the blocks before E ignored and not counted. The read-back block of E
       meets the start rule and is dropped and counted in ``AGG_DROPPED``,
       because the reset format has chip ID disabled. After chip ID is
       enabled with a trigger, the data of that input is forwarded from the
       next stream start
   * - ``top_agg_power``
     - gating on, the window of ``top_power_low_occ`` with every enable
       clear and all three ports busy, then with one input enabled and its
       neighbor at 1e-6 sending mostly idle blocks
     - the six branches off with every enable clear, the FIFO branch on only
       around blocks other than idle, and the clock-enabled fraction at 1e-6
       within the 15 % target with every enable clear

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - point
     - bins
     - tests
   * - ``agg_cases_cg.kind`` filter
     - an idle block dropped, a data block, a read-back block and a format
       marker forwarded, a neighbor test-start block, a pattern block
       dropped, a control block of unknown type counted
     - ``top_agg_one_neighbor``, ``top_agg_enable_during_test``
   * - ``agg_cases_cg.kind`` drops
     - a block dropped on a full FIFO, dropped with the deal closed by chip
       ID off, a stream start dropped for our chip ID, and a data block
       dropped to the next stream start
     - ``top_agg_cut_readback``, ``top_agg_cut_boundary``,
       ``top_agg_chipid_off``, ``top_agg_two_neighbors``
   * - ``agg_cases_cg.kind.cut``
     - a stream cut on a lane
     - ``top_agg_cut_readback``, ``top_agg_share_one_lane``
   * - ``agg_cases_cg.kind.own_share``
     - a block of ours dealt right after three neighbor blocks in a row
       while ours wait
     - ``top_agg_share_one_lane``, ``top_agg_full_rate_1e3``
   * - ``agg_cases_cg.kind.chipid_off_drain``
     - a neighbor block dealt between our last block of a format with chip ID
       and the markers of a change that turns it off
     - ``top_agg_chipid_off``

For ``agg_cases_cg`` the filter bins are sampled for every block that a
neighbor model sends on an active input. A block is forwarded when the
receiver finds it on our lanes. A missing block is filed under our chip ID
when it is a stream start with the chip ID of the format in effect, under
chip ID off when that format has chip ID disabled or its chip-ID-off change
has begun (our last block of the old format has been dealt), under the next
stream start when an earlier block of the same stream is missing, and under
a full FIFO otherwise. The format in effect is that of the last marker taken
on lane 0. Ours wait while our chip has a backlog and one of our blocks has
already been dealt in the stream being dealt.

Points reached last
-------------------

The points below were the last to be reached, each by a directed test
written for it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 30

   * - point
     - test
     - stimulus
     - expected at the ports
   * - ``column_answers_cg.kind.wrong_itag``
     - ``top_col_answer_errors``
     - one column answers a probe first with the next ITAGL, then with the
       right one a cycle later
     - COL_ERRORS counts one, COL_TIMEOUTS does not count, the event
       carries the marker and every region is read
   * - ``column_answers_cg.kind.unexpected``, ``column_beats_cg.kind.after_abort``
     - ``top_col_answer_errors``
     - a column holds its status answer, or stalls its drain after the first
       beat, past the timeout and then sends it after the abort
     - COL_TIMEOUTS counts one, COL_ERRORS does not count, the late answer
       or beat adds no region, the event carries the marker
   * - ``command_errors_cg.cut_command.read``
     - ``top_cmd_cut_read``
     - ``8'h2D``, one data symbol, then a header (idle, or another read)
     - CMD_ERRORS counts one, no read-back block, the decoder unlocks
   * - ``command_symbols_cg.symbol.sync``
     - ``top_cmd_cut_read``
     - sync while the decoder is locked, between commands
     - no error is counted and CHIP_STATUS still reads 1
   * - ``streams_cg.events.seven``, ``streams_cg.events.ten``
     - ``top_backlog_n_sweep``
     - a backlog of complete events behind held lanes, for every
       EVENTS_PER_STREAM from 1 to 16
     - every stream but the last holds exactly N events
   * - ``truncation_cg.cause_x_marker.timeout_x_after_tag``
     - ``top_cut_to_tag``
     - an event whose only column with hits holds its status answer past
       the timeout
     - the event is its tag and the marker, COL_TIMEOUTS counts one
   * - ``truncation_cg.cause_x_marker.column_error_x_after_tag``
     - ``top_cut_to_tag``
     - an event whose only column has one region and sends it with the next
       ITAGL, then nothing
     - the event is its tag and the marker, COL_ERRORS counts one, and
       COL_TIMEOUTS counts one because no valid first beat follows
   * - ``truncation_cg.cause_x_marker.overflow_x_after_tag``
     - ``top_cut_to_tag``
     - an event whose regions all reach an end-of-column buffer already
       filled by an older event (watermark 0, lanes held)
     - the event is its tag and the marker, EOC_OVERFLOW counts every
       dropped region
   * - ``events_cg.regions_x_truncated.one_x_truncated``
     - ``top_hit_limit_ccol``
     - two regions in one ccol, neighbours or not, HIT_LIMIT equal to the
       hits of the first
     - the first region with islast set, then the marker, HIT_LIMIT_TRUNC
       counts one per event
   * - ``register_access_cg.written`` for TRIG_REFUSED, EOC_OVERFLOW,
       COL_TIMEOUTS, HIT_LIMIT_TRUNC and SEU_CORRECTED
     - ``top_counter_clear``, ``top_cut_to_tag``, ``top_hit_limit_ccol``
     - a write of any value once the counter has counted
     - the counter reads 0
   * - ``register_clamps_cg.kind`` for FORMAT, POWER and EVENTS_PER_STREAM
       with bits above their fields
     - ``top_register_fields``
     - writes of 0xFFE3 to FORMAT, 0xFFFE to POWER and 0x0101 to
       EVENTS_PER_STREAM, and words above the range to LANES, COL_TIMEOUT,
       EOC_WATERMARK and SERVICE_PERIOD
     - reads of 0x0003, 0 and 16, and the nearest legal value for the
       others (the whole word is compared with the range)

ToT histogram counts and its unit test
--------------------------------------

The scan tests count every region that the C decoder reads out of the
streams into the C model of the histogram while a scan runs, end the scan
by clearing ENABLE and waiting for ``HIST_STATUS.BUSY`` low, read all 4,096
counters and compare them, ``HIST_REGIONS`` and ``SATURATED`` with the
model. In ToT-off mode the model takes the injected ToT of the pixels that
the decoder reproduced. The read-back tests check that block k of a pass
carries row and bin ``HIST_ADDR`` + k in bits 11:0, count the reads that
got no block against ``READBACK_DROPPED``, and read the missing counters
again at the drop-free rate of the specification. The calibration workload
of the matrix model hits whole regions of a window with random ToT in every
event, so the same rows come back in consecutive events.

``unit_tot_hist`` drives ``sby_tot_hist`` alone, behind a model of the
clock gate that loses an edge when the request is missing, against a
reference written from the port table: the taken regions in the window
are applied one per ``o_count`` in taking order, and a read in cycle r must
return in r + 1 the counter with exactly the regions counted up to r, or 0
during a walk. Its cases are the same row at distances one to six with gaps
of 0 to 6 cycles, reads 0 to 8 cycles after a take and every 3 cycles
through a stream, beats at full rate with and without regions in the
window, a bin driven past 4095, clears with regions queued, in the pipeline,
during a walk and in the cycle of a take, resets with regions in the
pipeline and in both walks followed by a read and a beat in the first cycle
after reset, window changes on every beat, and random traffic. Seeds 1 to 3
each make about 320,000 checks. It measures 0.496 regions per cycle into a
full window, against the specified one region every two cycles.

The checker bound into every top-level test also asserts, at full size, the
twelve invariants of the histogram's formal proof on the unit's registers
and on the SRAM word of row 0. In ``top_hist_random_middle`` no region falls
into row 0, bin 0, so there the counter value invariants see only a zero
counter.

