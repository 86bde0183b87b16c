[tasks]
bmc
deep_order
deep_rest
overflow
overflow_no_trunc
cover
cover_overflow

[options]
bmc: mode bmc
bmc: depth 9
deep_order: mode bmc
deep_order: depth 11
deep_rest: mode bmc
deep_rest: depth 11
overflow: mode bmc
overflow: depth 14
overflow_no_trunc: mode bmc
overflow_no_trunc: depth 16
cover: mode cover
cover: depth 12
cover_overflow: mode cover
cover_overflow: depth 14

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_entry_ring.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
deep_order: read_slang -D SYNTHESIS -D FORMAL -D FV_DEEP -D FV_DATA_ZERO -D FV_ORDER_ONLY -G ROWS=4 -G FLAG_ROWS=2 -G RING_ENTRIES=3 -G SEQ_W=4 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_entry_ring.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
deep_rest: read_slang -D SYNTHESIS -D FORMAL -D FV_DEEP -D FV_DATA_ZERO -D FV_SKIP_ORDER -G ROWS=4 -G FLAG_ROWS=2 -G RING_ENTRIES=3 -G SEQ_W=4 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_entry_ring.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
overflow: read_slang -D SYNTHESIS -D FORMAL -D FV_OVERFLOW -G ROWS=4 -G FLAG_ROWS=2 -G RING_ENTRIES=3 -G SEQ_W=4 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_entry_ring.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
overflow_no_trunc: read_slang -D SYNTHESIS -D FORMAL -D FV_OVERFLOW -D FV_NO_TRUNC -G ROWS=4 -G FLAG_ROWS=2 -G RING_ENTRIES=3 -G SEQ_W=4 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_entry_ring.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
cover: read_slang -D SYNTHESIS -D FORMAL -G ROWS=4 -G FLAG_ROWS=2 -G RING_ENTRIES=3 -G SEQ_W=4 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_entry_ring.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
cover_overflow: read_slang -D SYNTHESIS -D FORMAL -D FV_OVERFLOW -G ROWS=4 -G FLAG_ROWS=2 -G RING_ENTRIES=3 -G SEQ_W=4 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_entry_ring.sv sby_eoc_buffer.sv fv_eoc_buffer.sv --top fv_eoc_buffer
prep -top fv_eoc_buffer

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_sram_1p.sv
../../../rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
../../../rtl/sby_entry_ring.sv
../../../rtl/sby_eoc_buffer.sv
fv_eoc_buffer.sv
