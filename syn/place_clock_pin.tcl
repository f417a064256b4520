# The clock pin goes to the middle of the left edge. Left to the pin placer it
# can land in a corner, and the tree then starts with a trunk across the die.
set die [[ord::get_db_block] getDieArea]
set bottom [ord::dbu_to_microns [$die yMin]]
set top [ord::dbu_to_microns [$die yMax]]
set middle [expr {($bottom + $top) / 2.0}]

# a small die keeps the window inside its edge
set low [expr {max($bottom, $middle - 10)}]
set high [expr {min($top, $middle + 10)}]
set_io_pin_constraint -pin_names {clk} -region left:$low-$high
