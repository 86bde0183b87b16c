[tasks]
bmc
overflow
overflow_no_trunc
cover

[options]
bmc: mode bmc
bmc: depth 9
overflow: mode bmc
overflow: depth 12
overflow_no_trunc: mode bmc
overflow_no_trunc: depth 24
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
cover: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
overflow: read_slang -D SYNTHESIS -D FORMAL -D FV_OVERFLOW sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
overflow_no_trunc: read_slang -D SYNTHESIS -D FORMAL -D FV_OVERFLOW -D FV_NO_TRUNC sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
prep -top fv_eoc_buffer

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_sram_1p.sv
../../../rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
../../../rtl/sby_eoc_buffer.sv
fv_eoc_buffer.sv
