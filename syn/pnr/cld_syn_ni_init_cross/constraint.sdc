# Initiator clock crossing constraints (ps)

set clk_period 2083
set tile_period 1667
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_noc_i]
create_clock -name clk_tile -period $tile_period [get_ports clk_tile_i]
cld_clock_reference clk_noc
cld_clock_reference clk_tile
cld_clock_crossings clk_noc $clk_period clk_tile $tile_period

# Resets and the open flag come from registers, and the active flags go to registers
cld_input_delays clk_tile $tile_period $link_fraction [get_ports rst_tile_ni]
cld_output_delays clk_tile $tile_period $link_fraction [get_ports tile_active_o]
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_noc_ni tile_open_i}]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports noc_active_o]

# Write sides
set tile_writes [get_ports {tile_aw_i* tile_aw_valid_i tile_ar_i* tile_ar_valid_i tile_w_i* tile_w_valid_i}]
cld_unit_inputs clk_tile $tile_period $crossing_accept $tile_writes
cld_unit_outputs clk_tile $tile_period $crossing_ready \
  [get_ports {tile_aw_ready_o tile_ar_ready_o tile_w_ready_o}]
cld_unit_inputs clk_noc $clk_period $crossing_accept [get_ports {noc_r_i* noc_r_valid_i noc_b_i* noc_b_valid_i}]
cld_unit_outputs clk_noc $clk_period $crossing_ready [get_ports {noc_r_ready_o noc_b_ready_o}]

# Read sides
cld_unit_outputs clk_noc $clk_period $crossing_read \
  [get_ports {noc_aw_o* noc_aw_valid_o noc_ar_o* noc_ar_valid_o noc_w_o* noc_w_valid_o}]
cld_unit_inputs clk_noc $clk_period $crossing_accept [get_ports {noc_aw_ready_i noc_ar_ready_i noc_w_ready_i}]
cld_unit_outputs clk_tile $tile_period $crossing_read \
  [get_ports {tile_r_o* tile_r_valid_o tile_b_o* tile_b_valid_o}]
cld_unit_inputs clk_tile $tile_period $crossing_accept [get_ports {tile_r_ready_i tile_b_ready_i}]
