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
read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_tmr_copy.sv sby_tmr_reg.sv sby_timestamp.sv fv_upset_site.sv fv_timestamp.sv --top fv_timestamp
prep -top fv_timestamp
flatten
dffunmap
opt_clean
mutate -mode inv -module fv_timestamp -cell $driver$u_dut.u_count.u_copy0.value_r -port D -portbit 0 -ctrl i_upset_sel 2 1
mutate -mode inv -module fv_timestamp -cell $driver$u_dut.u_count.u_copy1.value_r -port D -portbit 7 -ctrl i_upset_sel 2 2
mutate -mode inv -module fv_timestamp -cell $driver$u_dut.u_count.u_copy2.value_r -port D -portbit 15 -ctrl i_upset_sel 2 3

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_tmr_copy.sv
../../../rtl/sby_tmr_reg.sv
../../../rtl/sby_timestamp.sv
../common/fv_upset_site.sv
fv_timestamp.sv
