# Timing constraints of a Caldera-NoC block at 480 MHz (ASAP7 times in ps)

set period 2083
create_clock -name clk_noc -period $period [get_ports clk_i]

# Link inputs come from the neighbour's output register over wire only
set link_budget [expr {$period * 0.15}]

# Local and access-point inputs cross a short link from the interface beside the router
set short_link_budget [expr {$period * 0.30}]

set data_inputs [all_inputs -no_clocks]
set_input_delay $link_budget -clock clk_noc $data_inputs
set_output_delay $link_budget -clock clk_noc [all_outputs]

# Tighten the local and access-point ports where they exist
set local_inputs [get_ports -quiet {in_flit_i[4]*}]
if {[llength $local_inputs] > 0} {
  set_input_delay $short_link_budget -clock clk_noc $local_inputs
}

# The reset tree is built at placement, so synthesis times data pins only
set_false_path -from [get_ports rst_ni]

# Position straps are tied to constants at each instance, so no path starts there
set strap_inputs [get_ports -quiet {node_id_i* port_present_i* port_region_i*}]
if {[llength $strap_inputs] > 0} {
  set_false_path -from $strap_inputs
}
