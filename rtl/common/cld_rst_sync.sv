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
  // The check looks one edge past a sampled reset, because an input that powers up asserted
  // gives no reset edge in simulation and the stages only clear at the first clock edge.
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no)
  else $error("cld_rst_sync: output released while input in reset");
`endif

endmodule
