// Stream tile side and crossings

module cld_ni_stream_tile
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type tile_axis_t = cld_tile_axis_t,
    parameter type ready_t = cld_axis_ready_t
) (
    // Tile side
    input  logic       clk_tile_i,
    input  logic       rst_tile_ni,
    input  tile_axis_t tx_i,
    output ready_t     tx_ready_o,
    output tile_axis_t rx_o,
    input  ready_t     rx_ready_i,

    // Network side
    input logic clk_noc_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_noc_ni,
    // verilator lint_on SYNCASYNCNET
    input cld_endpoint_t endpoint_i,
    output cld_stream_word_t tx_word_o,
    output logic tx_valid_o,
    input logic tx_ready_i,
    input cld_stream_word_t rx_word_i,
    input logic rx_valid_i,
    output logic rx_ready_o,
    output logic side_reset_o
);

  logic                   tile_rst_n;
  logic             [1:0] tile_side_active;
  logic             [1:0] noc_side_active;
  logic                   net_active;
  logic                   tile_up;
  logic                   tile_up_q;
  logic                   tile_down;

  cld_stream_word_t       tile_tx_word;
  logic                   tile_tx_valid;
  logic                   tile_tx_ready;
  cld_stream_word_t       tile_rx_word;
  logic                   tile_rx_valid;
  logic                   tile_rx_ready;

  cld_stream_word_t       cross_tx_word;
  logic                   cross_tx_valid;
  logic                   cross_tx_ready;
  cld_stream_word_t       cross_rx_word;
  logic                   cross_rx_valid;
  logic                   cross_rx_ready;
  logic             [1:0] unused_tx_level;
  logic             [1:0] unused_rx_level;

  // Synchronize the tile reset
  cld_rst_sync u_tile_rst_sync (
      .clk_i (clk_tile_i),
      .rst_ni(rst_tile_ni),
      .rst_no(tile_rst_n)
  );

  // Synchronize the network status
  // The crossings drop their active flags asynchronously when a reset arrives, so the tile
  // side steers its state only from a resynchronized copy.
  cld_sync #(
      .WIDTH(1)
  ) u_net_active_sync (
      .clk_i (clk_tile_i),
      .rst_ni(tile_rst_n),
      .d_i   (&tile_side_active),
      .q_o   (net_active)
  );

  // Transmit side
  cld_ni_stream_tile_tx #(
      .tile_axis_t(tile_axis_t),
      .ready_t    (ready_t)
  ) u_tx (
      .clk_i       (clk_tile_i),
      .rst_ni      (tile_rst_n),
      .net_active_i(net_active),
      .tx_i        (tx_i),
      .tx_ready_o  (tx_ready_o),
      .word_o      (tile_tx_word),
      .word_valid_o(tile_tx_valid),
      .word_ready_i(tile_tx_ready)
  );

  // Receive side
  cld_ni_stream_tile_rx #(
      .tile_axis_t(tile_axis_t),
      .ready_t    (ready_t)
  ) u_rx (
      .clk_i       (clk_tile_i),
      .rst_ni      (tile_rst_n),
      .net_active_i(net_active),
      .endpoint_i  (endpoint_i),
      .word_i      (tile_rx_word),
      .word_valid_i(tile_rx_valid),
      .word_ready_o(tile_rx_ready),
      .rx_o        (rx_o),
      .rx_ready_i  (rx_ready_i)
  );

  // Cross transmit words
  cld_async_fifo #(
      .T    (cld_stream_word_t),
      .DEPTH(CFG.tile_fifo_depth)
  ) u_tx_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_tx_valid),
      .wr_ready_o (tile_tx_ready),
      .wr_data_i  (tile_tx_word),
      .wr_active_o(tile_side_active[0]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (rst_noc_ni),
      .rd_valid_o (cross_tx_valid),
      .rd_ready_i (cross_tx_ready),
      .rd_data_o  (cross_tx_word),
      .rd_active_o(noc_side_active[0])
  );

  // Cross receive words
  cld_async_fifo #(
      .T    (cld_stream_word_t),
      .DEPTH(CFG.tile_fifo_depth)
  ) u_rx_cross (
      .wr_clk_i   (clk_noc_i),
      .wr_rst_ni  (rst_noc_ni),
      .wr_valid_i (cross_rx_valid),
      .wr_ready_o (cross_rx_ready),
      .wr_data_i  (cross_rx_word),
      .wr_active_o(noc_side_active[1]),
      .rd_clk_i   (clk_tile_i),
      .rd_rst_ni  (tile_rst_n),
      .rd_valid_o (tile_rx_valid),
      .rd_ready_i (tile_rx_ready),
      .rd_data_o  (tile_rx_word),
      .rd_active_o(tile_side_active[1])
  );

  // Report a tile reset to the network side
  // The flag is held until both crossings are up again, so the network side never takes a
  // word from before the reset for a new frame.
  cld_sync #(
      .WIDTH(1)
  ) u_tile_up_sync (
      .clk_i (clk_noc_i),
      .rst_ni(rst_noc_ni),
      .d_i   (&noc_side_active),
      .q_o   (tile_up)
  );

  assign side_reset_o = !tile_up;

  // Mark the start of a tile reset
  always_ff @(posedge clk_noc_i or negedge rst_noc_ni) begin
    if (!rst_noc_ni) begin
      tile_up_q <= 1'b0;
    end else begin
      tile_up_q <= tile_up;
    end
  end

  assign tile_down = tile_up_q && !tile_up;

  // Hold words on the network side
  // A tile reset withdraws the crossing outputs without notice. These queues keep the network
  // side clear of that, so a word it sees stays until taken or until side_reset_o rises. The
  // flush acts only in that first cycle, because the crossings can reopen while side_reset_o
  // is still high, and a word that arrives then belongs to a new frame.
  cld_fifo #(
      .T    (cld_stream_word_t),
      .DEPTH(2)
  ) u_tx_hold (
      .clk_i       (clk_noc_i),
      .rst_ni      (rst_noc_ni),
      .flush_i     (tile_down),
      .push_valid_i(cross_tx_valid),
      .push_ready_o(cross_tx_ready),
      .push_data_i (cross_tx_word),
      .pop_valid_o (tx_valid_o),
      .pop_ready_i (tx_ready_i),
      .pop_data_o  (tx_word_o),
      .level_o     (unused_tx_level)
  );

  cld_fifo #(
      .T    (cld_stream_word_t),
      .DEPTH(2)
  ) u_rx_hold (
      .clk_i       (clk_noc_i),
      .rst_ni      (rst_noc_ni),
      .flush_i     (tile_down),
      .push_valid_i(rx_valid_i),
      .push_ready_o(rx_ready_o),
      .push_data_i (rx_word_i),
      .pop_valid_o (cross_rx_valid),
      .pop_ready_i (cross_rx_ready),
      .pop_data_o  (cross_rx_word),
      .level_o     (unused_rx_level)
  );

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                   cross_tx_valid && cross_tx_ready |-> noc_side_active[0])
  else $error("cld_ni_stream_tile: transmit word crossed while the tile side was down");

  assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                   cross_rx_valid && cross_rx_ready |-> noc_side_active[1])
  else $error("cld_ni_stream_tile: receive word crossed while the tile side was down");

  assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                   !(&noc_side_active) |-> ##2 side_reset_o)
  else $error("cld_ni_stream_tile: tile reset not reported to the network side");

  assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                   tx_valid_o && !tx_ready_i && !side_reset_o |=> side_reset_o || (tx_valid_o && $stable(
      tx_word_o
  )))
  else $error("cld_ni_stream_tile: transmit word withdrawn while the tile side was up");
`endif

endmodule
