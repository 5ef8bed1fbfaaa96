# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock takes 85 ps of insertion, which keeps every output clear of
# hold at BC, where the tree comes out at 66 to 76 ps. At WC the tree comes
# out at 121 to 146 ps, so 17 inputs keep hold buffers.
export NC_CLOCK_INSERTION = 85
