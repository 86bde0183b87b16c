[tasks]
order
order_clear
once
progress
cover

[options]
order: mode bmc
order: depth 9
order_clear: mode bmc
order_clear: depth 9
once: mode bmc
once: depth 9
progress: mode bmc
progress: depth 14
cover: mode cover
cover: depth 9

[engines]
order: abc bmc3
order_clear: abc bmc3
once: abc bmc3
progress: abc bmc3
cover: smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D FORMAL -D FV_ORDER sby_pkg.sv sby_event_walk.sv sby_event_select.sv sby_event_order_check.sv fv_event_select.sv --top fv_event_select
order_clear: read_slang -D SYNTHESIS -D FORMAL -D FV_ORDER -G CLEAR=1 sby_pkg.sv sby_event_walk.sv sby_event_select.sv sby_event_order_check.sv fv_event_select.sv --top fv_event_select
once: read_slang -D SYNTHESIS -D FORMAL -D FV_ONCE -G WINDOW=2 sby_pkg.sv sby_event_walk.sv sby_event_select.sv sby_event_order_check.sv fv_event_select.sv --top fv_event_select
progress: read_slang -D SYNTHESIS -D FORMAL -D FV_PROGRESS sby_pkg.sv sby_event_walk.sv sby_event_select.sv sby_event_order_check.sv fv_event_select.sv --top fv_event_select
cover: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_event_walk.sv sby_event_select.sv sby_event_order_check.sv fv_event_select.sv --top fv_event_select
prep -top fv_event_select

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_event_walk.sv
../../../rtl/sby_event_select.sv
../../../rtl/sby_event_order_check.sv
fv_event_select.sv
