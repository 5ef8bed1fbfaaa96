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

# The port clock takes 410 ps, between the routed tree at BC (346 to 398 ps)
# and at WC (633 to 721 ps), so about 2,000 hold buffers stay at the inputs,
# and the decision outputs, which leave straight from registers, have only
# their clock-to-output delay to meet hold at BC. At 180 ps the flow had put
# 3,726 hold buffers in after the tree was built, against 1,520 at this
# figure with no hold margin.
export NC_CLOCK_INSERTION = 410

# Hold is repaired with 10 ps in hand, which clears the inputs at WC. The
# decision outputs still end 2.0 ps short at BC, because the routed tree
# there comes out about 31 ps earlier than the repair after global routing
# sees it (378 to 436 ps), which is more than the margin covers.
export HOLD_SLACK_MARGIN = 10
