# Elaboration check: no unintended latch, combinational loop, undriven or multiply driven net.
read_slang -D SYNTHESIS -f rtl/sby_rtl.f rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv --top sby_top
hierarchy -check -top sby_top
proc
opt_clean
check -assert
# the clock-gate wrapper holds the only intended latch
select -assert-count 1 sby_clock_gate/t:$dlatch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u sby_clock_gate %d
tee -o build/elab/stat.txt stat
