Timing budgets
==============

The block is laid out unit by unit, so each unit is timed alone against
``syn/constraint.sdc`` and the paths between units are covered by port
budgets. The layout flow reads the SDC with ``DESIGN_NAME`` set to the unit
(``sby_event_builder`` and so on), and ``syn/unit_timing.tcl`` and the
repair in ``make unit-timing`` read the same file with the same name, so the
unit timing and the layout see the same budgets.

Port budgets
------------

A budget is the part of the 12.5 ns period that a unit's own logic may use on
a port. An input budget ``B`` is written as an input delay of ``12.5 - B`` and
an output budget as an output delay of ``12.5 - B``. Every port starts at the
plain budget of 9.5 ns (3.0 ns of input or output delay), which is safe
wherever one side of a connection is a flop:

- A registered output is at its flop's clock-to-output time, 0.27 to 0.43 ns
  at the slow corner in ``make unit-timing``, so the receiver's 9.5 ns leaves
  more than 2.5 ns for the wire.
- A registered input needs only the wire and the setup time after the
  driver's budget.

A connection that passes through logic in both units gets its own pair of
budgets, and the pair must leave the wire margin:

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - rule
     - value
   * - driver budget plus receiver budget, at most
     - 11.5 ns
   * - wire margin (wire between the units, skew between gated branches)
     - 1.0 ns
   * - further allowance for the OR gate of a shared branch in ``sby_top``
     - 0.5 ns

Minimum delays
--------------

Every output holds its data for a set time after the edge at its unit's clock
port, written in the SDC as a negative minimum output delay, and every input
assumes its data changes no earlier than its minimum input delay. The
receiving unit's clock port may be late on the driver's by the skew
allowance, so on every connection between two units the driver's hold time
must be at least the receiver's input minimum plus the skew allowance.

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 16

   * - connection
     - driver hold
     - receiver minimum
     - skew allowance
   * - default
     - 0.3 ns
     - 0.2 ns
     - 0.1 ns
   * - EoC view to event builder (``o_ent_valid``, ``o_ent``, ``o_empty`` to
       ``i_ent_valid``, ``i_ent``, ``i_eoc_empty``)
     - 0.9 ns
     - 0.8 ns
     - 0.1 ns
   * - event builder's pop to EoC buffer (``o_pop`` to ``i_pop``)
     - 0.7 ns
     - 0.6 ns
     - 0.1 ns
   * - payload fields of the EoC view (``o_ent`` to ``i_ent``, gcol, qrow,
       hit map and ToT)
     - 1.2 ns
     - 1.1 ns
     - 0.1 ns

With the view holding 0.9 ns, the event builder's view inputs (about 400
bits per group) can assume 0.8 ns and need no hold buffers. The pair was
0.6 and 0.5 ns until the builder's layout of ``bd61a2d``, where the hold
repair put three delay cells (2.2 ns at the slow corner) on the select's
segment-end register, whose short paths from the view valids kept -0.07 ns
of raw hold at the fast corner without them, and that register then missed
setup by 0.26 ns. The view's ordering fields leave flops, so their hold is
the EoC buffer's clock latency and clock-to-output time. The builder's pop
follows the view through the select, so it holds 0.7 ns, and the EoC
buffer's pop input assumes 0.6 ns. In the EoC buffer's layout at the default
pair, the hold repair could not add delay behind the pop input without
breaking the setup of the same path (then 1.4 ns), and left the ring's count
at -0.11 ns of hold.

The view's ordering fields, valids and empty flag now leave flops (`Connections
through logic on both sides`_), so they no longer hold their data through the
view mux, and only the payload fields still do. The view's hold was not
lowered all the same. The builder's pop is the reason: in a standalone OpenSTA
read of the builder's ``make unit-timing`` netlist with the fast-corner
Liberty and an ideal clock (a read that no make target repeats), its
shortest path from the view inputs to ``o_pop`` kept +0.014 ns over the
pop's former 0.6 ns hold with the view changing at 0.5 ns. The select
before the late base choice kept +0.004 ns there, and -0.196 ns with the view at
0.3 ns. A lower view minimum would therefore put hold delay on the
select's path to the pop, which sets the builder's setup slack. The hold
delay that the EoC buffer's layout may add behind its registered view bits is
counted in their 2.4 ns.

The flow's hold repair aims 0.2 ns above every check (``HOLD_SLACK_MARGIN``
in ``syn/config.mk``), so the margin is counted once on each side of a
connection. At 0.45 ns the column sequencer's repair reached the flow's
buffer cap (20 % of the instances) from a worst hold slack of +0.10 ns, so
the units keep 0.2 ns.

The SRAM macros' data pins lose more hold slack than that between the last
repair, on global-route parasitics, and the final parasitics (0.27 ns on a
data pin in the ToT histogram's layout). The EoC buffer's repair used to
aim 0.45 ns above every check for this. That margin also applied to the path
from ``i_pop`` to the entry ring's flops, whose clock arrives 0.75 to
0.94 ns after the unit's clock port while ``i_pop`` could then change at
0.5 ns, so the repair put two or three delay cells (0.6 to 0.75 ns each at
the slow corner) on the pop's 2.1 ns of that time and the path missed setup
by 0.27 ns. The SDC
("SRAM HOLD") now gives the EoC buffer's macro clock pins a hold uncertainty
of 0.25 ns, so the repair still aims 0.45 ns above the macros' hold checks
and 0.2 ns above every other check, the pop's among them. At that point we
kept the pop's minimum and the view's hold, because a later minimum on
``i_pop`` needed a longer hold on the builder's ``o_pop``, which followed the
view through the select with only +0.014 ns over its hold at the fast
corner, and so would have put hold delay on the builder's select. The
layout reports that showed the two delay cells were not kept, so the choice
rests on the figures recorded with them. The ToT histogram keeps its
whole-unit margin of 0.4 ns, with which its layout passed.

The EoC buffer's layouts still lost hold on SRAM data pins (-0.034 ns slow,
-0.136 ns fast) while its antennas were repaired after detailed routing,
where the diodes and the reroute come after the last hold repair. That
order had been forced by GRT-0183 (a heap underflow in the global router's
3D maze routing), which stopped its antenna repair in one layout. The EoC
buffer now repairs its antennas in global routing again, and the flow's own
hold repair runs once more after them (``syn/pnr_grt_hold.tcl``, set in
``syn/pnr_config.mk``), so the last hold repair follows the last antenna
repair. In its last layouts the global router's antenna repair ran without
the error and left no violation, but the detailed router still found some
on the real wires, so diodes again came after the last hold repair and the
view missed its fast-corner hold (known issues in the README).

``syn/unit_timing.tcl`` writes each port's minimum next to its budget, and
``syn/port_budgets.py`` checks the rule on every connection between two units
in ``rtl/sby_top.sv``, with or without logic on either side. A clock request
that passes the OR of a shared branch is checked from the unit that drives
it. ``make unit-timing`` fails when a connection breaks the rule. For the
current RTL it checks 154 connections, 150 of them at the default pair, the
three view connections at 0.9 and 0.8 ns and the pop at 0.7 and 0.6 ns, and
every one holds. The check reads each bus once, so the payload pair of the
view is set by bit in the SDC alone.

The ports of ``sby_top`` lie outside that check. The block's own inputs
(column buses, command port, serializer ready) assume the 0.2 ns minimum, so
the blocks that drive them must hold their data at least 0.3 ns (0.2 ns plus
the skew allowance) after the edge at our clock port. Our outputs hold their
data 0.3 ns after that edge.

Connections through logic on both sides
----------------------------------------

``syn/unit_timing.tcl`` sorts every port of every synthesized unit into
registered and combinational, on the netlist before sizing. An output is
registered when only buffers lie between its flop and the port, and an input
is registered when it reaches only flops. ``syn/port_budgets.py`` then walks the instance connections of
``rtl/sby_top.sv`` and lists every connection that is combinational in both
units, with the budgets the SDC gives its two ports. ``make unit-timing`` runs
both and fails when a pair leaves less than the margin. For the current RTL it
lists 67 connections. Those of the ToT histogram are given in `Connections of
the ToT histogram`_, and the others are grouped below by budget.

.. list-table::
   :header-rows: 1
   :widths: 34 38 10 10

   * - driver output
     - receiver input
     - out (ns)
     - in (ns)
   * - ``trigger_mgr.o_alloc_ptr``
     - ``col_seq.i_alloc_ptr``, ``eoc_buffer.i_alloc_ptr``, ``event_builder.i_alloc_ptr``
     - 2.8
     - 8.7
   * - ``trigger_mgr.o_retire_ptr``
     - ``col_seq.i_head_ptr``, ``event_builder.i_retire_ptr``
     - 2.8
     - 8.7
   * - ``trigger_mgr.o_in_flight``
     - ``regs.i_in_flight``
     - 3.5
     - 8.0
   * - ``trigger_mgr.o_accepted``
     - ``status_capture.i_trig_accepted``
     - 7.0
     - 4.5
   * - ``trigger_mgr.o_tag_rd_tag``
     - ``event_builder.i_tag_rd_tag``
     - 6.9
     - 4.6
   * - ``event_builder.o_retire_cnt``
     - ``trigger_mgr.i_retire_cnt``
     - 5.5
     - 6.0
   * - ``event_builder.o_hit_limit_trunc``
     - ``status_capture.i_hit_limit_trunc``
     - 7.0
     - 4.5
   * - ``event_builder.o_beat``
     - ``skid_buffer.i_data`` (encoder input)
     - 4.0
     - 7.5
   * - ``event_builder.o_valid``, through the fork in ``sby_top``
     - ``skid_buffer.i_valid`` (encoder input)
     - 4.0
     - 7.0
   * - ``event_builder.o_valid``, through the fork and the OR of the
       histogram's branch in ``sby_top``
     - ``power_ctrl.i_req``
     - 4.0
     - 1.0
   * - ``event_builder.o_pop``
     - ``eoc_buffer.i_pop``
     - 9.3
     - 2.2
   * - ``eoc_buffer.o_ent`` (ordering fields)
     - ``event_builder.i_ent``
     - 2.4
     - 9.1
   * - ``eoc_buffer.o_ent`` (payload fields)
     - ``event_builder.i_ent``
     - 7.5
     - 4.0
   * - ``cmd_decoder.o_reg_addr``, ``o_locked``
     - ``regs.i_addr``, ``i_cmd_locked``
     - 3.0
     - 8.5
   * - ``regs.o_cfg``
     - ``col_seq.i_cfg_timeout``, ``i_cfg_watermark``, ``event_builder.i_cfg``,
       ``lane_distributor.i_service_period``, ``power_ctrl.i_gate_en``
     - 2.0
     - 9.5
   * - ``skid_buffer.o_ready``
     - ``i_ready`` of the event builder (through the fork in ``sby_top``),
       ToT packer, stream assembler and block splitter
     - 2.0
     - 9.0
   * - ``regs.o_hist_enable``, through the fork in ``sby_top``
     - ``event_builder.i_ready``, ``skid_buffer.i_valid``
     - 2.0
     - 9.0, 7.0
   * - ``regs.o_hist_enable``, through the fork and the OR of the
       histogram's branch
     - ``power_ctrl.i_req``
     - 2.0
     - 1.0
   * - ``tot_packer.o_ready``
     - ``hitmap_encoder.i_ready``
     - 5.0
     - 6.5
   * - ``o_ready`` of the hit-map encoder, stream assembler, block splitter
       and lane distributor
     - ``skid_buffer.i_ready``
     - 9.5
     - 2.0
   * - ``lane_distributor.o_fr_valid``, ``o_fr_data``, ``o_fr_ctrl``
     - ``lane_framer.i_valid``, ``i_data``, ``i_ctrl``
     - 8.5
     - 3.0
   * - ``lane_distributor.o_fr_inject``
     - ``lane_framer.i_inject``
     - 8.5
     - 3.0
   * - ``lane_framer.o_ready``
     - ``lane_distributor.i_fr_ready``
     - 4.5
     - 7.0
   * - ``lane_framer.o_empty``
     - ``lane_distributor.i_fr_empty``
     - 3.0
     - 8.5
   * - ``lane_distributor.o_lane_pd``
     - ``lane_framer.i_pd``
     - 4.0
     - 7.5
   * - ``lane_distributor.o_rb_full``
     - ``regs.i_rb_full``
     - 3.0
     - 8.5
   * - ``agg_input.o_valid``, ``o_data``, ``o_ctrl``
     - ``lane_distributor.i_agg_valid``, ``i_agg_data``, ``i_agg_ctrl``
     - 3.0
     - 8.5
   * - ``lane_distributor.o_agg_pop``
     - ``agg_input.i_pop``
     - 8.5
     - 3.0
   * - ``agg_input.o_forwarded``, ``o_dropped``, ``o_error``
     - ``status_capture.i_agg_forwarded``, ``i_agg_dropped``,
       ``i_agg_errors``
     - 7.0
     - 4.5
   * - ``o_clk_req`` of the trigger manager, column sequencer, EoC buffer,
       event builder and lane framer, and ``o_port_clk_req`` and
       ``o_fifo_clk_req`` of the aggregation input
     - ``power_ctrl.i_req``
     - 10.5
     - 1.0
   * - ``regs.o_clk_req``
     - ``power_ctrl.i_req``
     - 6.0
     - 1.0
   * - ``regs.o_hist_clk_req``, through the OR of the histogram's branch
     - ``power_ctrl.i_req``
     - 10.0
     - 1.0
   * - ``o_clk_req`` of the hit-map encoder, ToT packer, skid buffer, stream
       assembler, block splitter and lane distributor, through an OR in
       ``sby_top``
     - ``power_ctrl.i_req``
     - 10.0
     - 1.0

Most drivers in the list are a voter or one gate behind a flop. The voted
outputs of the triplicated registers get 2.0 ns and their receivers keep the
plain 9.5 ns. The trigger manager's pointers are the exception. Its table
with the timestamps gives its own layout a core side near 1,500 um and a
clock latency near 1.5 ns at the pointer flops, and after the global-route
repair the voted pointers still missed 2.0 ns by 0.49 ns. They get 2.8 ns
and their receivers 8.7 ns. Before sizing, the builder keeps +0.96 ns from
``i_alloc_ptr`` to its pop with that budget, the column sequencers +3.94 ns
and the EoC buffers +8.2 ns. The same layout missed by 0.25 ns on the
table's read path from ``i_tag_rd_itag`` to ``o_tag_rd_ts``, whose nets
cross the core twice, while the builder registers the read data after less
than 1 ns of its 5.0 ns (+4.34 ns before sizing). In the builder's own
layout, though, the hold repair put seven delay cells (4.3 ns) on them for
their 0.2 ns input minimum, which left +0.76 ns. The read data therefore get
6.9 ns in the trigger manager and 4.6 ns in the builder. Every other driver through logic gets 3.0 ns at least, because
after clock tree synthesis a unit's own clock latency (0.24 to 0.80 ns at the
slow corner in the unit layouts) counts against its outputs and for its
inputs. The status events are registered in ``sby_status_capture`` before the
register file counts them, and within the cycle only the capture's OR of all
events, which ends in its ``o_any`` flop, sees them. The accepted trigger and
the hit-limit truncation leave their units through logic with 7.0 ns, so the
capture's two inputs get 4.5 ns, and every other event input is registered at
both ends. Without a register the counter adders needed 5.3 to 5.5 ns on these
inputs, while the SEU count took 6.2 ns in the trigger manager, so the pair
did not fit in 11.5 ns. The SEU count now leaves the trigger manager from a
flop, and so do the column sequencer's timeout and error counts and the EoC
buffer's free-slot count, so their connections keep the plain budgets. The
last two had passed unit timing through logic, but in the EoC buffer's layout
the free count missed its 4.0 ns output budget by 1.57 ns (clock latency and a
long output wire), and the column counts had only 0.07 ns to spare before
layout.

Units with a path from an input straight to an output (the skid-buffer
ready chain, the pop from the EoC buffers through the event builder, every
clock request) are constrained on that path to the sum of the two budgets
less the period, so a chain of such units still fits in one period. For the
pop, the EoC buffer's view leaves flops and has 2.4 ns, the event builder's
path from ``i_ent_valid`` and ``i_ent`` to ``o_pop`` has
9.1 + 9.3 - 12.5 = 5.9 ns for the head compare, the select and the pop count,
and the buffer's pop input has 2.2 ns for the five-way selects that pick the
next state of the ring's head, count and view flops and of the empty flag.
That leaves 2.0 ns for the two wires. The builder registers the trigger
manager's allocation pointer before any use, so nothing but the view and the
builder's own flops reaches the pop or the select's beat register. In the
builder's layout of ``0a17bf3`` the pointer's path to the pop passed a
0.66 ns hold delay cell, because the pop held 0.6 ns while the pointer may
change 0.2 ns after the edge, and it missed setup by 0.454 ns. The register
costs seven flops and one cycle from a trigger's acceptance to the builder's
first look at its event. The pop's 9.4 ns became 9.3 ns and the EoC buffer's
pop input, which had missed by 0.118 ns at 2.1 ns, got the 0.1 ns. The EoC
buffer's ``o_ent_valid`` and ``o_empty`` leave flops as well, so they are
registered connections and drop out of the list above, but they keep the
2.4 ns of the view and the builder's ``i_ent_valid`` and ``i_eoc_empty`` the
9.1 ns of its view inputs, since they reach the pop like the ordering fields.

The view and the pop input started at 3.0 and 2.0 ns, with the entry ring's
12:1 view mux between the head flops and the view. In the EoC buffer's first
layout with its entry ring, the clock reached the ring's flops 1.06 ns after
the unit's clock port at the slow corner, because the SRAM macro sets a core
side near 1,100 um. That latency counts against the view and for the pop
input, so the view missed by 0.40 ns after clock tree synthesis while the pop
input had about 1.0 ns to spare, and 0.6 ns moved from the pop input to the
view. At 3.6, 5.5 and 1.4 ns (view, builder, pop input) neither side kept
margin: after sizing in ``make unit-timing`` the builder had +0.001 ns on its
view-to-pop path and the EoC buffer +0.018 ns on its pop input, and the EoC
buffer's layout kept +0.02 ns on the view's ordering fields.

The view's ordering fields, valids and empty flag now leave flops, whose next
state the late pop picks (Sibuyan-ROC microarchitecture, "Front end"), so the
view mux is out of the loop. After sizing in ``make unit-timing`` the view mux
took 1.54 ns of the ordering fields' 3.6 ns, while a registered view bit
takes 0.27 ns. Of the 1.2 ns the view gave up, 0.5 ns went to the builder and
0.7 ns to the pop input, which now also loads the view flops and the empty
flag. The view keeps 2.4 ns rather than the 2.0 ns of a voted output,
because in the EoC buffer's layout its clock latency (1.06 ns), its output
wire and the hold delay for its 0.9 ns hold (`Minimum delays`_) come on top of
the flop. ``make unit-timing`` has no clock latency, so it sees the pop
input's 2.2 ns without the credit of that latency.

Only the ordering fields of an entry (ITAGL, flag-only and segment end) reach
the pop. The payload fields (gcol, qrow, hit map and ToT) still pass the view
mux of the head flops and go to the builder's beat registers, so they get
their own pair, 7.5 ns in the EoC buffer and 4.0 ns in the builder. The pair
was 5.0 and 6.5 ns until an earlier EoC buffer layout, where the payload
needed 5.03 ns of its 5.0 ns after the hold delay of the view's 0.6 ns hold
(a standalone OpenSTA read of the final parasitics, which no make target
repeats), while in
``make unit-timing`` the builder's payload paths used 2.1 ns of their
6.5 ns. It was then 5.5 and 6.0 ns. The payload passes the 12:1 mux of the
head flops, so it holds much longer than the ordering fields. At the common
0.5 ns minimum the builder's hold repair put two delay cells (1.25 ns) in
front of the select's beat register, on the pins that the long path from
the view ITAGLs also ends on, and that path missed setup by 0.318 ns. The
payload holds 1.2 ns in the EoC buffer and the builder assumes 1.1 ns
(`Minimum delays`_), so the hold delay is placed behind the EoC buffer's
mux instead. After the EoC buffer's global route that delay took the payload
to 6.6 ns at the slow corner, so the pair became 7.0 and 4.5 ns. In the EoC
buffer's layout the hold repair then stopped short of the payload's 1.4 ns
hold of that time where the delay would break setup, and left the payload
holding 1.20 ns at the fast corner, so the pair moved to 7.5 and 4.0 ns and
the hold to 1.2 ns. The SDC picks the payload bits of
``o_ent`` and ``i_ent`` by their offset in the 100-bit ``sby_entry_t``, so a
change of that struct's field order must be carried into the SDC. The port
budget check of ``make unit-timing`` counts each bus once, at the budget of
its ordering fields.

The retire count leaves the event builder from the output handshake, so its
path from ``i_ready`` gets the sum of the two budgets less the period. With
4.5 ns on ``o_retire_cnt`` that left 1.0 ns for a buffer, three gates and the
output buffer, and the builder's layout showed +0.02 ns there after clock tree
synthesis. The budget moved to 5.5 ns on the builder's side and 6.0 ns on the
trigger manager's, whose routed layout had 2.48 ns of slack on every path
from ``i_retire_cnt``.

The registers' clock request is an OR of flops and of the voters' disagree
flags, since the status events reach it through the capture's ``o_any`` flop
(Sibuyan-ROC microarchitecture, "ToT histogram"). Its inputs from other units
(the decoder's read and write, ``o_any`` and the histogram's strobes) leave
flops and arrive at the plain 3.0 ns, so ``o_clk_req`` gets 6.0 ns instead of
10.5 ns, which leaves 3.0 ns for the OR behind those inputs. It had 5.0 ns
until the write flop and the disagree flags of the self-triggered mode's
registers made the OR six gates deep, and the registers' first layout on the
mode's RTL in ``make pnr`` then missed slow-corner setup on the path from
``i_status_any``. The per-unit results below come from a run with 6.0 ns,
and the registers' second layout passes with +0.124 ns. Before the mode, ``make unit-timing``
showed the request leaving the unit 3.94 ns after the edge before sizing and
3.73 ns after, from ``i_wr`` through two fanout buffers and the OR, and
0.86 ns after the edge from the unit's own flops. With the events in the OR
it left at 9.72 ns of its 10.5 ns, and the layout missed by 0.04 ns on the
path from ``i_hit_limit_trunc``.

``make unit-timing`` merges the three copies of each triplicated register of
``sby_regs`` (302 flops in its netlist against 504 in the flop table), so the
disagree flags are constant there and their path to ``o_clk_req`` is not
timed. A separate synthesis of the same RTL with each ``sby_tmr_copy`` kept,
timed with the same SDC before sizing (a run that no make target repeats),
gives 2.12 ns from a copy's flop through the compare and the OR, 4.22 ns
from ``i_wr``, and +0.778 ns of worst slack for the unit, on ``o_clk_req``.

Connections of the ToT histogram
--------------------------------

The builder's output handshake is forked in ``sby_top`` by an AND on each
side (Sibuyan-ROC microarchitecture, "ToT histogram"), and the voted
``HIST_CTRL.ENABLE`` selects the fork. The AND takes the glue allowance, so
the pairs through it must fit in 11.0 ns. The builder's budgets do not
change (``o_valid`` 4.0 ns, ``i_ready`` 9.0 ns), so the encoder skid
buffer's ``o_ready`` went from 2.5 to 2.0 ns and its ``i_valid`` from 7.5 to
7.0 ns. Every instance of the skid buffer gets these budgets. Its ``o_ready``
is one inverter behind a flop, and its ``i_valid`` reaches only the entry
selects and the clock request. The beat itself does not pass the fork, so
``i_data`` keeps 7.5 ns.

A ``HIST_DATA`` read drives the histogram's ``i_rd`` in its sampling cycle
through the address decode and the queue's fullness, both of which arrive
with 8.5 ns. ``o_hist_rd`` gets 6.5 ns, which leaves 2.5 ns for that AND
(1.72 ns used before sizing, from ``i_addr``). The histogram's branch is
requested by the decode without the fullness (``o_hist_clk_req``, 10.0 ns
through the OR of the branch). The voted ``ENABLE``, ``HIST_FIRST`` and
``HIST_ADDR`` leave at the 2.0 ns of the other voted outputs, and the
counter read out returns to a mux in front of the read-back block register,
which gets 3.0 ns.

The histogram's own budgets are set in its block of the SDC. For the pairs
above to keep the margin, its side must stay within these figures:

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - histogram port
     - other side
     - other side (ns)
     - histogram, at most (ns)
   * - ``o_ready``, through the fork
     - ``event_builder.i_ready``, ``skid_buffer.i_valid``
     - 9.0, 7.0
     - 2.0
   * - ``i_valid``, through the fork
     - ``event_builder.o_valid``, ``skid_buffer.o_ready``,
       ``regs.o_hist_enable``
     - 4.0, 2.0, 2.0
     - 7.0
   * - ``i_beat``
     - ``event_builder.o_beat``
     - 4.0
     - 7.5
   * - ``i_rd``
     - ``regs.o_hist_rd``
     - 6.5
     - 5.0
   * - ``o_rd_data``
     - ``regs.i_hist_rd_data``
     - 3.0
     - 8.5
   * - ``o_clk_req``, through the OR of the branch
     - ``power_ctrl.i_req``
     - 1.0
     - 10.0

``o_count``, ``o_saturated``, ``o_walk_start`` and ``o_busy`` leave flops
and reach the registers at the plain 9.5 ns.

Connections of the self-triggered mode
--------------------------------------

The event timestamp is the voted count plus one, less the voted
``SELF_TRIG_DELAY``, so it leaves ``sby_timestamp`` through the counter's
voter and an adder. The trigger manager only spreads it to the write data of
its 64 table entries, three copies each. The adder side gets 7.0 ns and the
trigger manager 4.5 ns. The delay reaches the adder from the registers'
voter at the plain 9.5 ns, which leaves 4.0 ns for the path from ``i_delay``
to ``o_event_ts``. The timestamps read from the table go to the builder
through the same read ports as the tags, so they take the tags' pair.

The counter's disagree flag is a compare of its three copies. It is captured
in ``sby_status_capture`` like the other status events, so the registers
count it from a flop and their clock request still leaves flops. The
self-trigger unit's trigger and tag leave its due flop and tag counter, and
``o_st_written`` leaves a flop in the registers, so these connections keep the
plain budgets. The unit's clock request is the OR of the voted ``ENABLE``,
``o_st_written`` and the due flop, and goes to the power controller without
an OR in ``sby_top``.

.. list-table::
   :header-rows: 1
   :widths: 34 38 10 10

   * - driver output
     - receiver input
     - out (ns)
     - in (ns)
   * - ``timestamp.o_event_ts``
     - ``trigger_mgr.i_ts``
     - 7.0
     - 4.5
   * - ``trigger_mgr.o_tag_rd_ts``
     - ``event_builder.i_tag_rd_ts``
     - 6.9
     - 4.6
   * - ``regs.o_st_cfg``
     - ``self_trigger.i_cfg``, ``trigger_mgr.i_st_enable``,
       ``timestamp.i_delay``
     - 2.0
     - 9.5
   * - ``timestamp.o_count``
     - ``regs.i_timestamp``
     - 2.0
     - 9.5
   * - ``timestamp.o_disagree``
     - ``status_capture.i_ts_disagree``
     - 3.0
     - 8.5
   * - ``cmd_decoder.o_reg_addr``
     - ``timestamp.i_addr``
     - 3.0
     - 8.5
   * - ``self_trigger.o_clk_req``
     - ``power_ctrl.i_req``
     - 10.5
     - 1.0

These budgets were set by the rules of `Port budgets`_. In ``make
unit-timing`` both units meet their budgets (`Per-unit results`_), and every
connection above fits its pair of budgets.

How unit results compose
------------------------

Consider a path from a flop in unit A, through logic in A, the wire, logic in
B, and into a flop in B. Unit timing of A proves that A's part fits its
output budget, and unit timing of B proves that B's part fits its input
budget. The two budgets leave the wire margin, so the whole path fits the
period when the wire and the clock skew between the two branches stay below
1.0 ns. A path through a third unit C with an input-to-output path adds C's
constraint, the sum of its two budgets less the period, and one more wire, so
the margin is kept once per wire. In short, the block meets 12.5 ns at the
slow corner when every unit shows positive slack in ``make unit-timing`` and
every wire between two units, with the skew of its two clock branches, stays
within 1.0 ns after layout. The part of that margin left for the skew is
given in `Clock skew between units`_.

Per-unit results
----------------

Worst setup slack of each unit at 12.5 ns, slow corner (1.08 V, 125 C), from
``make unit-timing``. Each unit is synthesized alone with Yosys and ABC, then
buffered and sized by OpenROAD with ``syn/repair_timing.tcl`` against its own
budgets, the same repair that ``make synth`` runs on the whole block. The
timing is before placement, with zero wire length and an ideal clock, and the
SRAM macro of the EoC buffer is timed with its own slow-corner Liberty. All rows
come from one run of ``make unit-timing`` over the whole unit list on the
current RTL. The ABC column is the slack of the netlist before sizing,
with the reset input cut because it is still one unbuffered net. After
sizing the reset is buffered and timed like any other input.

.. list-table::
   :header-rows: 1
   :widths: 24 11 11 38 11

   * - unit
     - sized (ns)
     - ABC (ns)
     - limiting path after sizing
     - instances added
   * - ``sby_eoc_buffer``
     - +0.061
     - +0.134
     - ``i_pop`` to a flop
     - 2,781
   * - ``sby_lane_distributor``
     - +0.521
     - +1.375
     - ``i_rst_n`` to ``o_lane_pd``
     - 212
   * - ``sby_power_ctrl``
     - +0.576
     - +0.574
     - ``i_req`` to the enable of a clock gate
     - 8
   * - ``sby_lane_framer``
     - +0.732
     - +0.565
     - ``i_valid`` to ``o_clk_req``
     - 231
   * - ``sby_event_builder``
     - +0.980
     - +0.751
     - ``i_ent`` to ``o_pop``
     - 2,027
   * - ``sby_timestamp``
     - +1.155
     - +1.081
     - ``i_delay`` to ``o_event_ts``
     - 9
   * - ``sby_skid_buffer``
     - +1.161
     - +1.161
     - ``i_ready`` to a flop
     - 1
   * - ``sby_regs``
     - +1.285
     - +0.803
     - ``i_addr`` to ``o_hist_rd``
     - 343
   * - ``sby_trigger_mgr``
     - +1.287
     - +1.220
     - a flop to ``o_in_flight``
     - 2,168
   * - ``sby_tot_packer``
     - +1.301
     - +1.277
     - ``i_ready`` to ``o_ready``
     - 513
   * - ``sby_agg_input``
     - +1.308
     - +1.401
     - a flop to ``o_data``
     - 352
   * - ``sby_tot_hist``
     - +1.713
     - +1.713
     - a flop to ``o_ready``
     - 741
   * - ``sby_cmd_decoder``
     - +2.057
     - +2.065
     - a flop to ``o_reg_addr``
     - 16
   * - ``sby_col_seq``
     - +3.099
     - +2.879
     - ``i_cfg_timeout`` to ``o_abort``
     - 247
   * - ``sby_hitmap_encoder``
     - +3.291
     - +3.277
     - ``i_ready`` to ``o_ready``
     - 447
   * - ``sby_status_capture``
     - +3.520
     - +3.520
     - ``i_hit_limit_trunc`` to a flop
     - 9
   * - ``sby_stream_assembler``
     - +3.979
     - +3.283
     - ``i_ready`` to ``o_ready``
     - 4,002
   * - ``sby_self_trigger``
     - +5.745
     - +5.808
     - ``i_cfg`` to a flop
     - 808
   * - ``sby_block_splitter``
     - +5.819
     - +5.689
     - ``i_ready`` to ``o_ready``
     - 33

All 19 units meet 12.5 ns after sizing, and every connection in the list
above leaves the margin. The EoC buffer's pop input (2.2 ns,
`Connections through logic on both sides`_) keeps +0.061 ns after sizing,
+0.134 ns before, on its path to the ring's registered view flops. With the
empty flag that leaves out the open row ABC maps the pop's selects deeper,
although the buffer has fewer cells before sizing. The two sides of the
view and pop loop were first measured by ``./syn/unit_timing.sh
sby_eoc_buffer sby_event_builder`` on the registered view.
The repair only buffers the pop's fanout to the selects of the head, count,
view and empty flops, and resizes nothing. The registered view keeps +2.13 ns
of its 2.4 ns (0.27 ns from the clock), and the payload fields +3.57 ns of
their 5.5 ns of that run. In the buffer's layout the unit's clock latency
adds about 1 ns to the pop input's time and takes about as much from the
view's. The smallest slacks sit on ports with tight budgets rather than on
paths inside a unit.

The event builder's path from the view to the pop has 6.0 ns. On the
release candidate it showed +1.120 ns before sizing and +1.263 ns after,
where the repair only buffers for fanout. With the timestamp field of the
self-triggered mode in the event-start items it shows +1.025 ns and
+1.056 ns. The select used to run the next event's walk after the head
walk, from the head walk's total, so the pop waited for two walks in series
(23 cells of the weakest drive, -0.251 ns before sizing and +0.236 ns after).
The next walk now picks for each start it can have, beside the head walk, and
the head walk's total and completion choose one of the three picks
(Sibuyan-ROC microarchitecture, "Back end"). Its worst path is the compare
of a view's first ITAGL, the head walk's prefix over the groups, the choice
and the pop count. The builder's own layout adds the wires and clock tree on
top of this, and its last layout at eight groups took 0.43 ns more than unit
timing showed on the old select. The new select has 0.8 ns or more of spare
for that reason. A registered pop was not needed, so its cost (a longer view
in every EoC buffer) was not worked out.

The new select was checked against the one it replaces by
``bash dv/formal/event_builder/select_equiv.sh 4b704dc``, which reads the
old select, walk and package from that commit. Yosys matches the 18 state
registers of the two by name and proves every port and next state equal
(``equiv_make``, ``equiv_simple`` and ``equiv_induct``), with the EoC view's
rules assumed on the inputs (the valids are a prefix, and a flag-only entry
ends its segment), because only under them are a walk's region flags a unary
count. It passed at two groups in 14 s and at eight groups in 335 s. The
beats, pops and stream rule are therefore unchanged, and the unit test, the
top-level tests and the select's proofs (``order``, ``order_clear``,
``once``, ``progress``) pass without a change.

The candidate's layout at eight groups missed setup by 0.163 ns on three
inputs of the select's beat register. The path ran from a view ITAGL through
the head walk and the choice of the next walk's start, then through a 2-bit
add of that start to the slot position, the slot compare and the payload
AND-OR, and ended on a 0.67 ns hold delay cell that the repair put there for
the payload's short path from the view. The select now compares the slot
position for each of the three starts beside the next walk, and the choice
only gates those compares. The same script against the commit before that
change (``select_equiv.sh`` with the parent commit as gold) passed at two
groups in 11 s and at eight groups in 354 s. ``make unit-timing`` then shows
the view to the pop at +0.658 ns before sizing and +1.215 ns after, since the
choice now drives 384 more gates and leaves more of the buffering to the
repair.

The lane distributor's worst path after sizing starts at the reset, which
forces the lanes' power-down within the cycle. That path has 9.5 + 4.0 -
12.5 = 1.0 ns, from the plain budget of ``i_rst_n`` and the 4.0 ns of
``o_lane_pd``. Its data paths had +1.447 ns before sizing (``i_fr_ready`` to
``o_fr_valid``), 0.15 ns less than before the read-back queue took the
12 bits of ``hist_sel``. Every other unit keeps at least +3.25 ns on its reset paths
(the trigger manager).

In the units without a failing path the repair only buffers for slew,
capacitance and fanout, which moves their slack by -0.05 to +0.36 ns. Every
instance the repair added to the ABC netlist is such a buffer.
A full run took 5.2 minutes, 2.6 of them for the event builder, and the
repair itself took at most 24 seconds per unit.

Clock skew between units
------------------------

Each unit is timed with its own clock port as the time reference, and its
layout with propagated clocks, so the unit's own insertion delay is already
inside its budgets. An output launches late by it and an input captures late
by it. The budgets therefore assume a top-level clock tree that is balanced
at the unit clock ports, not at the flops, and they leave the following room
for the skew between two unit clock ports:

.. list-table::
   :header-rows: 1
   :widths: 44 18 18

   * - connection
     - margin
     - of which skew
   * - data, through logic on both sides
     - 1.0 ns
     - 0.1 ns
   * - clock request to the power controller
     - 1.0 ns less the gate delay
     - 0.1 ns
   * - clock request through the OR of a shared branch
     - a further 0.5 ns
     - none

The rest of each margin is for the wire between the two units. The skew
figure is set by hold rather than by setup. Every driver holds its data
0.1 ns longer than its receiver assumes (`Minimum delays`_), so the
receiver's clock port may be up to 0.1 ns late on the driver's. A connection
then keeps its hold when both units show no negative hold slack in their own
layouts, which is what ``make pnr`` checks.

A clock request is captured at the power controller's clock port, which sits
ahead of the clock gate that feeds the requesting unit. The request launches
late by the gate's delay, 0.61 to 0.67 ns at the slow corner in the power
controller's layout (``make pnr``), so only about 0.33 ns of its margin is
left for the wire and the skew.

The top-level tree must be balanced so that, at both corners:

- every gated clock output of the power controller reaches its unit's clock
  port within 0.1 ns of every other unit clock port,
- the branches of the command decoder, the timestamp counter and the status
  capture, which pass no gate, carry a delay matching the gate's, so that
  their ports are within the same 0.1 ns,
- no wire between two units takes more than its margin less the skew.

No top-level clock tree was built and no wire between units was extracted,
so none of these three points has been checked.

Caveats
-------

- Unit timing maps each unit with ABC at the 12.5 ns clock alone. ABC takes
  every input as arriving at the clock edge, so it may place a late port deep
  in a gate chain. The OpenROAD repair reads the real arrivals from the SDC,
  but it only buffers, sizes, clones gates and swaps pins, and it leaves a
  path alone once it passes. The status capture's OR of the 75 event bits
  sits in front of a flop with 4.5 ns on its two late inputs, and keeps
  +3.59 ns before and after sizing.
- The slack before sizing leaves the reset input out, while the slack after
  sizing and the layout time it at the plain 3.0 ns. The lane distributor
  forces the lanes' power-down from the reset input within the cycle, so
  ``o_lane_pd`` gets 4.0 ns and the framer's ``i_pd`` 7.5 ns. With 3.0 ns
  that output missed by 0.36 ns in the distributor's layout.
- The skid buffer, the lane framer, the EoC buffer and the column sequencer
  have several instances. Every instance gets the same budgets.
- The clock requests end at the power controller's clock gates, whose enable
  must settle before the rising edge. The 1.0 ns receiving budget on
  ``i_req`` covers one OR gate and the gate's setup time. The flop that
  launches a request sits behind its own branch's gate, while the enable is
  checked at the power controller's clock port. The unit's own tree is inside
  its sign-off, but the gate delay comes out of the 1.0 ns margin on these
  connections (`Clock skew between units`_).
- The SDC sets no setup uncertainty and no timing derate, so ``make
  unit-timing``, ``make synth`` and ``make pnr`` sign off against an ideal
  80 MHz clock without on-chip variation. Any jitter of the chip's clock
  source comes out of the units' setup slack, the least of which in a
  passing layout of ``make pnr`` is the event builder's +0.057 ns at the slow
  corner.
- The gated clocks leave the power controller as ``o_gclk``. They are clocks,
  not data, so the SDC cuts them from the output delay. The enables ``o_en``
  have no receiver in ``sby_top`` and are cut as well.
