# Initiator tile side constraints (ps)

set clk_period 1667
set tile_period $clk_period
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_tile -period $tile_period [get_ports clk_i]
cld_clock_reference clk_tile

# Tile AXI port and the reset
cld_input_delays clk_tile $tile_period $interface_fraction [get_ports axi_req_i*]
cld_output_delays clk_tile $tile_period $interface_fraction [get_ports axi_rsp_o*]
cld_input_delays clk_tile $tile_period $link_fraction [get_ports {rst_ni net_active_i}]

# Write sides of the crossings
cld_unit_outputs clk_tile $tile_period $crossing_accept \
  [get_ports {aw_o* aw_valid_o ar_o* ar_valid_o w_o* w_valid_o}]
cld_unit_inputs clk_tile $tile_period $crossing_ready [get_ports {aw_ready_i ar_ready_i w_ready_i}]

# Read sides of the crossings
cld_unit_inputs clk_tile $tile_period $crossing_read [get_ports {r_i* r_valid_i b_i* b_valid_i}]
cld_unit_outputs clk_tile $tile_period $crossing_accept [get_ports {r_ready_o b_ready_o}]
