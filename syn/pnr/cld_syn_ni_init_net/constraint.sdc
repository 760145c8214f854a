# Initiator network side constraints (ps)

set clk_period 2083
source $::env(CLD_ROOT)/syn/budgets.tcl

create_clock -name clk_noc -period $clk_period [get_ports clk_i]
cld_clock_reference clk_noc

# Local link, destination flags, configuration tree and the reset
cld_input_delays clk_noc $clk_period $link_fraction \
  [get_ports {rst_ni inj_credit_i* ej_flit_i* dest_valid_i* cfg_req_i*}]
cld_output_delays clk_noc $clk_period $link_fraction [get_ports {inj_flit_o* ej_credit_o* cfg_rsp_o* irq_o}]

# Read sides of the request crossings
cld_unit_inputs clk_noc $clk_period $crossing_read \
  [get_ports {aw_i* aw_valid_i ar_i* ar_valid_i w_i* w_valid_i}]
cld_unit_outputs clk_noc $clk_period $crossing_accept [get_ports {aw_ready_o ar_ready_o w_ready_o}]

# The flush flag comes from a register of the network side
cld_unit_inputs clk_noc $clk_period $unit_register [get_ports clear_i]

# Read chunks leave the splitter register, and write chunks are decoded from the collector's
# address queue and buffer state
cld_unit_outputs clk_noc $clk_period $unit_register [get_ports {rd_chunk_o* rd_chunk_valid_o}]
cld_unit_outputs clk_noc $clk_period $unit_decoded [get_ports {wr_chunk_o* wr_chunk_valid_o}]

# Decoded chunks and the injection queue state go to issue
cld_unit_outputs clk_noc $clk_period $unit_decoded \
  [get_ports {rd_issuable_o rd_local_o rd_resp_o* rd_unroutable_o rd_dst_o* rd_express_o
    wr_issuable_o wr_local_o wr_resp_o* wr_unroutable_o wr_dst_o* wr_express_o desc_ready_o*}]

# Issue strobes, hazard flags and packet descriptors are only stored
cld_unit_inputs clk_noc $clk_period $unit_handoff \
  [get_ports {rd_issue_i wr_issue_i rd_hazard_i wr_hazard_i desc_i* desc_valid_i*}]
cld_unit_outputs clk_noc $clk_period $unit_handoff [get_ports inject_idle_o]

# Response flits leave the ejection register for the reorder buffer
cld_unit_outputs clk_noc $clk_period $unit_register [get_ports rsp_flit_o*]

# Latencies from the reorder buffer are only stored
cld_unit_inputs clk_noc $clk_period $unit_handoff [get_ports {lat_rd_valid_i lat_rd_i* lat_wr_valid_i lat_wr_i*}]

# The node strap is tied at each instance
set strap_inputs [get_ports node_id_i*]
cld_input_delays clk_noc $clk_period $link_fraction $strap_inputs
set_false_path -from $strap_inputs
