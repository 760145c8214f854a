# Target response injection constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Injection link and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni inj_credit_i*}]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports inj_flit_o*]

# The R channel passes the region port multiplexer both ways
# An output valid at a point of the cycle leaves the receiving unit the rest of the period.
cld_input_delays clk_noc $clk_period $region_response [get_ports axi_rsp_i*]
cld_output_delays clk_noc $clk_period [expr {1.0 - $region_request}] [get_ports r_ready_o]

# Tracking table entries and the active flag come from the target's registers
cld_input_delays clk_noc $clk_period $unit_register [get_ports {active_i entry_*}]

# Entry frees and the idle flag update the target's registers
cld_output_delays clk_noc $clk_period [expr {1.0 - $unit_handoff}] \
  [get_ports {free_o free_express_o free_index_o* idle_o}]

# The endpoint strap is tied at each instance
set strap_inputs [get_ports endpoint_i*]
set_false_path -from $strap_inputs
