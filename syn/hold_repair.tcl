# Hold repair in the flow stops at a fifth of the instances, which a unit
# whose inputs mostly enter registers at once can reach before every input
# holds. This pass after clock tree synthesis takes the rest.
set hold_args [list -hold -max_buffer_percent $::env(NC_HOLD_BUFFER_PERCENT)]
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  lappend hold_args -hold_margin $::env(HOLD_SLACK_MARGIN)
}
repair_timing {*}$hold_args
detailed_placement
check_placement -verbose
