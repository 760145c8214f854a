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

# Check that the power grid reaches every cell and macro pin
# An open pin stops check_power_grid with an error, which is caught and counted.
foreach supply {VDD VSS} {
  if {[catch {check_power_grid -net $supply -error_file $::env(REPORTS_DIR)/signoff_$supply.rpt} \
      connected]} {
    set connected 0
  }
  puts "signoff power $supply [expr {$connected ? {connected} : {open}}]"
}

# Check that every RAM macro is placed and no logic cell sits in its halo
set halo_x 0
set halo_y 0
if {[info exists ::env(MACRO_PLACE_HALO)]} {
  set halo_x [ord::microns_to_dbu [lindex $::env(MACRO_PLACE_HALO) 0]]
  set halo_y [ord::microns_to_dbu [lindex $::env(MACRO_PLACE_HALO) 1]]
}
set macro_boxes {}
set unplaced_macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {![$inst isPlaced]} {
      incr unplaced_macros
    }
    set box [$inst getBBox]
    lappend macro_boxes [list [expr {[$box xMin] - $halo_x}] [expr {[$box yMin] - $halo_y}] \
      [expr {[$box xMax] + $halo_x}] [expr {[$box yMax] + $halo_y}]]
  }
}
set halo_cells 0
if {[llength $macro_boxes] > 0} {
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isCore] || [string match FILLER* [$master getName]]} {
      continue
    }
    set box [$inst getBBox]
    foreach region $macro_boxes {
      lassign $region x0 y0 x1 y1
      if {[$box xMax] > $x0 && [$box xMin] < $x1 && [$box yMax] > $y0 && [$box yMin] < $y1} {
        puts "signoff halo cell [$inst getName]"
        incr halo_cells
        break
      }
    }
  }
}
puts "signoff macros [llength $macro_boxes] unplaced $unplaced_macros halo_cells $halo_cells"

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
# Every port must have its delays and every endpoint a clock. Each finding counts, except an
# output that only copies a position strap.
report_check_types -max_slew -max_capacitance -max_fanout -violators
sta::redirect_string_begin
check_setup -verbose
set findings [sta::redirect_string_end]
puts -nonewline $findings

# Name the outputs that only copy a position strap, which are constant at each instance
set strap_names {}
if {[info exists ::strap_inputs]} {
  foreach port $::strap_inputs {
    lappend strap_names [get_full_name $port]
  }
}
set constraint_findings 0
set unconstrained_list 0
foreach line [split $findings "\n"] {
  if {[regexp {^Warning: (.*)$} $line match finding]} {
    set unconstrained_list [string match "*unconstrained endpoint*" $finding]
    if {!$unconstrained_list} {
      incr constraint_findings
    }
    continue
  }
  set name [string trim $line]
  if {!$unconstrained_list || $name eq ""} {
    continue
  }
  set sources {}
  foreach start [get_fanin -to [get_ports -quiet $name] -flat -startpoints_only] {
    lappend sources [get_full_name $start]
  }
  set copies_strap [expr {[llength $sources] > 0}]
  foreach source $sources {
    if {[lsearch -exact $strap_names $source] < 0} {
      set copies_strap 0
    }
  }
  if {$copies_strap} {
    puts "signoff $name copies strap [join $sources], constant at each instance"
  } else {
    puts "signoff unconstrained $name"
    incr constraint_findings
  }
}
puts "signoff constraint findings $constraint_findings"
