dv/unit/event_builder/tb_event_builder.sv
+incdir+dv/formal/event_limit
dv/formal/event_limit/fv_beat_rules_pkg.sv
dv/formal/event_limit/fv_input_order.sv
dv/formal/event_limit/fv_limit_check.sv
dv/formal/event_limit/fv_mark_check.sv
dv/tb/sby_tb_limit_bind.sv
