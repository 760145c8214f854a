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

  logic [WIDTH-1:0] read_word;

  if (UseMacro) begin : gen_macro
`ifdef CLD_ASAP7_MACROS
    // The macro has no write mask, so whole words are written
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (read_word)
    );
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

    assign read_word = rdata_q;
  end

`ifdef SYNTHESIS
  assign rdata_o = read_word;
`else
  // Hide read data outside the cycle after a read
  // The macro defines its output only in that cycle, so simulation drives X at other times,
  // and a fresh random word each cycle in Verilator, which has no X.
  logic read_q;
  logic [WIDTH-1:0] noise;

  always_ff @(posedge clk_i) begin
    read_q <= req_i && !we_i;
  end

`ifdef VERILATOR
  localparam int unsigned NoiseWords = (WIDTH + 31) / 32;

  logic [NoiseWords-1:0][31:0] noise_q;

  for (genvar i = 0; i < NoiseWords; i++) begin : gen_noise
    always_ff @(posedge clk_i) begin
      noise_q[i] <= $urandom();
    end
  end

  assign noise = WIDTH'(noise_q);
`else
  assign noise = 'x;
`endif

  assign rdata_o = read_q ? read_word : noise;

  // Assertions
  assert property (@(posedge clk_i) !$isunknown(req_i))
  else $error("cld_ram_1p: unknown request");

  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}) && (32'(addr_i) < WORDS))
  else $error("cld_ram_1p: bad address");
`endif

endmodule
