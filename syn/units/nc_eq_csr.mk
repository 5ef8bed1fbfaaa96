# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The 6,188 pins at 48 nm set the die, not the cells, so the die is sized
# for the pins with about 30 % to spare.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 100 100
export CORE_AREA = 2 2 98 98

# The port clock takes 140 ps of insertion, which keeps the outputs clear of
# hold at BC. There the tree comes out at 94 to 111 ps and the earliest output
# arrives at 162 ps. At WC the tree comes out at 174 to 205 ps, above the
# figure, so the inputs keep 114 hold buffers, against 254 at 120 ps. The
# few buffers that reach an output sit on paths from an input.
export NC_CLOCK_INSERTION = 140
