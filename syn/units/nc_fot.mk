# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock takes 97 ps of insertion, about the unit's own tree at WC
# (78 to 100 ps). The tree comes out at 49 to 65 ps at BC, and the ports meet
# hold at both corners without buffers.
export NC_CLOCK_INSERTION = 97
