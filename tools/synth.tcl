# Synthesis of one top at the slow corner, with reports for tools/check_reports.py
# gatesyn tools/synth.tcl TOP OUTPUT_FOLDER SDC FILE_LIST THREADS LIBRARY..
# (standard cell libraries first, macro libraries last)

if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP OUTPUT_FOLDER SDC FILE_LIST THREADS LIBRARY.."
  exit 2
}
lassign $argv top output_folder sdc_file file_list threads
set libraries [lrange $argv 5 end]

# Sources of a file list, nested lists expanded in place
proc list_sources {file_list} {
  set sources {}
  set channel [open $file_list r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[list_sources $nested]
    } else {
      lappend sources $line
    }
  }
  return $sources
}

set report_folder [file join $output_folder reports]
file mkdir $report_folder

set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}

# Registers hold the value of the source, so equivalence checks can pair them.
# Reset gates only where a register would else keep x, for gate-level runs
# that start from unknown values.
set_design_rules -same_polarity
set_reset_gates -where_needed
set_memory_limit 4096

# Buffer trees, also on wide nets to register and macro pins, are built here
# and kept, so that the netlist can be timed as it stands before layout.
# gatesyn builds each add as the slowest one that it expects to fit, which
# left the wide adds of the inverter a few ps over the clock in its own
# estimate (FLOW-040), so it aims at 99% of the period.
set_layout_estimate -figures {hand_over 0 pin_trees 4 aim 0.99}

read_rtl -top $top {*}[list_sources $file_list]
read_sdc $sdc_file

# The inner stages guide the equivalence check of this same netlist
synthesize -stages [file join $output_folder stages]

write_netlist [file join $output_folder $top.v]
report_results > [file join $report_folder results.rpt]
report_memories > [file join $report_folder memories.rpt]
report_estimate -path_count 4 > [file join $report_folder estimate.rpt]
report_checks -path_count 20 -format end > [file join $report_folder checks_end.rpt]
report_checks -path_count 5 > [file join $report_folder checks.rpt]
report_cell_usage > [file join $report_folder cells.rpt]
report_self_check > [file join $report_folder self_check.rpt]
