# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired with 30 ps in hand. The outputs leave straight from
# registers, and at the fast corner their clock arrives well before the
# 150 ps insertion of the virtual port clock, so every output sits near its
# hold limit. The routed clock tree comes out faster than its estimate,
# which takes about 7 ps of output hold slack after routing.
export HOLD_SLACK_MARGIN = 30
