// Initiator write packer

module cld_ni_tile_wpack
  import cld_pkg::*;
#(
    parameter int unsigned BURST_DEPTH = 4
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic net_active_i,

    input  logic         aw_valid_i,
    output logic         aw_ready_o,
    // Only the ID and the burst geometry are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cld_tile_ax_t aw_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic        w_valid_i,
    output logic        w_ready_o,
    input  cld_tile_w_t w_i,

    output logic       pack_valid_o,
    input  logic       pack_ready_i,
    output cld_wpack_t pack_o,

    output logic                   done_valid_o,
    output logic [TileIdWidth-1:0] done_id_o
);

  localparam int unsigned BeatBytes = TileDataWidth / 8;
  localparam int unsigned LaneWidth = $clog2(BeatBytes);
  localparam int unsigned MaxSize = LaneWidth;
  localparam int unsigned LowWidth = 8;
  localparam int unsigned BlockBit = $clog2(BlockBytes);
  localparam int unsigned LevelWidth = $clog2(BURST_DEPTH + 1);

  typedef enum logic [1:0] {
    KindFixed,
    KindIncr,
    KindWrap
  } kind_e;

  typedef struct packed {
    logic [TileIdWidth-1:0] id;
    logic [AddrWidth-1:0]   addr;
    logic [7:0]             len;
    logic [2:0]             size;
    kind_e                  kind;
    logic [LowWidth-1:0]    wrap_mask;
  } burst_t;

  // Burst geometry
  logic                                 aw_size_legal;
  logic                                 aw_wrap_legal;
  logic                                 aw_legal;
  logic   [                        2:0] aw_size;
  logic   [               LowWidth-1:0] aw_size_mask;
  burst_t                               aw_burst;

  // Burst queue
  logic                                 queue_push;
  logic                                 queue_pop;
  logic                                 head_valid;
  burst_t                               head;
  logic   [             LevelWidth-1:0] queue_level;
  logic   [             LevelWidth-1:0] doomed_q;
  logic                                 drop;

  // Beat address
  logic                                 active_q;
  logic   [              AddrWidth-1:0] addr_q;
  logic   [                        7:0] remaining_q;
  logic   [              AddrWidth-1:0] beat_addr;
  logic   [                        7:0] beat_remaining;
  logic   [               LowWidth-1:0] size_mask;
  logic   [               LowWidth-1:0] aligned_low;
  logic   [                 LowWidth:0] step_sum;
  logic                                 wrap_end;
  logic                                 block_change;
  logic                                 word_change;
  logic                                 new_chunk;
  logic                                 new_word;
  logic                                 last_beat;
  logic   [              AddrWidth-1:0] next_addr;
  logic   [              BeatBytes-1:0] size_lanes;
  logic   [              BeatBytes-1:0] lanes;
  logic                                 beat_fire;

  // Beat register
  logic                                 beat_valid_q;
  logic   [AddrWidth-1:WordOffsetWidth] beat_word_q;
  logic                                 beat_half_q;
  logic   [          TileDataWidth-1:0] beat_data_q;
  logic   [              BeatBytes-1:0] beat_strb_q;
  logic                                 beat_close_q;
  logic                                 beat_chunk_last_q;
  logic                                 beat_burst_last_q;
  logic                                 beat_load;
  logic                                 beat_take;

  // Word being merged
  logic                                 merge_open_q;
  logic   [            WordBytes*8-1:0] merge_data_q;
  logic   [              WordBytes-1:0] merge_strb_q;
  logic   [              WordBytes-1:0] placed_strb;
  logic   [            WordBytes*8-1:0] placed_data;
  logic   [              WordBytes-1:0] merged_strb;
  logic   [            WordBytes*8-1:0] merged_data;

  // Classify the burst
  // A burst AXI4 forbids is packed as INCR of at most 16 bytes, and the network side answers it.
  always_comb begin
    aw_size_legal = aw_i.size <= 3'(MaxSize);
    aw_size = aw_size_legal ? aw_i.size : 3'(MaxSize);
    aw_size_mask = LowWidth'((1 << aw_size) - 1);
    aw_wrap_legal = (aw_i.len == 8'd1 || aw_i.len == 8'd3 || aw_i.len == 8'd7 || aw_i.len == 8'd15)
        && (aw_i.addr[LowWidth-1:0] & aw_size_mask) == '0;
    aw_legal = aw_size_legal && (aw_i.burst == BurstFixed || aw_i.burst == BurstIncr
        || (aw_i.burst == BurstWrap && aw_wrap_legal));

    aw_burst.id = aw_i.id;
    aw_burst.addr = aw_i.addr;
    aw_burst.len = aw_i.len;
    aw_burst.size = aw_size;
    aw_burst.wrap_mask = (LowWidth'(aw_i.len[3:0]) << aw_size) | aw_size_mask;
    if (!aw_legal || aw_i.burst == BurstIncr) begin
      aw_burst.kind = KindIncr;
    end else if (aw_i.burst == BurstFixed) begin
      aw_burst.kind = KindFixed;
    end else begin
      aw_burst.kind = KindWrap;
    end
  end

  // Queue bursts until their data is packed
  assign queue_push = aw_valid_i & aw_ready_o;
  assign queue_pop  = beat_fire & last_beat;

  cld_fifo #(
      .T    (burst_t),
      .DEPTH(BURST_DEPTH)
  ) u_burst_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_valid_i),
      .push_ready_o(aw_ready_o),
      .push_data_i (aw_burst),
      .pop_valid_o (head_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (head),
      .level_o     (queue_level)
  );

  // Mark bursts caught by a network reset
  // Every queued burst lost its network state, so its beats are counted out and dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doomed_q <= '0;
    end else if (!net_active_i) begin
      doomed_q <= queue_level - LevelWidth'(queue_pop);
    end else if (queue_pop && doomed_q != '0) begin
      doomed_q <= doomed_q - 1'b1;
    end
  end

  assign drop = !net_active_i || doomed_q != '0;

  // Address the current beat
  always_comb begin
    beat_addr = active_q ? addr_q : head.addr;
    beat_remaining = active_q ? remaining_q : head.len;
    last_beat = beat_remaining == '0;

    size_mask = LowWidth'((1 << head.size) - 1);
    aligned_low = beat_addr[LowWidth-1:0] & ~size_mask;
    step_sum = {1'b0, aligned_low} + (LowWidth + 1)'(size_mask) + 1'b1;
    wrap_end = (beat_addr[LowWidth-1:0] & head.wrap_mask) == (head.wrap_mask & ~size_mask);
    block_change = step_sum[LowWidth:BlockBit] != {1'b0, aligned_low[LowWidth-1:BlockBit]};
    word_change = step_sum[LowWidth:WordOffsetWidth]
        != {1'b0, aligned_low[LowWidth-1:WordOffsetWidth]};

    case (head.kind)
      KindFixed: begin
        next_addr = beat_addr;
        new_chunk = 1'b1;
      end
      KindWrap: begin
        next_addr = beat_addr;
        if (wrap_end) begin
          next_addr[LowWidth-1:0] = beat_addr[LowWidth-1:0] & ~head.wrap_mask;
        end else begin
          next_addr[LowWidth-1:0] = step_sum[LowWidth-1:0];
        end
        new_chunk = wrap_end || block_change;
      end
      default: begin
        next_addr = {
          beat_addr[AddrWidth-1:LowWidth] + (AddrWidth - LowWidth)'(step_sum[LowWidth]),
          step_sum[LowWidth-1:0]
        };
        new_chunk = block_change;
      end
    endcase
    new_word = new_chunk || word_change;

    size_lanes = {BeatBytes{1'b1}} >> (BeatBytes - (1 << head.size));
    lanes = (size_lanes << aligned_low[LaneWidth-1:0])
        & ({BeatBytes{1'b1}} << beat_addr[LaneWidth-1:0]);
  end

  // Take a beat when its burst is known and the beat register is free
  assign beat_load = !beat_valid_q || beat_take;
  assign beat_fire = head_valid && w_valid_i && (drop || beat_load);
  assign w_ready_o = head_valid && (drop || beat_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      remaining_q <= '0;
    end else if (beat_fire) begin
      active_q    <= !last_beat;
      remaining_q <= beat_remaining - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      addr_q <= next_addr;
    end
  end

  assign done_valid_o = queue_pop;
  assign done_id_o = head.id;

  // Register the placed beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q      <= 1'b0;
      beat_close_q      <= 1'b0;
      beat_chunk_last_q <= 1'b0;
      beat_burst_last_q <= 1'b0;
    end else if (!net_active_i) begin
      beat_valid_q <= 1'b0;
    end else if (beat_load) begin
      beat_valid_q      <= beat_fire && !drop;
      beat_close_q      <= last_beat || new_word;
      beat_chunk_last_q <= last_beat || new_chunk;
      beat_burst_last_q <= last_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && beat_load) begin
      beat_word_q <= beat_addr[AddrWidth-1:WordOffsetWidth];
      beat_half_q <= beat_addr[LaneWidth];
      beat_data_q <= w_i.data;
      beat_strb_q <= w_i.strb & lanes;
    end
  end

  // Merge beats of one word
  always_comb begin
    placed_strb = beat_half_q ? {beat_strb_q, {BeatBytes{1'b0}}} : {{BeatBytes{1'b0}}, beat_strb_q};
    placed_data = {beat_data_q, beat_data_q};
    merged_strb = (merge_open_q ? merge_strb_q : '0) | placed_strb;
    for (int unsigned lane = 0; lane < WordBytes; lane++) begin
      merged_data[lane*8+:8] = placed_strb[lane] ? placed_data[lane*8+:8] : merge_data_q[lane*8+:8];
    end
  end

  assign beat_take = beat_valid_q && (!beat_close_q || pack_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_open_q <= 1'b0;
    end else if (!net_active_i) begin
      merge_open_q <= 1'b0;
    end else if (beat_take) begin
      merge_open_q <= !beat_close_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      merge_strb_q <= merged_strb;
      merge_data_q <= merged_data;
    end
  end

  // Send the packed word
  assign pack_valid_o = beat_valid_q && beat_close_q;
  assign pack_o.word_addr = beat_word_q;
  assign pack_o.data = merged_data;
  assign pack_o.strb = merged_strb;
  assign pack_o.chunk_last = beat_chunk_last_q;
  assign pack_o.burst_last = beat_burst_last_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fire |-> w_i.last == last_beat)
  else $error("cld_ni_tile_wpack: WLAST does not match the burst length");

  assert property (@(posedge clk_i) disable iff (!rst_ni) doomed_q <= queue_level)
  else $error("cld_ni_tile_wpack: more doomed bursts than queued");

  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> net_active_i)
  else $error("cld_ni_tile_wpack: burst queued while the network side is in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_take && merge_open_q |-> (merge_strb_q & placed_strb) == '0)
  else $error("cld_ni_tile_wpack: merged beats overlap");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pack_valid_o && !pack_ready_i && net_active_i
                   |=> !net_active_i || (pack_valid_o && $stable(
      pack_o
  )))
  else $error("cld_ni_tile_wpack: packed word changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> head_valid)
  else $error("cld_ni_tile_wpack: burst in progress without its queue entry");
`endif

endmodule
