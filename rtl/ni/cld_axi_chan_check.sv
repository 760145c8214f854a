// AXI channel handshake checks

module cld_axi_chan_check #(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the assertions read the channel.
    // verilator lint_off UNUSEDSIGNAL
    input logic valid_i,
    input logic ready_i,
    input T     payload_i
    // verilator lint_on UNUSEDSIGNAL
);

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i && !ready_i |=> valid_i && $stable(
      payload_i
  ))
  else $error("%m: channel changed while stalled");

  // Skip the first clock edge in the reset check
  // A reset that is already low at power-up has no falling edge, so the source is cleared only
  // by the first clock edge. The delay in the sequence skips that edge without a flag that
  // would need a start value.
  assert property (@(posedge clk_i) 1'b1 ##1 !rst_ni |-> !valid_i)
  else $error("%m: channel valid in reset");
`endif

endmodule
