source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(BMX_STAGE)] ? $::env(BMX_STAGE) : "3_place"}]
load_design $stage.odb $stage.sdc
estimate_parasitics -placement

proc worst_slack_at { scene path_delay } {
  set path_ends [find_timing_paths -path_delay $path_delay -scenes $scene -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    error "no constrained path at $scene"
  }
  return [get_property [lindex $path_ends 0] slack]
}

set report [open $::env(REPORTS_DIR)/bmx_place_timing.txt w]
puts $report "unit $::env(DESIGN_NAME) stage $stage"
puts $report "instances [sta::network_leaf_instance_count]"
puts $report [format "wc_setup_wns_ps %.0f" [worst_slack_at WC max]]
puts $report [format "wc_setup_tns_ps %.0f" [sta::total_negative_slack -scene WC -max]]
puts $report [format "bc_hold_wns_ps %.0f" [worst_slack_at BC min]]

# five worst endpoints at the slow corner, with the cells on each path
set path_ends [find_timing_paths -path_delay max -scenes WC -group_path_count 5 \
  -endpoint_path_count 1 -sort_by_slack]
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" && ![$pin is_top_level_port] } {
      lappend cells [get_property [$pin instance] ref_name]
    }
  }
  puts $report "path $start -> $end slack [format %.0f [get_property $path_end slack]] cells [llength $cells]: [join $cells { }]"
}
close $report

report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/bmx_place_paths.txt
