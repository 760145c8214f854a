# Router switch allocator and crossbar constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Router pins: the output links and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports rst_ni]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports out_flit_o*]

# Buffer fronts come from the input unit registers through the front multiplexer
cld_unit_inputs clk_noc $clk_period $stage1_front [get_ports front_flit_i*]

# Switch requests pass the router's output-ready multiplexer after the VC selection
cld_unit_inputs clk_noc $clk_period $stage1_switch_request \
  [get_ports {req_i* req_spec_i* req_sink_i* req_level_i* req_port_i* req_vc_i*}]

# VC grants arrive late and only confirm a speculative winner
cld_unit_inputs clk_noc $clk_period $stage1_vc_grant [get_ports vc_gnt_i*]

# Input winners are captured by the router's lookahead and error registers
cld_unit_outputs clk_noc $clk_period $stage1_win [get_ports win_o*]

# Pops and sent flits update the input units and the output VC state in the same cycle
cld_unit_outputs clk_noc $clk_period $stage1_pop \
  [get_ports {pop_o* sent_o* sent_vc_o* sent_head_o* sent_tail_o*}]

# The next-hop route is read from the table copy in the crossbar cycle
cld_unit_inputs clk_noc $clk_period $stage2_lookahead [get_ports next_route_i*]
