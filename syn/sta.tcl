set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set repeated $::env(SYNTH_REPEATED)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach unit $repeated {
  read_liberty $out/$unit.lib
}
read_verilog $::env(SYNTH_NETLIST)
link_design $top
read_sdc syn/bmx.sdc

# the reset tree is built at placement, so before it only data paths are timed
set_false_path -from [get_ports rst_n]

# cells and macros of each repeated unit, from its own run
foreach unit $repeated {
  set file [open $out/$unit.cells.txt]
  lassign [gets $file] name unit_cells($unit) unit_macros($unit)
  close $file
  if { $name ne $unit || ![string is integer -strict $unit_macros($unit)] } {
    error "unparsed $out/$unit.cells.txt"
  }
}

# leaf cells and macros under each top-level instance, with every instance of
# a repeated unit counted at its full size
set counts [dict create]
set macros [dict create]
set instances [dict create]
set endpoints [dict create]
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set name [get_full_name $cell]
  set unit [lindex [split $name /] 0]
  set ref [get_property $cell ref_name]
  if { [info exists unit_cells($ref)] } {
    dict incr counts $unit $unit_cells($ref)
    dict incr macros $unit $unit_macros($ref)
    dict incr instances $ref
    foreach pin [get_pins -quiet $name/*] {
      if { [get_property $pin direction] eq "input" && [get_property $pin lib_pin_name] ne "clk" } {
        dict lappend endpoints $unit $pin
      }
    }
  } else {
    dict incr counts $unit
    if { [string match fake* $ref] } {
      dict incr macros $unit
    }
  }
}
foreach unit $repeated {
  if { ![dict exists $instances $unit] } {
    error "no instance of $unit in $top"
  }
}
foreach pin [all_registers -data_pins] {
  dict lappend endpoints [lindex [split [get_full_name $pin] /] 0] $pin
}

set units {}
foreach cell [get_cells -filter "is_hierarchical == 1" *] {
  lappend units [get_full_name $cell]
}
set report [open $out/cells.txt w]
puts $report [format "%-18s %9d cells %4d macros" total \
  [tcl::mathop::+ 0 {*}[dict values $counts]] [tcl::mathop::+ 0 {*}[dict values $macros]]]
foreach unit $units {
  set count [expr {[dict exists $counts $unit] ? [dict get $counts $unit] : 0}]
  set macro_count [expr {[dict exists $macros $unit] ? [dict get $macros $unit] : 0}]
  puts $report [format "%-18s %9d cells %4d macros" $unit $count $macro_count]
}
foreach unit $repeated {
  puts $report [format "%-18s %9d cells %4d macros, %d instances" $unit $unit_cells($unit) \
    $unit_macros($unit) [dict get $instances $unit]]
}
close $report

# worst setup slack, total negative slack and failing endpoints in each unit,
# at register data pins and at the inputs of the repeated units' models, then
# at the top's output ports
dict set endpoints outputs [all_outputs]
lappend units outputs
set report [open $out/units.txt w]
file delete $out/unit_paths.txt
set design_worst ""
set design_total 0.0
foreach unit $units {
  if { ![dict exists $endpoints $unit] } {
    puts $report [format "%-10s no register endpoints" $unit]
    continue
  }
  set pins [dict get $endpoints $unit]
  set worst ""
  set total 0.0
  set failing 0
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if { ![string is double -strict $slack] || $slack > 1e20 } {
      continue
    }
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
    if { $slack < 0 } {
      set total [expr {$total + $slack}]
      incr failing
    }
  }
  if { $worst eq "" } {
    error "no constrained endpoint in $unit"
  }
  puts $report [format "%-10s endpoints %7d worst slack %6.0f ps tns %10.0f ps failing %7d" \
    $unit [llength $pins] $worst $total $failing]
  report_checks -path_delay max -to $pins -fields {fanout} -digits 1 >> $out/unit_paths.txt
  if { $design_worst eq "" || $worst < $design_worst } {
    set design_worst $worst
  }
  set design_total [expr {$design_total + $total}]
}

# register to register paths inside the repeated units, once per instance
foreach unit $repeated {
  set file [open $out/$unit.slack.txt]
  lassign [gets $file] name worst total failing
  close $file
  if { $name ne $unit || ![string is integer -strict $failing] } {
    error "unparsed $out/$unit.slack.txt"
  }
  set count [dict get $instances $unit]
  puts $report [format "%-18s internal worst slack %6.0f ps tns %10.0f ps failing %7d, %d instances" \
    $unit $worst [expr {$total * $count}] [expr {$failing * $count}] $count]
  if { $worst < $design_worst } {
    set design_worst $worst
  }
  set design_total [expr {$design_total + $total * $count}]
}
close $report

set report [open $out/tns.txt w]
puts $report [format "worst %.0f ps" $design_worst]
puts $report [format "tns %.0f ps" $design_total]
close $report
