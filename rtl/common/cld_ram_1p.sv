// Single-port RAM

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

`ifdef CLD_ASAP7_MACROS
  localparam bit UseMacro = (WORDS == 64) && (WIDTH == 256);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
`ifdef CLD_ASAP7_MACROS
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] held_q;
    logic read_q;

    // The macro has no write mask, so whole words are written
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (macro_rdata)
    );

    // Hold the last read word
    // The macro defines its output only in the cycle after a read, while this wrapper keeps
    // read data until the next read. The flag needs no reset because it follows the request.
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (read_q) begin
        held_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : held_q;
`endif
  end else begin : gen_model
    logic [WIDTH-1:0] memory_q[WORDS];
    logic [WIDTH-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= memory_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("cld_ram_1p: unknown request");

  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}) && (32'(addr_i) < WORDS))
  else $error("cld_ram_1p: bad address");
`endif

endmodule
