# Layout sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_file $::env(REPORTS_DIR)/signoff.txt
set constraint_file $::env(REPORTS_DIR)/signoff_constraints.txt
set handle [open $report_file w]

# Slack at each corner
foreach corner $::env(CORNERS) {
  puts $handle "setup_slack $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $handle "hold_slack $corner [format %.1f [worst_slack -min -corner $corner]]"
  puts $handle "setup_tns $corner [format %.1f [total_negative_slack -max -corner $corner]]"
  puts $handle "hold_tns $corner [format %.1f [total_negative_slack -min -corner $corner]]"
}

# Ports without delays, unclocked registers, untimed ends and loops
# Every line that the check writes is one finding.
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -no_clock -loops > $constraint_file
set constraint_handle [open $constraint_file r]
set findings 0
foreach line [split [read $constraint_handle] "\n"] {
  if {[string trim $line] ne ""} {
    incr findings
  }
}
close $constraint_handle
puts $handle "constraint_findings $findings"

# Signal nets left without a wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "signal_nets $nets"
puts $handle "unrouted_nets $unrouted"

close $handle
puts "wrote $report_file"
