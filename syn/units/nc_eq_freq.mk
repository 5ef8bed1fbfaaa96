# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock takes 165 ps, between the tree at BC (91 to 110 ps) and at
# WC (164 to 196 ps). The inputs keep 271 hold buffers, against 320 at 140 ps,
# and the outputs already take 17 at BC, so a higher figure would move the
# buffers to the outputs.
export NC_CLOCK_INSERTION = 165
