# The flow's own slack metrics take the worst over every corner, so each
# corner is written on its own as well.
foreach corner $::env(CORNERS) {
  utl::metric_float "timing__setup__ws__corner:$corner" [worst_slack -max -corner $corner]
  utl::metric_float "timing__hold__ws__corner:$corner" [worst_slack -min -corner $corner]
}

# signal nets with two or more pins, and those of them with no wire
set connected 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {[$net isSpecial] || $pins < 2} {
    continue
  }
  incr connected
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
utl::metric_int "route__net__connected" $connected
utl::metric_int "route__net__unrouted" $unrouted

# clock tree insertion of each corner, earliest and latest register
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clock core_clk -corner $corner
  set latency_text [sta::redirect_string_end]
  set earliest ""
  set latest ""
  foreach {line early late} [regexp -all -inline -line {^\s*([0-9.]+)\s+([0-9.]+)\s+latency$} $latency_text] {
    if {$earliest eq "" || $early < $earliest} { set earliest $early }
    if {$latest eq "" || $late > $latest} { set latest $late }
  }
  if {$latest eq ""} {
    utl::error FLW 901 "no clock latency of core_clk at $corner"
  }
  utl::metric_float "clock__insertion__min__corner:$corner" $earliest
  utl::metric_float "clock__insertion__max__corner:$corner" $latest
}

# hold buffers on paths from an input port or to an output port
set hold_buffers 0
set input_hold_buffers 0
set output_hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![string match hold* [$inst getName]]} {
    continue
  }
  incr hold_buffers
  set cell [get_cells [$inst getName]]
  set input_pin [get_pins -of_objects $cell -filter "direction == input"]
  set output_pin [get_pins -of_objects $cell -filter "direction == output"]
  foreach start [get_fanin -to $input_pin -startpoints_only -flat] {
    if {[string first / [get_full_name $start]] < 0} {
      incr input_hold_buffers
      break
    }
  }
  foreach end [get_fanout -from $output_pin -endpoints_only -flat] {
    if {[string first / [get_full_name $end]] < 0} {
      incr output_hold_buffers
      break
    }
  }
}
utl::metric_int "timing__hold_buffers" $hold_buffers
utl::metric_int "timing__hold_buffers__input_ports" $input_hold_buffers
utl::metric_int "timing__hold_buffers__output_ports" $output_hold_buffers

# the router's design rule check of the final layout, fill included
set drc_report $::env(REPORTS_DIR)/6_final_drc.rpt
drt::check_drc -output_file $drc_report -marker_name final_drc
set drc_category [[ord::get_db_block] findMarkerCategory final_drc]
if {$drc_category eq "NULL"} {
  utl::error FLW 902 "the design rule check of the final layout recorded nothing"
}
utl::metric_int "drc__final__count" [$drc_category getMarkerCount]
