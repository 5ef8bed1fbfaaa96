# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 200
