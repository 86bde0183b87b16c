[tasks]
bmc
control
cover
prove

[options]
# Bounded, at ROWS 2 and CNT_W 2. Reset and its walk take the first three
# steps and the first count comes in step 7, so bmc reaches two counted
# regions and their reads. Control reaches two full beats drained and the
# walk of a clear behind them (c_walk_after_two_beats, step 23).
bmc: mode bmc
bmc: depth 11
control: mode bmc
control: depth 24
cover: mode cover
cover: depth 24
# Unbounded. The prove task adds the checker's invariants and proves every
# property by induction. The clocked checks take effect one step late, so
# the induction needs depth 2. Only bitwuzla finishes, as yices and
# boolector did not in ten minutes.
prove: mode prove
prove: depth 2

[engines]
bmc: smtbmc bitwuzla
control: smtbmc bitwuzla
cover: smtbmc yices
prove: smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL -G ROWS=2 -G CNT_W=2 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_tot_hist.sv fv_tot_hist_check.sv fv_tot_hist.sv --top fv_tot_hist
control: read_slang -D SYNTHESIS -D FORMAL -D FV_CONTROL -G ROWS=2 -G CNT_W=2 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_tot_hist.sv fv_tot_hist_check.sv fv_tot_hist.sv --top fv_tot_hist
cover: read_slang -D SYNTHESIS -D FORMAL -G ROWS=2 -G CNT_W=2 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_tot_hist.sv fv_tot_hist_check.sv fv_tot_hist.sv --top fv_tot_hist
prove: read_slang -D SYNTHESIS -D FORMAL -D FV_INVARIANTS -G ROWS=2 -G CNT_W=2 sby_pkg.sv sby_sram_1p.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sby_tot_hist.sv fv_tot_hist_check.sv fv_tot_hist.sv --top fv_tot_hist
prep -top fv_tot_hist
# The control properties do not read the counters, so the SRAM's read data
# is left free there.
control: flatten
control: cutpoint t:$mem_v2

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_sram_1p.sv
../../../rtl/sim/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
../../../rtl/sby_tot_hist.sv
fv_tot_hist_check.sv
fv_tot_hist.sv
