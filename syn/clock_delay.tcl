source [file join [file dirname [info script]] time_reset.tcl]

# A unit whose tree comes out well before its border figure at BC takes the
# difference as a chain of buffers ahead of the tree. On the clock the chain
# carries the rising edge alone, while a hold buffer on a data path is timed
# on its faster edge at BC and its slower one at WC, so the chain costs less
# setup slack for the same hold.
set chain_length $::env(NC_CLOCK_DELAY_BUFFERS)
set chain_cell $::env(NC_CLOCK_DELAY_CELL)
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    set clock_net [get_nets -of_objects $source]
    for {set i 0} {$i < $chain_length} {incr i} {
      insert_buffer -buffer_cell $chain_cell -net $clock_net \
        -buffer_name clock_delay -net_name clock_delay
    }
  }
}
