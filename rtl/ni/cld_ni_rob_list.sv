// Per-ID linked lists

module cld_ni_rob_list #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned IDS = 16,
    localparam int unsigned IndexWidth = $clog2(ENTRIES),
    localparam int unsigned IdWidth = (IDS > 1) ? $clog2(IDS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Append at the tail
    input logic                  push_i,
    input logic [   IdWidth-1:0] push_id_i,
    input logic [IndexWidth-1:0] push_index_i,

    // Remove the head
    input logic               pop_i,
    input logic [IdWidth-1:0] pop_id_i,

    // Entry readiness as it will be in the next cycle
    input logic [ENTRIES-1:0] ready_i,

    output logic [IDS-1:0]                 nonempty_o,
    output logic [IDS-1:0][IndexWidth-1:0] head_o,
    output logic [IDS-1:0]                 head_ready_o
);

  typedef logic [IndexWidth-1:0] index_t;

  logic [IDS-1:0] nonempty_q;
  index_t [IDS-1:0] head_q;
  index_t [IDS-1:0] tail_q;
  index_t [ENTRIES-1:0] next_q;
  logic [IDS-1:0] push_here;
  logic [IDS-1:0] pop_here;
  logic [IDS-1:0] single;
  logic [IDS-1:0] head_ready_q;
  logic [IDS-1:0] ready_kept;
  logic [IDS-1:0] ready_after_pop;
  logic ready_pushed;

  // Link the new entry behind the tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (push_i && nonempty_q[push_id_i]) begin
      next_q[tail_q[push_id_i]] <= push_index_i;
    end
  end

  // Decode the list operations
  for (genvar id = 0; id < IDS; id++) begin : gen_decode
    assign push_here[id] = push_i && (push_id_i == IdWidth'(id));
    assign pop_here[id] = pop_i && (pop_id_i == IdWidth'(id));
    assign single[id] = (head_q[id] == tail_q[id]);
  end

  // Move heads and tails
  // A pop of a one-entry list in the cycle of an append to the same list leaves the new
  // entry as head and tail, so the list stays non-empty.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (push_here[id]) begin
          tail_q[id] <= push_index_i;
          nonempty_q[id] <= 1'b1;
        end else if (pop_here[id] && single[id]) begin
          nonempty_q[id] <= 1'b0;
        end

        if (push_here[id] && (!nonempty_q[id] || (pop_here[id] && single[id]))) begin
          head_q[id] <= push_index_i;
        end else if (pop_here[id] && !single[id]) begin
          head_q[id] <= next_q[head_q[id]];
        end
      end
    end
  end

  // Look up the readiness of each possible next head
  for (genvar id = 0; id < IDS; id++) begin : gen_ready
    assign ready_kept[id] = nonempty_q[id] && ready_i[head_q[id]];
    assign ready_after_pop[id] = !single[id] && ready_i[next_q[head_q[id]]];
  end

  assign ready_pushed = ready_i[push_index_i];

  // Flag the ready heads
  // The flags follow the head moves above. They are kept in registers so that the arbiter
  // that drives the pop starts from a register and not from a lookup of the head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ready_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (push_here[id] && (!nonempty_q[id] || (pop_here[id] && single[id]))) begin
          head_ready_q[id] <= ready_pushed;
        end else if (pop_here[id]) begin
          head_ready_q[id] <= ready_after_pop[id];
        end else begin
          head_ready_q[id] <= ready_kept[id];
        end
      end
    end
  end

  assign nonempty_o = nonempty_q;
  assign head_o = head_q;
  assign head_ready_o = head_ready_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> nonempty_q[pop_id_i])
  else $error("cld_ni_rob_list: pop of an empty list");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i && nonempty_q[push_id_i] |-> push_index_i != tail_q[push_id_i])
  else $error("cld_ni_rob_list: entry appended behind itself");
`endif

endmodule
