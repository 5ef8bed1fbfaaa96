# asap7 time unit is 1 ps
set clock_period 2083
set clock_port i_clk
set reset_port i_rst_n
set clock_insertion 150

# each unit's layout settings give its own tree's insertion
if {[info exists ::env(NC_CLOCK_INSERTION)] && $::env(NC_CLOCK_INSERTION) ne ""} {
  set clock_insertion $::env(NC_CLOCK_INSERTION)
}

# port budgets
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 60
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# The neighbouring blocks' registers hang on the same clock tree, so the
# ports are timed against a virtual clock with about our own insertion delay.
# Without it every input bit needs hold buffers once the tree is built.
create_clock -name io_clk -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks io_clk]

# Until the tree is built the core clock gets the same insertion as an ideal
# latency, so the ports are timed alike before and after it. The propagated
# clock replaces this figure from clock tree synthesis on.
set_clock_latency $clock_insertion [get_clocks core_clk]

set_clock_uncertainty -setup 40 [get_clocks {core_clk io_clk}]
set_clock_uncertainty -hold 10 [get_clocks {core_clk io_clk}]

set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]

set_input_delay -clock io_clk -max $input_delay_max $input_ports
set_input_delay -clock io_clk -min $input_delay_min $input_ports
set_output_delay -clock io_clk -max $output_delay_max $output_ports
set_output_delay -clock io_clk -min $output_delay_min $output_ports

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 3.0 $output_ports

# The reset net has no buffer tree until placement, so it is cut here and
# timed again from placement on by syn/time_reset.tcl.
set_false_path -from [get_ports $reset_port]
