# Clock port in the middle of the bottom edge
# The pin placer sees the clock net before clock tree synthesis, when it spans every sink, so any
# edge position costs it the same and it can end at a die corner. In the tile memory layouts, whose
# RAM arrays make the die some 400 um wide, a corner port put 430 um of wire between the port and
# the tree's root. The middle of an edge is half as far from the middle of the sinks.
set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDefUnits]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set_io_pin_constraint -pin_names {clk} -region bottom:[expr {$middle - 5}]-[expr {$middle + 5}]
