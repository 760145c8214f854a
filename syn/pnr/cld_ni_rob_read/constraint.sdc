# Reorder buffer read engine constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Slot state, list heads, head flags and the timer come from the reorder buffer's registers
cld_input_delays clk_noc $clk_period $link_fraction [get_ports rst_ni]
cld_input_delays clk_noc $clk_period $unit_register \
  [get_ports {flush_i timer_i* timer_wrap_i meta_i* rresp_i* stamp_i* age_i* head_ready_i*}]
cld_input_delays clk_noc $clk_period $unit_decoded [get_ports {head_slot_i*}]

# Response words are decoded from the ejection register
cld_input_delays clk_noc $clk_period $unit_decoded \
  [get_ports {word_valid_i word_slot_i* word_index_i* word_data_i*}]

# Reservations are seen only by the checks and reach no register
cld_input_delays clk_noc $clk_period $unit_handoff [get_ports {reserve_i reserve_slot_i*}]

# Loads, chunk ends, slot frees and latencies update the reorder buffer's registers
# An output valid at a point of the cycle leaves the receiving unit the rest of the period.
cld_output_delays clk_noc $clk_period [expr {1.0 - $unit_handoff}] \
  [get_ports {load_o load_id_o* done_o done_slot_o* done_last_o done_id_o* free_o free_slot_o*
    busy_o lat_valid_o lat_o*}]

# Read data goes to the write side of its crossing
cld_output_delays clk_noc $clk_period [expr {1.0 - $crossing_accept}] [get_ports {r_valid_o r_o*}]
cld_input_delays clk_noc $clk_period $crossing_ready [get_ports r_ready_i]
