// Reorder buffer proof properties for simulation

module cld_rob_formal_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_reused,
    input logic entry_reused,
    input logic entry_wrong,
    input logic r_unknown,
    input logic r_early,
    input logic r_wrong,
    input logic r_interleave,
    input logic b_unknown,
    input logic b_early,
    input logic b_wrong,
    input logic wr_state_wrong,
    input logic wr_order_wrong,
    input logic wr_list_wrong,
    input logic wr_b_wrong
);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_reused && !entry_reused && !entry_wrong)
  else $error("cld_rob_formal: reservation given space that is still held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_unknown && !r_early)
  else $error("cld_rob_formal: read data out of per-ID order, repeated or before its answer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_wrong && !r_interleave)
  else $error("cld_rob_formal: read data with the wrong contents or interleaved");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_unknown && !b_early && !b_wrong)
  else $error("cld_rob_formal: write response out of per-ID order, early or wrong");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_state_wrong && !wr_order_wrong)
  else $error("cld_rob_formal: write entries differ from the reference");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_list_wrong && !wr_b_wrong)
  else $error("cld_rob_formal: write lists or B register differ from the reference");

endmodule

bind cld_rob_formal cld_rob_formal_sva u_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_reused(slot_reused),
    .entry_reused(entry_reused),
    .entry_wrong(entry_wrong),
    .r_unknown(r_unknown),
    .r_early(r_early),
    .r_wrong(r_wrong),
    .r_interleave(r_interleave),
    .b_unknown(b_unknown),
    .b_early(b_early),
    .b_wrong(b_wrong),
    .wr_state_wrong(wr_state_wrong),
    .wr_order_wrong(wr_order_wrong),
    .wr_list_wrong(wr_list_wrong),
    .wr_b_wrong(wr_b_wrong)
);
