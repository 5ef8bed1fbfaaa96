# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock keeps the 150 ps default. The tree comes out at 382 to
# 443 ps at WC and 215 to 266 ps at BC, so the inputs keep about 17,400 hold
# buffers.
