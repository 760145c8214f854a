# Stream tile side constraints (ps)

set clk_period 2083
set tile_period 1667
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_noc_i]
create_clock -name clk_tile -period $tile_period [get_ports clk_tile_i]
cld_clock_reference clk_noc
cld_clock_reference clk_tile
cld_clock_crossings clk_noc $clk_period clk_tile $tile_period

# Tile stream ports and the resets
cld_input_delays clk_tile $tile_period $interface_fraction [get_ports {tx_i* rx_ready_i*}]
cld_output_delays clk_tile $tile_period $interface_fraction [get_ports {tx_ready_o* rx_o*}]
cld_input_delays clk_tile $tile_period $link_fraction [get_ports rst_tile_ni]
cld_input_delays clk_noc $clk_period $link_fraction [get_ports rst_noc_ni]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports side_reset_o]

# Transmit words leave the hold queue, receive words enter it
cld_unit_outputs clk_noc $clk_period $crossing_read [get_ports {tx_word_o* tx_valid_o}]
cld_unit_inputs clk_noc $clk_period $crossing_accept [get_ports {tx_ready_i rx_word_i* rx_valid_i}]
cld_unit_outputs clk_noc $clk_period $crossing_ready [get_ports rx_ready_o]

# The endpoint strap is tied at each instance and the receive TDEST copies it
set strap_inputs [get_ports endpoint_i*]
set_false_path -from $strap_inputs
