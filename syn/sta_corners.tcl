# Static timing of a synthesized netlist at one corner, run once per corner
# Inputs come from the environment: STA_CORNER (ss or ff), STA_TOP,
# STA_NETLIST, STA_SDC, STA_LIBS (macros last) and STA_REPORTS (a folder).
# Setup is judged at ss and hold at ff, both from the one SDC.

foreach name {STA_CORNER STA_TOP STA_NETLIST STA_SDC STA_LIBS STA_REPORTS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta_corners: $name is not set"
    exit 1
  }
}
set corner $::env(STA_CORNER)
if {$corner eq "ss"} {
  set check max
  set check_name setup
} elseif {$corner eq "ff"} {
  set check min
  set check_name hold
} else {
  puts stderr "sta_corners: STA_CORNER must be ss or ff, not $corner"
  exit 1
}
set reports $::env(STA_REPORTS)
file mkdir $reports

# One session per corner: the fast-corner cells carry timing arcs that the
# slow-corner cells lack, so two corners in one session would mix their tables.
foreach library $::env(STA_LIBS) {
  read_liberty $library
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Checks
# No parasitics exist before layout, so wires count by pin load alone.
set summary [open [file join $reports sta_${check_name}_${corner}.sum] w]
puts $summary "corner $corner"
puts $summary "top $::env(STA_TOP)"
puts $summary [format "${check_name}_wns %.1f" [worst_slack -$check]]
puts $summary [format "${check_name}_tns %.1f" [total_negative_slack -$check]]
# Pins over the libraries' slew and load limits: synthesis leaves the buffer
# trees of a large design to layout, whose repair fixes these
puts $summary "max_slew_violations [sta::max_slew_violation_count]"
puts $summary "max_capacitance_violations [sta::max_capacitance_violation_count]"
close $summary

sta::redirect_file_begin [file join $reports sta_${check_name}_${corner}.rpt]
report_checks -path_delay $check -group_path_count 10 -fields {slew cap fanout} -digits 1
sta::redirect_file_end

sta::redirect_file_begin [file join $reports sta_constraints_${corner}.txt]
check_setup -verbose -unconstrained_endpoints -no_clock -multiple_clock -loops -generated_clocks
sta::redirect_file_end
