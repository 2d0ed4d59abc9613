# Worst hold slack of a synthesized netlist per corner and clock, before layout
#
# The clocks are ideal and no wire is estimated, so these figures only show which ends will need
# hold buffers. The clock tree and hold repair in the layout decide. Reset pins are not timed,
# because the reset nets get their buffers only in the layout.
# Settings come from the environment: TIMING_TOP, TIMING_NETLIST, TIMING_SDC, TIMING_SLOW_LIBS,
# TIMING_FAST_LIBS and TIMING_REPORT, to which one line per corner and clock is added. Negative
# slack is reported, not refused. A missing figure stops the run with exit 1.

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "hold_corners.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

set corners {slow fast}
define_corners {*}$corners
foreach corner $corners {
  foreach lib [setting [string toupper "TIMING_${corner}_LIBS"]] {
    read_liberty -corner $corner $lib
  }
}
read_verilog [setting TIMING_NETLIST]
link_design [setting TIMING_TOP]
read_sdc [setting TIMING_SDC]
set sta_recovery_removal_checks_enabled 0

set clocks [lsort [lmap clock [all_clocks] {get_name $clock}]]
if {[llength $clocks] == 0} {
  puts stderr "hold_corners.tcl: no clocks"
  exit 1
}

set lines {}
foreach corner $corners {
  foreach clock $clocks {
    set ends [find_timing_paths -path_delay min -scenes $corner -to [get_clocks $clock] \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts stderr "hold_corners.tcl: $corner $clock: no timed path"
      exit 1
    }
    set slack [get_property [lindex $ends 0] slack]
    if {![string is double -strict $slack]} {
      puts stderr "hold_corners.tcl: $corner $clock: slack '$slack' is not a number"
      exit 1
    }
    lappend lines [format "%s %s hold worst slack %.3f ns to %s (ideal clocks, no wires)" \
      $corner $clock $slack [get_full_name [get_property [lindex $ends 0] endpoint]]]
  }
}

set handle [open [setting TIMING_REPORT] a]
puts $handle [join $lines "\n"]
close $handle
