# The error unit places this layout as a macro and runs its own power stripes
# on M6 across it, so the search routes on M5 and below and brings its power
# out as M5 pins. The ports face the error unit's logic, on one edge.
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export IO_CONSTRAINTS = $(NC_REPO)/syn/pins_bottom.tcl
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# two routing layers fewer than the other units, so the rows are filled less
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.45

# Hold is repaired with 40 ps in hand, because the last repair after global
# routing sees the BC tree at 378 to 436 ps and the routed tree there comes out
# about 31 ps earlier.
export HOLD_SLACK_MARGIN = 40

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 410

# The search's ports face only the error unit, whose layout times them
# through the search's timing models, so the search keeps a border figure
# of its own near its tree at BC (344 to 396 ps).
export NC_BORDER_CLOCK = 410
