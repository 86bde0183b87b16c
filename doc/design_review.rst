Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading the plan and
the requirements. Each finding below was worked as a concrete case. The table
gives the case, its severity, the fix now in the design, and the test or run
that covers it. Test names are those of ``make test`` (``top_`` tests in
``dv/tests/top_tests.txt``, ``unit_`` tests under ``dv/unit``).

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
     - ``top_last_column_hit``; EoC assertion that entry ITAGs never go
       backwards
   * - 2
     - One event per stream, or a hit-limit or format write while a backlog
       waits. The last beat of a stream carries the next stream's tag, and
       the hit limit of the wrong stream is applied.
     - high
     - Admission in the builder decides stream membership and takes the
       configuration snapshot. A beat never holds two streams.
     - ``unit_event_builder``; ``top_backlog_n``
   * - 3
     - Four lanes to one with a backlog and serializer stalls. Lanes 1 to 3
       go down while they still hold a block, which never leaves.
     - high (hang)
     - A lane goes down only after its framer is empty and its last block
       was accepted.
     - ``top_lane_change`` (4 to 1 and 1 to 4 with a backlog and serializer
       stalls); formal ``lane_distributor/prove`` (power-down only when empty)
   * - 4
     - Six columns read one after another, each costing a full column
       latency.
     - medium
     - All six columns are probed at once, only columns with hits are read,
       and the next read goes out on the current column's last beat.
     - ``top_empty_event`` (latency at most 64 cycles, one and four lanes)
   * - 5
     - At 1e-6 and full trigger rate every trigger wakes each group branch
       for the whole column walk, about 16 to 18 % of flops enabled.
     - medium
     - The EoC datapath has its own branch, woken only by writes, reads and
       prefetch fills. The builder wakes from the committed pointers.
     - ``top_power_low_occ`` (clock-enabled flops at 1e-6 and 1 MHz triggers)
   * - 6
     - Four lanes, 1e-3, binary-tree mode: two regions per cycle give about
       56 bits per cycle, with no margin.
     - medium
     - Builder, encoder, packer and assembler carry four regions per cycle.
     - ``top_utilization`` in both hit-map modes; ``unit_event_builder``
       reports regions per cycle
   * - 7
     - A column stalls past the timeout. The columns after it keep their
       marks and return old regions into the next use of the ITAG. A reset
       in mid-traffic leaves marks the same way.
     - high
     - A timeout aborts only the stalled column and the group goes on with
       the others. Bus ITAGs carry the lap bit. The matrix clear is held
       during reset.
     - ``top_col_stall``; ``top_reset_mid_traffic``; matrix model assertion
       that no mark exists for an ITAG when it is allocated
   * - 8
     - A clear with triggers waiting. Their tags never appear in any stream.
     - high
     - Every trigger in flight at a clear leaves as an empty truncated event,
       in order, retired through the builder.
     - ``top_clear_mid``
   * - 9
     - The SRAM clock-to-output is about 5.3 ns. With two prefetch rows a
       segment that starts on a half row loses a cycle.
     - medium
     - The macro output is registered and the prefetch holds three rows.
     - ``unit_eoc_buffer`` (odd-length segments at one row per cycle)
   * - 10
     - A 2-bit header on each block every four cycles is 1.32 Gb/s, not 1.28.
     - low
     - Data or control is a sideband bit, and a lane carries 64 bits every
       four cycles.
     - Lane ports in the interface specification; serializer model checks one
       block per four cycles on every top test
   * - 11
     - The three copies of a protected bit load the same value, so the
       synthesizer may merge them into one flop and the voter into a wire.
     - high
     - Each copy is its own module, kept with ``keep_hierarchy`` and ``keep``.
     - ``make synth`` counts three flops per protected bit in the netlist;
       ``top_upsets`` and formal ``tmr_reg/prove`` check the vote and the
       rewrite in RTL; ``make netlist-sim`` runs ``top_upsets`` on the
       synthesized netlist
   * - 12
     - A segment longer than the three-row prefetch never commits if the
       pointer waits for its last row to be readable, so the builder hangs.
     - high
     - The pointer passes an ITAG once its segment is wholly stored. The
       builder takes a committed segment as empty only when the buffer is
       empty or its first entry has a later ITAG, and otherwise waits.
     - ``unit_eoc_buffer`` (long segments); ``top_random_occ`` at 1e-2;
       formal ``eoc_buffer/bmc`` (the builder's decision rule)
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
     - ``unit_event_builder`` (clear in mid-ccol); ``top_clear_mid``
   * - 15
     - The scoreboard takes truncation and the stream partition from the
       design, so an avoidable hit loss or an events-per-stream setting that
       does nothing would pass.
     - medium
     - The scoreboard fails any marker without a cause predicted from the
       stimulus, checks that no stream exceeds N, and directed tests with a
       completed backlog require exactly N events per stream.
     - every top test (scoreboard); ``top_backlog_n``
