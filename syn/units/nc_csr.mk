# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock takes 70 ps of insertion, which keeps every output clear of
# hold at BC, where the tree comes out at 79 to 92 ps. At WC the tree comes
# out at 150 to 176 ps, above the figure, so 173 inputs keep hold buffers.
export NC_CLOCK_INSERTION = 70
