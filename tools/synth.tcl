# Synthesis of one top at the slow corner, run by make synth through tools.mk.
# Settings come from the environment: SYN_TOP, SYN_FILELIST, SYN_LIBS (stdcells first, since the
# first Liberty sets the units, then macros), SYN_TECH_LEF, SYN_LEFS, SYN_SDC, SYN_CLOCKS,
# SYN_RESETS, SYN_THREADS and SYN_OUT, the folder for the netlist and reports. SYN_KEEP_NETS, if
# set, lists nets that keep their names in the netlist. SYN_STAGES, if set,
# names a folder for the design at its inner stages, which guides the equivalence check and does
# not change the netlist. SYN_AIM, if set, is the share of each period that synthesis aims at.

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

# Nets that the gate-level bench probes keep their names
if {[info exists ::env(SYN_KEEP_NETS)] && [string trim $::env(SYN_KEEP_NETS)] ne ""} {
  set_dont_touch [get_nets $::env(SYN_KEEP_NETS)]
}

set synth_options {}
if {[info exists ::env(SYN_STAGES)] && [string trim $::env(SYN_STAGES)] ne ""} {
  lappend synth_options -stages $::env(SYN_STAGES)
}
# Aim 5% inside each period. The build is otherwise just fast enough by its own layout
# estimate, while report_checks times the fan-out trees that layout will size at their
# smallest cells, so without room the reports show a few paths late. At 3% a one-line RTL
# change moved the reported slack by 0.3 ns.
# SYN_AIM, if set, replaces that share, for a unit synthesized alone whose arithmetic the
# layout estimate times further from report_checks (see README.rst).
set aim 0.95
if {[info exists ::env(SYN_AIM)] && [string trim $::env(SYN_AIM)] ne ""} {
  set aim $::env(SYN_AIM)
}
set_layout_estimate -figures [list aim $aim]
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

# Every endpoint within 0.3 ns of its clock, one line each
report_checks -slack_max 0.3 -path_count 100000 -format end > $out/near_critical.txt
