dv/unit/eoc_buffer/tb_eoc_buffer.sv
