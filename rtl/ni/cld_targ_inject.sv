// Target read collection and response injection

module cld_targ_inject
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type axi_rsp_t = cld_region_rsp_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned NumEntries = CFG.targ_entries,
    localparam int unsigned EntryWidth = TargIdWidth
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic active_i,
    input cld_endpoint_t endpoint_i,

    // Region R channel (B is taken by the tracking table)
    // verilator lint_off UNUSEDSIGNAL
    input axi_rsp_t axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic r_ready_o,

    // Tracking table
    input logic [NumEntries-1:0] entry_valid_i,
    input logic [NumEntries-1:0] entry_wait_i,
    input logic [NumEntries-1:0] entry_done_i,
    input logic [NumEntries-1:0] entry_express_i,
    input cld_endpoint_t [NumEntries-1:0] entry_src_i,
    input logic [NumEntries-1:0][TagWidth-1:0] entry_tag_i,
    input logic [NumEntries-1:0][1:0] entry_first_i,
    input logic [NumEntries-1:0][1:0] entry_last_i,
    input logic [NumEntries-1:0][1:0] entry_bresp_i,
    output logic free_o,
    output logic free_express_o,
    output logic [EntryWidth-1:0] free_index_o,

    // Injection link
    output flit_t   inj_flit_o,
    // An interface ignores the allocation reports beside its credits.
    // verilator lint_off UNUSEDSIGNAL
    input  credit_t inj_credit_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic idle_o
);

  localparam int unsigned NumBufs = 2;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned BeatWidth = 2;
  localparam logic [CreditWidth-1:0] FullCredits = CreditWidth'(VcDepth);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [RegionDataWidth-1:0] word_t;

  typedef enum logic [1:0] {
    RbufFree = 2'd0,
    RbufFill = 2'd1,
    RbufFull = 2'd2,
    RbufSend = 2'd3
  } rbuf_state_e;

  // Read chunk collected from the region
  typedef struct packed {
    entry_t entry;
    logic express;
    cld_endpoint_t src;
    logic [TagWidth-1:0] tag;
    beat_t word_first;
    beat_t word_last;
    logic [WordsPerBlock-1:0][1:0] rresp;
  } rbuf_meta_t;

  rbuf_state_e [NumBufs-1:0] rbuf_state_q;
  rbuf_meta_t [NumBufs-1:0] rbuf_meta_q;
  word_t [NumBufs-1:0][WordsPerBlock-1:0] rbuf_data_q;
  logic rbuf_older_q;

  // ---------------------------------------------------------------------------
  // Read data collection

  logic r_in_burst_q;
  logic r_buf_q;
  beat_t r_beat_q;
  entry_t r_entry_q;
  logic r_fire;
  logic r_buf;
  beat_t r_beat;
  entry_t r_entry;
  logic any_rbuf_free;
  rbuf_meta_t r_meta;
  beat_t r_word;

  assign any_rbuf_free = (rbuf_state_q[0] == RbufFree) || (rbuf_state_q[1] == RbufFree);
  assign r_ready_o = active_i && (r_in_burst_q || any_rbuf_free);
  assign r_fire = r_ready_o && axi_rsp_i.r_valid;
  assign r_entry = axi_rsp_i.r.id[EntryWidth-1:0];
  assign r_buf = r_in_burst_q ? r_buf_q : (rbuf_state_q[0] != RbufFree);
  assign r_beat = r_in_burst_q ? r_beat_q : '0;

  // Take the chunk geometry from the entry on the first beat
  always_comb begin
    r_meta = rbuf_meta_q[r_buf];
    if (!r_in_burst_q) begin
      r_meta.entry = r_entry;
      r_meta.express = entry_express_i[r_entry];
      r_meta.src = entry_src_i[r_entry];
      r_meta.tag = entry_tag_i[r_entry];
      r_meta.word_first = entry_first_i[r_entry];
      r_meta.word_last = entry_last_i[r_entry];
      r_meta.rresp = '0;
    end
    r_word = r_meta.word_first + r_beat;
    r_meta.rresp[r_word] = axi_rsp_i.r.resp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_in_burst_q <= 1'b0;
      r_buf_q <= 1'b0;
      r_beat_q <= '0;
    end else if (r_fire) begin
      r_in_burst_q <= !axi_rsp_i.r.last;
      r_buf_q <= r_buf;
      r_beat_q <= r_beat + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      r_entry_q <= r_entry;
      rbuf_meta_q[r_buf] <= r_meta;
      rbuf_data_q[r_buf][r_beat] <= axi_rsp_i.r.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Response lanes, best effort on VC 4 and express on VC 5

  logic [CreditWidth-1:0] credit_q[NumLanes];
  logic [NumLanes-1:0] lane_busy_q;
  logic [NumLanes-1:0] lane_buf_q;
  beat_t [NumLanes-1:0] lane_beat_q;
  logic [NumLanes-1:0] lane_prefer_read_q;

  logic [NumLanes-1:0] lane_has_flit;
  logic [NumLanes-1:0] lane_read_start;
  logic [NumLanes-1:0] lane_write_start;
  logic [NumLanes-1:0] lane_read_cand;
  logic [NumLanes-1:0] lane_read_buf;
  logic [NumLanes-1:0] lane_write_cand;
  entry_t [NumLanes-1:0] lane_write_entry;
  logic [NumLanes-1:0] lane_tail;
  logic [NumLanes-1:0][FlitWidth-1:0] lane_payload;
  logic [NumLanes-1:0] lane_go;
  logic express_go;
  logic best_effort_go;
  logic send_lane;
  logic send;
  flit_t inj_flit_q;
  logic [FlitWidth-1:0] inj_payload_q;

  for (genvar c = 0; c < NumLanes; c++) begin : gen_lane
    logic [NumBufs-1:0] full_match;
    logic [NumEntries-1:0] done_match;
    // Each use reads part of the buffer fields.
    // verilator lint_off UNUSEDSIGNAL
    rbuf_meta_t busy_meta;
    rbuf_meta_t start_meta;
    // verilator lint_on UNUSEDSIGNAL
    cld_header_t read_header;
    cld_header_t write_header;

    // Find a full read buffer of this class, oldest first
    for (genvar b = 0; b < NumBufs; b++) begin : gen_match
      assign full_match[b] = (rbuf_state_q[b] == RbufFull) && (rbuf_meta_q[b].express == c[0]);
    end

    assign lane_read_cand[c] = |full_match;
    assign lane_read_buf[c] = (&full_match) ? rbuf_older_q : full_match[1];

    // Find a write response of this class, lowest entry first
    assign done_match = entry_done_i & (c[0] ? entry_express_i : ~entry_express_i);

    cld_targ_find_first #(
        .WIDTH(NumEntries)
    ) u_write_entry (
        .bits_i (done_match),
        .index_o(lane_write_entry[c]),
        .found_o(lane_write_cand[c])
    );

    // Alternate reads and writes when both wait
    assign lane_read_start[c] = !lane_busy_q[c] && lane_read_cand[c] &&
        (lane_prefer_read_q[c] || !lane_write_cand[c]);
    assign lane_write_start[c] = !lane_busy_q[c] && lane_write_cand[c] && !lane_read_start[c];
    assign lane_has_flit[c] = lane_busy_q[c] || lane_read_cand[c] || lane_write_cand[c];

    // Build the headers
    assign start_meta = rbuf_meta_q[lane_read_buf[c]];
    assign busy_meta = rbuf_meta_q[lane_buf_q[c]];

    always_comb begin
      read_header = '0;
      read_header.dst = start_meta.src;
      read_header.src = endpoint_i;
      read_header.pkt_type = PktReadRsp;
      read_header.tag = start_meta.tag;
      read_header.express = c[0];
      read_header.word_first = start_meta.word_first;
      read_header.word_last = start_meta.word_last;
      read_header.rresp = start_meta.rresp;

      write_header = '0;
      write_header.dst = entry_src_i[lane_write_entry[c]];
      write_header.src = endpoint_i;
      write_header.pkt_type = PktWriteRsp;
      write_header.tag = entry_tag_i[lane_write_entry[c]];
      write_header.express = c[0];
      write_header.bresp = entry_bresp_i[lane_write_entry[c]];
    end

    // Select the lane flit
    always_comb begin
      if (lane_busy_q[c]) begin
        lane_payload[c] = FlitWidth'(rbuf_data_q[lane_buf_q[c]][lane_beat_q[c]]);
        lane_tail[c] = (lane_beat_q[c] == busy_meta.word_last - busy_meta.word_first);
      end else if (lane_read_start[c]) begin
        lane_payload[c] = FlitWidth'(read_header);
        lane_tail[c] = 1'b0;
      end else begin
        lane_payload[c] = FlitWidth'(write_header);
        lane_tail[c] = 1'b1;
      end
    end

    // Advance the lane when it sends
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_busy_q[c] <= 1'b0;
        lane_buf_q[c] <= 1'b0;
        lane_beat_q[c] <= '0;
        lane_prefer_read_q[c] <= 1'b1;
      end else if (lane_go[c]) begin
        if (lane_busy_q[c]) begin
          lane_busy_q[c] <= !lane_tail[c];
          lane_beat_q[c] <= lane_beat_q[c] + 1'b1;
        end else if (lane_read_start[c]) begin
          lane_busy_q[c] <= 1'b1;
          lane_buf_q[c] <= lane_read_buf[c];
          lane_beat_q[c] <= '0;
          lane_prefer_read_q[c] <= 1'b0;
        end else begin
          lane_prefer_read_q[c] <= 1'b1;
        end
      end
    end
  end

  // Send express first, then best effort
  // Keep the two grants in separate signals, because a vector that feeds its own bits is a
  // combinational loop to Verilator.
  assign express_go = lane_has_flit[1] && (credit_q[1] != '0);
  assign best_effort_go = !express_go && lane_has_flit[0] && (credit_q[0] != '0);
  assign lane_go = {express_go, best_effort_go};
  assign send = |lane_go;
  assign send_lane = lane_go[1];

  // Retire an entry with the tail of its response
  // The class comes from the lane, which keeps the entry's class field off this path.
  assign free_express_o = send_lane;

  always_comb begin
    free_o = 1'b0;
    free_index_o = '0;
    if (send && lane_busy_q[send_lane] && lane_tail[send_lane]) begin
      free_o = 1'b1;
      free_index_o = rbuf_meta_q[lane_buf_q[send_lane]].entry;
    end else if (send && lane_write_start[send_lane]) begin
      free_o = 1'b1;
      free_index_o = lane_write_entry[send_lane];
    end
  end

  // Register the outgoing flit
  // Only the valid, VC and framing bits are reset. The payload has its own register, and the
  // payload field of inj_flit_q stays zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_flit_q <= '0;
    end else begin
      inj_flit_q <= '0;
      if (send) begin
        inj_flit_q.valid <= 1'b1;
        inj_flit_q.vc <= send_lane ? VcRspExpress : VcRspAdaptive;
        inj_flit_q.head <= !lane_busy_q[send_lane];
        inj_flit_q.tail <= lane_tail[send_lane];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      inj_payload_q <= lane_payload[send_lane];
    end
  end

  always_comb begin
    inj_flit_o = inj_flit_q;
    inj_flit_o.payload = inj_payload_q;
  end

  // Count credits of the router's access-point input buffers
  for (genvar c = 0; c < NumLanes; c++) begin : gen_credit
    localparam cld_vc_t LaneVc = (c == 1) ? VcRspExpress : VcRspAdaptive;
    logic returned;

    assign returned = inj_credit_i.valid && (inj_credit_i.vc == LaneVc);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[c] <= FullCredits;
      end else if (lane_go[c] && !returned) begin
        credit_q[c] <= credit_q[c] - 1'b1;
      end else if (returned && !lane_go[c]) begin
        credit_q[c] <= credit_q[c] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read buffer states

  logic read_take;
  logic other_stays_full;

  // The older flag only matters while both buffers are full, so it is set when the
  // second one fills.
  assign read_take = send && lane_read_start[send_lane];
  assign other_stays_full = (rbuf_state_q[!r_buf] == RbufFull) &&
      !(read_take && (lane_read_buf[send_lane] == !r_buf));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbuf_state_q <= {RbufFree, RbufFree};
      rbuf_older_q <= 1'b0;
    end else begin
      if (r_fire) begin
        rbuf_state_q[r_buf] <= axi_rsp_i.r.last ? RbufFull : RbufFill;
      end
      if (r_fire && axi_rsp_i.r.last) begin
        rbuf_older_q <= other_stays_full ? !r_buf : r_buf;
      end
      if (read_take) begin
        rbuf_state_q[lane_read_buf[send_lane]] <= RbufSend;
      end
      if (send && lane_busy_q[send_lane] && lane_tail[send_lane]) begin
        rbuf_state_q[lane_buf_q[send_lane]] <= RbufFree;
      end
    end
  end

  assign idle_o = (rbuf_state_q[0] == RbufFree) && (rbuf_state_q[1] == RbufFree) &&
      !r_in_burst_q && !inj_flit_q.valid;

`ifndef SYNTHESIS
  // Assertions
  logic read_interleave;

  assign read_interleave = axi_rsp_i.r_valid && r_in_burst_q && (r_entry != r_entry_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_interleave)
  else $error("cld_targ_inject: region interleaved read bursts");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.r_valid |-> axi_rsp_i.r.id[RegionIdWidth-1:EntryWidth] == '0)
  else $error("cld_targ_inject: R id outside the tracking table");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_fire |-> entry_valid_i[r_entry] && entry_wait_i[r_entry] &&
                   !entry_done_i[r_entry])
  else $error("cld_targ_inject: R without an outstanding read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_fire |-> axi_rsp_i.r.last == (r_word == r_meta.word_last))
  else $error("cld_targ_inject: R burst length differs from the request");

  for (genvar c = 0; c < NumLanes; c++) begin : gen_lane_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q[c] <= FullCredits)
    else $error("cld_targ_inject: credit count above buffer depth");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     credit_q[c] == FullCredits |-> !gen_credit[c].returned)
    else $error("cld_targ_inject: credit returned above buffer depth");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   inj_credit_i.valid |-> inj_credit_i.vc == VcRspAdaptive ||
                   inj_credit_i.vc == VcRspExpress)
  else $error("cld_targ_inject: credit on a VC never used");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   send && lane_write_start[send_lane] |-> entry_valid_i[free_index_o] &&
                   entry_done_i[free_index_o])
  else $error("cld_targ_inject: write response without a B");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_o |-> entry_express_i[free_index_o] == free_express_o)
  else $error("cld_targ_inject: entry retired by the other class");

  // Skip the first clock edge in the reset check
  // A reset that is low from power-up clears the flops only at the first clock edge, and the
  // delay in the sequence skips that edge without a flag that would need a start value.
  assert property (@(posedge clk_i) 1'b1 ##1 !rst_ni |-> !r_ready_o)
  else $error("cld_targ_inject: R accepted in reset");
`endif

endmodule
