dv/model/sby_model.c
dv/model/sby_dpi.c
dv/unit/hitmap_encoder/tb_hitmap_encoder.sv
