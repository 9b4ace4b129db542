# Per-corner slack, open nets and constraint gaps, written after the final report
set report [open $::env(REPORTS_DIR)/6_checks.rpt w]

foreach corner $::env(CORNERS) {
  puts $report "setup_ws $corner [format %.2f [worst_slack -max -corner $corner]]"
  puts $report "setup_tns $corner [format %.2f [total_negative_slack -max -corner $corner]]"
  puts $report "hold_ws $corner [format %.2f [worst_slack -min -corner $corner]]"
  puts $report "hold_tns $corner [format %.2f [total_negative_slack -min -corner $corner]]"
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 20 } {
      puts $report "unrouted_net [$net getName]"
    }
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"

# Ports without delays, endpoints without a check
# check_setup returns 1 when it finds nothing to report
set clean [check_setup -verbose -no_input_delay -unconstrained_endpoints -no_clock]
puts $report "constraint_gaps [expr { $clean ? 0 : 1 }]"

close $report
