Design review
=============

Findings 1 to 10 were found in the plan before design work, with only the
requirements and the plan at hand, and findings 11 to 15 in a second reading
of the plan and the requirements. Findings 16 to 20 come from the change that
stores each entry once between the EoC buffer's SRAM read register and the
builder's select, worked through its plan before the RTL was written. Finding
21 is the registered view that took the loop from the EoC view to the
builder's pop off zero slack. Findings 22 to 26 come from the link test
patterns, findings 27 to 30 from the ToT histogram, findings 31 to 35 from
the self-triggered mode and findings 36 to 40 from the aggregation input,
each worked through its plan before the RTL was written, with only the
requirements and the plan at hand. Each finding below was worked as a
concrete case. The tables give the case, its severity, the fix now in the
design, and the test or run that covers it. Test names are those of
``make test`` (``top_`` tests in ``dv/tests/top_tests.txt``, ``unit_`` tests
under ``dv/unit``). A formal task is named by its directory under
``dv/formal`` and its task in the ``.sby`` file.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A single hit in the last column of a group on an idle chip. The
       sequencer passes the ITAG while the row is still in the write path, so
       the builder sends the event without the hit and later events skip the
       group behind the stale row.
     - high
     - The EoC buffer publishes the committed pointer, and rows carry the
       ITAG with its lap bit. The builder uses only that pointer.
     - ``top_last_column_hit`` (one hit in the last column of each group on
       an idle chip, then a second trigger). The EoC buffer's assertions
       ``a_head_order`` and ``a_view_order`` check that entry ITAGs never go
       backwards, and the event select's ``a_head_not_stale`` checks that a
       head entry is never older than the builder's head.
   * - 2
     - One event per stream, or a hit-limit or format write while a backlog
       waits. The last beat of a stream carries the next stream's tag, and
       the hit limit of the wrong stream is applied.
     - high
     - Admission in the builder decides stream membership and takes the
       configuration snapshot. A beat never holds two streams.
     - ``top_format_backlog`` (one event per stream, with FORMAT and
       HIT_LIMIT written while 32 triggers wait, changing the hit-map mode,
       the chip-ID enable and the chip ID), ``top_format_snapshot``,
       ``top_backlog_n`` and ``unit_event_builder``. Every stream is checked
       bit for bit.
   * - 3
     - Four lanes to one with a backlog and serializer stalls. Lanes 1 to 3
       go down while they still hold a block, which never leaves.
     - high (hang)
     - A lane goes down only after its framer is empty and its last block
       was accepted.
     - ``top_lane_change`` (4 to 1 and 1 to 4 with 60 triggers sent behind
       held serializers, and serializer stalls), ``top_lane_change_64``
       (4 to 1 and 1 to 4 with exactly 64 in flight at the LANES write,
       read from IN_FLIGHT on both sides of it, then 30 % serializer
       stalls), ``top_readback_lane_change`` and the formal task
       ``lane_distributor/prove`` (power-down only when empty)
   * - 4
     - Six columns read one after another, each costing a full column
       latency.
     - medium
     - All six columns are probed at once, only columns with hits are read,
       and the next read goes out on the current column's last beat.
     - ``top_empty_event`` (latency at most 64 cycles, one and four lanes),
       ``top_probe_overlap`` (status answers of the next probe during
       reads) and ``top_readout_pace`` (cycles per event and group at
       1e-3, measured at the column buses, each event within 3 + regions +
       columns with hits + 2 cycles)
   * - 5
     - At 1e-6 and full trigger rate every trigger wakes each group branch
       for the whole column walk, about 16 to 18 % of flops enabled.
     - medium
     - The EoC datapath has its own branch, woken only by writes, reads and
       the entries it holds for the builder. The builder wakes from the
       committed pointers.
     - ``top_power_low_occ`` and ``top_power_low_occ_four_lanes``
       (clock-enabled flops at 1e-6 and 1 MHz triggers)
   * - 6
     - Four lanes, 1e-3, binary-tree mode. Two regions per cycle give about
       56 bits per cycle, with no margin.
     - medium
     - Builder, encoder, packer and assembler carry four regions per cycle.
     - ``top_utilization`` in both hit-map modes,
       ``top_utilization_single_sizes`` (each cluster size alone along eta
       and phi, both modes, reported), ``top_encoder_rate`` (encoder rate
       when the lanes do not limit) and ``unit_event_builder`` (regions per
       cycle)
   * - 7
     - A column stalls past the timeout. The columns after it keep their
       marks and return old regions into the next use of the ITAG. A reset
       in mid-traffic leaves marks the same way.
     - high
     - A timeout aborts only the stalled column and the group goes on with
       the others. Bus ITAGs carry the lap bit. The matrix clear is held
       during reset.
     - ``top_col_stall`` (a beat stall and a status stall past the timeout,
       with 140 triggers between them) and ``top_reset_mid_traffic`` (then
       140 triggers, past a full lap of ITAGLs). The matrix model fails a
       test when an ITAGL is allocated while a column still holds marks of
       its last use.
   * - 8
     - A clear with triggers waiting. Their tags never appear in any stream.
     - high
     - Every trigger in flight at a clear leaves as an empty truncated event,
       in order, retired through the builder.
     - ``top_clear_mid`` (40 triggers in flight, then clears at 16 delays
       into a long readout), ``top_clear_meets``, ``top_clear_table_full``
       (64 in flight) and ``top_clear_busy_units`` (21 clears with 40 in
       flight, which together find each of 15 units busy). The cover point
       ``clear_stages_cg`` records the busy units at every clear.
   * - 9
     - The SRAM clock-to-output is about 5.3 ns. With two prefetch rows a
       segment that starts on a half row loses a cycle.
     - medium
     - The macro output is registered. The three-row prefetch that first
       followed it is now the 12-entry ring, which takes a half row without
       realignment.
     - ``unit_eoc_buffer`` (odd-length segments at one row per cycle, also
       with concurrent writes) and ``make unit-timing`` (the EoC buffer timed
       with the SRAM's slow-corner Liberty)
   * - 10
     - A 2-bit header on each block every four cycles is 1.32 Gb/s, not 1.28.
     - low
     - Data or control is a sideband bit, and a lane carries 64 bits every
       four cycles.
     - The lane ports of the interface specification. In every top test the
       serializer model gives ready at most once every four cycles and fails
       an active lane that presents no block or changes a block before it is
       taken.
   * - 11
     - The three copies of a protected bit load the same value, so the
       synthesizer may merge them into one flop and the voter into a wire.
     - high
     - Each copy is its own module, kept with ``keep_hierarchy`` and ``keep``.
     - ``make synth`` counts three flops per protected bit in the netlist.
       ``top_upsets`` and the formal task ``tmr_reg/prove`` check the vote
       and the rewrite in RTL, and ``make netlist-sim`` runs ``top_upsets``
       on the synthesized netlist.
   * - 12
     - A segment longer than the three-row prefetch never commits if the
       pointer waits for its last row to be readable, so the builder hangs.
     - high
     - The pointer passes an ITAG once its segment is wholly stored. The
       builder takes a committed segment as empty only when the buffer is
       empty or its first entry has a later ITAG, and otherwise waits.
     - ``unit_eoc_buffer`` (long segments), ``top_random_occ`` at 1e-2 and
       the formal task ``eoc_buffer/bmc`` (the builder's decision rule)
   * - 13
     - Status answers of an overlapped probe collide with region beats on one
       column bus, so good hits are aborted or dropped.
     - high
     - Status answers have their own signals per column, and the ITAG and
       two-column checks apply to region beats only.
     - ``top_probe_overlap``
   * - 14
     - A clear between two regions of one ccol ends the event after a region
       with islast clear, so the decoder reads the marker as a region.
     - high
     - The builder sends the region it already holds for that ccol with
       islast set, then the marker.
     - ``unit_event_builder`` (clear in mid-ccol) and ``top_clear_mid``
   * - 15
     - The scoreboard takes truncation and the stream partition from the
       design, so an avoidable hit loss or an events-per-stream setting that
       does nothing would pass.
     - medium
     - The scoreboard fails any marker without a cause predicted from the
       stimulus, checks that no stream exceeds N, and directed tests with a
       completed backlog require exactly N events per stream.
     - The scoreboard of every top test, ``top_backlog_n`` and
       ``top_backlog_n_sweep``
   * - 16
     - A clear while the entry store holds entries and a row is landing. If
       the clear empties the count but leaves the store's head and tail
       apart, the first row after the clear is written behind stale slots
       and the view shows entries from before the clear again.
     - high
     - A clear and a reset set the store's pointers together with its count,
       and a clear blocks the landing row.
     - ``unit_eoc_buffer`` (a clear 0 to 4 cycles after the first pop that
       starts reads, and a clear in every cycle of a row's way into the
       store), the formal task ``entry_ring/prove`` (the tail always equals
       the head plus the count, clear and reset in any cycle) and
       ``eoc_buffer/bmc``
   * - 17
     - The store's 12:1 view mux, driven by a binary head pointer, needs
       2.5 ns from the flop to ``o_ent`` before placement, so the planned
       2.5 ns output budget has no room for the unit's clock latency.
     - medium
     - The view is selected by a one-hot head. The EoC buffer's view outputs
       got 3.0 ns and its pop input 2.0 ns, and the builder's inputs 8.5 ns
       and its pop output 9.5 ns, so the select keeps 5.5 ns. The first
       layout of the ring showed 1.06 ns of clock latency in the EoC buffer,
       so the view had 3.6 ns (5.0 ns for the payload fields), the pop
       input 1.4 ns, and the builder 7.9 and 10.1 ns. The view's ordering
       fields, valids and empty flag now leave flops picked by the pop, so
       the view has 2.4 ns (5.5 ns for the payload fields, which keep the
       mux), the pop input 2.1 ns, and the builder 9.1 and 9.4 ns.
     - ``make unit-timing`` (the pop reached the ring's head with +0.018 ns
       after sizing, and reaches the registered empty flag with +0.274 ns
       since the view is registered) and the EoC buffer's layout in ``make pnr``, where an
       OpenSTA read of the final parasitics gives the view's ordering bits
       +0.02 ns of their 3.6 ns, and the pop input
       misses by 0.22 ns behind a hold delay cell (listed in the README's
       known issues)
   * - 18
     - The select with the ITAGL compares and the pop count takes about
       5.0 ns of its 5.5 ns before placement. The old 2.5 ns path on the
       same pair lost its whole 0.55 ns of unit-timing slack in layout.
     - medium
     - Only the first entry of each view is compared with the head, since
       the entries before its segment end share its ITAGL. This took the
       path from +0.03 to +0.25 ns before placement. If the builder's layout
       still misses here, the EoC buffer can keep per-slot head flags again.
     - ``make unit-timing`` (the path from ``i_ent`` to ``o_pop`` met after
       sizing) and the builder's layout with its eight column groups in
       ``make pnr`` (+0.057 ns on that path, the layout's worst setup slack,
       with extracted parasitics at the slow corner)
   * - 19
     - The EoC buffer's unit testbench expected the group to hold 390
       regions (rows and the six-entry prefetch), because the builder's
       queue held the other six. With the queue gone the buffer holds the
       specification's 396 alone.
     - low
     - The testbench takes the capacity from the specification's figure.
     - ``unit_eoc_buffer`` (capacity 396) and ``top_eoc_overflow_held``
   * - 20
     - The SRAM read rule no longer sees the pop, so a store that is full
       and then drained at four entries per cycle skips reads while the view
       is still full, and the view runs empty for a cycle.
     - low
     - Accepted. The loss is stated in the microarchitecture and measured.
     - ``unit_eoc_buffer`` (drains of 120, 255 and 380 regions from a full
       store, at most one empty-view cycle each)
   * - 21
     - The loop from the EoC view to the builder's pop closes at zero slack:
       +0.001 ns for the builder and +0.018 ns for the EoC buffer in
       ``make unit-timing`` after sizing, and in the EoC buffer's layout
       -0.22 ns on the pop input and -0.03 ns on the view's payload bits.
       A loop that only closes at zero in every view is not pipelined for
       its clock.
     - high
     - The ring registers the view's ordering fields, its valids and the
       empty flag. It forms the ordering fields of head + 0 to head + 7 from
       its slots and the cycle's appends, and the late pop picks which four
       load the view, as it picks the head and the count. The payload keeps
       the 12:1 mux from the head flops. The view got 2.4 ns, the pop input
       2.1 ns, and the builder's select 6.0 ns instead of 5.5 ns.
     - ``make unit-timing`` (+1.263 ns for the builder since its late base
       choice and +0.274 ns for the EoC buffer after sizing),
       ``entry_ring/prove`` (the view flops equal the view mux of the head
       flops), ``unit_eoc_buffer`` (1.0 rows per cycle as before)
       and ``top_utilization``. In the EoC buffer's layout on the
       registered view (22,088 cells, no router DRC violation) the pop input
       misses setup at the slow corner by 0.27 ns, because the hold repair
       puts two delay cells on the path from ``i_pop`` to the view flops
       (a second attempt with a setup margin in the repair gave -0.33 ns).
       The eight-group builder's layout had not finished when the run
       ended, so the builder's side has no layout figure.
   * - 22
     - Idle chip, one lane. A ``LINK_TEST`` write enables the framer's
       branch, but nothing wakes the distributor, which owns the start, so
       the test starts only when a later event arrives, and a stop on an idle
       chip sends no marker.
     - high
     - The distributor compares ``LINK_TEST`` and ``LINK_WORD`` with its
       registered copy and requests its clock while they differ or a
       test-start block or marker is owed. The power controller ORs the
       requests, so the branch is on from the cycle the register changes.
     - ``top_link_start_stop_idle`` (start and stop at one and four lanes on
       an idle chip, test-start blocks in S + 2, markers after T + 1, the
       distributor's clock off before the write) and ``top_power_low_occ``
       and ``top_power_low_occ_four_lanes`` with the test off
   * - 23
     - Four lanes in effect, a stream in flight, framer 2 holds a block
       behind a stalled serializer. ``LANES`` = 1, then a test on lane 0 and
       a stop. Only lane 0 sends a marker, the deal restarts at lane 0, and
       no receiver rule can put the held block back in order.
     - high
     - At the stop every lane of the format in effect sends a marker after
       the blocks it holds, and the deal restarts at lane 0 when all of them
       are queued, even inside a stream.
     - ``top_link_held_block`` (every hit reassembled by a receiver that
       restarts its round robin on the markers), ``top_link_in_stream`` and
       ``lane_distributor/prove`` (``a_test_restart``, with test starts and
       stops as free inputs)
   * - 24
     - Test lanes 2 and 3 outside a two-lane format, serializer 3 stalled
       for thousands of cycles at the stop. The deal waits for lane 3's
       marker, the data lanes send idles and the empty-event latency runs
       far past 64 cycles.
     - medium
     - The deal waits only for the lanes of the format in effect. A test
       lane outside it sends its marker and powers down after it is taken.
       Only a format change that brings the lane back waits for its marker.
     - ``top_link_outside_format`` (an empty event leaves 27 cycles after its
       trigger while lane 3 is held for 3,431 cycles) and
       ``lane_distributor/readback`` (``a_stop_progress``)
   * - 25
     - Two ``INJECT`` writes ten cycles apart while serializer 1 stalls.
       Lane 1 loads no block in between, so the plan gives one flip, none or
       two. A self-synchronizing checker also counts three errors for one
       flip.
     - low
     - One pending flag per test lane, set by ``INJECT`` and taken by the
       next pattern block that the lane starts to present. Writes that meet
       on a set flag make one flip. The specification gives the errors that
       each kind of checker sees.
     - ``top_link_inject_held``, ``top_link_inject`` (flips counted against
       the model) and the model's self-test of the three error positions
   * - 26
     - A ``LINK_WORD`` write during a fixed-word test switches each lane at
       a different, unmarked block, so a checker reports errors on a clean
       link.
     - low
     - The test-start block carries the word, and a ``LINK_WORD`` write
       during a fixed-word test is a change with a new test-start block on
       each test lane.
     - ``top_link_word_change`` and ``top_link_change_stalls``
   * - 27
     - One lane, idle chip. Software writes ``HIST_ADDR`` and reads
       ``HIST_DATA`` every 3 cycles. One lane takes a block every 4 cycles,
       so the read-back queue fills after about 16 reads and about one read
       in four is dropped. Each dropped read still steps ``HIST_ADDR``, and
       the block does not say which counter it holds, so every later count
       is filed under the wrong bin.
     - high
     - A ``HIST_DATA`` read that finds the queue full is dropped and counted,
       makes no SRAM access and does not step ``HIST_ADDR``. The read-back
       block carries the row and bin of its counter in bits 11:0. The
       specification gives the drop-free read rate per lane count.
     - ``top_hist_read_back_to_back`` (the whole histogram read back-to-back
       at one lane, drops counted in ``READBACK_DROPPED``, every block's row
       and bin checked, the missing counters read again) and
       ``top_hist_read_backlog`` (the same during a data backlog)
   * - 28
     - The histogram's branch is off between scan steps. Software writes
       ``CLEAR`` and no request term is true, so the walk never starts and
       the next step adds onto the old counts. Likewise the first beat after
       ``ENABLE`` rises is handed on against a frozen ready and never
       counted.
     - high
     - The branch's request includes the ``CLEAR`` strobe and a beat offered
       while the voted ``ENABLE`` is set, both from flops, and the
       registers' ``HIST_DATA`` decode.
     - ``top_hist_gating_wake`` (gating on, ``CLEAR`` and ``ENABLE`` writes
       on an idle branch, then a beat in the first cycle the builder can send
       one, every region counted and the counts zero after the clear)
   * - 29
     - A dense scan. ``HIST_REGIONS`` is written at t and ``CLEAR`` at t + 3
       while two beats and the pipeline still hold regions. Those regions are
       counted into ``HIST_REGIONS`` and then erased by the walk. After
       ``ENABLE`` is cleared nothing shows when the taken regions are
       written, so a read a few commands later misses some.
     - medium
     - A clear zeroes ``HIST_REGIONS`` and ``SATURATED`` when its walk
       starts. ``BUSY`` stays set while a taken region is not yet counted,
       during a walk and while a clear waits for it, and software waits for
       it before reading.
     - ``top_hist_regions_clear_in_flight`` (``HIST_REGIONS`` write and
       ``CLEAR`` with regions in flight, ``ENABLE`` cleared in mid-scan, the
       histogram read once ``BUSY`` falls, against the model) and
       ``top_hist_write_sweep`` (a ``HIST_REGIONS`` write, an ``ENABLE``
       fall and a ``CLEAR`` swept cycle by cycle over 13 regions in flight,
       against the C model)
   * - 30
     - The SRAM budget still gave 24 macros and about 2.2 mm^2, and the
       macro's name differed from the EoC buffer's.
     - low
     - The budget gives 27 macros and about 2.5 mm^2, under the one macro
       name (``RM_IHPSG13_1P_256x64_c2_bm_bist``).
     - ``make synth``: 27 macros and 2.52 mm^2 of SRAM, all of
       ``RM_IHPSG13_1P_256x64_c2_bm_bist``
   * - 31
     - ``SELF_TRIG_DELAY`` = 500 and nine pulses 3 cycles apart. Each
       candidate waited in an 8-entry queue for the whole delay, so the
       ninth was dropped with 64 ITAGs free. At one candidate every 80
       cycles and a delay of 1000, about 44 % of the candidates were lost.
     - medium
     - The delay is a ring of 1,024 bits indexed by the cycle in which each
       candidate falls due, read and cleared every cycle, so nothing is
       dropped at the delay.
     - ``top_st_burst_delay_max`` (bursts at the dead-time spacing with
       ``SELF_TRIG_DELAY`` at 1023, every strobe exactly at P + D) and
       ``top_st_delay_range`` (the same rule at the minimum of 4)
   * - 32
     - The 16-bit timestamp wraps every 819.2 us, so events of two chips
       819.2 us apart carry the same value, and nothing in the streams
       orders events further apart.
     - medium
     - The field stays 16 bits. A receiver extends it by the event's
       arrival time, which is exact while the event arrives less than
       65,536 cycles after its pulse. The chip's share of that is 32,768 cycles, and
       the specification states the conditions under which the chip keeps
       it.
     - ``top_st_timestamp_wrap`` (the counter runs through its wrap with
       events on both sides), and every self-triggered test prints its
       longest pulse-to-lane time against the bound
   * - 33
     - ``ENABLE`` is cleared in the cycle in which a pulse is registered,
       and the gated branch freezes the port register at 1. Much later
       ``ENABLE`` is set while the branch is still off, and its first
       clocked cycle takes the stale pulse as a candidate, which gives a
       false event and a false dead time that loses a real pulse without a
       count.
     - high
     - The branch request includes a flop that the registers set for any
       write of ``SELF_TRIG``, ``SELF_TRIG_DELAY`` or ``SELF_TRIG_DEAD``,
       and every such write clears the ring, the port register, the dead
       counter and the due flop.
     - ``top_st_enable_clear_pulse`` (gating on, a pulse in the cycle of the
       ``ENABLE`` clear, then ``ENABLE`` set on a gated branch, no event
       without a pulse and the next real pulse triggering)
   * - 34
     - ``SELF_TRIG_DELAY`` written below the path depth, or a ``TIMESTAMP``
       load after the flush it caused. The head's due cycle has passed, an
       equality compare waits a full counter lap, the queue fills, and the
       head then strobes the hits of an unrelated cycle.
     - high (hang)
     - A write outside the range stores the nearest legal value (4 to 1023).
       The ring has no compare, and its pointer is not the loadable
       timestamp counter.
     - ``top_st_delay_range`` (writes of 0, 4, 1023 and 0xFFFF, read back
       and run) and ``top_st_timestamp_load`` (a load with candidates
       pending, strobes in their cycles and timestamps from the loaded
       count)
   * - 35
     - Pulses every few cycles while a serializer stalls for 500 cycles. 64
       triggers are in flight and the next self-triggers are refused, but a
       model that sees only the pulses and the registers predicts their
       events, so the scoreboard fails a correct design, or the tests avoid
       stalls.
     - medium
     - The model predicts the candidates, due cycles, tags and timestamps.
       The scoreboard takes the refusals from the output (a candidate with
       no event), checks their number against ``TRIG_REFUSED`` and requires
       a refused cycle's hits to be absent.
     - ``top_st_stall_refusals`` (serializer stalls with 64 in flight,
       refusals counted against ``TRIG_REFUSED``)

Aggregation input
-----------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 36
     - A neighbor sends S1 (NS), S2, S3, S4, a read-back block R, S5 and S6.
       The FIFO fills before S3, so S3 and S4 are dropped. R ends the drop,
       and S5 and S6 are forwarded after the cut, for a chip with no open
       stream. An enable rise during S2 forwards the same tail with no cut.
     - high
     - Control blocks and data blocks are handled apart. A control block
       never ends a drop or a wait, and data resumes only at a stream start.
     - ``top_agg_cut_readback`` (a stalled serializer fills the FIFO with a
       neighbor read-back block inside the cut stream, every chip's streams
       decoded and the cut stream discarded whole) and the ``agg_input``
       formal checks of ``make formal`` (the forwarded data of a cut stream
       is a prefix followed by its cut)
   * - 37
     - Neighbor stream P ends exactly on a block boundary and is forwarded
       whole. Q1 (NS) finds the FIFO full, Q is dropped, and a cut enters
       ahead of R1. The receiver discards the complete P. An enable cleared
       after P leaves the same doubt.
     - high
     - A cut is owed only when a block without NS is dropped after its
       stream's first block was forwarded. A cleared enable takes effect at
       the next stream start. While a cut is owed, a stream start needs room
       for both.
     - ``top_agg_cut_boundary`` (a full FIFO right after a stream that ends
       exactly on a block boundary, P decoded whole and the drop count
       exact) and ``top_agg_enable_clear_mid`` (an enable cleared in
       mid-stream, the stream whole and the next stream start not counted)
   * - 38
     - Our ``FORMAT`` write turns chip ID off while neighbor blocks wait in
       the FIFO behind the stopped deal. They go out in the new deal, where
       bits 62:61 of our blocks are payload, so the receiver cannot tell
       them from ours.
     - high
     - When our next stream turns chip ID off, the inputs stop forwarding,
       and their FIFO contents and owed cuts are dealt before the markers,
       in the old format.
     - ``top_agg_chipid_off`` (chip ID turned off by our format change with
       neighbor blocks waiting, every block before the markers decodable and
       no neighbor block after them)
   * - 39
     - A neighbor runs a clock-pattern or PRBS test. Our input is enabled
       during it, or our chip alone is reset, and misses the test-start
       block. Pattern blocks with bit 63 set are forwarded as stream starts,
       and the receiver decodes false hits for that chip ID.
     - high
     - After reset and after an enable rise, an input forwards nothing until
       it has seen a neighbor read-back block or format marker, neither of
       which is sent during a test. Data then starts at the next stream
       start.
     - ``top_agg_enable_during_test`` and ``top_agg_reset_during_test`` (no
       pattern block forwarded, forwarding from the first read-back block
       and the next stream start)
   * - 40
     - One lane, two neighbors at full rate. Neighbor blocks always win the
       deal, so our stream in flight never ends, a ``LANES`` write never
       takes effect, reads are never answered and every trigger is refused.
     - medium
     - While our own blocks wait, at least one in every four dealt blocks is
       ours. Overloaded inputs are cut and counted. The specification gives
       the input rates that each lane count forwards without a cut.
     - ``top_agg_share_one_lane`` (two full-rate neighbors on one lane, cuts
       counted, our own blocks dealt at the share, a ``LANES`` write and a
       read answered)
