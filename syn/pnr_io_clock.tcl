# Clock port next to the middle of the left edge

# The register tree's root buffer is placed near the core's middle. With the
# port at a corner, the global route's estimate of that long root wire was
# 0.2 ns slower at the fast corner than the extracted wire, so the hold
# repair padded the inputs against a latency the layout did not have and left
# the view outputs short of their hold.
set die [ord::get_die_area]
set middle [expr {([lindex $die 1] + [lindex $die 3]) / 2.0}]
set_io_pin_constraint -pin_names {i_clk} \
  -region "left:[expr {$middle - 50.0}]-[expr {$middle + 50.0}]"
