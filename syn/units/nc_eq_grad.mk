# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The port clock takes 320 ps of insertion, which keeps the 3,125 outputs
# clear of hold at BC without buffers, because the registers behind them are
# clocked late in a tree that comes out at 214 to 361 ps there. At WC the tree
# comes out at 370 to 624 ps, above the figure, so the inputs keep about
# 12,100 hold buffers.
export NC_CLOCK_INSERTION = 320

# Hold is repaired with 20 ps in hand, because nothing repairs it after
# detailed routing and the routed tree can come out faster than its estimate.
export HOLD_SLACK_MARGIN = 20
