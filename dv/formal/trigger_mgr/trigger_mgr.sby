[tasks]
prove
reset
cover
cover_full
cover_full_retire

[options]
prove: mode prove
prove: depth 3
reset: mode bmc
reset: depth 6
cover: mode cover
cover: depth 10
cover_full: mode cover
cover_full: depth 68
cover_full_retire: mode cover
cover_full_retire: depth 68

[engines]
prove: smtbmc bitwuzla
reset: smtbmc yices
cover: smtbmc yices
cover_full: smtbmc yices
cover_full_retire: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_tmr_copy.sv sby_tmr_reg.sv sby_trigger_mgr.sv fv_trigger_mgr.sv --top fv_trigger_mgr
cover: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_tmr_copy.sv sby_tmr_reg.sv sby_trigger_mgr.sv fv_trigger_mgr.sv --top fv_trigger_mgr
cover_full: read_slang -D SYNTHESIS -D FORMAL -D FV_FULL_TABLE sby_pkg.sv sby_tmr_copy.sv sby_tmr_reg.sv sby_trigger_mgr.sv fv_trigger_mgr.sv --top fv_trigger_mgr
cover_full_retire: read_slang -D SYNTHESIS -D FORMAL -D FV_FULL_TABLE -D FV_FULL_RETIRE sby_pkg.sv sby_tmr_copy.sv sby_tmr_reg.sv sby_trigger_mgr.sv fv_trigger_mgr.sv --top fv_trigger_mgr
reset: read_slang -D SYNTHESIS -D FORMAL -D FV_RESET_OUTPUTS sby_pkg.sv sby_tmr_copy.sv sby_tmr_reg.sv sby_trigger_mgr.sv fv_trigger_mgr.sv --top fv_trigger_mgr
prep -top fv_trigger_mgr
flatten
dffunmap
opt_clean
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy0.value_r -port D -portbit 0 -ctrl i_upset_sel 7 1
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy0.value_r -port D -portbit 1 -ctrl i_upset_sel 7 2
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy0.value_r -port D -portbit 2 -ctrl i_upset_sel 7 3
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy0.value_r -port D -portbit 3 -ctrl i_upset_sel 7 4
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy0.value_r -port D -portbit 4 -ctrl i_upset_sel 7 5
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy0.value_r -port D -portbit 5 -ctrl i_upset_sel 7 6
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy0.value_r -port D -portbit 6 -ctrl i_upset_sel 7 7
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy1.value_r -port D -portbit 0 -ctrl i_upset_sel 7 8
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy1.value_r -port D -portbit 1 -ctrl i_upset_sel 7 9
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy1.value_r -port D -portbit 2 -ctrl i_upset_sel 7 10
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy1.value_r -port D -portbit 3 -ctrl i_upset_sel 7 11
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy1.value_r -port D -portbit 4 -ctrl i_upset_sel 7 12
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy1.value_r -port D -portbit 5 -ctrl i_upset_sel 7 13
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy1.value_r -port D -portbit 6 -ctrl i_upset_sel 7 14
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy2.value_r -port D -portbit 0 -ctrl i_upset_sel 7 15
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy2.value_r -port D -portbit 1 -ctrl i_upset_sel 7 16
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy2.value_r -port D -portbit 2 -ctrl i_upset_sel 7 17
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy2.value_r -port D -portbit 3 -ctrl i_upset_sel 7 18
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy2.value_r -port D -portbit 4 -ctrl i_upset_sel 7 19
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy2.value_r -port D -portbit 5 -ctrl i_upset_sel 7 20
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy2.value_r -port D -portbit 6 -ctrl i_upset_sel 7 21
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy0.value_r -port D -portbit 0 -ctrl i_upset_sel 7 22
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy0.value_r -port D -portbit 1 -ctrl i_upset_sel 7 23
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy0.value_r -port D -portbit 2 -ctrl i_upset_sel 7 24
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy0.value_r -port D -portbit 3 -ctrl i_upset_sel 7 25
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy0.value_r -port D -portbit 4 -ctrl i_upset_sel 7 26
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy0.value_r -port D -portbit 5 -ctrl i_upset_sel 7 27
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy0.value_r -port D -portbit 6 -ctrl i_upset_sel 7 28
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy1.value_r -port D -portbit 0 -ctrl i_upset_sel 7 29
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy1.value_r -port D -portbit 1 -ctrl i_upset_sel 7 30
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy1.value_r -port D -portbit 2 -ctrl i_upset_sel 7 31
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy1.value_r -port D -portbit 3 -ctrl i_upset_sel 7 32
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy1.value_r -port D -portbit 4 -ctrl i_upset_sel 7 33
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy1.value_r -port D -portbit 5 -ctrl i_upset_sel 7 34
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy1.value_r -port D -portbit 6 -ctrl i_upset_sel 7 35
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy2.value_r -port D -portbit 0 -ctrl i_upset_sel 7 36
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy2.value_r -port D -portbit 1 -ctrl i_upset_sel 7 37
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy2.value_r -port D -portbit 2 -ctrl i_upset_sel 7 38
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy2.value_r -port D -portbit 3 -ctrl i_upset_sel 7 39
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy2.value_r -port D -portbit 4 -ctrl i_upset_sel 7 40
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy2.value_r -port D -portbit 5 -ctrl i_upset_sel 7 41
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy2.value_r -port D -portbit 6 -ctrl i_upset_sel 7 42
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 0 -ctrl i_upset_sel 7 43
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 1 -ctrl i_upset_sel 7 44
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 2 -ctrl i_upset_sel 7 45
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 3 -ctrl i_upset_sel 7 46
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 4 -ctrl i_upset_sel 7 47
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 5 -ctrl i_upset_sel 7 48
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 6 -ctrl i_upset_sel 7 49
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 7 -ctrl i_upset_sel 7 50
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 0 -ctrl i_upset_sel 7 51
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 1 -ctrl i_upset_sel 7 52
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 2 -ctrl i_upset_sel 7 53
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 3 -ctrl i_upset_sel 7 54
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 4 -ctrl i_upset_sel 7 55
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 5 -ctrl i_upset_sel 7 56
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 6 -ctrl i_upset_sel 7 57
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 7 -ctrl i_upset_sel 7 58
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 0 -ctrl i_upset_sel 7 59
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 1 -ctrl i_upset_sel 7 60
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 2 -ctrl i_upset_sel 7 61
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 3 -ctrl i_upset_sel 7 62
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 4 -ctrl i_upset_sel 7 63
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 5 -ctrl i_upset_sel 7 64
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 6 -ctrl i_upset_sel 7 65
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 7 -ctrl i_upset_sel 7 66
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 0 -ctrl i_upset_sel 7 67
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 1 -ctrl i_upset_sel 7 68
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 2 -ctrl i_upset_sel 7 69
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 3 -ctrl i_upset_sel 7 70
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 4 -ctrl i_upset_sel 7 71
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 5 -ctrl i_upset_sel 7 72
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 6 -ctrl i_upset_sel 7 73
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 7 -ctrl i_upset_sel 7 74
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 0 -ctrl i_upset_sel 7 75
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 1 -ctrl i_upset_sel 7 76
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 2 -ctrl i_upset_sel 7 77
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 3 -ctrl i_upset_sel 7 78
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 4 -ctrl i_upset_sel 7 79
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 5 -ctrl i_upset_sel 7 80
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 6 -ctrl i_upset_sel 7 81
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 7 -ctrl i_upset_sel 7 82
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 0 -ctrl i_upset_sel 7 83
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 1 -ctrl i_upset_sel 7 84
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 2 -ctrl i_upset_sel 7 85
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 3 -ctrl i_upset_sel 7 86
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 4 -ctrl i_upset_sel 7 87
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 5 -ctrl i_upset_sel 7 88
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 6 -ctrl i_upset_sel 7 89
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 7 -ctrl i_upset_sel 7 90
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 8 -ctrl i_upset_sel 7 91
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy0.value_r -port D -portbit 23 -ctrl i_upset_sel 7 92
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 8 -ctrl i_upset_sel 7 93
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy1.value_r -port D -portbit 23 -ctrl i_upset_sel 7 94
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 8 -ctrl i_upset_sel 7 95
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[0].u_tag.u_copy2.value_r -port D -portbit 23 -ctrl i_upset_sel 7 96
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 8 -ctrl i_upset_sel 7 97
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 23 -ctrl i_upset_sel 7 98
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 8 -ctrl i_upset_sel 7 99
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy1.value_r -port D -portbit 23 -ctrl i_upset_sel 7 100
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 8 -ctrl i_upset_sel 7 101
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy2.value_r -port D -portbit 23 -ctrl i_upset_sel 7 102
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_retire_ptr.u_copy1.value_r -port D -portbit 3 -ctrl i_pair_sel 2 1
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.g_tag[1].u_tag.u_copy0.value_r -port D -portbit 5 -ctrl i_pair_sel 2 2
mutate -mode inv -module fv_trigger_mgr -cell $driver$u_dut.u_alloc_ptr.u_copy2.value_r -port D -portbit 0 -ctrl i_pair_sel 2 3

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_tmr_copy.sv
../../../rtl/sby_tmr_reg.sv
../../../rtl/sby_trigger_mgr.sv
fv_trigger_mgr.sv
