# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The 6,188 pins at 48 nm set the die, not the cells, so the die is sized
# for the pins with about 30 % to spare.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 100 100
export CORE_AREA = 2 2 98 98

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 140

# The outputs leave before the border figure at BC, so hold takes more
# buffers than the flow's own repair places.
export POST_CTS_TCL = $(NC_REPO)/syn/hold_repair.tcl
export NC_HOLD_BUFFER_PERCENT = 100

# Hold is repaired with 40 ps in hand, because the routed outputs come out
# faster at BC than their estimate after global routing.
export HOLD_SLACK_MARGIN = 40
