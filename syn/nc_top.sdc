# asap7 time unit is 1 ps
set clock_period 2083
set clock_port i_clk
set reset_port i_rst_n

# Every unit of a block is laid out against the same two border figures, so
# that the unit that drives a border and the unit that takes it are held to
# the same times. The block's clock is taken to reach every unit's clock pin
# at once. A border signal may change from border_clock ps after the edge on,
# and it has settled half a period after the edge. Each side keeps the clock
# uncertainty for itself, so a border keeps 20 ps of hold and 80 ps of setup
# for the wires and the clock skew between the units.
set border_clock 150
set border_settle [expr {0.5 * $clock_period}]
if {[info exists ::env(NC_BORDER_CLOCK)] && $::env(NC_BORDER_CLOCK) ne ""} {
  set border_clock $::env(NC_BORDER_CLOCK)
}

# estimate of the unit's own tree, until the tree is built
set clock_insertion $border_clock
if {[info exists ::env(NC_CLOCK_INSERTION)] && $::env(NC_CLOCK_INSERTION) ne ""} {
  set clock_insertion $::env(NC_CLOCK_INSERTION)
}

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# The neighbouring units' registers, timed as if clocked at the border figure
# with no delay before or after them.
create_clock -name io_clk -period $clock_period
set_clock_latency -source $border_clock [get_clocks io_clk]

# The propagated clock replaces this figure from clock tree synthesis on.
set_clock_latency $clock_insertion [get_clocks core_clk]

set_clock_uncertainty -setup 40 [get_clocks {core_clk io_clk}]
set_clock_uncertainty -hold 10 [get_clocks {core_clk io_clk}]

set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]

# port budgets
set input_delay_max [expr {$border_settle - $border_clock}]
set output_delay_max [expr {$clock_period - $border_settle + $border_clock}]

set_input_delay -clock io_clk -max $input_delay_max $input_ports
set_input_delay -clock io_clk -min 0 $input_ports
set_output_delay -clock io_clk -max $output_delay_max $output_ports
set_output_delay -clock io_clk -min 0 $output_ports

# Two kinds of border settle earlier or later than half a period, with the
# same figure on both sides. The banks of a register unit (o_banks, i_banks)
# and the frames and bins that the compensator's units hand on (o_data,
# o_bins, o_x_frame, o_y_frame) leave straight from registers and have settled
# after three tenths of the period. This leaves the banks' hold buffers room at
# WC and the first butterflies of a transform most of the cycle. The frequency
# estimate and error power that the register unit reads back (o_freq, o_epm)
# and the errors of the adaptation lanes (o_err_*) reach registers through at
# most a read multiplexer on the receiving side, and may take four fifths,
# because the error unit forms them in registers that its tree clocks late.
set bank_inputs [get_ports -quiet -regexp {i_(banks|data|bins)(\[.*)?}]
set bank_outputs [get_ports -quiet -regexp {o_(banks|data|bins|[xy]_frame)(\[.*)?}]
set readback_inputs [get_ports -quiet -regexp {i_(freq|epm|err_[xy]_[iq])(\[.*)?}]
set readback_outputs [get_ports -quiet -regexp {o_(freq|epm|err_[xy]_[iq])(\[.*)?}]
foreach {ports settle} [list $bank_inputs 0.3 $readback_inputs 0.8] {
  if {[llength $ports] > 0} {
    set_input_delay -clock io_clk -max [expr {$settle * $clock_period - $border_clock}] $ports
  }
}
foreach {ports settle} [list $bank_outputs 0.3 $readback_outputs 0.8] {
  if {[llength $ports] > 0} {
    set_output_delay -clock io_clk -max [expr {(1 - $settle) * $clock_period + $border_clock}] $ports
  }
}

# The APB port and the reset are the block's own, not borders between its
# units. The error of a transfer is decoded in its access cycle, and the reset
# fans out to every register of a unit, so these ports keep budgets of a fifth
# of the period on each side for the logic outside the block.
set block_inputs [get_ports -quiet {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* i_rst_n}]
set block_outputs [get_ports -quiet {o_pready o_prdata* o_pslverr}]
if {[llength $block_inputs] > 0} {
  set_input_delay -clock io_clk -max [expr {0.2 * $clock_period}] $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock io_clk -max [expr {0.2 * $clock_period}] $block_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 3.0 $output_ports

# The reset net has no buffer tree until placement, so it is cut here and
# timed again from placement on by syn/time_reset.tcl.
set_false_path -from [get_ports $reset_port]
