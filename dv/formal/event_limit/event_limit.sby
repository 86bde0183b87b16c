[tasks]
limit
limit_wide
mark
limit_cover
mark_cover

# The limit proof drives hit limits of 0 to 31 only, which keeps the headroom
# arithmetic tractable, and limit_wide drives every 16-bit limit at depth 4.
# Neither harness drives a clear. The checkers handle a clear in simulation.

[options]
limit: mode prove
limit: depth 3
limit_wide: mode bmc
limit_wide: depth 4
mark: mode prove
mark: depth 3
limit_cover: mode cover
limit_cover: depth 5
mark_cover: mode cover
mark_cover: depth 5

[engines]
smtbmc bitwuzla

[script]
limit: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_event_limit.sv fv_beat_rules_pkg.sv fv_input_order.sv fv_limit_check.sv fv_stage_inputs.sv fv_event_limit.sv --top fv_event_limit
limit_wide: read_slang -D SYNTHESIS -D FORMAL -G LIMIT_BITS=16 sby_pkg.sv sby_event_limit.sv fv_beat_rules_pkg.sv fv_input_order.sv fv_limit_check.sv fv_stage_inputs.sv fv_event_limit.sv --top fv_event_limit
limit_cover: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_event_limit.sv fv_beat_rules_pkg.sv fv_input_order.sv fv_limit_check.sv fv_stage_inputs.sv fv_event_limit.sv --top fv_event_limit
mark: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_event_mark.sv fv_beat_rules_pkg.sv fv_input_order.sv fv_mark_check.sv fv_stage_inputs.sv fv_event_mark.sv --top fv_event_mark
mark_cover: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_event_mark.sv fv_beat_rules_pkg.sv fv_input_order.sv fv_mark_check.sv fv_stage_inputs.sv fv_event_mark.sv --top fv_event_mark
limit: prep -top fv_event_limit
limit_wide: prep -top fv_event_limit
limit_cover: prep -top fv_event_limit
mark: prep -top fv_event_mark
mark_cover: prep -top fv_event_mark

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_event_limit.sv
../../../rtl/sby_event_mark.sv
fv_beat_rules_pkg.sv
fv_check_macros.svh
fv_input_order.sv
fv_limit_check.sv
fv_mark_check.sv
fv_stage_inputs.sv
fv_event_limit.sv
fv_event_mark.sv
