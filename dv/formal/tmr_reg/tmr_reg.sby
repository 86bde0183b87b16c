[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_tmr_copy.sv sby_tmr_reg.sv fv_upset_site.sv fv_tmr_reg.sv --top fv_tmr_reg
prep -top fv_tmr_reg
flatten
dffunmap
opt_clean
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy0.value_r -port D -portbit 0 -ctrl i_upset_sel 4 1
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy0.value_r -port D -portbit 1 -ctrl i_upset_sel 4 2
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy0.value_r -port D -portbit 2 -ctrl i_upset_sel 4 3
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy0.value_r -port D -portbit 3 -ctrl i_upset_sel 4 4
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy1.value_r -port D -portbit 0 -ctrl i_upset_sel 4 5
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy1.value_r -port D -portbit 1 -ctrl i_upset_sel 4 6
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy1.value_r -port D -portbit 2 -ctrl i_upset_sel 4 7
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy1.value_r -port D -portbit 3 -ctrl i_upset_sel 4 8
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy2.value_r -port D -portbit 0 -ctrl i_upset_sel 4 9
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy2.value_r -port D -portbit 1 -ctrl i_upset_sel 4 10
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy2.value_r -port D -portbit 2 -ctrl i_upset_sel 4 11
mutate -mode inv -module fv_tmr_reg -cell $driver$u_dut.u_copy2.value_r -port D -portbit 3 -ctrl i_upset_sel 4 12

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_tmr_copy.sv
../../../rtl/sby_tmr_reg.sv
../common/fv_upset_site.sv
fv_tmr_reg.sv
