// Flop synchronizer

module cld_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // As a reset synchronizer the last stage is also sampled by assertions.
  // verilator lint_off SYNCASYNCNET
  logic [WIDTH-1:0] stage_q[STAGES];
  // verilator lint_on SYNCASYNCNET

  // Check parameters
  if (STAGES < 2) begin : gen_stages_check
    $error("cld_sync needs at least two stages");
  end

  // Shift through the chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

endmodule
