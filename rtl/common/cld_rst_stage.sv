// Reset release stage

module cld_rst_stage (
    input  logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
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

  // Gate the output with the input, so that a clear held low from power-up reaches the next
  // stages at once. The clear pin of the register is level sensitive in silicon, but a
  // simulator acts on it only at an edge.
  assign rst_no = released_q & rst_ni;

`ifndef SYNTHESIS
  // Assertions
  // The check looks one edge past a sampled reset, because an input that powers up asserted
  // gives no reset edge in simulation.
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no)
  else $error("cld_rst_stage: output released while input in reset");
`endif

endmodule
