# Places the SRAM macros in one column at the left edge of the core, in pairs. The lower macro of a
# pair is mirrored so that its pins (all on the macro's bottom edge) face the upper one across a
# channel of standard cells; the pairs stand back to back. Uses the macros in name order.

set channel 50.0
set pair_gap 4.0
set edge_gap 5.0

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set row_height [expr {[[[lindex [$block getRows] 0] getSite] getHeight] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if {[llength $macros] == 0 || [llength $macros] % 2 != 0} {
  error "macro_place.tcl: expected an even number of macros, found [llength $macros]"
}

set master [[$block findInst [lindex $macros 0]] getMaster]
set macro_h [expr {[$master getHeight] / double($dbu)}]
set pair_h [expr {2 * $macro_h + $channel}]
set pairs [expr {[llength $macros] / 2}]
set column_h [expr {$pairs * $pair_h + ($pairs - 1) * $pair_gap}]
if {$column_h > $core_uy - $core_ly} {
  error "macro_place.tcl: the macro column ($column_h um) is taller than the core"
}

# Bottom of the column, centred and put on a row boundary
set y0 [expr {$core_ly + ($core_uy - $core_ly - $column_h) / 2.0}]
set y0 [expr {$core_ly + ceil(($y0 - $core_ly) / $row_height) * $row_height}]
set x [expr {$core_lx + $edge_gap}]
# Both macros of a pair and every pair start on a row boundary
set high_offset [expr {ceil(($macro_h + $channel) / $row_height) * $row_height}]
set pair_pitch [expr {ceil(($high_offset + $macro_h + $pair_gap) / $row_height) * $row_height}]

for {set pair 0} {$pair < $pairs} {incr pair} {
  set y_low [expr {$y0 + $pair * $pair_pitch}]
  set y_high [expr {$y_low + $high_offset}]
  place_macro -macro_name [lindex $macros [expr {2 * $pair}]] -location [list $x $y_low] -orientation MX
  place_macro -macro_name [lindex $macros [expr {2 * $pair + 1}]] -location [list $x $y_high] -orientation R0
}
