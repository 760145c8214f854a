# Router input unit constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Router pins: the credit return and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports rst_ni]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports credit_o*]

# Take the flit as late as the local port delivers it, after the own table read in cld_route
cld_unit_inputs clk_noc $clk_period $input_route [get_ports flit_i*]

# Buffer fronts and VC state leave registers through the front multiplexer
cld_unit_outputs clk_noc $clk_period $stage1_front [get_ports {front_valid_o* front_flit_o* active_o*
  sink_o* out_port_o* out_vc_o* wait_count_o* bad_vc_o bad_vc_dst_o* idle_o}]

# The selected output VC comes from cld_route
cld_unit_inputs clk_noc $clk_period $stage1_request [get_ports {alloc_port_i* alloc_vc_i*}]

# The VC grant comes from cld_vc_alloc, and the wait flag after the router's grant gate
cld_unit_inputs clk_noc $clk_period $stage1_vc_grant [get_ports alloc_i*]
cld_unit_inputs clk_noc $clk_period $stage1_wait [get_ports wait_i*]

# Pops come last from the switch allocator
cld_unit_inputs clk_noc $clk_period $stage1_pop [get_ports pop_i*]
