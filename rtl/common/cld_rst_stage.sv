// Reset release stage

module cld_rst_stage (
    input  logic clk_i,
    // Assertions sample the reset, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  // The clear comes from the previous stage's output, so an assertion ripples through every
  // stage without a clock and each release is a recovery path of one hop.
  // verilator lint_off SYNCASYNCNET
  logic released_q;
  // verilator lint_on SYNCASYNCNET

  // Release one edge after the input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  assign rst_no = released_q;

`ifndef SYNTHESIS
  // Assertions
  // The check allows one edge after a sampled reset. In a two-state simulation a stage whose
  // parent starts at zero sees no falling edge on its clear and clears at its first clock edge.
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no)
  else $error("cld_rst_stage: output released while input in reset");
`endif

endmodule
