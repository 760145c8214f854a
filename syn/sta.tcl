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

# Report the worst paths and the size
report_checks -path_delay max -group_path_count 3 -fields {fanout}
report_wns
report_tns

# Report the RAM macro paths
set macros [get_cells -quiet -hierarchical *u_macro*]
if {[llength $macros] > 0} {
  report_checks -path_delay max -from $macros -format end
  report_checks -path_delay max -format end \
    -to [get_pins -of_objects $macros -filter "direction == input"]
}

# Count the cells and their area
set cells 0
set area 0.0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr cells
    set area [expr {$area + [get_property [get_lib_cells -of_objects $cell] area]}]
  }
}
puts [format "cells %d area %.0f um2" $cells $area]
