// Priority-then-age arbiter

module cld_arb_prio_age #(
    parameter int unsigned N = 4,
    parameter int unsigned LEVELS = 2
) (
    input  logic                             clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [N-1:0]                     req_i,
    input  logic [N-1:0][$clog2(LEVELS)-1:0] level_i,
    output logic [N-1:0]                     gnt_o,
    input  logic                             update_i
);

  localparam int unsigned Pairs = N * (N - 1) / 2;

  // Bit of the upper triangle that holds pair (low, high)
  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    return low * N - ((low * (low + 1)) >> 1) + high - low - 1;
  endfunction

  logic [Pairs-1:0]        older_q;
  logic [Pairs-1:0]        older_d;
  logic [    N-1:0][N-1:0] older;
  logic [    N-1:0]        top_level;

  // Check parameters
  if (N < 2 || LEVELS < 2) begin : gen_size_check
    $error("cld_arb_prio_age needs N and LEVELS of at least two");
  end

  // Expand age matrix
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        if (i == j) begin
          older[i][j] = 1'b0;
        end else if (i < j) begin
          older[i][j] = older_q[pair_index(i, j)];
        end else begin
          older[i][j] = ~older_q[pair_index(j, i)];
        end
      end
    end
  end

  // Keep requesters at the highest level
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      top_level[i] = req_i[i];
      for (int unsigned j = 0; j < N; j++) begin
        if (req_i[j] && (level_i[j] > level_i[i])) begin
          top_level[i] = 1'b0;
        end
      end
    end
  end

  // Grant the oldest of them
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      gnt_o[i] = top_level[i];
      for (int unsigned j = 0; j < N; j++) begin
        if (top_level[j] && older[j][i]) begin
          gnt_o[i] = 1'b0;
        end
      end
    end
  end

  // Age the matrix
  // Idle requesters are moved behind active ones every cycle, so a requester is already
  // younger than every waiting one in its first cycle. A granted update wins over that.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = i + 1; j < N; j++) begin
        older_d[pair_index(i, j)] = older_q[pair_index(i, j)];
        if (req_i[i] && !req_i[j]) begin
          older_d[pair_index(i, j)] = 1'b1;
        end else if (!req_i[i] && req_i[j]) begin
          older_d[pair_index(i, j)] = 1'b0;
        end
        if (update_i && gnt_o[i]) begin
          older_d[pair_index(i, j)] = 1'b0;
        end else if (update_i && gnt_o[j]) begin
          older_d[pair_index(i, j)] = 1'b1;
        end
      end
    end
  end

  // Reset to index order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '1;
    end else begin
      older_q <= older_d;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("cld_arb_prio_age: grant not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("cld_arb_prio_age: grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0))
  else $error("cld_arb_prio_age: request left without grant");

  for (genvar i = 0; i < N; i++) begin : gen_level_checks
    for (genvar j = 0; j < N; j++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       gnt_o[i] && req_i[j] |-> level_i[j] <= level_i[i])
      else $error("cld_arb_prio_age: grant below the highest requesting level");
    end
  end
`endif

endmodule
