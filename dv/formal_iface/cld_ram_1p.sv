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
  localparam logic [Kept-1:0] Stale = '1;

  logic [Kept-1:0] memory_q[WORDS];
  logic [Kept-1:0] rdata_q;
  logic read_q;

  // Write or read one word
  always_ff @(posedge clk_i) begin
    read_q <= req_i && !we_i;
    if (req_i) begin
      if (we_i) begin
        memory_q[addr_i] <= wdata_i[Kept-1:0];
      end else begin
        rdata_q <= memory_q[addr_i];
      end
    end
  end

  // Show read data only in the cycle after a read, as the macro does
  // Other cycles return a value that is never a harness tag, so data used late is caught.
  assign rdata_o = WIDTH'(read_q ? rdata_q : Stale);

endmodule
