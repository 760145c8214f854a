# Router switch allocator and crossbar constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Router pins: the output links and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports rst_ni]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports out_flit_o*]

# Requests, buffer fronts and grants pass between this unit and the others
set unit_inputs [get_ports {req_i* req_spec_i* req_sink_i* req_level_i* req_port_i* req_vc_i*
  front_flit_i* vc_gnt_i* next_route_i*}]
set unit_outputs [get_ports {win_o* pop_o* sent_o* sent_vc_o* sent_head_o* sent_tail_o*}]
cld_input_delays clk_noc $clk_period $unit_fraction $unit_inputs
cld_output_delays clk_noc $clk_period $unit_fraction $unit_outputs
