// Initiator ejection

module cld_ni_net_eject
  import cld_pkg::*;
#(
    parameter type flit_t   = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Local link
    input  flit_t   flit_i,
    output credit_t credit_o,

    // Response flits to the reorder buffer
    output flit_t rsp_flit_o
);

  logic    valid_q;
  flit_t   flit_q;
  credit_t credit_q;
  logic    response;

  // Register the flit and return its credit
  // The reorder buffer takes a flit every cycle, so one register stands in for the four
  // buffers of each VC and the credit goes back as soon as the flit is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      credit_q <= '0;
    end else begin
      valid_q  <= flit_i.valid;
      credit_q <= '0;
      if (flit_i.valid) begin
        credit_q.valid <= 1'b1;
        credit_q.vc <= flit_i.vc;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    flit_q <= flit_i;
  end

  // Sink request-class flits
  assign response = flit_q.vc >= VcRspEscape;

  always_comb begin
    rsp_flit_o = flit_q;
    rsp_flit_o.valid = valid_q && response;
  end

  assign credit_o = credit_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> response)
  else $error("cld_ni_net_eject: request-class flit reached an initiator");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> flit_q.vc <= VcRspExpress)
  else $error("cld_ni_net_eject: flit on a VC that does not exist");
`endif

endmodule
