# Slow-corner timing of a Caldera-NoC block

foreach lib $::env(CLD_LIBS) {
  read_liberty $lib
}

# Load the placed block with estimated wires, or the synthesized netlist
if {[info exists ::env(CLD_ODB)]} {
  puts "sta: placed database $::env(CLD_ODB)"
  read_db $::env(CLD_ODB)
  read_sdc $::env(CLD_ROOT)/syn/constraints.sdc
  source $::env(CLD_RC)
  estimate_parasitics -placement
} else {
  puts "sta: netlist $::env(CLD_NETLIST)"
  read_verilog $::env(CLD_NETLIST)
  link_design $::env(CLD_TOP)
  read_sdc $::env(CLD_ROOT)/syn/constraints.sdc

  # Skip recovery and removal checks before placement, because the reset nets are not buffered yet
  set sta_recovery_removal_checks_enabled 0
}

# Report missing constraints
check_setup -verbose

# Report the worst paths
report_checks -path_delay max -group_path_count 3 -fields {fanout}
report_wns
report_tns

# Summarize the worst path of each clock
foreach clock [all_clocks] {
  set name [get_name $clock]
  set paths [find_timing_paths -path_delay max -group_path_count 1 -path_group $name]
  if {[llength $paths] == 0} {
    puts "worst $name no timed path"
  }
  foreach path $paths {
    puts [format "worst %s slack %.0f ps from %s to %s" $name [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# Report the RAM macro paths
set macros [get_cells -quiet -hierarchical *u_macro*]
if {[llength $macros] > 0} {
  report_checks -path_delay max -from $macros -format end
  report_checks -path_delay max -format end \
    -to [get_pins -of_objects $macros -filter "direction == input"]
}

# Count the cells and their area
# Tap and other physical-only cells have no timing model and are left out.
set cells 0
set area 0.0
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_lib_cells -quiet -of_objects $cell]
  if {![get_property $cell is_hierarchical] && $lib_cell ne "NULL" && $lib_cell ne ""} {
    incr cells
    set area [expr {$area + [get_property $lib_cell area]}]
  }
}
puts [format "cells %d area %.0f um2" $cells $area]
