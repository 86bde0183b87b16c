# Elaboration check: no unintended latch, combinational loop, undriven or multiply driven net.
read_slang -D SYNTHESIS -f rtl/sby_rtl.f rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv --top sby_top
hierarchy -check -top sby_top
proc
opt_clean
check -assert
# one intended latch per clock branch, all inside the clock-gate wrapper
select -assert-count 35 t:$dlatch a:src=*sby_clock_gate.sv* %i
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH* %u %u %u %u a:src=*sby_clock_gate.sv* %d
tee -q -o build/elab/stat.txt stat
