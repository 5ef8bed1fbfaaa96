# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock keeps the 150 ps default. The tree comes out at 321 to
# 365 ps at WC and 176 to 200 ps at BC, so the inputs keep about 33,000 hold
# buffers. A figure near the WC tree would move them to the tap outputs at BC.
