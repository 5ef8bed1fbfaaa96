# The flow's own slack metrics take the worst over every corner, so each
# corner is written on its own as well.
foreach corner $::env(CORNERS) {
  utl::metric_float "timing__setup__ws__corner:$corner" [worst_slack -max -corner $corner]
  utl::metric_float "timing__hold__ws__corner:$corner" [worst_slack -min -corner $corner]
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {![$net isSpecial] && $pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
utl::metric_int "route__net__unrouted" $unrouted
