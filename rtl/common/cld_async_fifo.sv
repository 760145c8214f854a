// Asynchronous FIFO

module cld_async_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 8
) (
    input  logic wr_clk_i,
    input  logic wr_rst_ni,
    input  logic wr_valid_i,
    output logic wr_ready_o,
    input  T     wr_data_i,
    output logic wr_active_o,
    input  logic rd_clk_i,
    input  logic rd_rst_ni,
    output logic rd_valid_o,
    input  logic rd_ready_i,
    output T     rd_data_o,
    output logic rd_active_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PtrWidth = AddrWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;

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

  // Assertions sample these resets in disable iff, which is not a second reset use.
  // verilator lint_off SYNCASYNCNET
  logic joint_rst_n;
  // verilator lint_on SYNCASYNCNET
  logic wr_rst_n;
  logic rd_rst_n;
  logic wr_peer_alive;
  logic rd_peer_alive;

  T     storage_q      [DEPTH];

  ptr_t wr_ptr_q;
  ptr_t wr_ptr_gray_q;
  ptr_t wr_ptr_next;
  ptr_t rd_ptr_gray_wr;
  logic wr_full;
  logic wr_fire;

  ptr_t rd_ptr_q;
  ptr_t rd_ptr_gray_q;
  ptr_t rd_ptr_next;
  ptr_t wr_ptr_gray_rd;
  logic rd_empty;
  logic rd_fire;

  // Check parameters
  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_depth_check
    $error("cld_async_fifo needs a power-of-two DEPTH of at least four");
  end

  // Reset both sides together
  // Either reset clears both sides at once, so the pointers never disagree after a reset.
  assign joint_rst_n = wr_rst_ni & rd_rst_ni;

  cld_rst_sync u_wr_rst_sync (
      .clk_i (wr_clk_i),
      .rst_ni(joint_rst_n),
      .rst_no(wr_rst_n)
  );

  cld_rst_sync u_rd_rst_sync (
      .clk_i (rd_clk_i),
      .rst_ni(joint_rst_n),
      .rst_no(rd_rst_n)
  );

  // Wait for the other side
  cld_sync #(
      .WIDTH(1)
  ) u_rd_alive_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_n),
      .d_i   (rd_rst_n),
      .q_o   (wr_peer_alive)
  );

  cld_sync #(
      .WIDTH(1)
  ) u_wr_alive_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_n),
      .d_i   (wr_rst_n),
      .q_o   (rd_peer_alive)
  );

  assign wr_active_o = wr_peer_alive;
  assign rd_active_o = rd_peer_alive;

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

  // Write side
  assign wr_full = (wr_ptr_gray_q == {~rd_ptr_gray_wr[PtrWidth-1-:2], rd_ptr_gray_wr[PtrWidth-3:0]});
  assign wr_ready_o = wr_active_o & ~wr_full;
  assign wr_fire = wr_valid_i & wr_ready_o;
  assign wr_ptr_next = wr_ptr_q + 1'b1;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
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

  // Read side
  // The entry is read across domains. It was written before its pointer crossed, so it is stable.
  assign rd_empty = (rd_ptr_gray_q == wr_ptr_gray_rd);
  assign rd_valid_o = rd_active_o & ~rd_empty;
  assign rd_fire = rd_valid_o & rd_ready_i;
  assign rd_ptr_next = rd_ptr_q + 1'b1;
  assign rd_data_o = storage_q[rd_ptr_q[AddrWidth-1:0]];

  always_ff @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ptr_q      <= '0;
      rd_ptr_gray_q <= '0;
    end else if (rd_fire) begin
      rd_ptr_q      <= rd_ptr_next;
      rd_ptr_gray_q <= bin_to_gray(rd_ptr_next);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // A reset that powers up asserted has no edge in simulation, so the flops behind it are
  // only cleared at their first clock edge. State checks therefore also wait for the joint
  // reset, and the reset checks start at the second edge of their clock.
  // The edge flags exist only in simulation and need a declared start value.
  // verilator lint_off PROCASSINIT
  logic wr_edge_seen = 1'b0;
  logic rd_edge_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  // Mark the first clock edges
  always_ff @(posedge wr_clk_i) begin
    wr_edge_seen <= 1'b1;
  end

  always_ff @(posedge rd_clk_i) begin
    rd_edge_seen <= 1'b1;
  end

  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n || !joint_rst_n)
                   ptr_t'(wr_ptr_q - gray_to_bin(
      rd_ptr_gray_wr
  )) <= ptr_t'(DEPTH))
  else $error("cld_async_fifo: write level above depth");

  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n || !joint_rst_n) wr_fire |-> !wr_full)
  else $error("cld_async_fifo: push when full");

  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_n || !joint_rst_n) $countones(
      wr_ptr_gray_q ^ $past(wr_ptr_gray_q)
  ) <= 1)
  else $error("cld_async_fifo: write pointer moved more than one Gray step");

  assert property (@(posedge wr_clk_i) wr_edge_seen && wr_ready_o |->
                   wr_active_o && wr_rst_ni && rd_rst_ni)
  else $error("cld_async_fifo: write accepted during reset");

  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n || !joint_rst_n) ptr_t'(gray_to_bin(
      wr_ptr_gray_rd
  ) - rd_ptr_q) <= ptr_t'(DEPTH))
  else $error("cld_async_fifo: read level above depth");

  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n || !joint_rst_n)
                   rd_fire |-> !rd_empty)
  else $error("cld_async_fifo: pop when empty");

  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n || !joint_rst_n) $countones(
      rd_ptr_gray_q ^ $past(rd_ptr_gray_q)
  ) <= 1)
  else $error("cld_async_fifo: read pointer moved more than one Gray step");

  assert property (@(posedge rd_clk_i) rd_edge_seen && rd_valid_o |->
                   rd_active_o && wr_rst_ni && rd_rst_ni)
  else $error("cld_async_fifo: data presented during reset");

  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n || !joint_rst_n)
                   rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_data_o
  ))
  else $error("cld_async_fifo: output changed while stalled");
`endif

endmodule
