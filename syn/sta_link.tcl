set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set repeated $::env(SYNTH_REPEATED)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYNTH_NETLISTS) {
  read_verilog $netlist
}
link_design $top

# leaf cells and macros below an instance, counted once per module because a
# list of all 2.6 million leaf cells costs gigabytes
proc leaf_count { instance } {
  global module_cells module_macros module_uses
  set module [get_property $instance ref_name]
  incr module_uses($module)
  if { [info exists module_cells($module)] } {
    return [list $module_cells($module) $module_macros($module)]
  }
  set cells 0
  set macros 0
  set children [$instance child_iterator]
  while { [$children has_next] } {
    set child [$children next]
    if { [get_property $child is_hierarchical] } {
      lassign [leaf_count $child] child_cells child_macros
      incr cells $child_cells
      incr macros $child_macros
    } else {
      incr cells
      if { [string match fake* [get_property $child ref_name]] } {
        incr macros
      }
    }
  }
  $children finish
  set module_cells($module) $cells
  set module_macros($module) $macros
  return [list $cells $macros]
}

set lines {}
set total_cells 0
set total_macros 0
set children [[sta::top_instance] child_iterator]
while { [$children has_next] } {
  set child [$children next]
  if { [get_property $child is_hierarchical] } {
    lassign [leaf_count $child] cells macros
    lappend lines [format "%-18s %9d cells %4d macros" [get_full_name $child] $cells $macros]
  } else {
    set cells 1
    set macros [string match fake* [get_property $child ref_name]]
  }
  incr total_cells $cells
  incr total_macros $macros
}
$children finish
set report [open $out/joined_cells.txt w]
puts $report [format "%-18s %9d cells %4d macros" total $total_cells $total_macros]
puts $report [join [lsort $lines] "\n"]
foreach unit $repeated {
  if { ![info exists module_uses($unit)] } {
    error "no instance of $unit in $top"
  }
  puts $report [format "%-18s %9d cells %4d macros each, %d instances" $unit \
    $module_cells($unit) $module_macros($unit) $module_uses($unit)]
}
close $report
