[tasks]
prove
readback
track
cover

[options]
prove: mode prove
# Unbounded, with a format change done within CHANGE_BOUND (5) ready cycles,
# the deal free again within STOP_BOUND (1) after a test stop and the start
# blocks queued within START_BOUND (1), each counted in cycles in which the
# framers that are needed show ready
# Neighbor FIFO heads are free inputs, each held until it is popped, and
# ours is dealt within four deals while it waits
readback: mode prove
track: mode prove
track: depth 3
cover: mode cover
cover: depth 24

[engines]
# The asserts are ORed into one output and the model is reduced by signal
# correspondence before pdr, which takes the two proofs from about 130 s and
# 250 s to 80 s each.
prove: abc orpos; scorr; dc2; pdr
readback: abc orpos; scorr; dc2; pdr
track: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_link_pattern.sv sby_lane_framer.sv sby_lane_distributor.sv fv_lane_distributor_check.sv fv_lane_distributor.sv --top fv_lane_distributor
readback: read_slang -D SYNTHESIS -D FORMAL -D FV_READBACK sby_pkg.sv sby_link_pattern.sv sby_lane_framer.sv sby_lane_distributor.sv fv_lane_distributor_check.sv fv_lane_distributor.sv --top fv_lane_distributor
track: read_slang -D SYNTHESIS -D FORMAL -D FV_TRACK sby_pkg.sv sby_link_pattern.sv sby_lane_framer.sv sby_lane_distributor.sv fv_lane_distributor_check.sv fv_lane_distributor.sv --top fv_lane_distributor
cover: read_slang -D SYNTHESIS -D FORMAL sby_pkg.sv sby_link_pattern.sv sby_lane_framer.sv sby_lane_distributor.sv fv_lane_distributor_check.sv fv_lane_distributor.sv --top fv_lane_distributor
prep -top fv_lane_distributor

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_link_pattern.sv
../../../rtl/sby_lane_framer.sv
../../../rtl/sby_lane_distributor.sv
fv_lane_distributor_check.sv
fv_lane_distributor.sv
