# Router VC allocator constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Router pins: the credit returns of the output links and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni credit_i*}]

# Requests, grants and credit state pass between this unit and the others
set unit_inputs [get_ports {ejection_i* req_valid_i* req_port_i* req_vc_i* sent_i* sent_vc_i*
  sent_head_i* sent_tail_i*}]
cld_input_delays clk_noc $clk_period $unit_fraction $unit_inputs
cld_output_delays clk_noc $clk_period $unit_fraction [get_ports {gnt_o* grantable_o* credit_o* idle_o}]
