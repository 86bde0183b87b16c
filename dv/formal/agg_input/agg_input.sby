[tasks]
prove
cover

[options]
# Unbounded at a FIFO of 4 entries, with the input numbered 1 and both
# branches on one clock. The neighbor may send a block in every cycle, but no
# read-back during its link test. The enable, take, chip ID and pops are free.
prove: mode prove
# A cut, a neighbor link test and a full FIFO are each reached within 8 steps.
cover: mode cover
cover: depth 24

[engines]
# One ORed output and a model reduced by signal correspondence, as for the
# lane distributor, for about 130 s against 180 s.
prove: abc orpos; scorr; dc2; pdr
cover: smtbmc yices

[script]
# The unit keeps its formal properties behind ifndef SYNTHESIS, and read_slang
# defines SYNTHESIS unless told not to.
prove: read_slang --no-synthesis-define -D FORMAL -G DEPTH=4 sby_pkg.sv sby_agg_input.sv fv_agg_input.sv --top fv_agg_input
cover: read_slang --no-synthesis-define -D FORMAL -G DEPTH=4 sby_pkg.sv sby_agg_input.sv fv_agg_input.sv --top fv_agg_input
prep -top fv_agg_input

[files]
../../../rtl/sby_pkg.sv
../../../rtl/sby_agg_input.sv
fv_agg_input.sv
