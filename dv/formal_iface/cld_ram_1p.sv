// Narrow RAM stand-in for the interface proofs

module cld_ram_1p #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(WORDS)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // Keep only the low bits, which carry the harness tags
  localparam int unsigned Kept = 8;

  logic [Kept-1:0] memory_q[WORDS];
  logic [Kept-1:0] rdata_q;

  // Write or read one word, holding read data until the next read
  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        memory_q[addr_i] <= wdata_i[Kept-1:0];
      end else begin
        rdata_q <= memory_q[addr_i];
      end
    end
  end

  assign rdata_o = WIDTH'(rdata_q);

endmodule
