set clk_period 12.5
set io_max_delay 3.0
set output_min_hold 0.3
set input_min_delay 0.2
set skew_allowance 0.1
set wire_margin 1.0

# The aggregation input takes two gated branches of the one clock, its port
# branch and its FIFO branch, so both of its clock ports carry i_clk.
create_clock -name i_clk -period $clk_period [get_ports -quiet {i_clk i_port_clk i_fifo_clk}]

# PORT DELAYS
# The column buses and the serializers are on the same die and clock, so about a
# quarter of the period is left to each side. Every output holds its data for
# 0.3 ns after the edge at its unit's clock port, and every input may change
# 0.2 ns after that edge, which leaves 0.1 ns for the skew between two unit
# clock ports.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max $io_max_delay $data_inputs
set_input_delay -clock i_clk -min $input_min_delay $data_inputs
set_output_delay -clock i_clk -max $io_max_delay [all_outputs]
set_output_delay -clock i_clk -min [expr {-$output_min_hold}] [all_outputs]

# CONNECTION BUDGETS
# A connection in sby_top that passes through logic in both units gets a budget
# on each side, the time the unit's own logic may use on that port. The driver's
# and the receiver's budgets add up to at most the period less the wire margin,
# which covers the wire between the units and the skew between their gated clock
# branches. A clock request that passes the OR gate of a shared branch in
# sby_top leaves a further glue allowance for that gate. A driver through logic
# gets 3.0 ns at least, because after clock tree synthesis a unit's own clock
# latency, near 1 ns, counts against its outputs and for its inputs. The voted
# outputs of the triplicated registers keep 2.0 ns, since their voter takes about
# 1 ns before placement. The minimum delays are set per port further down.
#
# The event builder's select reads the EoC views and returns its pop in the
# same cycle. The EoC buffer's entry ring registers the parts of its view that
# reach the pop: the ordering fields of the entries (ITAGL, flag-only, segment
# end), the valids and the empty flag leave flops, whose next state the late
# pop picks as it picks the ring's head and count. They get 2.4 ns, and the
# builder's view inputs get the 9.1 ns this frees. The builder's o_pop gets
# 9.3 ns, so the compare of the view ITAGLs with the head, the select and the
# pop count have 9.1 + 9.3 - 12.5 = 5.9 ns from the view, and the EoC buffer
# has 2.2 ns behind its pop input for the five-way selects of the ring's head,
# count and view flops and of the empty flag. The builder registers the
# allocation pointer before any use, so nothing but the view and its own
# flops reaches the pop. That removed a 0.66 ns hold delay cell from its
# pop path, and 0.1 ns of the loop moved to the EoC buffer's pop input, which
# missed by 0.118 ns at 2.1 ns. The ordering fields of the
# entries (i_ent) get the budget of their valid bits, because their ITAGLs and
# segment flags reach the pop. The empty flags keep the same budget.
#
# In the EoC buffer's layout the clock reaches the ring's flops about 1.06 ns
# after the unit's clock port at the slow corner (the SRAM macro sets a core
# side near 1,100 um). That latency counts against the view and for the pop
# input. The view's 2.4 ns leaves room for it, for the output wire and for the
# hold delay of the view's 0.6 ns hold on bits that now leave a flop, while
# the pop input gets the latency as credit. When the view mux still fed the
# view, the view had 3.6 ns and the pop input 1.4 ns, and neither kept margin.
#
# The registers' clock request is an OR of flops, here and in the units that
# drive its inputs. Those inputs arrive at the common 3.0 ns input delay, and the
# self-triggered mode's terms made the OR tree six gates deep: with 5.0 ns for
# the request its first layout missed by 0.086 ns from i_status_any. The request
# gets 6.0 ns, which with the power controller's 1.0 ns stays well inside the
# period less the wire margin.
#
# The trigger manager's table with its timestamps sets a core side near
# 1,500 um in its own layout, and its clock reaches the pointer flops about
# 1.5 ns after the port. Its voted pointers then missed their 2.0 ns by 0.49 ns
# after the global-route repair. They get 2.8 ns, and their receivers 8.7 ns,
# where the column sequencers and EoC buffers keep more than 3.9 ns in unit
# timing and the event builder registers the allocation pointer. In the same layout
# the table's read path from i_tag_rd_itag to o_tag_rd_ts crosses the core
# twice and missed its 6.5 ns by 0.25 ns. The builder registers the read
# data after less than 1 ns of its 5.0 ns in unit timing, but its own layout
# put hold delay cells on them and kept +0.76 ns. The read data get 6.9 ns in
# the trigger manager and 4.6 ns in the builder.
#
# The event timestamp leaves sby_timestamp through the counter's voter and an
# adder, while the trigger manager only spreads it to the write data of its 64
# table entries. The adder gets 7.0 ns and that fanout 4.5 ns.
#
# An aggregation input decides the block in its port register within the
# cycle, so its count strobes leave through that decision and get 7.0 ns, and
# the status capture's inputs for them get 4.5 ns, as for the accepted
# trigger. Its FIFO head leaves the read pointer's 8:1 mux and the count
# compare with 3.0 ns. The lane distributor deals the head and pops it in the
# same cycle, so its head inputs and its pop get 8.5 ns, and the input's pop
# has 3.0 ns for the count and the read pointer.
set glue_allowance 0.5
set port_budgets {
  sby_cmd_decoder {
    o_reg_addr 3.0
    o_locked 3.0
  }
  sby_event_builder {
    i_alloc_ptr 8.7
    i_retire_ptr 8.7
    i_ent_valid 9.1
    i_ent 9.1
    i_eoc_empty 9.1
    i_tag_rd_tag 4.6
    i_tag_rd_ts 4.6
    i_ready 9.0
    o_pop 9.3
    o_retire_cnt 5.5
    o_hit_limit_trunc 7.0
    o_valid 4.0
    o_beat 4.0
    o_clk_req 10.5
  }
  sby_trigger_mgr {
    i_retire_cnt 6.0
    i_ts 4.5
    o_tag_rd_tag 6.9
    o_tag_rd_ts 6.9
    o_alloc_ptr 2.8
    o_retire_ptr 2.8
    o_in_flight 3.5
    o_accepted 7.0
    o_clk_req 10.5
  }
  sby_status_capture {
    i_trig_accepted 4.5
    i_hit_limit_trunc 4.5
    i_ts_disagree 8.5
    i_agg_forwarded 4.5
    i_agg_dropped 4.5
    i_agg_errors 4.5
  }
  sby_regs {
    i_addr 8.5
    i_in_flight 8.0
    i_cmd_locked 8.5
    i_rb_full 8.5
    i_hist_rd_data 3.0
    o_cfg 2.0
    o_link 2.0
    o_hist_enable 2.0
    o_hist_first 2.0
    o_hist_rd_sel 2.0
    o_st_cfg 2.0
    o_agg_enable 2.0
    o_hist_rd 6.5
    o_hist_clk_req 10.0
    o_clk_req 6.0
  }
  sby_col_seq {
    i_alloc_ptr 8.7
    i_head_ptr 8.7
    o_clk_req 10.5
  }
  sby_self_trigger {
    o_clk_req 10.5
  }
  sby_timestamp {
    i_addr 8.5
    o_count 2.0
    o_event_ts 7.0
    o_disagree 3.0
  }
  sby_eoc_buffer {
    i_alloc_ptr 8.7
    i_pop 2.2
    o_ent_valid 2.4
    o_ent 2.4
    o_empty 2.4
    o_clk_req 10.5
  }
  sby_skid_buffer {
    i_valid 7.0
    i_data 7.5
    i_ready 2.0
    o_ready 2.0
    o_clk_req 10.0
  }
  sby_hitmap_encoder {
    i_ready 6.5
    o_clk_req 10.0
  }
  sby_tot_packer {
    i_ready 9.0
    o_ready 5.0
    o_clk_req 10.0
  }
  sby_stream_assembler {
    i_ready 9.0
    o_clk_req 10.0
  }
  sby_block_splitter {
    i_ready 9.0
    o_clk_req 10.0
  }
  sby_lane_distributor {
    i_fr_ready 7.0
    i_fr_empty 8.5
    o_rb_full 3.0
    o_fr_valid 8.5
    o_fr_data 8.5
    o_fr_ctrl 8.5
    o_fr_inject 8.5
    o_lane_pd 4.0
    i_agg_valid 8.5
    i_agg_data 8.5
    i_agg_ctrl 8.5
    o_agg_pop 8.5
    o_clk_req 10.0
  }
  sby_lane_framer {
    i_valid 3.0
    i_data 3.0
    i_ctrl 3.0
    i_pd 7.5
    i_inject 3.0
    o_ready 4.5
    o_empty 3.0
    o_clk_req 10.5
  }
  sby_tot_hist {
    i_valid 7.0
    i_beat 7.0
    o_ready 2.0
    i_rd 5.0
    i_rd_sel 5.0
    o_rd_data 8.5
    o_clk_req 10.0
  }
  sby_agg_input {
    i_pop 3.0
    o_valid 3.0
    o_data 3.0
    o_ctrl 3.0
    o_forwarded 7.0
    o_dropped 7.0
    o_error 7.0
    o_port_clk_req 10.5
    o_fifo_clk_req 10.5
  }
  sby_power_ctrl {
    i_req 1.0
  }
}

# The ordering fields of the EoC buffer's o_ent leave flops like o_ent_valid,
# so o_ent shares its budget, and its payload fields, which pass a 12:1 mux of
# the entry ring's one-hot head flops, get their own pair below. Its pop input
# only picks the next state of the ring's head, count and view flops and of
# the empty flag.
proc bus_ports {name} {
  set ports {}
  foreach port [get_ports -quiet ${name}*] {
    regexp {^(.*?)(\[[0-9]+\])?$} [get_full_name $port] -> base
    if {$base eq $name} {
      lappend ports $port
    }
  }
  return $ports
}

set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
set unit_budgets [expr {[dict exists $port_budgets $design] ? [dict get $port_budgets $design] : {}}]
dict for {name budget} $unit_budgets {
  set ports [bus_ports $name]
  if {[llength $ports] == 0} {
    error "constraint.sdc: $design has no port $name"
  }
  set delay [expr {$clk_period - $budget}]
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set_input_delay -clock i_clk -max $delay $ports
  } else {
    set_output_delay -clock i_clk -max $delay $ports
  }
}

# ENTRY PAYLOAD
# Only the ordering fields of an entry (ITAGL, flag-only and segment end) reach
# the builder's pop within the cycle, and they leave the EoC buffer's view
# flops. The payload fields (gcol, qrow, hit map and ToT) go from the EoC view
# mux of the head flops to the builder's beat registers, so they get a pair of
# their own, and the view mux of the payload does not have to fit the
# ordering fields' 2.4 ns. In the EoC buffer's last layout the payload needed
# 5.03 ns of its 5.0 ns after the hold delay of the view's 0.6 ns hold, while
# the builder used 2.1 ns of its 6.5 ns in make unit-timing. The payload's
# longer hold below puts two or three delay cells behind the EoC buffer's mux
# (6.6 ns to the port after its global route at 1.29 ns of clock latency), and
# at 7.0 ns the hold repair stopped short of the hold where the delay would
# break setup, so the EoC side gets 7.5 ns and the builder 4.0 ns. The offsets follow sby_entry_t, 100 bits with
# seg_end at bit 0, the payload at bits 1 to 91, flag_only at 92 and the ITAGL
# at 93 to 99.
set entry_width 100
set entry_payload_first 1
set entry_payload_last 91
set entry_payload_budgets {
  sby_eoc_buffer {
    o_ent 7.5
  }
  sby_event_builder {
    i_ent 4.0
  }
}
set unit_payload [expr {[dict exists $entry_payload_budgets $design] ? [dict get $entry_payload_budgets $design] : {}}]
dict for {name budget} $unit_payload {
  set ports [bus_ports $name]
  if {[llength $ports] == 0 || [llength $ports] % $entry_width != 0} {
    error "constraint.sdc: $design.$name is not a whole number of $entry_width-bit entries"
  }
  set payload {}
  foreach port $ports {
    regexp {\[([0-9]+)\]$} [get_full_name $port] -> index
    set offset [expr {$index % $entry_width}]
    if {$offset >= $entry_payload_first && $offset <= $entry_payload_last} {
      lappend payload $port
    }
  }
  set delay [expr {$clk_period - $budget}]
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set_input_delay -clock i_clk -max $delay $payload
  } else {
    set_output_delay -clock i_clk -max $delay $payload
  }
}

# MINIMUM DELAY PAIRS
# On every connection the driver's hold time must cover the receiver's input
# minimum plus the skew allowance. The EoC view holds 0.6 ns, so the event
# builder's view inputs, about 400 bits per group, need no hold buffers below
# 0.5 ns. The builder's pop follows the view through the select, so it holds
# 0.6 ns too. At the fast corner the builder's shortest path from the view to
# the pop keeps only 0.004 ns over that hold with the view changing at 0.5 ns,
# so a lower view minimum would put hold delay on the pop path, and the view's
# ordering fields keep their 0.6 ns hold although they now leave flops. The EoC
# buffer's pop input then needs no hold buffers behind it, where at 0.2 ns the
# repair left the ring's count at -0.11 ns. In the builder's layout of
# bd61a2d the view's 0.5 ns still put three hold delay cells (2.2 ns at the
# slow corner) on the select's segment-end register, whose short paths from
# the view valids kept -0.07 ns of raw hold without them, and that register
# missed setup by 0.26 ns. The view now holds 0.9 ns and the builder assumes
# 0.8 ns. The builder's pop then follows the view at about 0.9 ns, so it
# holds 0.7 ns and the EoC buffer's pop input assumes 0.6 ns: at 0.5 ns, with
# the ring's clock 0.38 to 0.43 ns late at the fast corner, the EoC buffer's
# repair put a 0.63 ns delay cell on the pop's path to the ring's count, which
# then missed setup by 0.08 ns.
set port_min_delays {
  sby_eoc_buffer {
    i_pop 0.6
    o_ent_valid 0.9
    o_ent 0.9
    o_empty 0.9
  }
  sby_event_builder {
    i_ent_valid 0.8
    i_ent 0.8
    i_eoc_empty 0.8
    o_pop 0.7
  }
}
set unit_min_delays [expr {[dict exists $port_min_delays $design] ? [dict get $port_min_delays $design] : {}}]
dict for {name value} $unit_min_delays {
  set ports [bus_ports $name]
  if {[llength $ports] == 0} {
    error "constraint.sdc: $design has no port $name"
  }
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set_input_delay -clock i_clk -min $value $ports
  } else {
    set_output_delay -clock i_clk -min [expr {-$value}] $ports
  }
}

# PAYLOAD MINIMUM DELAY PAIR
# The payload fields leave the EoC buffer through the 12:1 mux of the head
# flops, so they hold far longer than the ordering fields. With the common
# 0.5 ns minimum the builder's hold repair put 1.25 ns of delay cells in front
# of the select's beat register, on the same pins as the long path from the
# view ITAGLs through the walks, and that path missed setup by 0.318 ns. The
# payload gets a 1.2 ns hold in the EoC buffer and a 1.1 ns minimum in the
# builder, so any hold delay is placed behind the EoC buffer's mux, whose
# payload outputs have 7.5 ns, and none on the builder's beat register. At
# 1.4 ns the EoC buffer's layout left the payload holding 1.20 ns at the fast
# corner.
set entry_payload_min_delays {
  sby_eoc_buffer {
    o_ent 1.2
  }
  sby_event_builder {
    i_ent 1.1
  }
}
set unit_payload_min [expr {[dict exists $entry_payload_min_delays $design] ? [dict get $entry_payload_min_delays $design] : {}}]
dict for {name value} $unit_payload_min {
  set payload {}
  foreach port [bus_ports $name] {
    regexp {\[([0-9]+)\]$} [get_full_name $port] -> index
    set offset [expr {$index % $entry_width}]
    if {$offset >= $entry_payload_first && $offset <= $entry_payload_last} {
      lappend payload $port
    }
  }
  if {[llength $payload] == 0} {
    error "constraint.sdc: $design.$name has no payload bits"
  }
  if {[get_property [lindex $payload 0] direction] eq "input"} {
    set_input_delay -clock i_clk -min $value $payload
  } else {
    set_output_delay -clock i_clk -min [expr {-$value}] $payload
  }
}

# SRAM HOLD
# The macros' data pins lose hold slack between the last hold repair, on
# global-route parasitics, and the final parasitics (0.27 ns on a data pin in
# the ToT histogram's layout). The EoC buffer's repair used to aim 0.45 ns
# above every check for that, which also put two or three delay cells on the
# path from i_pop to the ring's flops (whose clock arrives 0.75 to 0.94 ns
# after the port while i_pop may change at 0.5 ns), and that path then missed
# setup. The extra margin therefore sits on the macros' clock pins alone, as a
# hold uncertainty, and the rest of the EoC buffer is repaired at the common
# 0.2 ns. The histogram keeps the whole-unit margin its layout passed with.
set sram_hold_uncertainty {
  sby_eoc_buffer 0.25
}
if {[dict exists $sram_hold_uncertainty $design]} {
  set macros [get_cells -quiet -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
  if {[llength $macros] > 0} {
    set_clock_uncertainty -hold [dict get $sram_hold_uncertainty $design] \
      [get_pins -of_objects $macros -filter "lib_pin_name == A_CLK"]
  }
}

# GATED CLOCKS
# The power controller's o_gclk outputs are the clocks of the other units, not
# data, so no output delay applies to them. Its o_en outputs have no receiver in
# sby_top and are read by the testbench only, so they are not timed either.
if {$design eq "sby_power_ctrl"} {
  set_false_path -to [bus_ports o_gclk]
  set_false_path -to [bus_ports o_en]
}

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
