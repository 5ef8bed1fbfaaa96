# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 70

# Most inputs enter registers at once, so hold takes more buffers than the
# flow's own repair places.
export POST_CTS_TCL = $(NC_REPO)/syn/hold_repair.tcl
export NC_HOLD_BUFFER_PERCENT = 100
