# Router input unit constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# The input link comes from the neighbour's output register
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni flit_i*}]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports credit_o*]

# The buffer fronts, route requests and grants pass between this unit and the allocators
set unit_inputs [get_ports {pop_i* alloc_i* alloc_port_i* alloc_vc_i* wait_i*}]
set unit_outputs [get_ports {front_valid_o* front_flit_o* active_o* sink_o* out_port_o* out_vc_o*
  wait_count_o* idle_o}]
cld_input_delays clk_noc $clk_period $unit_fraction $unit_inputs
cld_output_delays clk_noc $clk_period $unit_fraction $unit_outputs
