rtl/sby_pkg.sv
rtl/sby_clock_gate.sv
rtl/sby_tmr_copy.sv
rtl/sby_tmr_reg.sv
rtl/sby_sram_1p.sv
rtl/sby_cmd_decoder.sv
rtl/sby_self_trigger.sv
rtl/sby_timestamp.sv
rtl/sby_trigger_mgr.sv
rtl/sby_status_capture.sv
rtl/sby_regs_counters.sv
rtl/sby_regs.sv
rtl/sby_col_seq.sv
rtl/sby_entry_ring.sv
rtl/sby_eoc_buffer.sv
rtl/sby_event_walk.sv
rtl/sby_event_select.sv
rtl/sby_event_limit.sv
rtl/sby_event_mark.sv
rtl/sby_event_builder.sv
rtl/sby_hitmap_slice.sv
rtl/sby_hitmap_encoder.sv
rtl/sby_tot_slice.sv
rtl/sby_tot_packer.sv
rtl/sby_stream_assembler.sv
rtl/sby_block_splitter.sv
rtl/sby_lane_distributor.sv
rtl/sby_link_pattern.sv
rtl/sby_lane_framer.sv
rtl/sby_agg_input.sv
rtl/sby_power_ctrl.sv
rtl/sby_skid_buffer.sv
rtl/sby_tot_hist.sv
rtl/sby_top.sv
