[tasks]
prove
spacing
cover

[options]
# Unbounded at RING 32 (two ring words) for every delay of 4 to 31 and every
# dead time of 2 to 255, the spacing of requests included. The invariants of
# the harness make the induction close at depth 2.
prove: mode prove
prove: depth 2
# Bounded at RING 16 (one ring word), dead time 2 to 5, with the unit's own
# properties checked again at that size. Depth 40 is past two ring lengths,
# so requests of the longest delay meet their neighbours and the pointer wraps.
spacing: mode bmc
spacing: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
spacing: smtbmc bitwuzla
cover: smtbmc yices

[script]
# The unit keeps its formal properties behind ifndef SYNTHESIS, and read_slang
# defines SYNTHESIS unless told not to.
prove: read_slang --no-synthesis-define -D FORMAL -D FV_INVARIANTS -D FV_SPACING -G RING=32 -G DEAD_MAX=255 sby_pkg.sv sby_self_trigger.sv fv_self_trigger.sv --top fv_self_trigger
spacing: read_slang --no-synthesis-define -D FORMAL -D FV_SPACING -G RING=16 -G DEAD_MAX=5 sby_pkg.sv sby_self_trigger.sv fv_self_trigger.sv --top fv_self_trigger
cover: read_slang --no-synthesis-define -D FORMAL -G RING=32 -G DEAD_MAX=5 sby_pkg.sv sby_self_trigger.sv fv_self_trigger.sv --top fv_self_trigger
prep -top fv_self_trigger

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_self_trigger.sv
fv_self_trigger.sv
