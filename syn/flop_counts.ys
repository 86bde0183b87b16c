# READ
# The SRAM model is read as a blackbox, so its array is not counted as flops.
read_slang -D SYNTHESIS -f rtl/sby_rtl.f rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv --top sby_top --blackboxed-module RM_IHPSG13_1P_256x64_c2_bm_bist
hierarchy -check -top sby_top

# FLATTEN AND MAP MEMORIES
proc
flatten
memory -nomap
memory_map
opt_clean

write_json build/syn/flop_counts.json
