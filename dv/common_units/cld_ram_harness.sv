// RAM test harness

module cld_ram_harness #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 256
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    input  logic [31:0] seed,
    output int          errors,
    output int          reads,
    output int          gaps
);

  localparam int unsigned AddrWidth = $clog2(WORDS);

  logic                        req;
  logic                        we;
  logic        [AddrWidth-1:0] addr;
  logic        [    WIDTH-1:0] wdata;
  logic        [    WIDTH-1:0] rdata;
  logic        [    WIDTH-1:0] model          [WORDS];
  logic        [    WIDTH-1:0] expected;
  logic                        expected_valid;
  logic                        read_last;
  int unsigned                 fill;
  logic        [         31:0] state;

  function automatic logic [31:0] next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'(next_random());
    return word;
  endfunction

  cld_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req <= 1'b0;
      we <= 1'b0;
      addr <= '0;
      wdata <= '0;
      expected_valid = 1'b0;
      read_last = 1'b0;
      fill = 0;
      state = seed ^ (32'hc2b2_ae35 * WORDS) ^ WIDTH;
      if (state == 0) state = 1;
    end else if (enable) begin
      // Check read data in the cycle after a read
      if (read_last && rdata != expected) begin
        $error("ram %0dx%0d: read %h, expected %h", WORDS, WIDTH, rdata, expected);
        errors++;
      end

      // Check that the word is not held after that cycle
      if (!read_last && expected_valid) begin
        gaps++;
        if (rdata === expected) begin
          $error("ram %0dx%0d: word %h still shown after its read cycle", WORDS, WIDTH, rdata);
          errors++;
        end
      end

      // Apply the request to the model
      read_last = req && !we;
      if (req && we) begin
        model[addr] = wdata;
      end else if (req) begin
        expected = model[addr];
        expected_valid = 1'b1;
        reads++;
      end

      // Fill every word, then mix reads and writes
      if (fill < WORDS) begin
        req   <= 1'b1;
        we    <= 1'b1;
        addr  <= AddrWidth'(fill);
        wdata <= random_word();
        fill++;
      end else begin
        req   <= (next_random() % 3) != 0;
        we    <= (next_random() % 3) == 0;
        addr  <= AddrWidth'(next_random() % WORDS);
        wdata <= random_word();
      end
    end
  end

endmodule
