# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The unit is bound by cell area, not by its 5,264 pins. Repair and hold
# buffers take the rows from 55 to about 62 percent full.
export CORE_UTILIZATION = 55
export PLACE_DENSITY = 0.65

# The port clock keeps the 150 ps default. The tree comes out at 360 to
# 417 ps at WC and 197 to 239 ps at BC, further apart than the port budgets
# can absorb: at 270 ps the tag outputs ended 9.9 ps short of hold at BC and at
# 320 ps 36.7 ps short, so the inputs keep their hold buffers instead.
