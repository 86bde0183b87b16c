+incdir+dv/tb
dv/tb/sby_tb_pkg.sv
dv/tb/sby_tb_cmd_driver.sv
dv/tb/sby_tb_matrix.sv
dv/tb/sby_tb_serializer.sv
dv/tb/sby_tb_tests.sv
dv/tb/sby_tb_cover.sv
dv/tb/tb_top.sv
dv/formal/lane_distributor/fv_lane_distributor_check.sv
dv/tb/sby_tb_bind_lane_distributor.sv
dv/formal/tot_hist/fv_tot_hist_check.sv
dv/tb/sby_tb_bind_tot_hist.sv
+incdir+dv/formal/event_limit
dv/formal/event_limit/fv_beat_rules_pkg.sv
dv/formal/event_limit/fv_input_order.sv
dv/formal/event_limit/fv_limit_check.sv
dv/formal/event_limit/fv_mark_check.sv
dv/tb/sby_tb_limit_bind.sv
