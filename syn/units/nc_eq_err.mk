# The two carrier searches are the routed search, placed as macros from its
# abstract and the timing models of each corner.
NC_SEARCH_DIR = $(WORK_HOME)/../nc_eq_search/results/$(PLATFORM)/nc_eq_search/base
export ADDITIONAL_LEFS += $(NC_SEARCH_DIR)/nc_eq_search.lef
export ADDITIONAL_GDS = $(NC_SEARCH_DIR)/6_final.gds
export WC_LIB_FILES += $(NC_SEARCH_DIR)/nc_eq_search_WC.lib
export BC_LIB_FILES += $(NC_SEARCH_DIR)/nc_eq_search_BC.lib

# The searches sit side by side along the top and the rest of the unit in the
# rows below them, where both searches and the unit have their ports.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 801 476
export CORE_AREA = 2 2 799 474
export MACRO_PLACEMENT_TCL = $(NC_REPO)/syn/place_macros.tcl
export IO_CONSTRAINTS = $(NC_REPO)/syn/pins_bottom.tcl
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PDN_TCL = $(NC_REPO)/syn/pdn_macros.tcl

# Hold is repaired with 10 ps in hand, because the routed tree comes out
# faster than its estimate before detailed routing.
export HOLD_SLACK_MARGIN = 10

# ideal clock latency until the tree is built
export NC_CLOCK_INSERTION = 400

# The tree leaves the searches' own insertion out of its balance, so the
# unit's registers are clocked early, as in a unit without macros. Built out
# to the searches, it spread them from 180 to 960 ps at WC, and the hold delay
# of the bank inputs for the late registers then also lengthened the square of
# the grid step into the early ones. The hold delay goes to the searches'
# inputs instead, where their models leave room for it.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_insertion_delay

# Hold at the border figure takes more buffers than the flow's own repair
# places, so a second pass follows clock tree synthesis.
export POST_CTS_TCL = $(NC_REPO)/syn/hold_repair.tcl
export NC_HOLD_BUFFER_PERCENT = 100
