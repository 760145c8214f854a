// Initiator read burst splitter

module cld_ni_net_read_split
  import cld_pkg::*;
  import cld_ni_net_pkg::*;
#(
    parameter type ax_t = cld_tile_ax_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Read requests from the crossing
    // AxLOCK is ignored because exclusives are performed as normal accesses, and AxREGION is
    // not carried.
    // verilator lint_off UNUSEDSIGNAL
    input  ax_t  ar_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic ar_valid_i,
    output logic ar_ready_o,

    // Chunks
    output cld_rd_chunk_t chunk_o,
    output logic          chunk_valid_o,
    input  logic          chunk_ready_i
);

  localparam int unsigned BurstBytesWidth = 13;
  localparam int unsigned WrapWidth = 8;
  localparam int unsigned SpanWidth = BlockOffsetWidth + 1;
  localparam logic [2:0] MaxSize = 3'd4;

  typedef logic [BurstBytesWidth-1:0] burst_bytes_t;
  typedef logic [SpanWidth-1:0] span_t;

  // Burst state
  logic                                         busy_q;
  logic          [               AddrWidth-1:0] addr_q;
  burst_bytes_t                                 left_q;
  logic          [                         2:0] size_q;
  logic                                         fixed_q;
  logic                                         wrap_q;
  logic          [               WrapWidth-1:0] wrap_mask_q;
  logic                                         first_q;
  logic                                         forbidden_q;
  logic          [             TileIdWidth-1:0] id_q;
  logic          [                         3:0] qos_q;
  logic          [                         3:0] cache_q;
  logic          [                         2:0] prot_q;

  // Accept
  logic                                         ar_fire;
  logic                                         len_ok;
  logic                                         forbidden;
  logic          [                         2:0] size_accepted;
  burst_bytes_t                                 burst_bytes;

  // Measure
  span_t                                        size_bytes;
  span_t                                        aligned;
  span_t                                        to_block;
  logic          [               WrapWidth-1:0] wrap_pos;
  logic          [                 WrapWidth:0] to_wrap;
  span_t                                        span;
  logic                                         measured_q;
  span_t                                        aligned_q;
  span_t                                        span_q;
  logic                                         last_q;
  logic                                         wrap_now_q;

  // Advance
  span_t                                        block_end;
  logic          [AddrWidth-1:BlockOffsetWidth] next_block;
  logic          [               AddrWidth-1:0] next_addr;
  logic                                         advance;
  cld_rd_chunk_t                                chunk;
  cld_rd_chunk_t                                chunk_q;
  logic                                         chunk_valid_q;

  // Classify the burst
  // Forbidden bursts still return len+1 beats, so they are walked as INCR of a legal size.
  assign len_ok = (ar_i.len == 8'd1) || (ar_i.len == 8'd3) || (ar_i.len == 8'd7) ||
      (ar_i.len == 8'd15);
  assign forbidden = (ar_i.size > MaxSize) || (ar_i.burst == 2'b11) ||
      ((ar_i.burst == BurstWrap) &&
       (!len_ok || ((ar_i.addr[MaxSize-1:0] & ((4'd1 << ar_i.size) - 4'd1)) != '0)));
  assign size_accepted = (ar_i.size > MaxSize) ? MaxSize : ar_i.size;
  assign burst_bytes = (BurstBytesWidth'(ar_i.len) + 1'b1) << size_accepted;

  assign ar_ready_o = !busy_q && !clear_i;
  assign ar_fire = ar_valid_i && ar_ready_o;

  // Measure the next chunk in bytes from its aligned start
  assign size_bytes = SpanWidth'(1) << size_q;
  assign aligned = {1'b0, addr_q[BlockOffsetWidth-1:0]} & ~(size_bytes - 1'b1);
  assign to_block = SpanWidth'(BlockBytes) - aligned;
  assign wrap_pos = addr_q[WrapWidth-1:0] & wrap_mask_q;
  assign to_wrap = {1'b0, wrap_mask_q} + 1'b1 - {1'b0, wrap_pos};

  always_comb begin
    span = to_block;
    if (wrap_q && (WrapWidth + 1)'(to_wrap) < (WrapWidth + 1)'(span)) begin
      span = SpanWidth'(to_wrap);
    end
    if (left_q < BurstBytesWidth'(span)) begin
      span = SpanWidth'(left_q);
    end
    if (fixed_q) begin
      span = size_bytes;
    end
  end

  // Step to the next chunk
  // The walk takes two cycles per chunk, which is the rate at which issue takes them.
  assign block_end  = aligned_q + span_q;
  assign next_block = addr_q[AddrWidth-1:BlockOffsetWidth] + 1'b1;

  always_comb begin
    if (fixed_q) begin
      next_addr = addr_q;
    end else if (wrap_now_q) begin
      next_addr = addr_q & ~AddrWidth'(wrap_mask_q);
    end else if (block_end[BlockOffsetWidth]) begin
      next_addr = {next_block, BlockOffsetWidth'(0)};
    end else begin
      next_addr = {addr_q[AddrWidth-1:BlockOffsetWidth], block_end[BlockOffsetWidth-1:0]};
    end
  end

  always_comb begin
    chunk = '0;
    chunk.id = id_q;
    chunk.addr = addr_q;
    chunk.size = size_q;
    chunk.beats = ChunkBeatsWidth'(span_q >> size_q);
    chunk.last_byte = BlockOffsetWidth'(block_end - 1'b1);
    chunk.first = first_q;
    chunk.last = last_q;
    chunk.forbidden = forbidden_q;
    chunk.qos = qos_q;
    chunk.cache = cache_q;
    chunk.prot = prot_q;
  end

  assign advance = busy_q && measured_q && (!chunk_valid_q || chunk_ready_i) && !clear_i;

  // Walk the burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      left_q <= '0;
      fixed_q <= 1'b0;
      wrap_q <= 1'b0;
      first_q <= 1'b0;
      forbidden_q <= 1'b0;
      measured_q <= 1'b0;
      last_q <= 1'b0;
      wrap_now_q <= 1'b0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      measured_q <= 1'b0;
    end else if (ar_fire) begin
      busy_q <= 1'b1;
      left_q <= burst_bytes;
      fixed_q <= !forbidden && ar_i.burst == BurstFixed;
      wrap_q <= !forbidden && ar_i.burst == BurstWrap;
      first_q <= 1'b1;
      forbidden_q <= forbidden;
      measured_q <= 1'b0;
    end else if (advance) begin
      busy_q <= !last_q;
      left_q <= left_q - BurstBytesWidth'(span_q);
      first_q <= 1'b0;
      measured_q <= 1'b0;
    end else if (busy_q && !measured_q) begin
      measured_q <= 1'b1;
      last_q <= (left_q == BurstBytesWidth'(span));
      wrap_now_q <= wrap_q && ((WrapWidth + 1)'(span) == to_wrap);
    end
  end

  // Hold the address and attributes
  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      addr_q <= ar_i.addr;
      size_q <= size_accepted;
      wrap_mask_q <= WrapWidth'(burst_bytes - 1'b1);
      id_q <= ar_i.id;
      qos_q <= ar_i.qos;
      cache_q <= ar_i.cache;
      prot_q <= ar_i.prot;
    end else if (advance) begin
      addr_q <= next_addr;
    end else if (busy_q && !measured_q) begin
      aligned_q <= aligned;
      span_q <= span;
    end
  end

  // Hold the chunk for issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else if (clear_i) begin
      chunk_valid_q <= 1'b0;
    end else if (advance) begin
      chunk_valid_q <= 1'b1;
    end else if (chunk_ready_i) begin
      chunk_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      chunk_q <= chunk;
    end
  end

  assign chunk_o = chunk_q;
  assign chunk_valid_o = chunk_valid_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance |-> span_q != '0 && BurstBytesWidth'(span_q) <= left_q)
  else $error("cld_ni_net_read_split: empty or oversized chunk");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance |-> 32'(aligned_q) + 32'(span_q) <= BlockBytes)
  else $error("cld_ni_net_read_split: chunk crosses a block");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance |-> (span_q & ((SpanWidth'(1) << size_q) - 1'b1)) == '0)
  else $error("cld_ni_net_read_split: chunk is not a whole number of beats");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chunk_valid_o && !chunk_ready_i && !clear_i |=> chunk_valid_o && $stable(
      chunk_o
  ))
  else $error("cld_ni_net_read_split: chunk changed while stalled");
`endif

endmodule
