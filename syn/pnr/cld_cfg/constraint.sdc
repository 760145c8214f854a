# Configuration block constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# The root stage of the configuration tree and the reset synchronizer sit beside the block
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni status_i*}]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports cfg_req_o*]

# APB and the interrupt face the host
cld_input_delays clk_noc $clk_period $interface_fraction [get_ports apb_req_i*]
cld_output_delays clk_noc $clk_period $interface_fraction [get_ports {apb_rsp_o* irq_o}]
