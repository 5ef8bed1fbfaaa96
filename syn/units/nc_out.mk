# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock keeps 150 ps of insertion. The tree comes out at 117 to
# 205 ps at WC and 68 to 117 ps at BC, so the inputs that reach its late
# registers keep hold buffers at WC and the outputs that leave its early
# ones keep them at BC.
export NC_CLOCK_INSERTION = 150

# Hold is repaired with 40 ps in hand, because the routed clock tree comes
# out faster than its estimate, which takes about 20 ps of output hold slack
# after routing.
export HOLD_SLACK_MARGIN = 40
