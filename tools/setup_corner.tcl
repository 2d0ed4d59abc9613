# Worst setup slack per clock of a synthesized netlist at one corner, by the same wire estimate and
# ideal clocks as the report of synth.tcl, so at the slow corner it repeats that report's figures.
# Settings come from the environment: TIMING_TOP, TIMING_NETLIST, TIMING_SDC, TIMING_CORNER,
# TIMING_LIBS (stdcells first), SYN_TECH_LEF, SYN_LEFS, SYN_CLOCKS and TIMING_REPORT, to which one
# line per clock and one per crossing between two clocks are added. A clock or crossing without a
# slack figure stops the run with exit 1.

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "setup_corner.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

set corner [setting TIMING_CORNER]
set top [setting TIMING_TOP]
set scratch [setting TIMING_REPORT].$corner.paths

foreach lib [setting TIMING_LIBS] {
  read_liberty $lib
}
read_lef -tech [setting SYN_TECH_LEF]
foreach lef [setting SYN_LEFS] {
  read_lef -library $lef
}
read_verilog [setting TIMING_NETLIST]
link_design -as_written $top
read_sdc [setting TIMING_SDC]

set lines {}
foreach clock [setting SYN_CLOCKS] {
  report_checks -to [get_clocks $clock] -format end > $scratch
  set handle [open $scratch]
  set text [read $handle]
  close $handle
  if {![regexp {Endpoint (\S+), slack (-?[0-9.]+)} $text -> endpoint slack]} {
    puts stderr "setup_corner.tcl: no setup slack for $clock at the $corner corner"
    exit 1
  }
  lappend lines [format "%s %s setup worst slack %.3f ns to %s (synthesis estimate)" \
    $corner $clock $slack $endpoint]
}

# Crossings, each way, against their maximum delay in the SDC
foreach launch [setting SYN_CLOCKS] {
  foreach capture [setting SYN_CLOCKS] {
    if {$launch eq $capture} {
      continue
    }
    report_checks -from [get_clocks $launch] -to [get_clocks $capture] -format end > $scratch
    set handle [open $scratch]
    set text [read $handle]
    close $handle
    if {![regexp {Endpoint (\S+), slack (-?[0-9.]+)} $text -> endpoint slack]} {
      puts stderr "setup_corner.tcl: no crossing slack from $launch to $capture at the $corner corner"
      exit 1
    }
    lappend lines [format "%s %s->%s crossing worst slack %.3f ns to %s (synthesis estimate)" \
      $corner $launch $capture $slack $endpoint]
  }
}
file delete $scratch

set handle [open [setting TIMING_REPORT] a]
puts $handle [join $lines "\n"]
close $handle
