# Configuration tree stage constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Every port is a hop of the tree, register to register over at most two tiles
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni cfg_req_i* status_i*}]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports {rst_no cfg_req_o* status_o*}]
