source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

proc worst_slack_at { scene path_delay } {
  set path_ends [find_timing_paths -path_delay $path_delay -scenes $scene -group_path_count 1 \
    -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    error "no constrained path at $scene"
  }
  return [get_property [lindex $path_ends 0] slack]
}

# a signal net with two or more pins and no wire is unrouted
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}

# the detailed router's own count after its last iteration
set metrics [open $::env(LOG_DIR)/5_2_route.json]
set text [read $metrics]
close $metrics
if { ![regexp {"detailedroute__route__drc_errors": *([0-9]+)} $text -> violations] } {
  error "no router violation count in 5_2_route.json"
}
if { ![regexp {"detailedroute__antenna__violating__nets": *([0-9]+)} $text -> antenna_nets] } {
  error "no antenna count in 5_2_route.json"
}

set report [open $::env(REPORTS_DIR)/bmx_route_checks.txt w]
puts $report "unit $::env(DESIGN_NAME) stage 6_final"
puts $report "instances [sta::network_leaf_instance_count]"
puts $report "unrouted_nets $unrouted"
puts $report "drc_violations $violations"
puts $report "antenna_violating_nets $antenna_nets"
puts $report [format "wc_setup_wns_ps %.0f" [worst_slack_at WC max]]
puts $report [format "wc_setup_tns_ps %.0f" [sta::total_negative_slack -scene WC -max]]
puts $report [format "wc_hold_wns_ps %.0f" [worst_slack_at WC min]]
puts $report [format "bc_setup_wns_ps %.0f" [worst_slack_at BC max]]
puts $report [format "bc_hold_wns_ps %.0f" [worst_slack_at BC min]]
close $report

report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/bmx_route_setup.txt
report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/bmx_route_hold.txt
