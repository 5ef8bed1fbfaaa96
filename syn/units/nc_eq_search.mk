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

# The port clock takes 410 ps, between the routed tree at BC (346 to 397 ps)
# and at WC (632 to 722 ps), and 1,967 hold buffers stay at the inputs. At
# 180 ps the flow had put 3,726 hold buffers in after the tree was built,
# against 1,520 at this figure. The routed tree comes out faster than its
# estimate (741 to 749 ps at WC), which leaves the outputs 2.7 ps short of
# hold at BC and one input 0.9 ps short at WC.
export NC_CLOCK_INSERTION = 410
