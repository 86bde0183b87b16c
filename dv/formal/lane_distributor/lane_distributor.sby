[tasks]
prove
readback
track
cover

[options]
prove: mode prove
# Unbounded, with a format change done within CHANGE_BOUND (5) ready cycles
readback: mode prove
track: mode prove
track: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
readback: abc pdr
track: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_lane_framer.sv sby_lane_distributor.sv fv_lane_distributor_check.sv fv_lane_distributor.sv --top fv_lane_distributor
readback: read_slang -D SYNTHESIS -D FORMAL -D FV_READBACK sby_pkg.sv sby_lane_framer.sv sby_lane_distributor.sv fv_lane_distributor_check.sv fv_lane_distributor.sv --top fv_lane_distributor
track: read_slang -D SYNTHESIS -D FORMAL -D FV_TRACK sby_pkg.sv sby_lane_framer.sv sby_lane_distributor.sv fv_lane_distributor_check.sv fv_lane_distributor.sv --top fv_lane_distributor
cover: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_lane_framer.sv sby_lane_distributor.sv fv_lane_distributor_check.sv fv_lane_distributor.sv --top fv_lane_distributor
prep -top fv_lane_distributor

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_lane_framer.sv
../../../rtl/sby_lane_distributor.sv
fv_lane_distributor_check.sv
fv_lane_distributor.sv
