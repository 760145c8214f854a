// FIFO test harness

module cld_fifo_harness #(
    parameter int unsigned DEPTH = 2
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    input  logic [31:0] seed,
    output int          errors,
    output int          pops
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [19:0] value;
  } item_t;

  item_t                             push_data;
  item_t                             pop_data;
  item_t                             expected;
  logic                              push_valid;
  logic                              push_ready;
  logic                              pop_valid;
  logic                              pop_ready;
  logic                              flush;
  logic        [$clog2(DEPTH+1)-1:0] level;
  item_t                             model      [$];
  logic        [               31:0] state;
  int unsigned                       push_rate;
  int unsigned                       pop_rate;
  int unsigned                       cycle;

  function automatic logic [31:0] next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  cld_fifo #(
      .T    (item_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .level_o     (level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      push_valid <= 1'b0;
      pop_ready  <= 1'b0;
      flush      <= 1'b0;
      push_data  <= '0;
      state = seed ^ (32'h9e37_79b9 * DEPTH);
      if (state == 0) state = 1;
      push_rate = 50;
      pop_rate = 50;
      cycle = 0;
    end else if (enable) begin
      cycle++;

      // Compare status with the model
      if (int'(level) != model.size()) begin
        $error("fifo depth %0d: level %0d, model holds %0d", DEPTH, level, model.size());
        errors++;
      end
      if (pop_valid != (model.size() != 0) || push_ready != (model.size() < DEPTH)) begin
        $error("fifo depth %0d: valid %0b ready %0b with %0d entries", DEPTH, pop_valid,
               push_ready, model.size());
        errors++;
      end

      // Apply the handshakes to the model
      if (flush) begin
        model.delete();
      end else begin
        if (pop_valid && pop_ready) begin
          expected = model.pop_front();
          pops++;
          if (pop_data != expected) begin
            $error("fifo depth %0d: popped %h, expected %h", DEPTH, pop_data, expected);
            errors++;
          end
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
        end
      end

      // Change traffic mix every 200 cycles
      if (cycle % 200 == 0) begin
        push_rate = 10 + next_random() % 90;
        pop_rate  = 10 + next_random() % 90;
      end

      // Drive the next cycle
      if (!push_valid || push_ready || flush) begin
        push_valid <= (next_random() % 100) < push_rate;
        push_data  <= item_t'(next_random());
      end
      pop_ready <= (next_random() % 100) < pop_rate;
      flush     <= (next_random() % 300) == 0;
    end
  end

endmodule
