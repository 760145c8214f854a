// Asynchronous FIFO

module cld_async_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 8
) (
    input  logic wr_clk_i,
    // Assertions sample the raw resets in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input  logic wr_rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic wr_valid_i,
    output logic wr_ready_o,
    input  T     wr_data_i,
    output logic wr_active_o,
    input  logic rd_clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic rd_rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rd_valid_o,
    input  logic rd_ready_i,
    output T     rd_data_o,
    output logic rd_active_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PtrWidth = AddrWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  // Handshake bits sent to the other side, one field per flop
  typedef struct packed {
    logic request;
    logic ack;
    logic done;
  } link_t;

  function automatic ptr_t bin_to_gray(ptr_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t value);
    ptr_t result;
    result[PtrWidth-1] = value[PtrWidth-1];
    for (int i = PtrWidth - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  // verilator lint_off SYNCASYNCNET
  logic  wr_rst_n;
  logic  rd_rst_n;
  // verilator lint_on SYNCASYNCNET

  T      storage_q      [DEPTH];

  link_t wr_link_q;
  link_t wr_peer;
  logic  wr_open;
  logic  wr_clear;
  ptr_t  wr_ptr_q;
  ptr_t  wr_ptr_gray_q;
  ptr_t  wr_ptr_next;
  ptr_t  rd_ptr_gray_wr;
  logic  wr_full;
  logic  wr_fire;

  link_t rd_link_q;
  link_t rd_peer;
  logic  rd_open;
  logic  rd_clear;
  ptr_t  rd_ptr_q;
  ptr_t  rd_ptr_gray_q;
  ptr_t  rd_ptr_next;
  ptr_t  wr_ptr_gray_rd;
  logic  rd_empty;
  logic  rd_fire;

  // Check parameters
  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_depth_check
    $error("cld_async_fifo needs a power-of-two DEPTH of at least four");
  end

  // Reset each side on its own
  cld_rst_sync u_wr_rst_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .rst_no(wr_rst_n)
  );

  cld_rst_sync u_rd_rst_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .rst_no(rd_rst_n)
  );

  // Cross the handshake bits
  cld_sync #(
      .WIDTH($bits(link_t))
  ) u_rd_link_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   (rd_link_q),
      .q_o   (wr_peer)
  );

  cld_sync #(
      .WIDTH($bits(link_t))
  ) u_wr_link_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_link_q),
      .q_o   (rd_peer)
  );

  // Cross pointers
  cld_sync #(
      .WIDTH(PtrWidth)
  ) u_rd_ptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   (rd_ptr_gray_q),
      .q_o   (rd_ptr_gray_wr)
  );

  cld_sync #(
      .WIDTH(PtrWidth)
  ) u_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_ptr_gray_q),
      .q_o   (wr_ptr_gray_rd)
  );

  // Write side handshake
  // A side in reset raises a clear request and holds it until the other side
  // acknowledges, so even a reset shorter than a cycle of the other clock is seen.
  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_link_q <= '{request: 1'b1, ack: 1'b0, done: 1'b0};
    end else begin
      if (wr_link_q.request && wr_peer.ack) begin
        wr_link_q.request <= 1'b0;
      end
      if (!wr_link_q.request && !wr_peer.ack) begin
        wr_link_q.done <= 1'b1;
      end
      wr_link_q.ack <= wr_peer.request;
    end
  end

  assign wr_open = wr_link_q.done && wr_peer.done && !wr_peer.request;
  assign wr_clear = (wr_link_q.request && wr_peer.ack) || wr_peer.request;

  // Write side
  assign wr_full = (wr_ptr_gray_q == {~rd_ptr_gray_wr[PtrWidth-1-:2], rd_ptr_gray_wr[PtrWidth-3:0]});
  assign wr_active_o = wr_open;
  assign wr_ready_o = wr_active_o & ~wr_full;
  assign wr_fire = wr_valid_i & wr_ready_o;
  assign wr_ptr_next = wr_ptr_q + 1'b1;

  // Clear the pointers only in the handshake, never by the reset itself. An asynchronous
  // clear would move the Gray code under the other side's synchronizer while that side is
  // still open, so the read side could take entries that were never written.
  always_ff @(posedge wr_clk_i) begin
    if (wr_clear) begin
      wr_ptr_q      <= '0;
      wr_ptr_gray_q <= '0;
    end else if (wr_fire) begin
      wr_ptr_q      <= wr_ptr_next;
      wr_ptr_gray_q <= bin_to_gray(wr_ptr_next);
    end
  end

  // Store data
  always_ff @(posedge wr_clk_i) begin
    if (wr_fire) begin
      storage_q[wr_ptr_q[AddrWidth-1:0]] <= wr_data_i;
    end
  end

  // Read side handshake
  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_link_q <= '{request: 1'b1, ack: 1'b0, done: 1'b0};
    end else begin
      if (rd_link_q.request && rd_peer.ack) begin
        rd_link_q.request <= 1'b0;
      end
      if (!rd_link_q.request && !rd_peer.ack) begin
        rd_link_q.done <= 1'b1;
      end
      rd_link_q.ack <= rd_peer.request;
    end
  end

  assign rd_open = rd_link_q.done && rd_peer.done && !rd_peer.request;
  assign rd_clear = (rd_link_q.request && rd_peer.ack) || rd_peer.request;

  // Read side
  // The entry is read across domains. It was written before its pointer crossed, so it is stable.
  assign rd_empty = (rd_ptr_gray_q == wr_ptr_gray_rd);
  assign rd_active_o = rd_open;
  assign rd_valid_o = rd_active_o & ~rd_empty;
  assign rd_fire = rd_valid_o & rd_ready_i;
  assign rd_ptr_next = rd_ptr_q + 1'b1;
  assign rd_data_o = storage_q[rd_ptr_q[AddrWidth-1:0]];

  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      rd_ptr_q      <= '0;
      rd_ptr_gray_q <= '0;
    end else if (rd_fire) begin
      rd_ptr_q      <= rd_ptr_next;
      rd_ptr_gray_q <= bin_to_gray(rd_ptr_next);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // The checks are disabled by the raw reset as well as the synchronized one, because an
  // input that powers up asserted gives no reset edge in simulation and the flops behind it
  // hold their start value until the first clock edge.
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !wr_rst_n)
                   wr_open |-> ptr_t'(wr_ptr_q - gray_to_bin(
      rd_ptr_gray_wr
  )) <= ptr_t'(DEPTH))
  else $error("cld_async_fifo: write level above depth");

  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !wr_rst_n) wr_fire |-> !wr_full)
  else $error("cld_async_fifo: push when full");

  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !wr_rst_n)
                   wr_open && $past(wr_open) |-> $countones(
      wr_ptr_gray_q ^ $past(wr_ptr_gray_q)
  ) <= 1)
  else $error("cld_async_fifo: write pointer moved more than one Gray step");

  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni || !wr_rst_n)
                   wr_open |-> wr_ptr_gray_q == bin_to_gray(wr_ptr_q))
  else $error("cld_async_fifo: write pointer copies disagree");

  assert property (@(posedge wr_clk_i) !wr_rst_ni |=> !wr_ready_o)
  else $error("cld_async_fifo: write accepted during its own reset");

  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni || !rd_rst_n)
                   rd_open |-> ptr_t'(gray_to_bin(
      wr_ptr_gray_rd
  ) - rd_ptr_q) <= ptr_t'(DEPTH))
  else $error("cld_async_fifo: read level above depth");

  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni || !rd_rst_n)
                   rd_fire |-> !rd_empty)
  else $error("cld_async_fifo: pop when empty");

  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni || !rd_rst_n)
                   rd_open && $past(rd_open) |-> $countones(
      rd_ptr_gray_q ^ $past(rd_ptr_gray_q)
  ) <= 1)
  else $error("cld_async_fifo: read pointer moved more than one Gray step");

  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni || !rd_rst_n)
                   rd_open |-> rd_ptr_gray_q == bin_to_gray(rd_ptr_q))
  else $error("cld_async_fifo: read pointer copies disagree");

  assert property (@(posedge rd_clk_i) !rd_rst_ni |=> !rd_valid_o)
  else $error("cld_async_fifo: data presented during its own reset");

  // A reset of the write side withdraws the entry on offer, which closes the read side.
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni || !rd_rst_n)
                   rd_valid_o && !rd_ready_i |=> !rd_open || (rd_valid_o && $stable(
      rd_data_o
  )))
  else $error("cld_async_fifo: output changed while stalled");
`endif

endmodule
