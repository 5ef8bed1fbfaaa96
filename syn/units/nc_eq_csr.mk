# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The 6,188 pins at 48 nm set the die, not the cells, so the die is sized
# for the pins with about 30 % to spare.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 100 100
export CORE_AREA = 2 2 98 98

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 140
