# Stream transmit engine constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Injection link, destination flags and the reset
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni link_credit_i* dest_valid_i*}]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports {flit_o* unroute_o*}]

# Transmit words leave the hold queue of the tile side
cld_unit_inputs clk_noc $clk_period $crossing_read [get_ports {word_i* valid_i}]
cld_unit_outputs clk_noc $clk_period $crossing_accept [get_ports ready_o]
cld_input_delays clk_noc $clk_period $link_fraction [get_ports side_reset_i]

# Settings and the drain flag come from registers of the network side
cld_unit_inputs clk_noc $clk_period $unit_register \
  [get_ports {drain_i express_enable_i bucket_rate_i* bucket_depth_i* flow_dst_i* flow_express_i*
    flow_window_i*}]

# Window loads are decoded from the configuration request
cld_unit_inputs clk_noc $clk_period $unit_decoded [get_ports {flow_load_i* flow_load_window_i*}]

# Returned credits are decoded from the receiver's ejection register, and its credit packet
# waits in a register
cld_unit_inputs clk_noc $clk_period $unit_decoded [get_ports {return_valid_i return_src_i* return_count_i*}]
cld_unit_inputs clk_noc $clk_period $unit_register [get_ports {credit_packet_valid_i credit_packet_i*}]

# Hand the taken flag over at 60% of the cycle
# The flag waits for the whole data pick, which starts at the drain flag and takes about
# 790 ps after synthesis, and the receiver only uses it to advance its staging register.
set credit_taken_point 0.60
cld_unit_outputs clk_noc $clk_period $credit_taken_point [get_ports credit_packet_taken_o]

# The registers only store or read the rest
cld_unit_outputs clk_noc $clk_period $unit_handoff [get_ports {flow_seq_o* frame_discard_o idle_o}]

# Position straps are tied at each instance
set strap_inputs [get_ports {node_id_i* port_i*}]
cld_input_delays clk_noc $clk_period $link_fraction $strap_inputs
set_false_path -from $strap_inputs
