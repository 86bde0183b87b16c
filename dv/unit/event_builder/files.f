dv/unit/event_builder/tb_event_builder.sv
