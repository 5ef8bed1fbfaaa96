# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock takes 200 ps of insertion, which keeps the outputs clear of
# hold at BC without buffers. There the tree comes out at 164 to 191 ps and
# the earliest output arrives at 226 ps. At WC the tree comes out at 290 to
# 338 ps, above the figure, so the inputs keep about 7,000 hold buffers.
export NC_CLOCK_INSERTION = 200
