# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired to 20 ps rather than zero, because the fast-corner hold
# slack of the output ports ended within a few ps of zero without a margin.
export HOLD_SLACK_MARGIN = 20
