# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The 2,311 pins at 48 nm set the die, not the cells, so the die is sized
# for the pins with about 30 % to spare. The shared utilization is
# cleared because the flow takes only one way to size the floorplan.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 36 36
export CORE_AREA = 2 2 34 34

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 150
