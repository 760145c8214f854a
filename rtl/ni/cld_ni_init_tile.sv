// Initiator interface tile side

module cld_ni_init_tile
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type tile_req_t = cld_tile_req_t,
    parameter type tile_rsp_t = cld_tile_rsp_t
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input tile_req_t axi_req_i,
    output tile_rsp_t axi_rsp_o,
    input logic net_active_i,

    // Crossing FIFOs
    output cld_tile_ax_t aw_o,
    output logic         aw_valid_o,
    input  logic         aw_ready_i,
    output cld_tile_ax_t ar_o,
    output logic         ar_valid_o,
    input  logic         ar_ready_i,
    output cld_wpack_t   w_o,
    output logic         w_valid_o,
    input  logic         w_ready_i,
    input  cld_rpack_t   r_i,
    input  logic         r_valid_i,
    output logic         r_ready_o,
    input  cld_tile_b_t  b_i,
    input  logic         b_valid_i,
    output logic         b_ready_o
);

  localparam int unsigned ChannelDepth = 2;
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned OwedWidth = $clog2(BurstDepth * 256 + 1);
  localparam int unsigned ChannelLevelWidth = $clog2(ChannelDepth + 1);

  // Port control
  logic                                net_active;
  logic                                closed_q;
  logic                                ports_open;
  logic                                record_empty;
  logic                                read_room;
  logic                                write_room;

  // Write address and data
  logic                                aw_net_ready;
  logic                                aw_pack_ready;
  logic                                aw_take;
  logic        [        OwedWidth-1:0] w_owed_q;
  logic                                w_in_ready;
  logic                                w_take;
  logic                                w_pack_valid;
  logic                                w_pack_ready;
  cld_tile_w_t                         w_pack_beat;
  logic                                pack_valid;
  logic                                pack_ready;
  cld_wpack_t                          pack;
  logic                                wlast_valid;
  logic        [      TileIdWidth-1:0] wlast_id;

  // Read address
  logic                                ar_net_ready;
  logic                                ar_take;

  // Read data
  logic                                r_in_ready;
  logic                                r_entry_valid;
  logic                                r_entry_ready;
  cld_rpack_t                          r_entry;
  logic                                r_beat_valid;
  logic                                r_beat_ready;
  cld_tile_r_t                         r_beat;
  logic                                r_end_valid;
  logic        [      TileIdWidth-1:0] r_end_id;
  logic                                r_end_last;
  logic                                r_push_valid;
  logic                                r_push_ready;
  logic                                r_push;
  cld_tile_r_t                         r_push_beat;
  logic                                r_end_push;

  // Write response
  logic                                b_end_valid;
  logic        [      TileIdWidth-1:0] b_end_id;
  logic                                b_push_valid;
  logic                                b_push_ready;
  logic                                b_push;
  cld_tile_b_t                         b_push_rsp;

  logic        [ChannelLevelWidth-1:0] unused_level  [7];

  // Synchronize the network status
  // The crossing drops net_active_i asynchronously when a network reset arrives, so it is
  // resynchronized before it steers any state. Requests accepted in the meantime are ended
  // like every other burst caught by the reset.
  cld_sync #(
      .WIDTH(1)
  ) u_net_active_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (net_active_i),
      .q_o   (net_active)
  );

  // Close the ports across a network reset
  // The ports reopen only once every burst from before the reset has been ended.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= 1'b1;
    end else if (!net_active) begin
      closed_q <= 1'b1;
    end else if (record_empty) begin
      closed_q <= 1'b0;
    end
  end

  assign ports_open = !closed_q && net_active;

  // Accept write bursts
  assign axi_rsp_o.aw_ready = ports_open && write_room && aw_net_ready && aw_pack_ready;
  assign aw_take = axi_req_i.aw_valid && axi_rsp_o.aw_ready;

  cld_fifo #(
      .T    (cld_tile_ax_t),
      .DEPTH(ChannelDepth)
  ) u_aw_net (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!net_active),
      .push_valid_i(aw_take),
      .push_ready_o(aw_net_ready),
      .push_data_i (axi_req_i.aw),
      .pop_valid_o (aw_valid_o),
      .pop_ready_i (aw_ready_i),
      .pop_data_o  (aw_o),
      .level_o     (unused_level[0])
  );

  // Count W beats owed by accepted bursts
  // Beats are taken only for a burst already accepted, so each beat has a known address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q <= '0;
    end else begin
      w_owed_q <= w_owed_q + (aw_take ? OwedWidth'(axi_req_i.aw.len) + 1'b1 : '0)
          - OwedWidth'(w_take);
    end
  end

  assign axi_rsp_o.w_ready = w_in_ready && w_owed_q != '0;
  assign w_take = axi_req_i.w_valid && axi_rsp_o.w_ready;

  cld_fifo #(
      .T    (cld_tile_w_t),
      .DEPTH(ChannelDepth)
  ) u_w_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(w_take),
      .push_ready_o(w_in_ready),
      .push_data_i (axi_req_i.w),
      .pop_valid_o (w_pack_valid),
      .pop_ready_i (w_pack_ready),
      .pop_data_o  (w_pack_beat),
      .level_o     (unused_level[1])
  );

  // Pack W beats into words
  cld_ni_tile_wpack #(
      .BURST_DEPTH(BurstDepth)
  ) u_wpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .net_active_i(net_active),
      .aw_valid_i  (aw_take),
      .aw_ready_o  (aw_pack_ready),
      .aw_i        (axi_req_i.aw),
      .w_valid_i   (w_pack_valid),
      .w_ready_o   (w_pack_ready),
      .w_i         (w_pack_beat),
      .pack_valid_o(pack_valid),
      .pack_ready_i(pack_ready),
      .pack_o      (pack),
      .done_valid_o(wlast_valid),
      .done_id_o   (wlast_id)
  );

  cld_fifo #(
      .T    (cld_wpack_t),
      .DEPTH(ChannelDepth)
  ) u_w_net (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!net_active),
      .push_valid_i(pack_valid),
      .push_ready_o(pack_ready),
      .push_data_i (pack),
      .pop_valid_o (w_valid_o),
      .pop_ready_i (w_ready_i),
      .pop_data_o  (w_o),
      .level_o     (unused_level[2])
  );

  // Accept read bursts
  assign axi_rsp_o.ar_ready = ports_open && read_room && ar_net_ready;
  assign ar_take = axi_req_i.ar_valid && axi_rsp_o.ar_ready;

  cld_fifo #(
      .T    (cld_tile_ax_t),
      .DEPTH(ChannelDepth)
  ) u_ar_net (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (!net_active),
      .push_valid_i(ar_take),
      .push_ready_o(ar_net_ready),
      .push_data_i (axi_req_i.ar),
      .pop_valid_o (ar_valid_o),
      .pop_ready_i (ar_ready_i),
      .pop_data_o  (ar_o),
      .level_o     (unused_level[3])
  );

  // Receive read words
  assign r_ready_o = r_in_ready && net_active;

  cld_fifo #(
      .T    (cld_rpack_t),
      .DEPTH(ChannelDepth)
  ) u_r_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(r_valid_i && net_active),
      .push_ready_o(r_in_ready),
      .push_data_i (r_i),
      .pop_valid_o (r_entry_valid),
      .pop_ready_i (r_entry_ready),
      .pop_data_o  (r_entry),
      .level_o     (unused_level[4])
  );

  cld_ni_tile_unpack u_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pack_valid_i(r_entry_valid),
      .pack_ready_o(r_entry_ready),
      .pack_i      (r_entry),
      .beat_valid_o(r_beat_valid),
      .beat_ready_i(r_beat_ready),
      .beat_o      (r_beat)
  );

  // Send R beats, network data ahead of SLVERR endings
  assign r_end_push = !r_beat_valid && r_end_valid;
  assign r_push_valid = r_beat_valid || r_end_valid;
  assign r_beat_ready = r_push_ready;
  assign r_push = r_push_valid && r_push_ready;

  always_comb begin
    r_push_beat = r_beat;
    if (!r_beat_valid) begin
      r_push_beat.id   = r_end_id;
      r_push_beat.data = '0;
      r_push_beat.resp = RespSlvErr;
      r_push_beat.last = r_end_last;
    end
  end

  cld_fifo #(
      .T    (cld_tile_r_t),
      .DEPTH(ChannelDepth)
  ) u_r_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(r_push_valid),
      .push_ready_o(r_push_ready),
      .push_data_i (r_push_beat),
      .pop_valid_o (axi_rsp_o.r_valid),
      .pop_ready_i (axi_req_i.r_ready),
      .pop_data_o  (axi_rsp_o.r),
      .level_o     (unused_level[5])
  );

  // Send B responses, network responses ahead of SLVERR endings
  assign b_ready_o = b_push_ready && net_active;
  assign b_push_valid = (b_valid_i && net_active) || b_end_valid;
  assign b_push = b_push_valid && b_push_ready;

  always_comb begin
    b_push_rsp = b_i;
    if (!(b_valid_i && net_active)) begin
      b_push_rsp.id   = b_end_id;
      b_push_rsp.resp = RespSlvErr;
    end
  end

  cld_fifo #(
      .T    (cld_tile_b_t),
      .DEPTH(ChannelDepth)
  ) u_b_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_push_valid),
      .push_ready_o(b_push_ready),
      .push_data_i (b_push_rsp),
      .pop_valid_o (axi_rsp_o.b_valid),
      .pop_ready_i (axi_req_i.b_ready),
      .pop_data_o  (axi_rsp_o.b),
      .level_o     (unused_level[6])
  );

  // Track outstanding bursts
  cld_ni_tile_record #(
      .CFG(CFG)
  ) u_record (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .closed_i     (closed_q),
      .ar_push_i    (ar_take),
      .ar_id_i      (axi_req_i.ar.id),
      .ar_len_i     (axi_req_i.ar.len),
      .r_push_i     (r_push),
      .r_id_i       (r_push_beat.id),
      .r_last_i     (r_push_beat.last),
      .r_idle_i     (!r_entry_valid),
      .r_end_valid_o(r_end_valid),
      .r_end_id_o   (r_end_id),
      .r_end_last_o (r_end_last),
      .r_done_i     (axi_rsp_o.r_valid && axi_req_i.r_ready && axi_rsp_o.r.last),
      .aw_push_i    (aw_take),
      .wlast_i      (wlast_valid),
      .wlast_id_i   (wlast_id),
      .b_push_i     (b_push),
      .b_id_i       (b_push_rsp.id),
      .b_end_valid_o(b_end_valid),
      .b_end_id_o   (b_end_id),
      .b_done_i     (axi_rsp_o.b_valid && axi_req_i.b_ready),
      .read_room_o  (read_room),
      .write_room_o (write_room),
      .empty_o      (record_empty)
  );

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      net_active_i
  ) |-> ##1 !net_active_i ##1 !net_active_i ##1 !net_active_i)
  else $error("cld_ni_init_tile: network side inactive for fewer than four cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_o && !aw_ready_i && net_active
                   |=> !net_active || (aw_valid_o && $stable(
      aw_o
  )))
  else $error("cld_ni_init_tile: AW to the crossing changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid_o && !ar_ready_i && net_active
                   |=> !net_active || (ar_valid_o && $stable(
      ar_o
  )))
  else $error("cld_ni_init_tile: AR to the crossing changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o && !w_ready_i && net_active
                   |=> !net_active || (w_valid_o && $stable(
      w_o
  )))
  else $error("cld_ni_init_tile: W to the crossing changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.r_valid && !axi_req_i.r_ready
                   |=> axi_rsp_o.r_valid && $stable(
      axi_rsp_o.r
  ))
  else $error("cld_ni_init_tile: R changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.b_valid && !axi_req_i.b_ready
                   |=> axi_rsp_o.b_valid && $stable(
      axi_rsp_o.b
  ))
  else $error("cld_ni_init_tile: B changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (axi_rsp_o.aw_ready || axi_rsp_o.ar_ready) |-> net_active && !closed_q)
  else $error("cld_ni_init_tile: request accepted while the network side is in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) closed_q && net_active |-> !r_valid_i)
  else $error("cld_ni_init_tile: read data from the network while endings are due");

  assert property (@(posedge clk_i) disable iff (!rst_ni) closed_q && net_active |-> !b_valid_i)
  else $error("cld_ni_init_tile: write response from the network while endings are due");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_end_push |-> closed_q)
  else $error("cld_ni_init_tile: SLVERR read ending while the ports are open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_push && !(b_valid_i && net_active) |-> closed_q)
  else $error("cld_ni_init_tile: SLVERR write ending while the ports are open");
`endif

endmodule
