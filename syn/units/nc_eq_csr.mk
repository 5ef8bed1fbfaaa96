# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The 6,188 pins at 48 nm set the die, not the cells, so the die is sized
# for the pins with about 30 % to spare.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 100 100
export CORE_AREA = 2 2 98 98

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 240

# The tree alone clocks the registers at 116 to 135 ps at BC. Eight buffers
# ahead of it bring them to about 215 to 240 ps, so that the outputs hold at
# the border figure without hold buffers of their own.
export PRE_CTS_TCL = $(NC_REPO)/syn/clock_delay.tcl
export NC_CLOCK_DELAY_BUFFERS = 8
export NC_CLOCK_DELAY_CELL = BUFx4_ASAP7_75t_R

# Hold is repaired with 20 ps in hand, because the routed outputs come out
# faster at BC than their estimate after global routing.
export HOLD_SLACK_MARGIN = 20
