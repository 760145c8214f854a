// ASAP7 fakeram7_64x256 simulation model

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] memory_q[64];

  // Write a whole word, or read one into the output
  // The Liberty view gives read data only after a read cycle, so every other cycle drives X.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? memory_q[addr_in] : 'x;
  end

  // Assertions
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("fakeram7_64x256: unknown chip enable");

  assert property (@(posedge clk) !ce_in || !$isunknown({we_in, addr_in}))
  else $error("fakeram7_64x256: unknown write enable or address");

endmodule
