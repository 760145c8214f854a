// Arbiter test harness

module cld_arb_harness #(
    parameter int unsigned N = 4,
    parameter int unsigned LEVELS = 2
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        enable,
    input  logic [31:0] seed,
    output int          errors,
    output int          grants
);

  localparam int unsigned LevelWidth = $clog2(LEVELS);

  logic [N-1:0]                 req;
  logic [N-1:0][LevelWidth-1:0] level;
  logic [N-1:0]                 gnt;
  logic                         update;
  logic [N-1:0]                 expected;
  int                           order     [N];
  int                           next_order[N];
  int                           winner;
  int                           best;
  int                           slot;
  logic [ 31:0]                 state;

  function automatic logic [31:0] next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  cld_arb_prio_age #(
      .N     (N),
      .LEVELS(LEVELS)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .req_i   (req),
      .level_i (level),
      .gnt_o   (gnt),
      .update_i(update)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) order[i] = i;
      req    <= '0;
      level  <= '0;
      update <= 1'b0;
      state = seed ^ (32'h85eb_ca6b * N) ^ LEVELS;
      if (state == 0) state = 1;
    end else if (enable) begin
      // Pick the oldest requester at the highest level
      best = -1;
      for (int i = 0; i < N; i++) begin
        if (req[i] && int'(level[i]) > best) best = int'(level[i]);
      end
      winner = -1;
      for (int k = 0; k < N; k++) begin
        if (winner < 0 && req[order[k]] && int'(level[order[k]]) == best) winner = order[k];
      end
      expected = '0;
      if (winner >= 0) expected[winner] = 1'b1;
      if (gnt != expected) begin
        $error("arbiter %0dx%0d: req %b grant %b, expected %b", N, LEVELS, req, gnt, expected);
        errors++;
      end
      if (winner >= 0) grants++;

      // Reorder: waiting requesters, then idle ones, then the updated winner
      slot = 0;
      for (int k = 0; k < N; k++) begin
        if (req[order[k]] && !(update && order[k] == winner)) next_order[slot++] = order[k];
      end
      for (int k = 0; k < N; k++) begin
        if (!req[order[k]]) next_order[slot++] = order[k];
      end
      if (update && winner >= 0) next_order[slot++] = winner;
      order = next_order;

      // Drive the next cycle
      for (int i = 0; i < N; i++) begin
        if (req[i]) begin
          if (update && i == winner) req[i] <= (next_random() % 2) == 0;
          else req[i] <= (next_random() % 20) != 0;
          if ((next_random() % 10) == 0) level[i] <= LevelWidth'(next_random() % LEVELS);
        end else begin
          req[i]   <= (next_random() % 4) == 0;
          level[i] <= LevelWidth'(next_random() % LEVELS);
        end
      end
      update <= (next_random() % 8) != 0;
    end
  end

endmodule
