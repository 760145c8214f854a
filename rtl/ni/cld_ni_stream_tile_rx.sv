// Stream tile receive side

module cld_ni_stream_tile_rx
  import cld_pkg::*;
#(
    parameter type tile_axis_t = cld_tile_axis_t,
    parameter type ready_t = cld_axis_ready_t
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic net_active_i,
    input cld_endpoint_t endpoint_i,

    // Receive crossing
    input  cld_stream_word_t word_i,
    input  logic             word_valid_i,
    output logic             word_ready_o,

    // Tile receive port
    output tile_axis_t rx_o,
    input  ready_t     rx_ready_i
);

  localparam int unsigned HalfBytes = WordBytes / 2;
  localparam int unsigned HalfWidth = HalfBytes * 8;

  typedef struct packed {
    logic [HalfWidth-1:0] data;
    logic [HalfBytes-1:0] keep;
    logic                 last;
    logic                 error;
    cld_endpoint_t        source;
  } beat_t;

  // Word splitting
  logic                high_q;
  logic                high_dropped;
  logic                final_beat;
  logic                word_open;
  beat_t               word_beat;

  // Frame ending
  logic                open_q;
  cld_endpoint_t       open_source_q;
  logic                end_due_q;
  beat_t               end_beat;

  // Output queue
  logic                push_valid;
  logic                push_ready;
  logic                push_fire;
  beat_t               push_beat;
  logic                out_valid;
  beat_t               out_beat;
  logic          [1:0] unused_level;

  // Split a word into beats, low half first
  // The high half of a frame's last word is dropped when the sender marked it as no beat, or
  // when the word ends a frame with an error, so that the end is one empty beat.
  assign high_dropped = word_i.last && (word_i.single || word_i.error);
  assign final_beat = high_q || high_dropped;
  assign word_open = net_active_i && !end_due_q && word_valid_i;

  assign word_beat.data = high_q ? word_i.data[HalfWidth+:HalfWidth] : word_i.data[0+:HalfWidth];
  assign word_beat.keep = high_q ? word_i.keep[HalfBytes+:HalfBytes] : word_i.keep[0+:HalfBytes];
  assign word_beat.last = word_i.last && final_beat;
  assign word_beat.error = word_i.error;
  assign word_beat.source = word_i.peer;

  assign word_ready_o = net_active_i && !end_due_q && push_ready && final_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= 1'b0;
    end else if (!net_active_i) begin
      high_q <= 1'b0;
    end else if (push_fire && !end_due_q) begin
      high_q <= !final_beat;
    end
  end

  // Track the frame behind the port
  // A network reset can cut a frame that has beats in the output queue. Those beats are kept,
  // because the first of them may already be on the port, and the frame is closed behind them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (push_fire) begin
      open_q <= !push_beat.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_fire) begin
      open_source_q <= push_beat.source;
    end
  end

  // End a frame cut by a network reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_due_q <= 1'b0;
    end else if (end_due_q) begin
      end_due_q <= !push_ready;
    end else begin
      end_due_q <= !net_active_i && open_q;
    end
  end

  assign end_beat.data = '0;
  assign end_beat.keep = '0;
  assign end_beat.last = 1'b1;
  assign end_beat.error = 1'b1;
  assign end_beat.source = open_source_q;

  // Queue beats for the port
  assign push_valid = end_due_q || word_open;
  assign push_beat = end_due_q ? end_beat : word_beat;
  assign push_fire = push_valid && push_ready;

  cld_fifo #(
      .T    (beat_t),
      .DEPTH(2)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_beat),
      .pop_valid_o (out_valid),
      .pop_ready_i (rx_ready_i.tready),
      .pop_data_o  (out_beat),
      .level_o     (unused_level)
  );

  // Drive the port
  always_comb begin
    rx_o        = '0;
    rx_o.tvalid = out_valid;
    rx_o.tdata  = out_beat.data;
    rx_o.tkeep  = out_beat.keep;
    rx_o.tlast  = out_beat.last;
    rx_o.tdest  = endpoint_i;
    rx_o.tid    = out_beat.source;
    rx_o.tuser  = out_beat.error;
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rx_o.tvalid && !rx_ready_i.tready |=> rx_o.tvalid)
  else $error("cld_ni_stream_tile_rx: TVALID dropped before TREADY");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rx_o.tvalid && !rx_ready_i.tready |=> $stable(
      {rx_o.tdata, rx_o.tkeep, rx_o.tlast, rx_o.tid, rx_o.tuser}
  ))
  else $error("cld_ni_stream_tile_rx: payload changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   word_valid_i && word_ready_o |-> net_active_i && !end_due_q)
  else $error("cld_ni_stream_tile_rx: word taken while the network side was down");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !net_active_i |=> !high_q)
  else $error("cld_ni_stream_tile_rx: half word kept across a network reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) end_due_q |-> open_q)
  else $error("cld_ni_stream_tile_rx: frame end due without an open frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_fire && open_q && !end_due_q |-> push_beat.source == open_source_q)
  else $error("cld_ni_stream_tile_rx: beat of another source inside a frame");
`endif

endmodule
