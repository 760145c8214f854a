// Synchronous FIFO

module cld_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2
) (
    input  logic                       clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       flush_i,
    input  logic                       push_valid_i,
    output logic                       push_ready_o,
    input  T                           push_data_i,
    output logic                       pop_valid_o,
    input  logic                       pop_ready_i,
    output T                           pop_data_o,
    output logic [$clog2(DEPTH+1)-1:0] level_o
);

  localparam int unsigned LevelWidth = $clog2(DEPTH + 1);
  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(DEPTH - 1);
  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(DEPTH);

  T                      storage_q   [DEPTH];
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [LevelWidth-1:0] level_q;
  logic                  push_fire;
  logic                  pop_fire;

  // Check parameters
  if (DEPTH < 1) begin : gen_depth_check
    $error("cld_fifo needs DEPTH of at least one");
  end

  // Handshakes
  assign push_ready_o = (level_q != FullLevel);
  assign pop_valid_o  = (level_q != '0);
  assign push_fire    = push_valid_i & push_ready_o;
  assign pop_fire     = pop_valid_o & pop_ready_i;

  // Advance pointers and level
  // A flush also discards a push accepted in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      level_q     <= '0;
    end else if (flush_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      level_q     <= '0;
    end else begin
      if (push_fire) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_fire && !pop_fire) begin
        level_q <= level_q + 1'b1;
      end else if (pop_fire && !push_fire) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push_fire) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = storage_q[read_ptr_q];
  assign level_o    = level_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, level_q} <= {1'b0, FullLevel})
  else $error("cld_fifo: level above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_fire |-> level_q < FullLevel)
  else $error("cld_fifo: push when full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_fire |-> level_q != '0)
  else $error("cld_fifo: pop when empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o && $stable(
      pop_data_o
  ))
  else $error("cld_fifo: output changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !flush_i && (push_fire != pop_fire) |=> level_q != $past(
      level_q
  ))
  else $error("cld_fifo: level not updated");
`endif

endmodule
