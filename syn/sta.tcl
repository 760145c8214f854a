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

# Check the constraints
# An output that only copies a position strap is constant at each instance, but check_setup
# lists it as unconstrained because paths from straps are false. Such outputs are named here,
# and any other finding fails the run after the reports.
sta::redirect_string_begin
check_setup -verbose
set findings [sta::redirect_string_end]
puts -nonewline $findings
set strap_names {}
if {[info exists ::strap_inputs]} {
  foreach port $::strap_inputs {
    lappend strap_names [get_full_name $port]
  }
}
set constraint_errors 0
set unconstrained_list 0
foreach line [split $findings "\n"] {
  if {[regexp {^Warning: (.*)$} $line match finding]} {
    set unconstrained_list [string match "*unconstrained endpoint*" $finding]
    if {!$unconstrained_list} {
      puts "sta: constraint error: $finding"
      incr constraint_errors
    }
    continue
  }
  set name [string trim $line]
  if {!$unconstrained_list || $name eq ""} {
    continue
  }
  set endpoint [get_ports -quiet $name]
  if {[llength $endpoint] == 0} {
    set endpoint [get_pins -quiet $name]
  }
  set sources {}
  foreach start [get_fanin -to $endpoint -flat -startpoints_only] {
    lappend sources [get_full_name $start]
  }
  set copies_strap [expr {[llength $sources] > 0}]
  foreach source $sources {
    if {[lsearch -exact $strap_names $source] < 0} {
      set copies_strap 0
    }
  }
  if {$copies_strap} {
    puts "sta: $name copies strap [join $sources], constant at each instance"
  } else {
    puts "sta: constraint error: $name is unconstrained (fan-in [join $sources])"
    incr constraint_errors
  }
}

# Report the worst paths
report_checks -path_delay max -group_path_count 3 -fields {fanout}
report_wns
report_tns

# Summarize the worst path of each path group
# Besides one group per clock, the crossing bounds (set_max_delay -ignore_clock_latency) form
# the group "path delay" and recovery checks the group "asynchronous". A name that
# -path_group does not know is dropped without a word and every group is searched, so each
# name is passed as a list of one.
set negative_groups 0
set unread_groups 0
set groups [sta::path_group_names]
if {[llength $groups] == 0} {
  puts "sta: no path groups"
  incr unread_groups
}
foreach group $groups {
  # Leave the unconstrained endpoints to check_setup above
  if {$group eq "unconstrained"} {
    continue
  }
  if {[catch {find_timing_paths -path_delay max -group_path_count 1 -path_group [list $group]} \
      paths]} {
    puts "sta: group $group not read: $paths"
    incr unread_groups
    continue
  }
  if {[llength $paths] == 0} {
    puts "worst $group no timed path"
  }
  foreach path $paths {
    puts [format "worst %s slack %.0f ps from %s to %s" $group [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    if {[get_property $path slack] < 0} {
      incr negative_groups
    }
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

# Fail on constraint errors, unread groups and negative slack
if {$constraint_errors > 0} {
  puts "sta: $constraint_errors constraint errors"
}
if {$unread_groups > 0} {
  puts "sta: $unread_groups path groups not read"
}
if {$negative_groups > 0} {
  puts "sta: negative setup slack in $negative_groups path groups"
}
if {$constraint_errors > 0 || $unread_groups > 0 || $negative_groups > 0} {
  exit 1
}
