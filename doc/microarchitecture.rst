Sibuyan-ROC microarchitecture
=============================

The block is one clock domain at 80 MHz. Every unit sits on a gated branch of
that clock except the command decoder and the power controller. The units and
the nets between them are those of ``rtl/sby_top.sv``. Types and widths are in
``rtl/sby_pkg.sv``.

.. code-block:: text

   i_cmd ─► cmd_decoder ─► trigger_mgr ──(ITAGL)──► matrix, 8 x col_seq
                 │              ▲ retire
                 ▼              │
               regs ◄───────────┼────────── read-back ─────────────────┐
                                │                                      │
   48 column buses ─► 8 x col_seq ─► 8 x eoc_buffer ─► event_builder   │
                                                          │            │
                         hitmap_encoder ◄─────────────────┘            │
                               │                                       │
                           tot_packer ─► stream_assembler ─► block_splitter
                                                               │
                     lanes 0..3 ◄─ 4 x lane_framer ◄─ lane_distributor
   power_ctrl: one sby_clock_gate per branch

Clock branches
--------------

Each gated unit drives ``o_clk_req`` for its branch. ``sby_power_ctrl`` turns
the requests into enables, forcing them on during reset, in test mode and
when ``POWER.GATE_EN`` is clear, and drives one ``sby_clock_gate`` per branch.
The rule for a request is simple: if ``o_clk_req`` is low in a cycle, no flop
of the branch may change at the edge that ends it. The request is built from
the unit's own registered state (work held, a strobe that must fall, a
pointer that differs from its target) and from the valids that can reach it
in that cycle, so a gated branch still takes every handshake. The enable is
combinational from these signals and is latched by the gate while the clock
is low.

.. list-table::
   :header-rows: 1

   * - branch
     - index
     - unit
   * - SEQ 0 to 7
     - 0 to 7
     - sequencer control of each group
   * - EOC 0 to 7
     - 8 to 15
     - end-of-column datapath of each group
   * - BUILDER
     - 16
     - event builder
   * - ENCODE
     - 17
     - hit-map encoder and ToT packer
   * - ASSEMBLER
     - 18
     - stream assembler
   * - SPLITTER
     - 19
     - block splitter
   * - DISTRIB
     - 20
     - lane distributor
   * - FRAMER 0 to 3
     - 21 to 24
     - lane framers
   * - TRIG_TABLE
     - 25
     - trigger manager pointers and tag table
   * - REGS
     - 26
     - register copies and counters

Triplication
------------

``sby_tmr_reg`` holds a protected value in three ``sby_tmr_copy`` instances.
Each copy is its own module, kept through synthesis (``keep_hierarchy`` on
the module and ``keep`` on its flop), so the synthesizer cannot merge copies
that load the same value. Every read uses the majority vote. A copy that
disagrees with the vote is rewritten from it at the next enabled edge, and
the unit counts one corrected upset. The branch request includes the
disagree signal, so a disagreement wakes the clock.

Front end
---------

Trigger manager. The allocation and retire pointers are ITAGLs, so in flight
is their difference. A trigger from the decoder is accepted when fewer than
64 are in flight, its tag is written into the tag table at the ITAG, and
``o_mat_trig`` follows one cycle later. The builder retires 0 to 4 ITAGs per
cycle and reads the tags of up to four ITAGs per cycle through
combinational, voted read ports.

Sequencer (one per group). It keeps its own progress pointer that chases the
allocation pointer. For each ITAGL it probes the six columns, then reads the
columns that answered hits, in ccol order, issuing the next read on the
current column's last beat. The probe of the next ITAGL overlaps the reads of
the current one. It writes regions to the EoC buffer, one per cycle at most,
each as an ``sby_eoc_wr_t``, and closes the segment with ``seg_end`` on the
last region or on a region-less write. Every ITAGL gets exactly one
``seg_end`` write, empty or not, in ITAG order. On a clear it drops its state
and moves the progress pointer to the allocation pointer of that cycle.

End-of-column buffer (one per group). One ``sby_sram_1p`` of 256 rows x 192
bits (three 256 x 64 macros with shared address and control). A row holds
two region slots (column in group, qrow, hit map, ToT: 91 bits each), the
segment's ITAGL, an end flag and two spare bits. A slot with an all-zero hit
map is empty, since a region always has a hit. A truncated segment ends with
a flag-only row. It has a write-combining row register, a small write queue,
a registered macro output and a prefetch of three rows. Writes win the single
port when the write queue is full. Chip select is raised only in a cycle with
a read or a write.

The buffer shows the builder up to four entries, realigned across half rows,
as ``o_ent_valid`` (a valid prefix) and ``o_ent``, and the builder pops 0 to 4
of them per cycle. An entry is one region, or a flag-only entry that ends a
truncated segment. ``seg_end`` marks the last entry of a segment.

The committed pointer ``o_commit_ptr`` is the oldest ITAGL whose segment is
not yet wholly stored in the buffer (SRAM, queue or prefetch). ``o_empty`` is
high when the buffer holds no row and no entry anywhere. The builder decides
a group's segment for ITAGL E as follows:

* an entry with ITAGL E is shown: the segment has rows, take them up to
  ``seg_end``;
* otherwise, once the committed pointer has passed E, the segment is empty if
  the buffer is empty or the first entry shown has a later ITAGL;
* otherwise wait. This covers a long segment whose head rows are still on
  their way from the SRAM to the prefetch.

Back end
--------

Beat. The builder sends beats of up to four slots (``sby_beat_t``), each an
optional event start (trigger tag, first in stream), an optional region
(ccol, first in ccol, qrow, islast, isneighbor, hit map, ToT) and an optional
event end (truncated, end of stream). Valid slots form a prefix. A beat holds
one stream and carries its format snapshot. The hit-map encoder fills
``hmap_code`` and ``hmap_len`` of each slot, and the ToT packer fills
``tot_field`` and ``tot_len``. Both are registered stages with valid and
ready.

Stream assembler. For each slot it forms the tag field (8 or 11 bits), the
region record (at most 110 bits) and the marker, merges the records of a beat
and appends them to an accumulator. It emits payload chunks of 63 bits (61
with chip ID), at most one per cycle, left-aligned, with first, last and a
valid length on the last.

Block splitter. Adds NS and the chip ID and pads the last block.

Lane distributor and framers. The distributor deals blocks, inserts
read-back and format-marker control blocks, and powers lanes down. Each
framer holds its block until the serializer's ready and shows an idle block
when it holds none. A framer reports empty once its last block has been
accepted.
