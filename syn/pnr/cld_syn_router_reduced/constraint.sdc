# Reduced router constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Links, credits, the configuration bus and the reset
set link_inputs [get_ports {rst_ni in_flit_i* out_credit_i* cfg_req_i*}]
cld_input_delays clk_noc $clk_period $link_fraction $link_inputs
cld_output_delays clk_noc $clk_period $link_fraction [all_outputs]

# Charge the local input for its short link
# The five link inputs are packed into one bus, and the local port is its top fifth.
set link_bits [llength [get_ports -quiet {in_flit_i*}]]
set local_inputs {}
foreach port [get_ports -quiet {in_flit_i*}] {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] match bit] && $bit >= 4 * $link_bits / 5} {
    lappend local_inputs $port
  }
}
cld_input_delays clk_noc $clk_period $short_link_fraction $local_inputs

# Position straps are tied to constants at each instance, so no path starts there
# They still carry port delays, so every input is constrained.
set strap_inputs [get_ports {node_id_i* port_present_i* port_region_i*}]
cld_input_delays clk_noc $clk_period $link_fraction $strap_inputs
set_false_path -from $strap_inputs
