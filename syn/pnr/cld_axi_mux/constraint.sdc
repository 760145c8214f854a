# Region port multiplexer constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Region AXI port and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports rst_ni]
cld_input_delays clk_noc $clk_period $interface_fraction [get_ports out_rsp_i*]
cld_output_delays clk_noc $clk_period $interface_fraction [get_ports out_req_o*]

# Target interfaces
# An output valid at a point of the cycle leaves the receiving unit the rest of the period.
cld_input_delays clk_noc $clk_period $region_request [get_ports in_req_i*]
cld_output_delays clk_noc $clk_period [expr {1.0 - $region_response}] [get_ports in_rsp_o*]
