dv/model/sby_model.c
dv/model/sby_dpi.c
dv/unit/stream_assembler/tb_stream_assembler.sv
