# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The 2,311 pins at 48 nm set the die, not the cells, so the die is sized
# for the pins with about 30 % to spare. The shared utilization is
# cleared because the flow takes only one way to size the floorplan.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 36 36
export CORE_AREA = 2 2 34 34

# The port clock keeps the 150 ps default. At 96 ps, about the unit's own tree
# at WC, the outputs ended 1.7 ps short of hold at BC, where the tree comes out
# at 43 to 51 ps, so the inputs keep their hold buffers instead.
