# Stream receiver read-out constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# The reset and the tile side's reset flag
cld_input_delays clk_noc $clk_period $link_fraction [get_ports {rst_ni side_reset_i}]

# A packet handed over by the flow picker is only stored
cld_unit_inputs clk_noc $clk_period $unit_handoff \
  [get_ports {load_i load_flow_i* load_slot_i* load_word_last_i* load_last_single_i
    load_frame_last_i load_abort_i load_drop_i load_peer_i*}]

# Hand the allowed flag to the flow picker at 40% of the cycle
# The flag waits for the bank conflict check against the word being written, which is
# decoded from the ejection register, and the picker only gates its load strobe with it.
set load_allowed_point 0.40
cld_unit_outputs clk_noc $clk_period $load_allowed_point [get_ports load_allowed_o]

# The receiver looks up the keep fields of the slot being read
cld_unit_outputs clk_noc $clk_period $unit_register [get_ports read_slot_o*]
cld_unit_inputs clk_noc $clk_period $unit_decoded [get_ports read_keep_i*]

# Words are decoded from the ejection register
cld_unit_inputs clk_noc $clk_period $unit_decoded [get_ports {write_valid_i write_slot_i* write_word_i*}]
cld_unit_inputs clk_noc $clk_period $unit_register [get_ports write_data_i*]

# Finished packets are only stored as owed credits
cld_unit_outputs clk_noc $clk_period $unit_handoff [get_ports {finish_o finish_flow_o*}]

# Receive words enter the hold queue of the tile side
cld_unit_outputs clk_noc $clk_period $crossing_accept [get_ports {word_o* valid_o}]
cld_unit_inputs clk_noc $clk_period $crossing_ready [get_ports ready_i]
