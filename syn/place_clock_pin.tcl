# The clock pin goes to the middle of the left edge. Left to the pin placer it
# can land in a corner, and the tree then starts with a trunk across the die.
set die [[ord::get_db_block] getDieArea]
set middle [ord::dbu_to_microns [expr {([$die yMin] + [$die yMax]) / 2}]]
set_io_pin_constraint -pin_names {clk} -region left:[expr {$middle - 10}]-[expr {$middle + 10}]
