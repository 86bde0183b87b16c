# Clock port on the edge nearest the flops

# CTS places the register tree's root near the middle of the flops. The
# global route's estimate of a long root wire from a far clock port is about
# 0.2 ns slower at the fast corner than the extracted wire, and the hold
# repair before detailed routing pads the inputs against that latency. The
# port therefore goes on the edge nearest the flops' centroid after the first
# global placement.
set block [ord::get_db_block]
set sum_x 0.0
set sum_y 0.0
set flops 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isSequential]} {
    lassign [$inst getLocation] x y
    set sum_x [expr {$sum_x + $x / 1000.0}]
    set sum_y [expr {$sum_y + $y / 1000.0}]
    incr flops
  }
}
lassign [ord::get_die_area] die_x0 die_y0 die_x1 die_y1
set x [expr {$sum_x / $flops}]
set y [expr {$sum_y / $flops}]

# EDGE AND SPAN
set edges [list \
  [list left [expr {$x - $die_x0}] $y] \
  [list right [expr {$die_x1 - $x}] $y] \
  [list bottom [expr {$y - $die_y0}] $x] \
  [list top [expr {$die_y1 - $y}] $x]]
lassign [lindex [lsort -real -index 1 $edges] 0] edge distance along
set region "$edge:[expr {$along - 50.0}]-[expr {$along + 50.0}]"
puts "clock port region $region, [format %.0f $distance] um from the flops' centroid"
set_io_pin_constraint -pin_names {i_clk} -region $region
