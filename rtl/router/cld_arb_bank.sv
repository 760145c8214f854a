// Bank of priority-then-age arbiters

module cld_arb_bank #(
    parameter int unsigned N = 4,
    parameter int unsigned SLICES = 1,
    parameter int unsigned LEVELS = 2,
    localparam int unsigned LevelWidth = (LEVELS > 1) ? $clog2(LEVELS) : 1
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Requester i of slice s is bit [i][s]
    input  logic [     N-1:0][SLICES-1:0]                 req_i,
    input  logic [     N-1:0][SLICES-1:0][LevelWidth-1:0] level_i,
    output logic [     N-1:0][SLICES-1:0]                 gnt_o,
    input  logic [SLICES-1:0]                             update_i
);

  logic [     N-1:0][LEVELS-1:0][SLICES-1:0] at_level;
  logic [LEVELS-1:0][SLICES-1:0]             level_used;
  logic [LEVELS-1:0][SLICES-1:0]             above;
  logic [     N-1:0][SLICES-1:0]             top;
  logic [     N-1:0][     N-1:0][SLICES-1:0] older;

  // Check parameters
  if (N < 2 || SLICES < 1 || LEVELS < 1) begin : gen_size_check
    $error("cld_arb_bank needs N of at least two and one slice and level");
  end

  // Sort requesters by level
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int l = 0; l < LEVELS; l++) begin
        for (int s = 0; s < SLICES; s++) begin
          at_level[i][l][s] = req_i[i][s] && (int'(level_i[i][s]) == l);
        end
      end
    end
  end

  always_comb begin
    level_used = '0;
    for (int i = 0; i < N; i++) begin
      for (int l = 0; l < LEVELS; l++) begin
        level_used[l] = level_used[l] | at_level[i][l];
      end
    end
  end

  always_comb begin
    above[LEVELS-1] = '0;
    for (int l = LEVELS - 2; l >= 0; l--) begin
      above[l] = above[l+1] | level_used[l+1];
    end
  end

  // Keep requesters at the highest level
  always_comb begin
    for (int i = 0; i < N; i++) begin
      top[i] = req_i[i];
      for (int l = 0; l < LEVELS; l++) begin
        top[i] = top[i] & ~(at_level[i][l] & above[l]);
      end
    end
  end

  // Keep the age of every pair, one bit per slice
  // Idle requesters move behind waiting ones every cycle, and a granted requester with
  // update moves behind all. Reset leaves lower indices older.
  for (genvar i = 0; i < N; i++) begin : gen_row
    for (genvar j = 0; j < N; j++) begin : gen_col
      if (i == j) begin : gen_self
        assign older[i][j] = '0;
      end else if (i < j) begin : gen_pair
        logic [SLICES-1:0] age_q;
        logic [SLICES-1:0] age_d;
        logic [SLICES-1:0] served_i;
        logic [SLICES-1:0] served_j;

        assign served_i = gnt_o[i] & update_i;
        assign served_j = gnt_o[j] & update_i;
        assign age_d = (((age_q | (req_i[i] & ~req_i[j])) & ~(~req_i[i] & req_i[j])) &
                        ~served_i) | served_j;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            age_q <= '1;
          end else begin
            age_q <= age_d;
          end
        end

        assign older[i][j] = age_q;
        assign older[j][i] = ~age_q;
      end
    end
  end

  // Grant the oldest at the top level
  for (genvar i = 0; i < N; i++) begin : gen_grant
    logic [SLICES-1:0] beaten;

    always_comb begin
      beaten = '0;
      for (int j = 0; j < N; j++) begin
        beaten = beaten | (top[j] & older[j][i]);
      end
    end

    assign gnt_o[i] = top[i] & ~beaten;
  end

`ifndef SYNTHESIS
  // Collect violations per slice
  logic [SLICES-1:0] grant_twice;
  logic [SLICES-1:0] grant_stray;
  logic [SLICES-1:0] grant_missing;
  logic [SLICES-1:0] grant_low;
  logic [SLICES-1:0] any_req;
  logic [SLICES-1:0] any_gnt;

  always_comb begin
    grant_twice = '0;
    grant_stray = '0;
    grant_low   = '0;
    any_req     = '0;
    any_gnt     = '0;
    for (int i = 0; i < N; i++) begin
      grant_twice = grant_twice | (any_gnt & gnt_o[i]);
      grant_stray = grant_stray | (gnt_o[i] & ~req_i[i]);
      any_req     = any_req | req_i[i];
      any_gnt     = any_gnt | gnt_o[i];
      for (int l = 0; l < LEVELS; l++) begin
        grant_low = grant_low | (gnt_o[i] & at_level[i][l] & above[l]);
      end
    end
    grant_missing = any_req & ~any_gnt;
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_twice == '0)
  else $error("cld_arb_bank: grant not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_stray == '0)
  else $error("cld_arb_bank: grant without request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_missing == '0)
  else $error("cld_arb_bank: request left without grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_low == '0)
  else $error("cld_arb_bank: grant below the highest requesting level");
`endif

endmodule
