// Reset synchronizer

module cld_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  // Release after STAGES clock edges
  cld_sync #(
      .WIDTH(1),
      .STAGES(STAGES),
      .RESET_VALUE(1'b0)
  ) u_release_sync (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(1'b1),
      .q_o(rst_no)
  );

`ifndef SYNTHESIS
  // Assertions
  // An input that powers up asserted has no edge in simulation, so the stages are only
  // cleared at the first clock edge, which the check skips. $past cannot mark that edge
  // because its first sample is random as well. The flag exists only in simulation and
  // needs a start value.
  // verilator lint_off PROCASSINIT
  logic edge_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    edge_seen <= 1'b1;
  end

  assert property (@(posedge clk_i) edge_seen && !rst_ni |-> !rst_no)
  else $error("cld_rst_sync: output released while input in reset");
`endif

endmodule
