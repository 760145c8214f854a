// Stream tile transmit side

module cld_ni_stream_tile_tx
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

    // Tile transmit port
    input  tile_axis_t tx_i,
    output ready_t     tx_ready_o,

    // Transmit crossing
    output cld_stream_word_t word_o,
    output logic             word_valid_o,
    input  logic             word_ready_i
);

  localparam int unsigned HalfBytes = WordBytes / 2;
  localparam int unsigned HalfWidth = HalfBytes * 8;

  typedef struct packed {
    logic [HalfWidth-1:0] data;
    logic [HalfBytes-1:0] keep;
    logic                 last;
    cld_endpoint_t        dest;
  } beat_t;

  // Port control
  logic                               tx_ready;
  logic                               port_take;
  logic                               in_frame_q;
  logic                               discard_q;

  // Beat queue
  beat_t                              port_beat;
  logic                               queue_ready;
  logic                               beat_valid;
  logic                               beat_pop;
  beat_t                              beat;

  // Word packing
  logic                               low_valid_q;
  logic             [  HalfWidth-1:0] low_data_q;
  logic             [  HalfBytes-1:0] low_keep_q;
  cld_endpoint_t                      low_dest_q;
  logic                               word_complete;
  logic                               word_push;
  logic                               word_push_ready;
  cld_stream_word_t                   word;

  logic             [EndpointWidth:0] unused_port_fields;
  logic             [            1:0] unused_port_level;
  logic             [            1:0] unused_word_level;

  // Accept beats
  // While a frame cut by a network reset is discarded, the port stays ready whatever the
  // network side does, so the frame's tail is consumed and never starts a new frame.
  assign tx_ready = discard_q || (net_active_i && queue_ready);
  assign tx_ready_o.tready = tx_ready;
  assign port_take = tx_i.tvalid && tx_ready;

  // Track the frame at the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
    end else if (port_take) begin
      in_frame_q <= !tx_i.tlast;
    end
  end

  // Discard the rest of a frame cut by a network reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else if (discard_q) begin
      discard_q <= !(port_take && tx_i.tlast);
    end else begin
      discard_q <= !net_active_i && in_frame_q;
    end
  end

  // Queue beats
  assign port_beat.data = tx_i.tdata;
  assign port_beat.keep = tx_i.tkeep;
  assign port_beat.last = tx_i.tlast;
  assign port_beat.dest = tx_i.tdest;
  assign unused_port_fields = {tx_i.tid, tx_i.tuser};

  cld_fifo #(
      .T    (beat_t),
      .DEPTH(2)
  ) u_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!net_active_i),
      .push_valid_i(port_take && !discard_q),
      .push_ready_o(queue_ready),
      .push_data_i (port_beat),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_pop),
      .pop_data_o  (beat),
      .level_o     (unused_port_level)
  );

  // Pair beats into words
  assign word_complete = low_valid_q || beat.last;
  assign beat_pop = beat_valid && (!word_complete || word_push_ready);
  assign word_push = beat_valid && word_complete && word_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else if (!net_active_i) begin
      low_valid_q <= 1'b0;
    end else if (beat_pop) begin
      low_valid_q <= !word_complete;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_pop && !word_complete) begin
      low_data_q <= beat.data;
      low_keep_q <= beat.keep;
      low_dest_q <= beat.dest;
    end
  end

  // Place the first beat in the low half
  always_comb begin
    if (low_valid_q) begin
      word.data = {beat.data, low_data_q};
      word.keep = {beat.keep, low_keep_q};
      word.peer = low_dest_q;
    end else begin
      word.data = {HalfWidth'(0), beat.data};
      word.keep = {HalfBytes'(0), beat.keep};
      word.peer = beat.dest;
    end
    word.last   = beat.last;
    word.single = !low_valid_q;
    word.error  = 1'b0;
  end

  cld_fifo #(
      .T    (cld_stream_word_t),
      .DEPTH(2)
  ) u_word (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!net_active_i),
      .push_valid_i(word_push),
      .push_ready_o(word_push_ready),
      .push_data_i (word),
      .pop_valid_o (word_valid_o),
      .pop_ready_i (word_ready_i),
      .pop_data_o  (word_o),
      .level_o     (unused_word_level)
  );

`ifndef SYNTHESIS
  // Assertions
  logic [EndpointWidth-1:0] frame_dest_q;

  always_ff @(posedge clk_i) begin
    if (port_take) begin
      frame_dest_q <= tx_i.tdest;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_i.tvalid && !tx_ready |=> tx_i.tvalid)
  else $error("cld_ni_stream_tile_tx: TVALID dropped before TREADY");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_i.tvalid && !tx_ready |=> $stable(
      {tx_i.tdata, tx_i.tkeep, tx_i.tlast, tx_i.tdest}
  ))
  else $error("cld_ni_stream_tile_tx: payload changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   port_take && in_frame_q |-> tx_i.tdest == frame_dest_q)
  else $error("cld_ni_stream_tile_tx: TDEST changed inside a frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_ready |-> net_active_i || discard_q)
  else $error("cld_ni_stream_tile_tx: port ready while the network side is down");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   word_valid_o && word_ready_i |-> net_active_i)
  else $error("cld_ni_stream_tile_tx: word crossed while the network side was down");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   word_valid_o && !word_ready_i && net_active_i
                   |=> !net_active_i || (word_valid_o && $stable(
      word_o
  )))
  else $error("cld_ni_stream_tile_tx: word to the crossing changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) word_push && word.single |-> beat.last)
  else $error("cld_ni_stream_tile_tx: half word sent before the end of its frame");
`endif

endmodule
