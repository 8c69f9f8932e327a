# Sign-off figures of a routed block, run after the final report with its parasitics loaded

set report_file $::env(REPORTS_DIR)/blx_signoff.rpt
set report [open $report_file w]

# Nets left without wires
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

# Constraint faults: a port without its minimum or its maximum delay, a register clock pin without
# a clock, or a combinational loop. A missing minimum delay leaves that port's hold paths out of
# the hold slack instead of failing them, so each such line is counted, and one fails the run.
sta::redirect_string_begin
check_setup -verbose -no_input_delay -no_output_delay -no_clock -loops
set setup_text [sta::redirect_string_end]
puts $report "constraint_faults [llength [regexp -all -inline -line {^.*\S.*$} $setup_text]]"
if {$setup_text ne ""} {
  puts $setup_text
}

# Worst slack per corner, of all paths and of register-to-register paths alone. The second set
# leaves out the ports, whose budgets are estimates when a unit is laid out on its own.
proc internal_slack {corner delay} {
  set paths [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return n/a
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# Recovery (max) and removal (min) checks of the asynchronous sets and clears. The timer puts them
# in the path group asynchronous, and worst_slack counts them in setup and hold as well. A unit
# with such pins that shows no checked path has lost its reset timing, and the run then fails on
# n/a. A pin tied to a constant (the unused set of a cleared flop) has no check.
proc async_checks {corner delay} {
  set paths [find_timing_paths -to [all_registers -async_pins] -path_delay $delay -corner $corner \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return {n/a 0}
  }
  return [list [format %.1f [get_property [lindex $paths 0] slack]] [llength $paths]]
}

puts $report "async_pins [llength [all_registers -async_pins]]"
foreach corner $::env(CORNERS) {
  puts $report "setup_slack $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "hold_slack $corner [format %.1f [worst_slack -min -corner $corner]]"
  puts $report "internal_setup_slack $corner [internal_slack $corner max]"
  puts $report "internal_hold_slack $corner [internal_slack $corner min]"
  lassign [async_checks $corner max] slack checks
  puts $report "recovery_slack $corner $slack"
  puts $report "recovery_checks $corner $checks"
  lassign [async_checks $corner min] slack checks
  puts $report "removal_slack $corner $slack"
  puts $report "removal_checks $corner $checks"
}
close $report

# Worst reset paths in the log, with the corner of each
foreach corner $::env(CORNERS) {
  report_checks -to [all_registers -async_pins] -path_delay min_max -corner $corner -format full_clock
}
report_worst_slack -max
report_worst_slack -min
