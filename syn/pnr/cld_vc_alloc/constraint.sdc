# Router VC allocator constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Router pins: the credit returns of the output links and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni credit_i*}]

# The ejection mask copies the region strap, so it is settled as early as a link
cld_input_delays clk_noc $clk_period $link_fraction [get_ports ejection_i*]

# Requests come from the output VC selection of cld_route
cld_unit_inputs clk_noc $clk_period $stage1_request \
  [get_ports {req_valid_i* req_port_i* req_vc_i* req_urgency_i*}]

# Grants go on to the switch allocator and the input units in the same cycle
cld_unit_outputs clk_noc $clk_period $stage1_vc_grant [get_ports gnt_o*]

# Flits sent by the switch allocator update the holders and credits
cld_unit_inputs clk_noc $clk_period $stage1_pop \
  [get_ports {sent_i* sent_vc_i* sent_head_i* sent_tail_i*}]

# Output VC state leaves registers for the selection samples and the switch requests
cld_unit_outputs clk_noc $clk_period $stage1_output_state \
  [get_ports {grantable_o* credit_o* idle_o}]
