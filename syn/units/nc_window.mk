# pins on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The unit is bound by cell area, not by its 5,264 pins. Repair and hold
# buffers take the rows from 55 to about 62 percent full.
export CORE_UTILIZATION = 55
export PLACE_DENSITY = 0.65

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 150
