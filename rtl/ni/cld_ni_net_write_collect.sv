// Initiator write chunk collector

module cld_ni_net_write_collect
  import cld_pkg::*;
  import cld_ni_net_pkg::*;
#(
    parameter type ax_t = cld_tile_ax_t,
    parameter type wpack_t = cld_wpack_t,
    localparam int unsigned DataWidth = WordBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Write requests and packed data from the crossing
    input  ax_t    aw_i,
    input  logic   aw_valid_i,
    output logic   aw_ready_o,
    input  wpack_t w_i,
    input  logic   w_valid_i,
    output logic   w_ready_o,

    // Chunks
    output cld_wr_chunk_t chunk_o,
    output logic          chunk_valid_o,
    input  logic          chunk_ready_i,
    input  logic          chunk_keep_i,

    // Buffers read by injection
    input  logic [WriteBuffers-1:0]                                   release_i,
    output logic [WriteBuffers-1:0][WordsPerBlock-1:0][DataWidth-1:0] data_o
);

  localparam int unsigned AwDepth = 2;
  localparam logic [2:0] MaxSize = 3'd4;

  typedef enum logic [1:0] {
    BufferFree,
    BufferFilling,
    BufferFull,
    BufferSent
  } buffer_state_e;

  typedef logic [WriteBufferWidth-1:0] buffer_t;
  typedef logic [WordIndexWidth-1:0] word_t;

  buffer_state_e [WriteBuffers-1:0] state_q;
  logic [WriteBuffers-1:0][WordsPerBlock-1:0][DataWidth-1:0] data_q;
  logic [WriteBuffers-1:0][BlockBytes-1:0] strb_q;
  cld_block_t [WriteBuffers-1:0] block_q;
  word_t [WriteBuffers-1:0] word_first_q;
  word_t [WriteBuffers-1:0] word_last_q;
  logic [WriteBuffers-1:0] burst_last_q;
  buffer_t fill_ptr_q;
  buffer_t emit_ptr_q;
  logic first_q;

  // AxLOCK is ignored because exclusives are performed as normal accesses, and AxREGION is
  // not carried.
  // verilator lint_off UNUSEDSIGNAL
  ax_t aw_head;
  // verilator lint_on UNUSEDSIGNAL
  logic aw_head_valid;
  logic aw_pop;
  logic [$clog2(AwDepth+1)-1:0] aw_level;
  logic len_ok;
  logic forbidden;
  logic w_fire;
  word_t w_word;
  logic chunk_fire;

  // Queue write requests
  cld_fifo #(
      .T(ax_t),
      .DEPTH(AwDepth)
  ) u_aw_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_i),
      .push_valid_i(aw_valid_i),
      .push_ready_o(aw_ready_o),
      .push_data_i(aw_i),
      .pop_valid_o(aw_head_valid),
      .pop_ready_i(aw_pop),
      .pop_data_o(aw_head),
      .level_o(aw_level)
  );

  // Classify the burst
  assign len_ok = (aw_head.len == 8'd1) || (aw_head.len == 8'd3) || (aw_head.len == 8'd7) ||
      (aw_head.len == 8'd15);
  assign forbidden = (aw_head.size > MaxSize) || (aw_head.burst == 2'b11) ||
      ((aw_head.burst == BurstWrap) &&
       (!len_ok || ((aw_head.addr[MaxSize-1:0] & ((4'd1 << aw_head.size) - 4'd1)) != '0)));

  // Fill the next buffer
  assign w_ready_o = !clear_i &&
      (state_q[fill_ptr_q] == BufferFree || state_q[fill_ptr_q] == BufferFilling);
  assign w_fire = w_valid_i && w_ready_o;
  assign w_word = w_i.word_addr[BlockOffsetWidth-1:WordOffsetWidth];

  // Offer the oldest full buffer with its request
  assign chunk_valid_o = (state_q[emit_ptr_q] == BufferFull) && aw_head_valid && !clear_i;
  assign chunk_fire = chunk_valid_o && chunk_ready_i;
  assign aw_pop = chunk_fire && burst_last_q[emit_ptr_q];

  always_comb begin
    chunk_o = '0;
    chunk_o.id = aw_head.id;
    chunk_o.block = block_q[emit_ptr_q];
    chunk_o.word_first = word_first_q[emit_ptr_q];
    chunk_o.word_last = word_last_q[emit_ptr_q];
    chunk_o.strb = strb_q[emit_ptr_q];
    chunk_o.buffer = emit_ptr_q;
    chunk_o.first = first_q;
    chunk_o.last = burst_last_q[emit_ptr_q];
    chunk_o.forbidden = forbidden;
    chunk_o.qos = aw_head.qos;
    chunk_o.cache = aw_head.cache;
    chunk_o.prot = aw_head.prot;
  end

  // Track buffer states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: BufferFree};
      fill_ptr_q <= '0;
      emit_ptr_q <= '0;
      first_q <= 1'b1;
    end else begin
      for (int b = 0; b < WriteBuffers; b++) begin
        if (release_i[b]) begin
          state_q[b] <= BufferFree;
        end
      end
      if (clear_i) begin
        for (int b = 0; b < WriteBuffers; b++) begin
          if (state_q[b] != BufferSent) begin
            state_q[b] <= BufferFree;
          end
        end
        fill_ptr_q <= emit_ptr_q;
        first_q <= 1'b1;
      end else begin
        if (w_fire) begin
          state_q[fill_ptr_q] <= w_i.chunk_last ? BufferFull : BufferFilling;
          if (w_i.chunk_last) begin
            fill_ptr_q <= fill_ptr_q + 1'b1;
          end
        end
        if (chunk_fire) begin
          state_q[emit_ptr_q] <= chunk_keep_i ? BufferSent : BufferFree;
          emit_ptr_q <= emit_ptr_q + 1'b1;
          first_q <= burst_last_q[emit_ptr_q];
        end
      end
    end
  end

  // Place the word
  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      if (state_q[fill_ptr_q] == BufferFree) begin
        strb_q[fill_ptr_q] <= BlockBytes'(w_i.strb) << (w_word * WordBytes);
        word_first_q[fill_ptr_q] <= w_word;
      end else begin
        strb_q[fill_ptr_q][w_word*WordBytes+:WordBytes] <= w_i.strb;
      end
      block_q[fill_ptr_q] <= w_i.word_addr[AddrWidth-1:BlockOffsetWidth];
      word_last_q[fill_ptr_q] <= w_word;
      burst_last_q[fill_ptr_q] <= w_i.burst_last;
      data_q[fill_ptr_q][w_word] <= w_i.data;
    end
  end

  assign data_o = data_q;

`ifndef SYNTHESIS
  // Assertions
  for (genvar b = 0; b < WriteBuffers; b++) begin : gen_release_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     release_i[b] |-> state_q[b] == BufferSent)
    else $error("cld_ni_net_write_collect: buffer released that was not sent");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_fire && state_q[fill_ptr_q] == BufferFilling |->
                   w_word > word_last_q[fill_ptr_q] &&
                   w_i.word_addr[AddrWidth-1:BlockOffsetWidth] == block_q[fill_ptr_q])
  else $error("cld_ni_net_write_collect: chunk entries not ascending in one block");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_fire && w_i.burst_last |-> w_i.chunk_last)
  else $error("cld_ni_net_write_collect: burst ends inside a chunk");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chunk_valid_o && !chunk_ready_i |=> clear_i || (chunk_valid_o && $stable(
      chunk_o
  )))
  else $error("cld_ni_net_write_collect: chunk changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(aw_level) <= AwDepth)
  else $error("cld_ni_net_write_collect: request queue above depth");
`endif

endmodule
