set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_top [ord::dbu_to_microns [$core yMax]]

set searches {}
set register_files {}
foreach inst [$block getInsts] {
  switch [[$inst getMaster] getName] {
    nc_eq_search { lappend searches [$inst getName] }
    fakeregfile_64x64 { lappend register_files [$inst getName] }
  }
}

# Searches side by side along the top of the core, ports facing the rows
# below. Their halos meet, because a sliver of rows between them would be
# out of reach of the power stripes.
set x [expr {$core_left + 2}]
foreach name [lsort $searches] {
  set master [[$block findInst $name] getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  place_macro -macro_name $name -location [list $x [expr {$core_top - 2 - $height}]] -orientation R0
  set x [expr {$x + $width + 4}]
}

# Register files of the delay line in a row along the bottom, pins facing
# right. The gaps leave room for their pins and for power stripes.
set gap 20
set count [llength $register_files]
if {$count > 0} {
  set master [[$block findInst [lindex $register_files 0]] getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set span [expr {$count * $width + ($count - 1) * $gap}]
  set x [expr {($core_left + $core_right - $span) / 2}]
  foreach name [lsort $register_files] {
    place_macro -macro_name $name -location [list $x [expr {$core_bottom + 2}]] -orientation MY
    set x [expr {$x + $width + $gap}]
  }
}
