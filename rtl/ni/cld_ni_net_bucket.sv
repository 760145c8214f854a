// Express token bucket

module cld_ni_net_bucket #(
    parameter int unsigned FRACTION_BITS = 8,
    parameter int unsigned DEPTH_BITS = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [FRACTION_BITS-1:0] rate_i,
    input  logic [   DEPTH_BITS-1:0] depth_i,
    input  logic                     spend_i,
    output logic                     ready_o
);

  localparam int unsigned TokenWidth = FRACTION_BITS + DEPTH_BITS;
  localparam logic [TokenWidth-1:0] OneFlit = TokenWidth'(1) << FRACTION_BITS;
  localparam logic [DEPTH_BITS-1:0] ResetDepth = DEPTH_BITS'(4);

  logic [TokenWidth-1:0] tokens_q;
  logic [TokenWidth-1:0] cap;
  logic [  TokenWidth:0] filled;
  logic [TokenWidth-1:0] capped;

  // Cap at the depth
  // A depth of zero is taken as one flit, so express traffic can never be shut out for good.
  assign cap = {(depth_i == '0) ? DEPTH_BITS'(1) : depth_i, FRACTION_BITS'(0)};
  assign filled = {1'b0, tokens_q} + (TokenWidth + 1)'(rate_i);
  assign capped = (filled > {1'b0, cap}) ? cap : filled[TokenWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= {ResetDepth, FRACTION_BITS'(0)};
    end else begin
      tokens_q <= spend_i ? capped - OneFlit : capped;
    end
  end

  assign ready_o = tokens_q >= OneFlit;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) spend_i |-> ready_o)
  else $error("cld_ni_net_bucket: flit sent without a token");
`endif

endmodule
