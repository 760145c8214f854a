# Reduced reorder buffer constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# The reset and the flush flag come from registers
cld_input_delays clk_noc $clk_period $link_fraction [get_ports rst_ni]
cld_unit_inputs clk_noc $clk_period $unit_register [get_ports {flush_i wr_cut_i}]

# Read chunk fields come from the splitter register, and write chunk fields and the answer
# class are decoded
cld_unit_inputs clk_noc $clk_period $unit_register \
  [get_ports {rd_rsv_id_i* rd_rsv_offset_i* rd_rsv_size_i* rd_rsv_beats_i* rd_rsv_first_i
    rd_rsv_last_i}]
cld_unit_inputs clk_noc $clk_period $unit_decoded \
  [get_ports {wr_rsv_id_i* wr_rsv_first_i wr_rsv_last_i rd_rsv_local_i rd_rsv_resp_i*
    wr_rsv_local_i wr_rsv_resp_i*}]

# A reservation is the issue strobe, which the reorder buffer only stores
cld_unit_inputs clk_noc $clk_period $unit_handoff [get_ports {rd_rsv_valid_i wr_rsv_valid_i}]

# Hand the free flags to issue at 40% of the cycle
# A write chunk's first flag selects the write free flag, so the collector, the reorder
# buffer and issue share one cycle, and issue needs about 10% before its strobe is stored.
set reserve_ready_point 0.40
cld_unit_outputs clk_noc $clk_period $reserve_ready_point [get_ports {rd_rsv_ready_o wr_rsv_ready_o}]

# The free slot and entry go only into the packet header and the ordering records
cld_unit_outputs clk_noc $clk_period $unit_handoff [get_ports {rd_rsv_slot_o* wr_rsv_entry_o*}]

# The waiting and pending flags are decoded from the slot and entry state for the hazard compare
cld_unit_outputs clk_noc $clk_period $unit_decoded [get_ports {rd_waiting_o* wr_pending_o*}]

# Response flits come from the ejection register
cld_unit_inputs clk_noc $clk_period $unit_register [get_ports rsp_flit_i*]

# R and B go to the write sides of their crossings
cld_unit_outputs clk_noc $clk_period $crossing_accept [get_ports {r_valid_o r_o* b_valid_o b_o*}]
cld_unit_inputs clk_noc $clk_period $crossing_ready [get_ports {r_ready_i b_ready_i}]

# The empty flag and the latencies are only stored
cld_unit_outputs clk_noc $clk_period $unit_handoff \
  [get_ports {empty_o lat_rd_valid_o lat_rd_o* lat_wr_valid_o lat_wr_o*}]
