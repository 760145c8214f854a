// Configuration bus answer

module cld_cfgbus_answer
  import cld_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Access decoded by the unit
    input logic                select_i,
    input logic                write_i,
    input logic                refuse_i,
    input logic [RegWidth-1:0] rdata_i,

    output cld_cfgbus_rsp_t rsp_o
);

  cld_cfgbus_rsp_t rsp_q;

  // Answer one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (select_i) begin
        rsp_q.ack   <= 1'b1;
        rsp_q.err   <= refuse_i;
        rsp_q.rdata <= write_i ? '0 : rdata_i;
      end
    end
  end

  assign rsp_o = rsp_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.err |-> rsp_o.ack)
  else $error("cld_cfgbus_answer: error without acknowledge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.ack |-> $past(select_i))
  else $error("cld_cfgbus_answer: answer without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_o.ack |-> rsp_o == '0)
  else $error("cld_cfgbus_answer: idle answer not zero");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.ack && $past(
      write_i
  ) |-> rsp_o.rdata == '0)
  else $error("cld_cfgbus_answer: read data on a write");
`endif

endmodule
