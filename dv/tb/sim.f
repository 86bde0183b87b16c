-f dv/tb/files.f
dv/model/sby_model.c
dv/model/sby_dpi.c
