# Synthesis of one top at the slow corner, run by make synth through tools.mk.
# Settings come from the environment: SYN_TOP, SYN_FILELIST, SYN_LIBS (stdcells first, since the
# first Liberty sets the units, then macros), SYN_TECH_LEF, SYN_LEFS, SYN_SDC, SYN_CLOCKS,
# SYN_RESETS, SYN_THREADS and SYN_OUT, the folder for the netlist and reports. SYN_STAGES, if set,
# names a folder for the design at its inner stages, which guides the equivalence check and does
# not change the netlist.

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

proc read_file_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line ne ""} {
      lappend files $line
    }
  }
  close $handle
  return $files
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
file mkdir $out

set_thread_count [setting SYN_THREADS]
foreach lib [setting SYN_LIBS] {
  read_liberty $lib
}
read_lef -tech [setting SYN_TECH_LEF]
foreach lef [setting SYN_LEFS] {
  read_lef -library $lef
}

# Registers keep the polarity of the source so that netlist checks can name stored values
set_design_rules -same_polarity
set_reset_inputs [setting SYN_RESETS]
read_rtl -top $top {*}[read_file_list [setting SYN_FILELIST]]
link_design $top
read_sdc [setting SYN_SDC]

set synth_options {}
if {[info exists ::env(SYN_STAGES)] && [string trim $::env(SYN_STAGES)] ne ""} {
  lappend synth_options -stages $::env(SYN_STAGES)
}
synthesize {*}$synth_options
write_netlist $out/$top.v

set report $out/report.txt
report_results > $report
foreach clock [setting SYN_CLOCKS] {
  set handle [open $report a]
  puts $handle "worst setup path to $clock:"
  close $handle
  report_checks -to [get_clocks $clock] -format end >> $report
}
report_cell_usage > $out/cells.txt
report_checks -path_count 10 > $out/paths.txt
