# Checks a finished layout: every net routed, no router DRC violation, no negative setup or hold
# slack at any corner for any clock, and no negative slack on the crossings between the clocks.
# Run by the flow's `run` target, so the flow's variables are set.
# Writes pnr_check.txt in the reports folder; its last line is "pnr check: pass" or
# "pnr check: fail". A missing file or number is a failure.

source $::env(SCRIPTS_DIR)/load.tcl

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set summary_path $reports/pnr_check.txt
set lines {}
set failures 0

proc note {text} {
  lappend ::lines $text
  puts "pnr check: $text"
}

proc fail {text} {
  incr ::failures
  note "FAIL $text"
}

proc finish {} {
  if {$::failures == 0} {
    set verdict "pnr check: pass"
  } else {
    note "$::failures failures"
    set verdict "pnr check: fail"
  }
  lappend ::lines $verdict
  puts $verdict
  set handle [open $::summary_path w]
  puts $handle [join $::lines "\n"]
  close $handle
  exit [expr {$::failures == 0 ? 0 : 1}]
}

foreach name {6_final.odb 6_final.sdc 6_final.spef 6_final.gds} {
  if {![file exists $results/$name]} {
    fail "missing $name"
  }
}
if {![file exists $reports/5_route_drc.rpt]} {
  fail "missing 5_route_drc.rpt"
}
if {$failures > 0} {
  finish
}

# Router DRC: the router's last count in its log, and its report, which lists the violations left
set route_log $::env(LOG_DIR)/5_2_route.log
if {![file exists $route_log]} {
  fail "missing 5_2_route.log"
  finish
}
set handle [open $route_log]
set counts [regexp -all -inline -line {Number of violations = (\d+)} [read $handle]]
close $handle
if {[llength $counts] == 0} {
  fail "no violation count in 5_2_route.log"
} else {
  set drc_count [lindex $counts end]
  note "router drc violations: $drc_count"
  if {$drc_count != 0} {
    fail "router drc violations: $drc_count"
  }
}
if {[file size $reports/5_route_drc.rpt] != 0} {
  set handle [open $reports/5_route_drc.rpt]
  set records [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  fail "5_route_drc.rpt is not empty ($records violation records)"
}

load_design 6_final.odb 6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

if {[design_is_routed]} {
  note "all nets routed: yes"
} else {
  fail "all nets routed: no"
  design_is_routed -verbose
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set std_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] ne "CORE_SPACER"} {
    set std_area [expr {$std_area + $area}]
  }
}
note [format "core area %.0f um2, macros %.0f um2, standard cells %.0f um2, utilization %.1f%% (cells over core less macros)" \
  $core_area $macro_area $std_area [expr {100.0 * $std_area / ($core_area - $macro_area)}]]

set corners $::env(CORNERS)
if {[llength $corners] < 2} {
  fail "fewer than two corners: $corners"
}
set clocks [lsort [lmap clock [all_clocks] {get_name $clock}]]
if {[llength $clocks] == 0} {
  fail "no clocks"
}
foreach corner $corners {
  foreach clock $clocks {
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -scenes $corner -to [get_clocks $clock] \
        -group_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        fail "$corner $clock $check: no timed path"
        continue
      }
      set slack [get_property [lindex $ends 0] slack]
      if {![string is double -strict $slack]} {
        fail "$corner $clock $check: slack '$slack' is not a number"
        continue
      }
      set text [format "%s %s %s worst slack %.3f ns to %s" $corner $clock $check $slack \
        [get_full_name [get_property [lindex $ends 0] endpoint]]]
      if {$slack < 0} {
        fail $text
      } else {
        note $text
      }
    }
  }
}

# Crossings, each way, against their maximum delay in the SDC
foreach corner $corners {
  foreach launch $clocks {
    foreach capture $clocks {
      if {$launch eq $capture} {
        continue
      }
      set ends [find_timing_paths -path_delay max -scenes $corner -from [get_clocks $launch] \
        -to [get_clocks $capture] -group_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        fail "$corner $launch->$capture crossing: no timed path"
        continue
      }
      set slack [get_property [lindex $ends 0] slack]
      if {![string is double -strict $slack]} {
        fail "$corner $launch->$capture crossing: slack '$slack' is not a number"
        continue
      }
      set text [format "%s %s->%s crossing worst slack %.3f ns to %s" $corner $launch $capture \
        $slack [get_full_name [get_property [lindex $ends 0] endpoint]]]
      if {$slack < 0} {
        fail $text
      } else {
        note $text
      }
    }
  }
}

finish
