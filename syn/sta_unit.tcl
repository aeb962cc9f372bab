set out $::env(SYNTH_OUT)
set unit $::env(SYNTH_UNIT)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYNTH_NETLIST)
link_design $unit
read_sdc syn/bmx.sdc

# the reset tree is built at placement, so before it only data paths are timed
set reset [get_ports -quiet rst_n]
if { [llength $reset] > 0 } {
  set_false_path -from $reset
}

# model of the ports for the top
write_timing_model -library_name ${unit}_model $out/$unit.lib

# the paths between registers and macros are the same in every instance, and
# the paths through the ports are timed in the top against the model
set_false_path -from [all_inputs]
set_false_path -to [all_outputs]
set path_ends [find_timing_paths -path_delay max -group_path_count 1]
if { [llength $path_ends] == 0 } {
  error "no internal path in $unit"
}
set worst [get_property [lindex $path_ends 0] slack]
set total 0.0
set failing 0
if { $worst < 0 } {
  foreach path_end [find_timing_paths -path_delay max -group_path_count 10000000 \
    -endpoint_path_count 1 -slack_max 0] {
    set total [expr {$total + [get_property $path_end slack]}]
    incr failing
  }
}
set report [open $out/$unit.slack.txt w]
puts $report [format "%s %.0f %.0f %d" $unit $worst $total $failing]
close $report
report_checks -path_delay max -fields {fanout} -digits 1 > $out/$unit.paths.txt
