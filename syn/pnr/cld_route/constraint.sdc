# Router route unit constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Router pins: the links, the configuration bus and the reset
set link_inputs [get_ports {rst_ni in_flit_i* cfg_req_i* node_id_i* port_present_i* port_region_i*}]
cld_input_delays clk_noc $clk_period $link_fraction $link_inputs
cld_output_delays clk_noc $clk_period $link_fraction [get_ports {cfg_rsp_o* dest_valid_o*}]

# Charge the local input for its short link
# The five link inputs are packed into one bus, and the local port is its top fifth.
set link_bits [llength [get_ports in_flit_i*]]
set local_inputs {}
foreach port [get_ports in_flit_i*] {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] match bit] && $bit >= 4 * $link_bits / 5} {
    lappend local_inputs $port
  }
}
cld_input_delays clk_noc $clk_period $short_link_fraction $local_inputs

# Resolved routes go to the input registers
cld_unit_outputs clk_noc $clk_period $input_route [get_ports in_route_o*]

# The lookahead starts from the router's winner registers and its route goes to the crossbar
cld_unit_inputs clk_noc $clk_period $stage2_winner \
  [get_ports {next_dst_i* next_port_i* next_rsp_i* next_due_i*}]
cld_unit_outputs clk_noc $clk_period $stage2_lookahead [get_ports next_route_o*]

# Head routes and wait counts come from the input units, the head flags after the router's gates
cld_unit_inputs clk_noc $clk_period $stage1_front [get_ports {head_route_i* wait_count_i*}]
cld_unit_inputs clk_noc $clk_period $stage1_head [get_ports head_i*]

# Output VC state is only sampled into the selection registers
cld_unit_inputs clk_noc $clk_period $stage1_output_state [get_ports {out_grantable_i* out_credit_i*}]

# Requests go to the VC allocator and the switch requests in the same cycle
cld_unit_outputs clk_noc $clk_period $stage1_request \
  [get_ports {req_valid_o* req_port_o* req_vc_o* urgency_o*}]

# Position straps are tied to constants at each instance, so no path starts there
set_false_path -from [get_ports {node_id_i* port_present_i* port_region_i*}]
