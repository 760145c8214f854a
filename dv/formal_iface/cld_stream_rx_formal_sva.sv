// Stream receiver proof properties for simulation

module cld_stream_rx_formal_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic cfg_legal,
    input logic link_spare,
    input logic discard_wrong,
    input logic return_wrong,
    input logic credit_wrong,
    input logic window_spare,
    input logic word_unknown,
    input logic word_early,
    input logic word_wrong,
    input logic word_interleave,
    input logic slot_outside
);

  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_legal)
  else
    $error("cld_stream_rx_formal: receive contexts the register block or software would not set");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_spare && !discard_wrong)
  else $error("cld_stream_rx_formal: link credit returned twice or packet refused wrongly");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !return_wrong)
  else $error("cld_stream_rx_formal: arriving credit packet not passed on as it came");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !credit_wrong && !window_spare)
  else $error("cld_stream_rx_formal: window credit to an unknown source or for an unread packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !word_unknown && !word_early)
  else $error("cld_stream_rx_formal: receive word out of flow order, repeated or before arrival");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !word_wrong && !word_interleave)
  else $error("cld_stream_rx_formal: receive word with the wrong contents or interleaved");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_outside)
  else $error("cld_stream_rx_formal: packet placed outside its flow's window");

endmodule

bind cld_stream_rx_formal cld_stream_rx_formal_sva u_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_legal(cfg_legal),
    .link_spare(link_spare),
    .discard_wrong(discard_wrong),
    .return_wrong(return_wrong),
    .credit_wrong(credit_wrong),
    .window_spare(window_spare),
    .word_unknown(word_unknown),
    .word_early(word_early),
    .word_wrong(word_wrong),
    .word_interleave(word_interleave),
    .slot_outside(slot_outside)
);
