Sibuyan-ROC interface specification
===================================

Sibuyan-ROC is the readout periphery of a 384 x 384 hybrid pixel matrix.
The matrix is 48 core columns (ccol 1 to 48, eight pixels wide) of 192
quarter rows (qrow 0 to 191). A region is one quarter row of one core column:
2 rows x 8 columns = 16 pixels, each with a 4-bit ToT. The block takes
triggers on an 8-bit command port, or in self-triggered mode makes its own
from the hit-or signals of the matrix. It reads the triggered regions over 48
column buses, builds events in trigger order, encodes them into streams, cuts
the streams into 64-bit blocks and deals the blocks over one to four lanes.
It can also forward the blocks of up to three neighbor chips on its own
lanes.

This document is what is seen at the ports and registers. It is written so
that the block can be verified from it alone. The reference model in
``dv/model`` follows it.

Conventions
-----------

* One clock, ``i_clk``, 80 MHz. Every port is sampled or driven on its rising
  edge. "Cycle t" is the clock period in which a signal is seen on a port.
* ``i_rst_n`` is synchronous and active low. It is the block's only reset.
* Multi-bit fields are sent most significant bit first unless a rule below
  says otherwise.
* An ITAG (6 bits) names a trigger in flight inside the chip. It always
  travels with its lap bit above it (7 bits, written ITAGL). The trigger tag
  (8 bits) is what the command carries and what the stream carries. The two
  are never the same field.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - 80 MHz clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_test_mode``
     - in
     - 1
     - forces every clock-gate enable on (scan and test)
   * - ``i_cmd``
     - in
     - 8
     - command symbol, one per cycle
   * - ``o_mat_trig``
     - out
     - 1
     - one-cycle strobe that marks the hits of this trigger with
       ``o_mat_trig_itag``
   * - ``o_mat_trig_itag``
     - out
     - 7
     - ITAGL of the accepted trigger
   * - ``o_mat_clear``
     - out
     - 1
     - drop every mark and every pending answer, held high during reset
   * - ``i_hit_or[c]``
     - in
     - 48 x 1
     - one-cycle pulse in a cycle in which a pixel of column c (0-based,
       ccol = c + 1) crosses threshold, see "Self-triggered mode"
   * - ``o_col_probe[g]``
     - out
     - 8 x 1
     - probe all six columns of group g for ``o_col_probe_itag[g]``
   * - ``o_col_probe_itag[g]``
     - out
     - 8 x 7
     - ITAGL of the probe
   * - ``o_col_read[c]``
     - out
     - 48 x 1
     - read column c (0-based, ccol = c + 1) for ``o_col_read_itag[c / 6]``
   * - ``o_col_read_itag[g]``
     - out
     - 8 x 7
     - ITAGL of the reads of group g
   * - ``o_col_abort[c]``
     - out
     - 48 x 1
     - column c drops everything it holds for ``o_col_abort_itag[c / 6]``
   * - ``o_col_abort_itag[g]``
     - out
     - 8 x 7
     - ITAGL of the aborts of group g
   * - ``i_col_stat_valid[c]``
     - in
     - 48 x 1
     - status answer of column c to a probe
   * - ``i_col_stat_hits[c]``
     - in
     - 48 x 1
     - the column holds at least one region for the ITAG
   * - ``i_col_stat_itag[c]``
     - in
     - 48 x 7
     - echoed ITAGL of the probe
   * - ``i_col_beat_valid[c]``
     - in
     - 48 x 1
     - region beat of column c
   * - ``i_col_beat_itag[c]``
     - in
     - 48 x 7
     - echoed ITAGL of the read
   * - ``i_col_beat_qrow[c]``
     - in
     - 48 x 8
     - quarter row, 0 to 191
   * - ``i_col_beat_hitmap[c]``
     - in
     - 48 x 16
     - bit i is pixel (row i / 8, column i % 8) of the region
   * - ``i_col_beat_tot[c]``
     - in
     - 48 x 64
     - bits 4i+3 to 4i are the ToT of pixel i
   * - ``i_col_beat_last[c]``
     - in
     - 48 x 1
     - last beat of the read
   * - ``o_lane_valid[l]``
     - out
     - 4 x 1
     - lane l presents a block
   * - ``o_lane_data[l]``
     - out
     - 4 x 64
     - the block
   * - ``o_lane_ctrl[l]``
     - out
     - 4 x 1
     - 1 for a control block, 0 for a data block
   * - ``i_lane_ready[l]``
     - in
     - 4 x 1
     - the serializer takes the block in this cycle
   * - ``o_lane_pd[l]``
     - out
     - 4 x 1
     - lane l is powered down
   * - ``i_agg_valid[n]``
     - in
     - 3 x 1
     - aggregation input n presents a block from a neighbor's lane, see
       "Aggregation input"
   * - ``i_agg_data[n]``
     - in
     - 3 x 64
     - the block
   * - ``i_agg_ctrl[n]``
     - in
     - 3 x 1
     - 1 for a control block, 0 for a data block

Pixel (row r, column k) of region (ccol, qrow) is matrix row ``qrow x 2 + r``
and matrix column ``(ccol - 1) x 8 + k``. Group g holds ccol ``6g + 1`` to
``6g + 6``.

Command port
------------

The command port carries one 8-bit symbol per cycle. Commands are a header
symbol followed by data symbols. A data symbol is ``8'h4N`` and carries the
nibble N. Every other value that is not a header below is invalid.

.. list-table::
   :header-rows: 1

   * - command
     - symbols
     - length
     - action
   * - idle
     - ``8'h6A``
     - 1
     - none
   * - sync
     - ``8'h81``
     - 1
     - locks the decoder
   * - trigger
     - ``8'h2B``, tag[7:4], tag[3:0]
     - 3
     - trigger with 8-bit trigger tag
   * - read
     - ``8'h2D``, addr[7:4], addr[3:0]
     - 3
     - register read, answered by a read-back block
   * - write
     - ``8'h33``, addr[7:4], addr[3:0], data[15:12], data[11:8], data[7:4], data[3:0]
     - 7
     - register write
   * - clear
     - ``8'h35``
     - 1
     - clear, see `Clear`_

Decoder rules:

* After reset the decoder is unlocked. While unlocked it ignores every symbol
  but sync, and counts nothing.
* While locked it decodes commands back to back. Idle and sync are no-ops.
* An invalid symbol, a data symbol where a header is expected, or a header
  where a data symbol is expected (a command cut short) is a command error.
  The partial command is dropped, ``CMD_ERRORS`` counts one, and the decoder
  unlocks. If the offending symbol is sync, the decoder locks again at once.
* A command acts once its last symbol has been received. A trigger whose last
  symbol is in cycle t gives ``o_mat_trig`` in cycle t + 2 when accepted.
  The fastest trigger rate is one every 3 cycles.

Triggers and ITAGs
------------------

The block holds up to 64 triggers in flight. ITAGs are handed out in a ring
in trigger order, starting at ITAGL 0 after reset, and retired in the same
order once the event has left the event builder. A trigger whose last symbol
is in cycle t is decided in cycle t + 1, against the triggers in flight in
that cycle. A trigger that arrives with 64 in flight is refused.
``TRIG_REFUSED`` counts it, no strobe is given and it produces no event. A
retirement in the same cycle does not rescue it. Every accepted trigger
produces exactly one event, in trigger order. ``TRIG_ACCEPTED`` counts
accepted triggers and ``IN_FLIGHT`` gives the number in flight. ``IN_FLIGHT``
follows a strobe or a retirement within three cycles, and a read that samples
inside that window may see either value.

Triggers come from two sources, trigger commands and the self-trigger unit,
and at most one trigger is accepted per cycle. A self-trigger is decided in
the cycle in which it falls due, with the same rule of 64 in flight. A trigger
command is also refused while ``SELF_TRIG.ENABLE`` is set and when a
self-trigger is decided in the same cycle, as given under "Self-triggered
mode". ``TRIG_ACCEPTED`` and ``TRIG_REFUSED`` count triggers of both kinds.
Accepted triggers of both kinds share the ITAG ring, the strobe and the
trigger order.

Column bus
----------

Each column has a probe, a read and an abort request, a status answer and a
region beat channel. Status and beats are separate signals, so a status
answer and a region beat can arrive in the same cycle. There is no ready in
either direction. The nominal latency, used by every budget, is two cycles:
a request seen on the port in cycle t is answered in cycle t + 2. A slower
column is legal. A column that does not answer is handled by the timeout.

* Probe. Group g raises ``o_col_probe[g]`` for one cycle with an ITAGL. Each
  of the six columns answers exactly once, in probe order, with
  ``i_col_stat_valid``, the echoed ITAGL and ``i_col_stat_hits``. A group
  has at most two probes outstanding, a probe being outstanding until every
  column has answered it or been aborted for it.
* Read. The group raises ``o_col_read[c]`` for one cycle, for one column at
  a time, and only for a column whose status said hits. The column sends its
  regions for that ITAGL one per cycle, in ascending qrow order, with the
  echoed ITAGL, the last one with ``i_col_beat_last``. The first beat comes
  two cycles after the read in nominal operation. A region always has at
  least one hit, so a beat's hit map is never zero. A column drain is never
  stalled by the block once it starts. Gaps between beats are legal. The
  read of a group's next column with hits is issued at the earliest in the
  cycle in which the current read's last beat arrives, so with the nominal
  latency a column with hits costs one idle cycle on the group's beats.
* Abort. The group raises ``o_col_abort[c]`` with an ITAGL. The column drops
  all its marks and any drain for that ITAGL. Beats it had already launched
  may still arrive and are ignored.

Timeout. ``COL_TIMEOUT`` (cycles) bounds the wait for a status answer after a
probe, for the first beat after a read and between two beats of a read. A
column that misses it is aborted for that ITAGL, ``COL_TIMEOUTS`` counts one,
the group's share of the event (its segment) is flagged truncated, and the
group goes on with the remaining columns of the same ITAGL. The abort is
raised in the first cycle t + n, with t the cycle of the probe, the read or
the column's latest beat, in which n is above the ``COL_TIMEOUT`` value in
force or equal to it with no answer or beat in that cycle (for the younger of
two probes, the first such cycle in which no column of the older probe is
aborted). An answer or beat of that column in the cycle of its abort is
dropped without a count.

Beat checks. A region beat is accepted only from the column being read, with
the ITAGL of the read and a qrow above the previous beat of the read.
Anything else is dropped, ``COL_ERRORS`` counts one and the segment is
flagged truncated. A status answer with the wrong ITAGL is dropped and
counted the same way. A status answer or beat that arrives late, for an
ITAGL whose segment the group has already closed or for a column already
aborted for that ITAGL, is dropped without a count. Answers and beats for an
ITAGL older than the last clear are dropped without a count too. A group
probes an ITAGL at the earliest in the cycle after its trigger strobe.

With two probes outstanding, the segment that a dropped answer or beat flags
is the older one, whose columns are being read. With no segment open in the
group, it is counted and flags nothing. A reset keeps no record of
the ITAGLs before it, so a beat that a column had already launched when a
short reset ended is counted in ``COL_ERRORS`` like any beat with no read
open. After a reset only the ITAGLs whose segments the group has closed
since, or that are older than a later clear, count as closed, so a beat with
ITAGL 88 during the read of ITAGL 0 right after reset is counted in
``COL_ERRORS`` and flags the segment truncated.

Watermark. Before a group reads a column it waits until its end-of-column
buffer has at least ``EOC_WATERMARK`` free region slots. The buffer holds 512
slots, but shows at most 384 free, because it keeps 64 rows back so that the
end and truncation flags of every trigger in flight always fit. A watermark
above 384 therefore lets only the oldest trigger's readout start. The wait
never applies to the oldest trigger in flight. A waiting read is issued in the
first cycle in which the free count is at or above the ``EOC_WATERMARK`` value
in force, which after a write that lowers the value to the free count or below
is the cycle after the write is applied. The free count is 384 less two for
every row the buffer holds in its SRAM, its write queue or its open write row,
plus one while the open row holds a single region, and never below zero. A
flag-only row counts as a row, and the 12 entries that wait for the builder
after the SRAM are not counted. A column never answers a
request faster than the nominal two cycles. Regions that reach a full group
are dropped as described under "End-of-column overflow" in the section on
events, streams and truncation.

A region whose beat is accepted in cycle t counts in the free count from
cycle t + 2, whatever the state of the buffer, so a read compared in cycle
t + 2 sees it and one compared in cycle t + 1 does not. A region dropped for
overflow never counts. The end of a segment closes its open row, so that a
single region in it counts two, and adds a flag-only row if the segment is
truncated in the group (a timeout, a dropped answer or beat, or an overflow)
and its last row is full or it has no region. The end counts with the last
region, from cycle t + 2, when that region's beat in cycle t ends the
segment's last read and every column of the segment has answered or been
aborted in an earlier cycle. Otherwise it counts from cycle t + 3, with t the
latest cycle in which the segment got a status answer, an abort or the last
beat of a read, or from the cycle after the end of the group's previous
segment counts, if that is later.

Lanes
-----

Each lane presents one 64-bit block and a sideband bit ``o_lane_ctrl``
(0 data, 1 control). A block is transferred in a cycle with ``o_lane_valid``
and ``i_lane_ready`` both high. The serializer raises ``i_lane_ready`` at most
once every four cycles (1.28 Gb/s), and may hold it low longer. An active
lane always presents a block, which is an idle block when it has no data or
control block. A presented block stays unchanged until it is taken, except
an idle block, which another block can replace in any cycle. An idle block is
never counted in the deal. During a link test, pattern blocks take the place
of idle blocks on the test lanes, as given under "Link test patterns".

Lane count. ``LANES`` selects 1, 2 or 4 active lanes (lanes 0, 0 to 1, or 0
to 3). Data blocks, register read-back blocks and the forwarded blocks of
the aggregation inputs form one sequence, dealt in order, round robin over
the active lanes, starting at lane 0 after reset and after every format
change. A receiver rebuilds the sequence by taking the
next non-idle block from lane 0, 1, and so on. An inactive lane has
``o_lane_valid`` low and ``o_lane_pd`` high. A lane is powered down only
after its last block has been accepted.

Format change. The format is the hit-map mode, ToT enable, chip-ID enable,
chip ID, timestamp enable and lane count. It is taken once per stream. When a
stream's format differs from the previous stream's, the distributor first
sends one format marker block on every lane that was active, each after that
lane's last block of the old format, and then restarts the deal at lane 0 with
the new lane count. The format marker is not part of the dealt sequence. After
reset the format is the registers' reset values, and no marker is sent for it.

Read-back. A register read produces one read-back block. Read-back blocks
join the dealt sequence through a queue of four. While data blocks wait, at
most one read-back block is sent per ``SERVICE_PERIOD`` data blocks. When no
data waits, a read-back block is sent at once. On an idle chip the read-back
block of a read whose last symbol is in cycle s is presented in cycle s + 4.
Each lane's framer holds up to two blocks, and a block is dealt to a lane only
when its framer has room.
The count of data blocks
since the last read-back block starts at zero after reset, so under a
continuous backlog the first read-back block waits for ``SERVICE_PERIOD``
data blocks. Read-back blocks that wait across a format change go after the
markers, in the new deal. A read that finds the queue full is dropped and
``READBACK_DROPPED`` counts it.

Control blocks
--------------

The first byte of a control block gives its type. Unused bits are zero.

.. list-table::
   :header-rows: 1

   * - type
     - bits 63:56
     - rest of the block
   * - idle
     - ``8'h01``
     - zero
   * - register read-back
     - ``8'h02``
     - bits 55:48 address, bits 47:32 data, bits 11:0 the row and bin of a
       ``HIST_DATA`` read (zero for any other read)
   * - format marker
     - ``8'h03``
     - bits 7:0 the new format: bit 0 tree mode, bit 1 ToT enable, bit 2
       chip-ID enable, bits 4:3 chip ID, bits 6:5 lane code, bit 7 timestamp
       enable
   * - test start
     - ``8'h04``
     - bits 18:16 the pattern code, bits 15:0 the fixed word, as under
       "Link test patterns"
   * - stream cut
     - ``8'h05``
     - bits 1:0 the aggregation input n, see "Aggregation input"
   * - forwarded read-back
     - ``8'h92``, ``8'hA2``, ``8'hB2``
     - bits 55:0 of the neighbor's read-back block, for inputs 0, 1 and 2
   * - forwarded format marker
     - ``8'h93``, ``8'hA3``, ``8'hB3``
     - bits 55:0 of the neighbor's format marker, for inputs 0, 1 and 2

A forwarded block of input n has the type ``8'h80 + 16 x (n + 1)`` plus the
neighbor's type, so our own format markers stay the only blocks of type
``8'h03``.

Link test patterns
------------------

The lanes can carry a test pattern in place of the dealt sequence, so that
the serializers, the links and the receivers can be checked without pixel
data. ``LINK_TEST`` selects the pattern and ``LINK_WORD`` holds the word of
the fixed-word pattern. Pattern blocks are data blocks on the sideband
(``o_lane_ctrl`` low). A lane that carries a test sends one test-start
control block, then pattern blocks without a gap, and a format marker when
the test ends.

Patterns. Each pattern block is 64 bits, sent bit 63 first like every block.

.. list-table::
   :header-rows: 1
   :widths: 10 16 60

   * - code
     - pattern
     - block
   * - 0
     - off
     - no test
   * - 1
     - PRBS7
     - x^7 + x^6 + 1
   * - 2
     - PRBS15
     - x^15 + x^14 + 1
   * - 3
     - PRBS23
     - x^23 + x^18 + 1
   * - 4
     - PRBS31
     - x^31 + x^28 + 1
   * - 5
     - clock
     - ``64'hAAAA_AAAA_AAAA_AAAA``, ones and zeros in turn, bit 63 a one
   * - 6
     - fixed word
     - the word four times, bits 63:48, 47:32, 31:16 and 15:0
   * - 7
     - block counter
     - the number of pattern blocks the lane has sent since its latest
       test-start block, as a 64-bit binary number (0 in the first)

A PRBS of polynomial x^n + x^m + 1 is the bit sequence b(0), b(1), ... with
b(k) = b(k - n) XOR b(k - m), starting from b(-1) = ... = b(-n) = 1 (the
seed is all ones). It is not inverted. The first pattern block after a
test-start block carries b(0) in bit 63 and b(63) in bit 0, the next
b(64) to b(127), and so on without a gap. The first PRBS7 block is
``64'h020C_28F2_2CEA_7D0E`` and the second ``64'h24DA_DEC6_9773_2AFE``. The
first PRBS31 block is ``64'h0000_000E_0000_00FC``.

Every pattern starts again from its seed (and the counter from 0) after
each test-start block.

Test lanes. A test runs on the lanes that ``LANES`` selects in the cycle the
test starts, not on the lane count of the stream in flight. The format in
effect is the format of the blocks last dealt (after reset, the reset
format). A lane of the format in effect that is not a test lane sends the
blocks it holds and then idle blocks until the test ends. A test lane that
was powered down leaves power-down for the test.

Start. A test starts in the first cycle S in which ``LINK_TEST`` holds a
code other than off, no test runs, and no format marker of a format change
or of the end of a test is still to be queued on a lane of the format in
effect. On an idle chip S is the first cycle in which the register holds
the new code. No data or read-back block is dealt from cycle S until the
test ends, even inside a stream. A powered-down test lane has ``o_lane_pd``
low from cycle S + 1. Each test lane sends the blocks it already holds and
then its test-start block, which carries the code and the word that the
registers hold in cycle S. On an idle chip every test lane presents its
test-start block in cycle S + 2. From the cycle after the serializer takes
the test-start block, the lane presents a pattern block in every cycle until
the next control block queued behind it (a new test-start block or its
marker), and each presented block is held until it is taken. A control
block already queued when the test-start block is taken follows it at once,
with no pattern block between them.

Change. In the first cycle C in which a test runs and ``LINK_TEST`` holds
another code other than off, or a fixed-word test runs and ``LINK_WORD``
holds another word, the test changes. Each test lane sends a new test-start
block with the code and word held in cycle C, and then the new pattern from
its seed. As at a stop, the lane's last pattern block of the old setting is
the one it presents in the cycle in which the new test-start block is
queued, the earliest being C + 1. A test-start block
queued in cycle C or earlier is sent with the old setting and followed by
the new one. A test-start block that had not yet been queued is replaced, so
every lane sends one test-start block for the newest setting. The test lanes stay the
same. A ``LINK_WORD`` write during a test of another pattern changes nothing
until the next test-start block.

Stop. A test stops in the first cycle T in which ``LINK_TEST`` holds off
while a test runs. A test-start block that has not been queued by cycle T is
not sent. Every lane of the format in effect and every test lane then sends
one format marker carrying the format in effect, after the blocks it holds.
A test lane's last pattern block is the one it presents in the cycle in
which its marker is queued, the earliest being T + 1. On an idle chip every
marker is queued in cycle T + 1, so a lane without a pattern presents it in
cycle T + 2, and a test lane in the cycle after the serializer takes the
pattern block that it presents in cycle T + 1. When every lane of the format
in effect has queued its marker, the deal restarts at lane 0 with the format
in effect, even inside a stream. A test lane outside the format in effect
is powered down after its marker has been taken, and the deal never waits
for it, so a stalled serializer on such a lane holds no data. Only a format
change that brings the lane back into the deal waits for its marker. A lane
that still owes a marker when another falls due on it sends one marker,
with the newer format.

A receiver rebuilds the dealt sequence across a test with one rule: on each
lane, the blocks from a test-start block up to the next format marker are
test blocks, a format marker that ends a test on a test lane outside its
current format is skipped, and once every lane of its current format has
shown a format marker, it takes the next dealt block from lane 0 with the
marker's format.

Bit-error injection. ``INJECT`` is an action, not a setting, and it reads as
0. A ``LINK_TEST`` write with ``INJECT`` set that leaves the code unchanged,
in a cycle A in which the register first holds the written value and a
test of that code runs, sets a pending flag on every test lane at the end
of cycle A. The first pattern block that the lane starts to present in cycle
A + 1 or later has bit 63 inverted, and this clears the flag. A block that
is already presented keeps its value. The pattern generator is not
disturbed, so the following blocks are as without the flip. ``INJECT``
writes that meet on a set flag make one flipped bit. A flag still set when
the lane's marker is queued makes no flip. A write with ``INJECT`` set that
changes the code is a pattern change, and ``INJECT`` is ignored. ``INJECT``
outside a test does nothing.

For one flip, a checker seeded at the test-start block sees one bit error,
in bit 63 of the flipped block. A self-synchronizing PRBS checker, which
predicts each bit from the n bits received before it, sees three errors in
the flipped block, in bits 63, 63 - m and 63 - n (63, 57 and 56 for PRBS7,
63, 49 and 48 for PRBS15, 63, 45 and 40 for PRBS23, and 63, 35 and 32 for
PRBS31).

Data during a test. Nothing is lost or reordered. Data and read-back blocks
wait behind the stopped deal. Triggers are accepted until 64 are in flight
and refused and counted after that. Register writes work as usual. Reads
queue in the read-back queue of four and go out after the test, and a read
that finds the queue full is dropped and counted, as at any time. The count
of data blocks since the last read-back block is kept across the test. A
``LANES`` write during a test changes nothing until the test ends, and then
takes effect with the next stream as usual. A clear during a test empties
the chip as usual, and its truncated events leave after the test. A reset
ends the test, since ``LINK_TEST`` resets to off, and no marker is sent for
it.

ToT histogram
-------------

For calibration the block counts, for each region of a window of 256
regions, how many of its hit pixels carried each ToT value. Software reads
the counts through the registers after a charge-injection scan, without
decoding the streams. The stream itself is unchanged.

Window and counts. The number of region (ccol, qrow) is
``(ccol - 1) x 192 + qrow``, 0 to 9215. The window is the 256 region numbers
from ``HIST_FIRST`` (0 to 8960), and a region's number less ``HIST_FIRST`` is
its row, 0 to 255. Each row holds 16 counters of 12 bits, one per ToT value
(bin 0 to 15). A counted region adds to the counter of bin v the number of
its hit pixels whose ToT is v, so one region adds 0 to 16 to a counter and
16 in all at most. A counter saturates at 4095 and stays there.

What is counted. The histogram sees the regions that the event builder hands
on to the encoder. A region is counted when it is handed on in a cycle in
which ``HIST_CTRL.ENABLE`` is set and its number lies in the window in force
in that cycle. So the regions dropped by the hit limit, by an end-of-column
overflow or by a column timeout are never counted, and the histogram of a
run equals the histogram of the regions of its decoded streams. The ToT is
the region's own ToT, so ToT-off mode, which only drops the ToT field from
the stream, counts the same. A region sent to finish an event after a clear
command is counted like any other. While ``ENABLE`` is clear the histogram
takes nothing and never holds the readout.

Rate. The histogram counts at most one region every two cycles. It holds up
to two beats of the builder, takes a beat whenever it holds fewer than two,
and a beat with no region in the window is taken and dropped without
occupying a place. While ``ENABLE`` is set the builder hands on a beat only
when the encoder and the histogram can both take it, so a window that many
regions of every event fall into holds the readout to one region in the
window every two cycles, and a register read of ``HIST_DATA`` costs the
counting one more cycle. The performance targets (payload utilization,
encoder rate and the clock-enabled fraction) are measured with ``ENABLE``
clear.

Reading the counts. ``HIST_ADDR`` holds a row (bits 11:4) and a bin (bits
3:0). A read of ``HIST_DATA`` that gets a read-back block returns the
counter that ``HIST_ADDR`` names and steps ``HIST_ADDR`` by one (4095 steps to
0), so one write of ``HIST_ADDR`` and 4,096 reads give the whole histogram.
Its read-back block carries that row and bin in bits 11:0, which are zero in
every other read-back block, so a receiver files every count under its own
bin even when reads are dropped. A ``HIST_DATA`` read that finds the
read-back queue full is dropped and counted in ``READBACK_DROPPED`` like any
other read. It does not step ``HIST_ADDR`` and does not disturb the counting.

A ``HIST_DATA`` read samples in the cycle r after its last symbol, like any
read, and the queue's fullness is judged in cycle r. ``HIST_ADDR`` steps at
the edge that ends cycle r. The read-back block enters the read-back queue
one edge later than that of any other read, at the third edge after the
last symbol. Reads are at least three cycles apart, so read-back blocks
keep command order. The read returns the counter with exactly the regions
that ``HIST_REGIONS`` has counted by the end of cycle r, and no region
counted later.

Drop-free read rate. With no data waiting a read-back block is dealt as
soon as a lane has room. One lane takes a block every four cycles, so on
one lane ``HIST_DATA`` reads at one every four cycles or slower are never
dropped, and back-to-back reads (one every three cycles) fill the queue and
about one read in four is dropped. Two and four lanes take back-to-back
reads with no drop. While data blocks wait, one read-back block goes per
``SERVICE_PERIOD`` data blocks, so with L lanes a read rate of one every
4 x (``SERVICE_PERIOD`` + 1) / L cycles or slower is never dropped.

Status. ``HIST_REGIONS`` counts the regions counted (16 bits, saturating at
``16'hFFFF``, cleared by a write of any value). ``HIST_STATUS.SATURATED`` is
set when a counted region leaves a counter at 4095 with a nonzero addition,
and stays set. ``HIST_STATUS.BUSY`` is set while a taken region is not yet
counted, while a walk is in progress, and while a clear waits for its walk.
Software ends a scan by clearing ``ENABLE`` and reading ``HIST_STATUS``
until ``BUSY`` is low. A ``HIST_STATUS`` read that finds ``BUSY`` low was
sampled after every region taken before the ``ENABLE`` write was applied had
been counted, so every later ``HIST_DATA`` read includes all of them. With
``ENABLE`` set, ``BUSY`` low says nothing about beats that the builder has
not yet handed on, for example the beats held back during a clear's walk,
so ``BUSY`` marks the end of a scan only once ``ENABLE`` is clear.

Clear. A write of ``HIST_CTRL`` with ``CLEAR`` set clears the histogram.
``CLEAR`` is an action and reads as 0. The clear strobe is given in the
first cycle c in which ``HIST_CTRL`` holds the written value. Beats taken up
to and including cycle c are counted, then a walk writes zero to the 256
rows, one row per cycle, and the histogram takes no beat from cycle c + 1
until the walk has ended. The walk starts in the first cycle after c in
which every taken region has been counted in an earlier cycle, and ``HIST_REGIONS`` and
``SATURATED`` are cleared at the edge that ends its first cycle, because
the regions counted before the walk are erased with the rows. A ``HIST_DATA``
read that samples during a walk returns 0 and still steps ``HIST_ADDR``. A
``CLEAR`` during a walk, or while a clear waits for its walk, adds nothing.
The walk takes 256 cycles, so the histogram takes beats again from the cycle
after its last row is written. The ``ENABLE`` value written with ``CLEAR``
takes effect in cycle c like any ``ENABLE`` write.

Reset. Reset clears ``HIST_CTRL``, ``HIST_FIRST``, ``HIST_ADDR``,
``HIST_REGIONS`` and ``SATURATED``. The SRAM holds no reset value, so the
histogram starts a walk in the first cycle after reset ends and clears every
row before it takes a beat, and nothing relies on the SRAM's contents.
``BUSY`` is set during that walk. The chip's clear command does not touch
the histogram, its registers or its walk.

Registers. ``HIST_CTRL.ENABLE``, ``HIST_FIRST`` and ``HIST_ADDR`` are
triplicated and voted like the other configuration registers. A write of
``HIST_FIRST`` above 8960 stores 8960, and a write of ``HIST_ADDR`` above
4095 stores 4095. The register map is under "Registers".

Mode changes during a scan. A region's window and whether it is counted are
fixed in the cycle in which it is handed on. A ``HIST_FIRST`` write applies
to the regions handed on from the first cycle in which the register holds
the new value, and the regions taken before it are counted in the rows
of the old window. Clearing ``ENABLE`` stops the taking from the first cycle
in which the register holds 0, and the regions already taken are counted.
A link test stops the deal, which holds the back end and the builder behind
it, so the histogram simply waits with the readout, and nothing is lost or
counted twice. A lane-count change, a hit-limit or format write during a scan
changes nothing in the histogram beyond the regions that the builder hands
on.

Self-triggered mode
-------------------

In self-triggered mode the block makes its own triggers from the hit-or
inputs instead of taking them on the command port, for source scans and
cosmics where no trigger system runs. Every event can carry a 16-bit
timestamp, so that the events of one chip, and of several chips loaded
together, can be put in time order and matched. The mode is on while
``SELF_TRIG.ENABLE`` is set. With it clear the block behaves as in the
sections above, except that the timestamp counter runs and
``FORMAT.TIMESTAMP`` can add a timestamp to the events of trigger commands.

Hit-or inputs. ``i_hit_or[c]`` is a one-cycle pulse in a cycle in which a
pixel of column c crosses threshold. The matrix does the edge detection, so a
long discriminator output gives one pulse. The matrix keeps every hit in its
latency buffer, and a strobe on ``o_mat_trig`` in cycle T marks the hits
whose pulse was in cycle T - L, where L is the matrix latency. Software sets
``SELF_TRIG_DELAY`` to L, so that every self-trigger marks the hits of its
own pulse cycle. The block therefore serves a matrix latency within the
register's range (see "Registers"), whose minimum is the depth of the path
from the port to the strobe.

Candidates. In this section P is a cycle with a pulse on ``i_hit_or`` and D
is the value that ``SELF_TRIG_DELAY`` holds in cycle P + 1. The pulses are
registered at the port, and cycle P + 1 is a candidate when all of these hold
in it:

* a pulse of cycle P is on an input of a column group whose bit is set in
  ``SELF_TRIG.GROUPS`` (bit g covers ``i_hit_or`` bits 6g to 6g + 5)
* ``SELF_TRIG.ENABLE`` is set
* no dead time runs
* no clearing write takes effect (see "Clearing writes" below)

Every cycle in which an input is high counts as a pulse of that cycle, and
pulses of several columns in one cycle make one candidate. A pulse of a
masked group is ignored. We call the candidate of cycle P + 1 the candidate
of P.

Dead time. The candidate of P starts a dead time of DEAD cycles, where DEAD is
the value that ``SELF_TRIG_DEAD`` holds in cycle P + 1. The pulses of cycles
P + 1 to P + DEAD are ignored, and a pulse in cycle P + DEAD + 1 can be a
candidate again. An ignored pulse is not counted and does not extend the dead
time. Candidates are therefore at least DEAD + 1 cycles apart, and never
closer than three cycles, the fastest rate of trigger commands.

Delay and strobe. The unit holds every candidate until it falls due, in cycle
P + D - 1. It keeps one bit for each of the next 1,024 cycles, so any number
of candidates can wait at once and none is dropped at the delay. In its due
cycle the candidate is handed to the trigger manager as a self-trigger and
decided in that cycle. It is never held or delayed, because a strobe one cycle
late would mark the hits of another cycle. An accepted self-trigger gives
``o_mat_trig`` in cycle P + D exactly and produces one event, in trigger order
with every other trigger. A due self-trigger is decided whatever ``ENABLE``
holds in its due cycle, and one that falls due with 64 in flight is refused.
``TRIG_REFUSED`` counts it, no strobe is given, its hits are never marked and
it produces no event.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - cycle
     - step
   * - P
     - pulse on ``i_hit_or``
   * - P + 1
     - candidate, judged with ``SELF_TRIG`` and ``SELF_TRIG_DEAD`` as held in
       this cycle, and its due cycle set from D
   * - P + 1 to P + DEAD
     - pulses ignored
   * - P + D - 1
     - due, and decided by the trigger manager with its tag and timestamp
   * - P + D
     - ``o_mat_trig`` with the next ITAGL, if accepted

Tags. The trigger tag of a self-trigger comes from the unit's own 8-bit tag
counter. The counter is 0 after reset and steps at every self-trigger that
falls due, accepted or refused, so the k-th self-trigger to fall due after
reset (counting from 0) carries tag k mod 256. Register writes and the clear
command leave the counter alone.

Trigger commands. A trigger command is decided in the cycle after its last
symbol, as in triggered mode. It is refused when, in that cycle,
``SELF_TRIG.ENABLE`` is set or a self-trigger is decided. ``TRIG_REFUSED``
counts it, no strobe is given and it produces no event. When a refused
command and a self-trigger refused with 64 in flight meet in one cycle,
``TRIG_REFUSED`` counts two. A trigger decided in cycle t sees the ``ENABLE``
value that the register holds in cycle t. Because commands follow one
another on the port, a trigger command that comes before an ``ENABLE`` write
sees the old value and one that comes after it sees the new value. Trigger
commands accepted before ``ENABLE`` rises are read out as usual, in trigger
order ahead of the self-triggers accepted after them.

Timestamp counter. The counter is 16 bits, triplicated and voted. It counts
one per clock cycle in both modes and wraps from ``16'hFFFF`` to 0 every
65,536 cycles (819.2 us). Below, C(t) is its value in cycle t. It is 0 in the
first cycle after reset. A ``TIMESTAMP`` write loads it and a read returns
its value, in the cycles given under "Timing of register access". After a
load it counts on from the written value, so chips that get the write in the
same cycle on a shared command line hold the same count from then on.

Event timestamp. The event of a trigger decided in cycle t carries the
timestamp C(t) + 1 - D modulo 65,536, with D the value that
``SELF_TRIG_DELAY`` holds in cycle t. The strobe is in cycle t + 1, so when
no load comes between, this is the count D cycles before the strobe:

* For a self-trigger of pulse cycle P it is C(P).
* For a trigger command whose last symbol is in cycle u it is C(u + 2 - D).
  With ``SELF_TRIG_DELAY`` equal to the matrix latency, that is the cycle in
  which the hits that the strobe marks crossed threshold.

The timestamp is stored at acceptance beside the trigger tag, and the event
carries it unchanged. ``FORMAT.TIMESTAMP`` puts it into the stream, as given
under "Stream format".

Extending the timestamp. Because the field wraps, a receiver extends it by
the time at which the event arrives. It takes as the event's time the latest
count, at or before the arrival, that equals the field modulo 65,536. This is exact while the arrival comes less than 65,536 cycles
after the cycle that the timestamp names. The block keeps its share, the
pulse-to-lane time, below 32,768 cycles, and leaves the other half of the
wrap to the path from the lanes to the receiver and to the offset of the
receiver's count. The pulse-to-lane time of an event runs from the cycle that
its timestamp names to the cycle in which a serializer takes the last block
that holds a bit of the event. The block keeps it below 32,768 cycles when:

* the serializers take blocks at the lane rate, with stalls that are short
  against the bound
* no link test holds the deal
* the trigger rate and the occupancy stay within what the readout and the
  lanes sustain, so that no backlog builds up and the 64 triggers that can be
  in flight after a burst are read out well within the bound
* ``SELF_TRIG_DELAY`` stays well below the bound, as its maximum does
* the ToT histogram does not hold the readout (``HIST_CTRL.ENABLE`` clear, or
  a window that few regions fall into)

The block does not enforce the bound, and an event that leaves later is sent
as usual. No pulse-to-lane figure is specified here. The self-triggered tests
report the longest one they see against the bound.

Clearing writes. A write of ``SELF_TRIG``, ``SELF_TRIG_DELAY`` or
``SELF_TRIG_DEAD`` clears the self-trigger unit, because the candidates it
holds were taken under the old setting. Every such write clears, also one
that leaves the value unchanged. With the write's last symbol in cycle s, the
register holds the new value from cycle s + 2, and:

* a candidate that falls due in cycle s + 2 or earlier is decided as usual,
  and the tag counter steps for it
* every candidate that would fall due after cycle s + 2 is dropped, with no
  strobe, no event and no count
* the pulses of cycles s + 1 and s + 2 are ignored
* the dead time ends, so the pulses from cycle s + 3 on are judged with the
  new setting alone

The timestamp of a self-trigger that falls due in cycle s + 2 of a
``SELF_TRIG_DELAY`` write is formed with the new value, so it is C(P) plus
the old value less the new one. Its strobe is in P + D as before, with D the
old value. A ``TIMESTAMP`` write and the clear command do not clear the
unit.

Power. The self-trigger unit has its own clock branch. It runs while the voted
``SELF_TRIG.ENABLE`` is set, in cycle s + 2 of every clearing write, and in
every cycle in which a self-trigger falls due. With ``ENABLE`` clear the
branch is off and the pulses on ``i_hit_or`` are not looked at. The timestamp
counter's 48 flops run on the free-running clock in both modes, and the
trigger table, which holds the timestamps beside the tags, is clocked per
trigger as before. In self-triggered mode the rest of the block wakes per
trigger as in triggered mode.

Aggregation input
-----------------

A chip can forward the output of up to three neighbor chips on its own
lanes, so that a module of several chips needs fewer links off the detector.
A neighbor is a chip of this design that runs one lane and does not
aggregate itself. Its lane, after a deserializer outside the block, feeds one
of our three aggregation inputs (n = 0 to 2). We forward its data blocks,
read-back blocks and format markers in our dealt sequence, interleaved block
by block with our own, and a receiver splits the merged sequence by the chip
ID that every data block carries. With every bit of ``AGG_CTRL`` clear the
input ports are not looked at and the block behaves as in the sections above.

Input ports. ``i_agg_valid[n]``, ``i_agg_data[n]`` and ``i_agg_ctrl[n]``
carry what the neighbor's lane carries, a block and its sideband (1 for a
control block), in our clock domain. A block is on the port in a cycle with
``i_agg_valid[n]`` high, and two blocks of one input are at least four cycles
apart. There is no ready, because a serial link cannot be held, so a block
that cannot be forwarded is dropped and counted.

Chip IDs. A receiver can split the merged sequence only if every chip, ours
and every enabled neighbor, runs with chip ID enabled and sends a chip ID of
its own. The block does not check the neighbors' formats. It forwards only
while its own deal has chip ID enabled, and it drops a neighbor stream that
carries its own chip ID.

Active input. Input n is active in cycle t when bit n of ``AGG_CTRL`` is set
in t, or when the input was active in t - 1 and, at the start of t, it is
forwarding a stream or owes a stream cut (both are defined below). A block on
the port in an active cycle t is taken and decided in cycle t + 1. When it is
forwarded, it is written into the input's FIFO at the edge that ends t + 1,
so it can be dealt from cycle t + 2. A block on the port while the input is
inactive is ignored and not counted. A block taken in the last active cycle
is still decided in the next one. An input that becomes inactive returns to
waiting for a marker (see "Start rule") and follows no neighbor link test.

FIFO and room. Each input has a FIFO of eight blocks, each kept with its
sideband. A block is forwarded only while the deal is open and the FIFO has
room. The deal is open while the format in effect (the format of the blocks
last dealt) has chip ID enabled and no chip-ID-off drain runs (see "Changes
of our format" below). Room is the number of free entries at the start of
the cycle, so a block dealt from the FIFO in the same cycle does not make
room. A forwarded block keeps its sideband and its bits, except that a
forwarded control block carries the forwarded type of its input, as given
under "Control blocks". ``AGG_FORWARDED[n]`` counts every forwarded block.

Filter. Each block taken is judged by its sideband and, for a control block,
by its type in bits 63:56.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - block
     - outcome
   * - idle (``8'h01``)
     - dropped and never counted
   * - data block
     - judged by the data state below. Bit 63 is the neighbor's NS and bits
       62:61 its chip ID
   * - read-back (``8'h02``) or format marker (``8'h03``)
     - forwarded when the deal is open and there is room, otherwise dropped
       and counted in ``AGG_DROPPED[n]``. It meets the start rule, and a
       marker ends a neighbor link test
   * - test start (``8'h04``)
     - starts a neighbor link test, dropped and not counted
   * - any other type (``8'h00``, ``8'h05`` to ``8'hFF``)
     - dropped and counted in ``AGG_ERRORS[n]``

Control blocks and data blocks are handled apart. A neighbor deals its
read-back blocks inside its streams, so apart from meeting the start rule a
control block never changes the data state and never owes a cut, and data
resumes only at a stream start (a data block with NS set).

Start rule. After reset, and whenever the input becomes active after being
inactive, it forwards no data until it has seen a read-back block or a format
marker. Neither is sent during a neighbor's link test, whose pattern blocks
look like data blocks and half of them like stream starts. That first
read-back block or marker is handled as in the filter, so it is forwarded
when the deal is open and there is room, and it meets the rule either way.
Data blocks before it are ignored and not counted. After it the input waits
for a stream start, so it never forwards the tail of a stream whose head it
did not see. Software starts an input by setting its bit in ``AGG_CTRL`` and
then reading any register, which a neighbor on the same command line
answers with a read-back block.

Neighbor link test. A test-start block begins a neighbor link test, and the
neighbor's next format marker ends it. The data blocks between them are
pattern blocks. They are dropped and not counted, do not change the data
state and never owe a cut, so a stream that the neighbor's test interrupts
goes on after the test. A test-start block during a test (a pattern change of
the neighbor) keeps the test running. A test that begins before the start
rule is met is handled the same way, and the marker that ends it meets the
rule.

Data state. The input is in one of four data states, waiting for a marker
(the start rule), waiting for a stream start, forwarding or dropping. A data
block is handled by the table below, except that a stream start decided with
bit n of ``AGG_CTRL`` clear is ignored (see "Enable changes"). Our chip ID is
the chip ID field of the format in effect in the cycle of the decision, also
while that format has chip ID disabled.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - state
     - data block
     - outcome
   * - waiting for a marker
     - any
     - ignored and not counted
   * - waiting for a stream start
     - without NS
     - ignored and not counted
   * - waiting for a stream start, forwarding or dropping
     - stream start
     - forwarded when the deal is open, its chip ID differs from ours and
       there is room for it after a cut written in the same cycle, and the
       input is then forwarding. Otherwise it is dropped and counted in
       ``AGG_DROPPED[n]``, also in ``AGG_ERRORS[n]`` when its chip ID equals
       ours, and the input is then dropping
   * - forwarding
     - without NS
     - forwarded when the deal is open and there is room. Otherwise it is
       dropped and counted in ``AGG_DROPPED[n]``, a cut is owed, and the
       input is then dropping
   * - dropping
     - without NS
     - dropped and counted in ``AGG_DROPPED[n]``

A stream whose first block was forwarded therefore leaves whole, or as a
prefix followed by a stream cut. A stream whose first block was dropped is
dropped whole and owes no cut, so the stream before it, which left whole,
stays valid.

Stream cut. A receiver cannot see where a stream ends until the next block of
the same chip, so a cut must be explicit. A cut is owed from the cycle after
a data block without NS is dropped while the input is forwarding. In every
cycle that starts with a cut owed and with room, the stream-cut block (type
``8'h05``, bits 1:0 the input number, every other bit zero, sideband 1) is
written into the FIFO and the cut is no longer owed. A block decided in the
same cycle is written behind the cut, and only if the room holds both, so a
stream start with a cut owed needs two free entries. The cut therefore comes
ahead of every later block of its input. It is written whether or not the
deal is open, it is dealt like a forwarded block, and it is not counted in
``AGG_FORWARDED[n]``.

Enable changes. ``AGG_CTRL`` is acted on from the first cycle E in which the
register holds the written value, two cycles after the write's last symbol.

* Set. A block on the port of an inactive input in cycle E or later is
  taken, and one before E is ignored. The block taken in E is decided under
  the start rule.
* Clear. A stream start decided in a cycle in which bit n is clear is
  ignored and not counted, and the input then waits for a stream start, so
  no stream start on the port in cycle E - 1 or later is forwarded. Every
  other block taken is decided as if the bit were set. By the rule under
  "Active input", the input becomes inactive in E when it is neither
  forwarding nor owing a cut at the start of E. Otherwise it becomes
  inactive in the cycle after the stream start that follows the stream in
  flight is decided, so that stream is forwarded whole, or in the cycle
  after its owed cut is written.
* Set again before the input became inactive, the bit changes nothing, and
  the input goes on in its state without the start rule.

An inactive input's FIFO still empties through the deal.

Changes of our format. Our format changes only with a stream of ours, so
after a ``FORMAT`` write that enables chip ID the deal opens only once a
stream of ours in the new format is dealt. Software therefore sends one
trigger after such a write. A neighbor block that meets a format change of
ours has one of these outcomes:

* Chip ID enabled before and after (a change of the chip ID, the lane count
  or any other field). The neighbor blocks in the FIFOs wait behind the
  stopped deal and are dealt in the new deal, after the markers. The deal
  stays open, so blocks decided meanwhile are forwarded while the FIFO has
  room. A stream start is compared with the chip ID of the format in effect
  in the cycle of its decision.
* Chip ID turned off. When a format change of ours begins whose new format
  has chip ID disabled and whose old one has it enabled, the deal closes at
  once. From then no neighbor block is forwarded, and the filter and the
  data state table decide its drop, its count and any cut. Before it sends
  the markers, the distributor goes on dealing neighbor blocks in the old
  format until every input's FIFO is empty and no input owes a cut (the
  chip-ID-off drain). Our own blocks and read-back
  blocks wait as for any format change. No neighbor block is dealt in a deal
  without chip ID, so a cut owed later is written into the FIFO and waits
  there until a deal with chip ID.
* Chip ID turned on. The deal opens in the first cycle of the new deal,
  after its markers. No block decided before that cycle is forwarded, so a
  neighbor stream in flight is dropped to its end.

The cycle in which the deal closes or opens is not seen at the ports, so a
neighbor block decided near it may be forwarded or dropped. Either outcome
follows the rules above.

Deal. A neighbor cannot be held and our own path can, so the distributor
deals a neighbor block ahead of our read-back and data blocks.

* The inputs with a block waiting in their FIFO are served round robin. The
  distributor deals the first such input from its pointer, and the pointer
  then moves to the input after the one dealt. Reset sets the pointer to
  input 0.
* Own share. The distributor counts the neighbor blocks dealt since our last
  block, up to 3. Reset and every read-back or data block of ours dealt clear
  the count. When it is 3 and a block of ours waits (a data block, or a
  read-back block that the service period lets go), ours is dealt. While ours
  wait, at most three neighbor blocks are therefore dealt in a row, and the
  fourth dealt block is ours. Our format markers, test-start blocks and
  pattern blocks do not touch the count, which is kept across a format
  change and a link test.
* The read-back service period counts our own data blocks only.
* One block is dealt per cycle, as before. Neighbor blocks and cuts are part
  of the dealt sequence, so a receiver rebuilds it from the lanes in the
  same way.
* Our format change, our link test and our lane-count change stop the deal
  for neighbor blocks as for ours. Apart from the chip-ID-off drain, the
  neighbor blocks go out in the new deal, after the markers. A long stop (a
  link test, a stalled serializer) can fill the FIFOs, and their streams are
  then cut as above.
* Blocks of one input, with its cuts, leave in their order of arrival, and
  our own blocks keep their order. No other order between the sources is
  promised.

Receiver. A receiver rebuilds the dealt sequence as before and splits it by
chip. It files a data block under the chip ID in bits 62:61, ours included,
and a forwarded read-back block or format marker under the input that its
type names. A stream cut of input n discards the open stream of the chip on
that input, which is every block of that chip since its latest stream start.
Our own format markers and link tests do not end a neighbor's stream. The
receiver learns the chip ID on each input from the configuration or from the
neighbor's forwarded format markers.

Capacity. Each lane takes one block every four cycles, so L lanes deal L/4
blocks per cycle. While our own blocks wait, neighbors get three quarters of
that, 3L/16 blocks per cycle shared by the inputs, and when our blocks do
not wait they may take all L/4. A full-rate neighbor sends a non-idle block every four
cycles, 1/4 block per cycle. The rates below are forwarded without a cut with
serializers that take a block every four cycles, and the FIFO of eight
absorbs the jitter of the arrivals.

.. list-table::
   :header-rows: 1

   * - lanes
     - blocks dealt per cycle
     - neighbor blocks per cycle while ours wait
     - full-rate neighbors while ours wait
     - neighbor blocks per cycle while ours do not wait
     - full-rate neighbors while ours do not wait
   * - 1
     - 1/4
     - 3/16
     - none
     - 1/4
     - 1
   * - 2
     - 1/2
     - 3/8
     - 1
     - 1/2
     - 2
   * - 4
     - 1
     - 3/4
     - 3
     - 1
     - 3

Above these rates the FIFOs fill and neighbor streams are cut and counted,
while our own share keeps our blocks moving, so our streams end, a
``LANES`` write takes effect and reads are answered. A module that
aggregates three busy neighbors therefore runs our chip on four lanes. Our
own data then waits, and triggers are refused at 64 in flight as at any
time, so nothing of ours is lost.

Latency. On an idle chip (nothing of ours waiting, empty framers, lanes
ready), a neighbor block on the port in cycle t is presented on a lane in
cycle t + 3. It is decided in t + 1, shown at the head of its FIFO and dealt
in t + 2, and its framer presents it from t + 3.

Power. Each input has two clock branches. The port branch (the port
register and the input's state) runs while bit n of ``AGG_CTRL`` is set,
while the input is active and while a cut is owed. The FIFO branch runs while
the FIFO holds a block, while the port register holds a block other than
idle and while a cut is owed, so an idle block never wakes it. With every
bit of ``AGG_CTRL`` clear and the FIFOs empty the six branches are off,
whatever the ports carry.

Registers. ``AGG_CTRL`` holds one enable per input and is triplicated and
voted like the other configuration registers. ``AGG_FORWARDED[n]``,
``AGG_DROPPED[n]`` and ``AGG_ERRORS[n]`` are counters. The register map is
under "Registers".

Stream format
-------------

A stream holds 1 to N events, where N is ``EVENTS_PER_STREAM``. All events
of a stream use one format. Fields are sent most significant bit first and
follow one another with no alignment.

Per event:

#. The tag. The first event of a stream starts with its 8-bit trigger tag.
   Every later event of the stream starts with an 11-bit internal-tag field,
   ``3'b111`` followed by the 8-bit trigger tag.
#. The timestamp. When the stream's format has ``FORMAT.TIMESTAMP`` set,
   every event of the stream carries its 16-bit timestamp (see
   "Self-triggered mode") right after the tag field.
#. The event's regions, in ascending ccol and, within a ccol, ascending qrow.
   For each region:

   * ccol, 6 bits (1 to 48), only on the first region of a ccol in the event;
   * islast, 1 bit, set on the last region of its ccol in the event;
   * isneighbor, 1 bit, set exactly when the qrow is the previous region's
     qrow + 1 in the same ccol (never on the first region of a ccol);
   * qrow, 8 bits, omitted when isneighbor is set;
   * the hit map, plain (16 bits) or binary tree (4 to 30 bits);
   * the ToT of every hit pixel, 4 bits each, small pixel indices first,
     omitted in ToT-off mode.

#. For a truncated event only, the truncation marker: the 6-bit code
   ``110111`` (55) in a ccol position, after a region with islast set or right
   after the tag (after the timestamp, when the format has one).

An empty event is its tag, then its timestamp when the format has one, and
the marker if it is truncated. A truncated event with regions is its tag, its
timestamp when the format has one, its regions and the marker.
The stream ends with zero padding: a ccol position that reads ``000000``, or
the end of the stream's last block. No block is added only to hold an end
code.

A decoder reads 6 bits at each ccol position: ``000000`` ends the stream,
``111xxx`` starts an internal tag (5 more bits, then the timestamp if the
format has one), ``110111`` ends the event as truncated, 1 to 48 is a ccol.
The first ccol position of an event comes after its timestamp. Codes 49 to 54
are never sent. When fewer than 6 bits of the block remain at a ccol position,
the next block decides: if it has NS set, or no block follows, the stream has
ended.

Hit maps
^^^^^^^^

Pixel i of a region is row i / 8, column i % 8, so pixels 0 to 7 are row 0
(written 00 to 07) and 8 to 15 are row 1 (10 to 17).

Plain mode sends the 16-bit map with large indices first: pixel 15 (17)
first and pixel 0 (00) last.

Binary-tree mode codes each split as a pair (left, right), left being the
smaller indices, with both parts never empty together:

.. list-table::
   :header-rows: 1

   * - pair
     - code
   * - (0, 1)
     - ``0``
   * - (1, 0)
     - ``10``
   * - (1, 1)
     - ``11``

The first pair splits the region into row 0 and row 1. Then the subtree of
row 0 is sent, if row 0 has a hit, followed by the subtree of row 1. A row's
subtree is sent level by level: the pair of its halves (columns 0 to 3 and 4
to 7), then the pairs of the quarters of each non-empty half in column order,
then the pairs of the single columns of each non-empty quarter in column
order. A single pixel takes 4 to 8 bits and a full region 30.

Example (reference slides "RD53B data encoding and decoding", section
"Addressing, hit map and ToT in bit stream"): pixels 02, 03, 13 and 14 hit.
Plain: ``00011000 00001100``. Tree: ``11 10 0 11 11 0 10 0 10``, that is
the row pair, then row 0 as ``10 0 11`` and row 1 as ``11 0 10 0 10``, 15
bits in all.

Blocks
^^^^^^

A stream is cut into 64-bit blocks. Bit 63 is New Stream (NS): 1 on the
stream's first block and 0 on every other. With chip ID enabled, bits 62:61
carry the chip ID and each block carries 61 payload bits in bits 60:0.
Without chip ID, a block carries 63 payload bits in bits 62:0. The payload is
copied in stream order, its first bit in the highest payload bit. The last
block is padded with zeros. A stream that ends exactly on a payload boundary
has no padding and no extra block.

Registers
---------

Addresses are 8 bits and data 16 bits. Configuration registers are
triplicated and voted. For a numeric register the whole 16-bit word written
is compared with the legal range, and a value outside it stores the nearest
legal value (0x0101 written to EVENTS_PER_STREAM stores 16, any value
above 2 written to LANES stores 2, 0 and 0xFFFF written to SELF_TRIG_DELAY
store 4 and 1023, and 0 or 1 written to SELF_TRIG_DEAD stores 2). Bits
outside the fields of FORMAT, POWER, LINK_TEST, HIST_CTRL, SELF_TRIG and
AGG_CTRL are ignored, and every 3-bit pattern code is legal. Read-back shows the stored
value, and for TIMESTAMP the count. Reads of an unmapped
address return 0. Writes to an unmapped or read-only address are
ignored. Counters are 16 bits, saturate at ``16'hFFFF`` and are cleared by a
write of any value. The C header ``sw/sby_regs.h`` carries the same map.

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 40 12

   * - addr
     - name
     - type
     - fields
     - reset
   * - 0x00
     - FORMAT
     - RW
     - [0] TREE (hit-map mode, 1 = binary tree), [1] TOT_EN, [2] CHIPID_EN,
       [4:3] CHIP_ID, [5] TIMESTAMP (a 16-bit timestamp after the tag of
       every event)
     - 0x0002
   * - 0x01
     - LANES
     - RW
     - [1:0] lane code: 0 one lane, 1 two, 2 four (3 is stored as 2)
     - 0x0000
   * - 0x02
     - EVENTS_PER_STREAM
     - RW
     - [4:0] N, 1 to 16
     - 16
   * - 0x03
     - HIT_LIMIT
     - RW
     - [15:0] hit pixels per event, 0 for no limit
     - 0
   * - 0x04
     - COL_TIMEOUT
     - RW
     - [7:0] cycles, 4 to 255
     - 32
   * - 0x05
     - EOC_WATERMARK
     - RW
     - [9:0] free region slots, 0 to 512
     - 192
   * - 0x06
     - SERVICE_PERIOD
     - RW
     - [7:0] data blocks per read-back block, 1 to 255
     - 8
   * - 0x07
     - POWER
     - RW
     - [0] GATE_EN, clock gating on
     - 0x0001
   * - 0x08
     - LINK_TEST
     - RW
     - [2:0] PATTERN: 0 off, 1 PRBS7, 2 PRBS15, 3 PRBS23, 4 PRBS31, 5 clock,
       6 fixed word, 7 block counter. [3] INJECT, an action that reads as 0
     - 0x0000
   * - 0x09
     - LINK_WORD
     - RW
     - [15:0] word of the fixed-word pattern
     - 0x0000
   * - 0x0B
     - HIST_CTRL
     - RW
     - [0] ENABLE, the ToT histogram counts. [1] CLEAR, an action that reads
       as 0
     - 0x0000
   * - 0x0C
     - HIST_FIRST
     - RW
     - [13:0] first region number of the histogram window, 0 to 8960
     - 0x0000
   * - 0x0D
     - HIST_ADDR
     - RW
     - [11:4] row, [3:0] bin of the counter that HIST_DATA reads, 0 to 4095,
       stepped by each HIST_DATA read that gets a read-back block
     - 0x0000
   * - 0x0E
     - HIST_DATA
     - RO
     - [11:0] the histogram counter that HIST_ADDR names
     - 0
   * - 0x10
     - TRIG_ACCEPTED
     - counter
     - accepted triggers, trigger commands and self-triggers
     - 0
   * - 0x11
     - TRIG_REFUSED
     - counter
     - refused triggers of both kinds: with 64 in flight, and trigger
       commands in self-triggered mode. It can count two in one cycle, and
       two at ``16'hFFFE`` leave ``16'hFFFF``
     - 0
   * - 0x12
     - EOC_OVERFLOW
     - counter
     - regions dropped by end-of-column overflow
     - 0
   * - 0x13
     - COL_TIMEOUTS
     - counter
     - columns aborted on timeout
     - 0
   * - 0x14
     - COL_ERRORS
     - counter
     - status answers and beats dropped by the checks
     - 0
   * - 0x15
     - HIT_LIMIT_TRUNC
     - counter
     - events truncated by the hit limit
     - 0
   * - 0x16
     - CMD_ERRORS
     - counter
     - command errors
     - 0
   * - 0x17
     - SEU_CORRECTED
     - counter
     - triplicated registers rewritten from the vote, one per register and cycle
     - 0
   * - 0x18
     - READBACK_DROPPED
     - counter
     - reads dropped with the read-back queue full
     - 0
   * - 0x19
     - IN_FLIGHT
     - RO
     - [6:0] triggers in flight, 0 to 64
     - 0
   * - 0x1A
     - CHIP_STATUS
     - RO
     - [0] command decoder locked
     - 0
   * - 0x1C
     - HIST_STATUS
     - RO
     - [0] BUSY, [1] SATURATED (sticky, cleared by reset and by the walk of a
       clear)
     - 0x0001 during the walk after reset
   * - 0x1D
     - HIST_REGIONS
     - counter
     - regions counted into the ToT histogram, also cleared by the walk of a
       clear
     - 0
   * - 0x1F
     - CHIP_ID_CODE
     - RO
     - constant 0x5B01
     - 0x5B01
   * - 0x20
     - SELF_TRIG
     - RW
     - [0] ENABLE, self-triggered mode on. [15:8] GROUPS, bit g unmasks the
       hit-or inputs of column group g
     - 0xFF00
   * - 0x21
     - SELF_TRIG_DELAY
     - RW
     - [9:0] cycles from a pulse on ``i_hit_or`` to ``o_mat_trig``, 4 to 1023
     - 128
   * - 0x22
     - SELF_TRIG_DEAD
     - RW
     - [7:0] dead time after a candidate, in cycles, 2 to 255
     - 16
   * - 0x23
     - TIMESTAMP
     - RW
     - [15:0] the timestamp counter. A write loads it, a read returns the
       count
     - 0
   * - 0x24
     - AGG_CTRL
     - RW
     - [2:0] ENABLE, bit n enables aggregation input n
     - 0x0000
   * - 0x28 + n
     - AGG_FORWARDED[n]
     - counter
     - blocks of input n forwarded into its FIFO: data blocks, read-back
       blocks and format markers, not stream cuts
     - 0
   * - 0x2C + n
     - AGG_DROPPED[n]
     - counter
     - blocks of input n dropped from the block that meets the start rule
       on: every stream start
       not forwarded (no room, deal closed or our chip ID), data blocks
       without NS dropped while forwarding or dropping, and read-back
       blocks and format markers not forwarded. Idle, test-start and
       pattern blocks, data ignored while waiting, stream starts ignored by
       a cleared enable and blocks of an unknown type are not counted
     - 0
   * - 0x30 + n
     - AGG_ERRORS[n]
     - counter
     - control blocks of input n of an unknown type (``8'h00``, ``8'h05`` to
       ``8'hFF``), and stream starts dropped because they carry our chip ID
     - 0

Timing of register access:

* A write is applied at the second clock edge after its last symbol. A read
  that follows it on the port returns the new value.
* A read samples the register in the cycle after its last symbol. Its
  read-back block enters the read-back queue at the second edge after the
  last symbol, and the queue's fullness is judged in the cycle after the last
  symbol.
* A counter write and an increment in the same cycle leave the counter at
  zero. The write wins and that increment is lost.
* A counter counts its cause within three cycles of the cause at the ports.
  For TRIG_ACCEPTED and TRIG_REFUSED the cause is the trigger's decision,
  cycle t + 1 for a command whose last symbol is in t, and the due cycle for
  a self-trigger. The exact cycle is not specified.
* The event builder takes a snapshot of FORMAT (``TIMESTAMP`` included),
  LANES, EVENTS_PER_STREAM and HIT_LIMIT when it admits the first event of a
  stream. A write therefore
  takes effect at the first stream admitted after it, and never splits a
  stream. COL_TIMEOUT, EOC_WATERMARK, SERVICE_PERIOD and POWER take effect
  at once. From the cycle after the write is applied, a wait already in
  progress (a column timer, a read waiting for free slots, read-back blocks
  waiting behind data) is compared with the new value. The count of data
  blocks since the last read-back block is kept across a SERVICE_PERIOD
  write.
* LINK_TEST and LINK_WORD are acted on from the first cycle in which the
  register holds the written value, as given under "Link test patterns".
* HIST_CTRL and HIST_FIRST are acted on from the first cycle in which the
  register holds the written value, and a HIST_DATA read returns its
  read-back block one edge later than other reads, as given under "ToT
  histogram".
* SELF_TRIG, SELF_TRIG_DELAY and SELF_TRIG_DEAD are acted on from the first
  cycle in which the register holds the written value, and every write of
  them clears the self-trigger unit, as given under "Self-triggered mode".
* AGG_CTRL is acted on from the first cycle in which the register holds the
  written value, as given under "Aggregation input".
* A TIMESTAMP write whose last symbol is in cycle s loads the counter at the
  same edge as any other write, so the counter holds the written value V in
  cycle s + 2 and V + k in cycle s + 2 + k. A TIMESTAMP read whose last
  symbol is in cycle s returns the count of cycle s + 1.

Events, streams and truncation
------------------------------

Stream boundaries. The builder admits events in trigger order. A stream is
closed after N events, or earlier when the next event is not yet complete in
every group at the time the stream's current last event is admitted. An idle
chip therefore never holds an event back. A directed test that lets a
backlog of complete events build up before the back end drains it must see
exactly N events per stream (the last stream may be shorter).

Hit limit. With ``HIT_LIMIT`` L > 0, the hit pixels of an event are counted
in stream order. The first region that would bring the count above L, and
every later region of that event, are dropped, the event carries the
truncation marker and ``HIT_LIMIT_TRUNC`` counts one. islast and isneighbor
are derived after the limit, from the surviving regions.

End-of-column overflow. Each group keeps the regions of its segments in
arrival order until the event builder sends them on. The builder may send
the regions of a segment that is still being read out, so a segment longer
than the group's capacity is kept whole when the back end keeps pace. The
rules are:

* A region that arrives when its group is full is dropped.
* Every later region of the same segment is dropped too, even if room has
  been freed in the meantime. The segment therefore keeps a prefix of its
  regions in arrival order, which is ccol and then qrow order.
* The event of that segment carries the truncation marker. Its other groups
  are not affected, and neither is the next segment of the same group.
* ``EOC_OVERFLOW`` counts one for every dropped region.

Note that only an overflow drops the rest of a segment. A column timeout or
a dropped beat flags the segment, and its other regions are kept.

Capacity. A group holds at most 396 regions that the builder has not sent
on. The figure is exact for one long segment under this condition: when the
segment's first region arrives, the group holds nothing of any other
trigger, and until the segment ends the builder is held in an older event
that has no region in this group (for example, serializers not ready and an
older event far larger than the back end can hold). The group then keeps
exactly the first 396 regions of the segment and drops every later one. If
the group holds nothing of any other trigger at the segment's start, the
segment keeps at least 396 regions, whatever the builder does. Every segment
starts a new row of two regions in the buffer, so a group holding many short
segments is full with fewer regions.

Because an older trigger is in flight in that case, the watermark applies to
the segment's column reads. The group overflows only if ``EOC_WATERMARK`` is
low enough to let the reads start (0 always does), and otherwise it waits for
the builder.

Truncation causes. An event carries the marker for exactly these causes: a
column timeout or a dropped beat in its readout, an end-of-column overflow,
the hit limit, or a clear. An event that carries the marker holds a subset of
its hits.

Clear
-----

A clear command drops every region held in the block, aborts every column
and raises ``o_mat_clear`` for one cycle, which also drops the marks of a
trigger strobed in the same cycle. Registers keep their values. Every trigger
accepted before the clear still produces exactly one event, in order:

* The event the builder is sending is finished with the marker. If the last
  region it sent has islast clear, the builder first sends the region that
  follows it in the same ccol, which it already holds, with islast set, so
  that the stream stays decodable. Only the regions behind it are dropped.
* Every other trigger in flight at the clear leaves as an empty truncated
  event (its tag, its timestamp when the format has one, and the marker).

A clear whose last symbol is in cycle c raises ``o_mat_clear`` in cycle
c + 1. The triggers accepted before it are those decided in cycle c or
earlier, so a trigger command whose last symbol is in cycle c - 1 has its
strobe in the cycle of ``o_mat_clear``.

Triggers accepted after the clear are read out normally. A clear does not
touch the read-back queue, so every read decoded before it still gets its
read-back block. The columns that a clear drops are not counted in
``COL_TIMEOUTS`` or ``COL_ERRORS``. A clear does not touch the aggregation
path either. The inputs, their FIFOs and owed cuts, and the neighbor blocks
waiting for the deal are kept, and neighbor blocks go on being forwarded and
dealt while the clear's events leave.

Reset
-----

``i_rst_n`` resets all state. Because the reset is synchronous, registered
outputs take their reset values at the first clock edge with ``i_rst_n``
low. From then on, while it is low: no lane is valid, no column request or
trigger strobe is given, every clock branch is enabled, and no input is
acted on. ``o_mat_clear`` is high in every cycle with ``i_rst_n`` low.
After reset the decoder is unlocked, no trigger is in flight, the registers
hold their reset values, lane 0 is active and presents idle blocks from the
first cycle after reset, lanes 1 to 3 are powered down, and the ToT
histogram clears its SRAM by a walk of 256 cycles. A command whose
symbols straddle the end of reset is not decoded, because the decoder needs
sync first.

The block has one clock domain, so this reset is also the reset of the
self-trigger unit and the timestamp counter. The register of the ``i_hit_or``
inputs is held at zero in every cycle with ``i_rst_n`` low, so no pulse of a
reset cycle is acted on. Reset empties the delay ring, so a candidate that
would fall due in a reset cycle or later gives no strobe and no event, and
nothing counts it. After reset the self-trigger unit holds no candidate
and no dead time, its tag counter is 0, and ``SELF_TRIG.ENABLE`` is clear, so
no pulse is acted on until software sets it. The timestamp counter holds 0
during reset and in the first cycle after it, and counts on from there, so
its value k cycles after that first cycle is k modulo 65,536.

Reset also empties the FIFOs and the port registers of the aggregation
inputs. The blocks they held are lost and not counted. Every input is
inactive, owes no cut and is waiting for a marker, and ``AGG_CTRL`` is clear,
so no block on the aggregation ports is taken during reset or after it until
software sets a bit, and each input then waits for the start rule. The deal's
pointer is at input 0 and the count of the own share at 0. The input cannot
see a neighbor's reset, so a neighbor stream that stops at the neighbor's
reset is forwarded up to where it stops, without a stream cut.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - trigger of either kind with 64 in flight and a retirement in the same
       cycle
     - the trigger is refused
   * - clear and the strobe of an earlier trigger in one cycle
     - the trigger's marks are dropped, and it leaves as an empty truncated
       event
   * - status answer and region beat of one column in one cycle
     - both are taken
   * - beats from two columns of a group in one cycle
     - the beat of the column being read is kept, the other dropped and
       counted, and the segment flagged truncated
   * - counter write and increment in one cycle
     - the counter reads zero afterwards
   * - write of a triplicated register (a configuration register, the
       timestamp counter, which is written in every cycle, or a pointer or
       table entry of the trigger manager) and an upset of one of its copies
       in one cycle
     - the write loads all three copies, and ``SEU_CORRECTED`` counts one
   * - register read judged in the cycle in which a block leaves a full
       read-back queue
     - the read may be taken or dropped, and ``READBACK_DROPPED`` counts
       exactly the reads that get no read-back block
   * - write of FORMAT, LANES, EVENTS_PER_STREAM or HIT_LIMIT during a
       stream
     - takes effect at the next stream admitted
   * - write of COL_TIMEOUT, EOC_WATERMARK or SERVICE_PERIOD while a wait
       that uses it is in progress
     - the wait uses the new value, as given under "Timing of register
       access"
   * - read of ``IN_FLIGHT`` near a trigger strobe or a retirement
     - either value, as given under "Triggers and ITAGs"
   * - clear with read-back blocks queued
     - the clear does not touch the read-back queue, as given under "Clear"
   * - lane-count change with blocks queued
     - the queued blocks of the old format leave on their lanes first, then
       markers, then the new deal from lane 0
   * - read-back and data blocks waiting together
     - one read-back block per SERVICE_PERIOD data blocks
   * - clear in the middle of a ccol
     - the ccol is closed with its held region before the marker
   * - clear in the cycle in which the builder hands on the last part of an
       event
     - that part counts as sent before the clear, so the event leaves whole
       and without the marker
   * - ``LINK_TEST`` start while the markers of a format change are still
       to be queued
     - the test starts in the first cycle after the last of them is queued,
       on the lanes that ``LANES`` selects then, and the format in effect is
       the new format, so every marker leaves before the test-start blocks
   * - ``LINK_TEST`` start while the markers of a stopped test are still to
       be queued on lanes of the format in effect
     - the new test starts in the first cycle after the last of them is
       queued
   * - test stop while a test-start block has not been taken
     - a test-start block already queued is sent and followed by the
       marker with no pattern block between them, and one not yet queued is
       not sent, so the lane sends its marker alone
   * - pattern change or ``LINK_WORD`` write while a test-start block has
       not been queued
     - the lane sends one test-start block, for the newest setting
   * - ``INJECT`` and a pattern change in one write
     - the change is made and ``INJECT`` is ignored
   * - ``INJECT`` while the flag is still set
     - one flipped bit for both
   * - ``INJECT`` in the cycle in which the serializer takes a pattern block
     - the flip goes on the next block, which the lane starts to present in
       the following cycle
   * - ``LANES`` write during a test
     - the test lanes stay, and the new count takes effect with the first
       stream after the test
   * - clear, register read or trigger during a test
     - as at any other time, with every block that they produce sent after
       the test
   * - ``HIST_DATA`` read of a row whose newer value is still being counted
     - the read includes exactly the regions that ``HIST_REGIONS`` has
       counted by the end of the cycle in which the read samples
   * - ``HIST_DATA`` read that finds the read-back queue full
     - dropped and counted in ``READBACK_DROPPED``, ``HIST_ADDR`` is not
       stepped and the counting is not disturbed
   * - ``HIST_DATA`` read during a walk
     - returns 0 and steps ``HIST_ADDR``
   * - ``HIST_ADDR`` write and the step of a ``HIST_DATA`` read
     - commands never meet in one cycle. The step is applied at the edge
       that ends the read's sampling cycle, so a later write overwrites the
       stepped value, and a read after a write starts from the written value
   * - ``HIST_FIRST`` write with regions already taken
     - the taken regions are counted in the rows of the window they were
       taken with, and the new window applies from the first cycle in which
       the register holds it
   * - ``ENABLE`` cleared with regions already taken
     - the taken regions are counted, and no region is taken from the first
       cycle in which the register holds 0
   * - ``CLEAR`` with regions already taken
     - they are counted and then erased by the walk, and ``HIST_REGIONS``
       and ``SATURATED`` are cleared when the walk starts
   * - ``CLEAR`` during a walk or while a clear waits for its walk
     - adds nothing
   * - ``HIST_REGIONS`` write and a region counted in one cycle
     - the counter reads zero afterwards, as for any counter
   * - link test or lane-count change during a scan
     - the histogram waits with the readout behind the stopped deal, and
       nothing is lost or counted twice
   * - chip clear during a scan
     - the histogram is not touched, and the regions that finish the events
       in flight are counted
   * - trigger command decided in the cycle in which a self-trigger is
       decided
     - the command is refused and counted, and the self-trigger is decided
       alone. ``TRIG_REFUSED`` counts two if the self-trigger is refused too
   * - trigger commands in flight when ``SELF_TRIG.ENABLE`` is set, or
       self-triggers in flight when it is cleared
     - they are read out as usual and leave in trigger order. Trigger
       commands that come after the write on the port see the new value
   * - pulse on ``i_hit_or`` near a write of ``SELF_TRIG``,
       ``SELF_TRIG_DELAY`` or ``SELF_TRIG_DEAD`` whose last symbol is in
       cycle s
     - a pulse in cycle s + 1 or s + 2 is ignored. An earlier pulse is
       judged with the old setting, and its candidate is dropped unless it
       falls due by cycle s + 2. Pulses from cycle s + 3 on are judged with
       the new setting, as given under "Self-triggered mode"
   * - self-trigger that falls due in cycle s + 2 of a clearing write whose
       last symbol is in cycle s
     - it is decided as usual, the tag counter steps, and the timestamp uses
       the ``SELF_TRIG_DELAY`` value held in cycle s + 2
   * - ``SELF_TRIG_DELAY`` write, with last symbol in cycle s, with
       candidates pending
     - every candidate that would fall due after cycle s + 2 is dropped. It
       gives no strobe and no event, is not counted and does not step the
       tag counter
   * - ``SELF_TRIG_DEAD`` write, with last symbol in cycle s, during a dead
       time
     - the dead time ends, and pulses from cycle s + 3 on are judged with the
       new value
   * - write of ``SELF_TRIG`` that leaves the stored value unchanged
     - it clears the self-trigger unit like any other write of it
   * - pulses of several columns in one cycle, of masked and unmasked groups
     - one candidate if any of them is in an unmasked group, otherwise none
   * - self-trigger decided in a cycle near a chip clear whose last symbol
       is in cycle c
     - decided in cycle c or earlier, it meets the clear exactly as a
       trigger command decided in the same cycle and is accepted before the
       clear. Decided in c, its strobe comes with ``o_mat_clear``, its marks
       are dropped and it leaves as an empty truncated event (its tag, its
       timestamp when the format has one, and the marker). Decided in cycle
       c + 1, the cycle of ``o_mat_clear`` in which no trigger command can be
       decided, or later, it is accepted after the clear, its strobe follows
       ``o_mat_clear`` and it is read out normally
   * - self-trigger while the empty truncated events of a clear still leave
     - decided against the triggers in flight as at any time, and read out
       normally after the clear's events, in trigger order
   * - ``TIMESTAMP`` load, with last symbol in cycle s, near a strobe
     - a trigger decided in cycle s + 1 or earlier (strobe in s + 2 or
       earlier) carries a timestamp from the old count, and one decided in
       s + 2 or later a timestamp from the loaded count. The strobe cycles
       do not change
   * - ``TIMESTAMP`` load of the value V, with last symbol in cycle s, with
       candidates pending
     - they fall due and strobe in their own cycles, because the unit's delay
       does not use the counter. A self-trigger of pulse cycle P decided in
       cycle s + 2 or later carries V + P - (s + 2), its pulse cycle on the
       loaded count
   * - self-trigger during a link test
     - as at any other time. Self-triggers are accepted until 64 are in
       flight and refused and counted after that, and their events leave
       after the test. The time behind the stopped deal counts in their
       pulse-to-lane time
   * - ``FORMAT.TIMESTAMP`` change with a backlog
     - takes effect at the next stream admitted, like any format change.
       Every lane that was active sends a format marker with the new bit 7
       before that stream, and the streams already admitted keep the old
       setting
   * - block on an aggregation input in the first cycle in which
       ``AGG_CTRL`` holds its bit set, or in the cycle before
     - the block of the first cycle is taken and decided under the start
       rule, and the one before is ignored and not counted
   * - ``AGG_CTRL`` bit cleared while the input forwards a stream
     - the stream is forwarded to its end (or to a cut, if the FIFO fills),
       and the next stream start, like every stream start on the port from
       the cycle before the bit is held clear, is ignored and not counted
   * - ``AGG_CTRL`` bit cleared while the input owes a cut
     - the input stays active until the cut is written
   * - ``AGG_CTRL`` bit cleared and set again before the input became
       inactive
     - nothing changes, and the start rule does not apply again
   * - owed cut and a decided block in one cycle
     - the cut is written first, and the block only if the room at the start
       of the cycle holds both
   * - FIFO write and a block dealt from the same FIFO in one cycle
     - the deal does not make room for the write
   * - neighbor blocks of several inputs waiting
     - dealt round robin over the inputs with a block waiting
   * - neighbor block and a block of ours (data or a read-back block due)
       waiting
     - the neighbor block, unless three neighbor blocks have been dealt since
       our last block, in which case ours
   * - our read-back and data blocks waiting with neighbor blocks
     - one read-back block per SERVICE_PERIOD of our own data blocks, and
       the own share as above
   * - format change of ours that keeps chip ID enabled, with neighbor
       blocks waiting
     - they are dealt in the new deal after the markers, and the inputs
       keep forwarding into their FIFOs
   * - format change of ours that turns chip ID off, with neighbor blocks
       waiting or cuts owed
     - they are dealt in the old format before the markers, and no
       neighbor block decided from the start of the drain is forwarded
   * - format change of ours that turns chip ID on
     - neighbor blocks are forwarded from the first cycle of the new deal,
       after its markers
   * - neighbor block decided near the cycle in which the deal closes or
       opens
     - forwarded or dropped, either way by the rules of "Aggregation input"
   * - link test or lane-count change of ours with neighbor blocks waiting
     - they wait behind the stopped deal and go out after the markers.
       Blocks that find a FIFO full are dropped and their streams cut
   * - neighbor link test while the input waits for the start rule
     - the test-start and pattern blocks are dropped and not counted, and
       the marker that ends the test meets the rule
   * - neighbor stream start carrying our chip ID
     - dropped with its stream, counted in ``AGG_DROPPED`` and
       ``AGG_ERRORS``
   * - clear with neighbor blocks waiting
     - the clear does not touch them, as given under "Clear"
