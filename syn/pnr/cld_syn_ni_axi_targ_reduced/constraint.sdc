# Reduced target interface constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Access-point link and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni ej_flit_i* inj_credit_i*}]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports {ej_credit_o* inj_flit_o* idle_o}]

# The region port passes the port multiplexer both ways
# An output valid at a point of the cycle leaves the receiving unit the rest of the period.
cld_output_delays clk_noc $clk_period [expr {1.0 - $region_request}] [get_ports axi_req_o*]
cld_input_delays clk_noc $clk_period $region_response [get_ports axi_rsp_i*]

# The endpoint strap is tied at each instance
set strap_inputs [get_ports endpoint_i*]
cld_input_delays clk_noc $clk_period $link_fraction $strap_inputs
set_false_path -from $strap_inputs
