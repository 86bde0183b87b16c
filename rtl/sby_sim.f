-f rtl/sby_rtl.f
rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/sby_event_order_check.sv
rtl/sby_cmd_decoder_check.sv
