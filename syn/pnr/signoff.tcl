# Routed timing and wiring of one layout run

# Load the routed block with the committed constraints
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/5_route.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]

# Extract the routed wires
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# Count the cells and their area
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isCore] && ![string match TAPCELL* [$master getName]] &&
      ![string match FILLER* [$master getName]] && ![string match DECAP* [$master getName]]} {
    incr cells
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts [format "signoff cells %d" $cells]
puts [format "signoff area %.0f" $area]

# Count the signal nets that have pins to join but no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    puts "signoff unrouted net [$net getName]"
    incr unrouted
  }
}
puts "signoff unrouted $unrouted"

# Report the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "signoff $check $corner none"
      continue
    }
    set path [lindex $paths 0]
    puts [format "signoff %s %s %.1f %s %s" $check $corner [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded
  }
}

# Check the constraints
report_check_types -max_slew -max_capacitance -max_fanout -violators
check_setup -verbose
