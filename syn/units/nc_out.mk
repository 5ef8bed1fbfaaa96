# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired with 40 ps in hand, because the routed clock tree comes
# out faster than its estimate, which takes about 20 ps of output hold slack
# after routing.
export HOLD_SLACK_MARGIN = 40

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 150
