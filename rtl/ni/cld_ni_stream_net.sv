// Stream interface, network side

module cld_ni_stream_net
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    input logic      clk_i,
    input logic      rst_ni,
    input cld_node_t node_id_i,
    input cld_port_t port_i,

    // Transmit words from the endpoint side
    input  cld_stream_word_t tx_word_i,
    input  logic             tx_valid_i,
    output logic             tx_ready_o,

    // Receive words to the endpoint side
    output cld_stream_word_t rx_word_o,
    output logic             rx_valid_o,
    input  logic             rx_ready_i,

    // Endpoint side in reset, already in this clock
    input logic side_reset_i,

    // Link to the router
    output flit_t                  inj_flit_o,
    input  credit_t                inj_credit_i,
    input  flit_t                  ej_flit_i,
    output credit_t                ej_credit_o,
    input  logic    [MaxNodes-1:0] dest_valid_i,

    // Configuration and status
    input  cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic            idle_o,
    output cld_unroute_t    unroute_o,
    output logic            irq_o
);

  localparam int unsigned Flows = StreamFlows;
  localparam int unsigned SlotWidth = $clog2(StreamSlots);

  logic drain_q;
  logic idle_q;

  // Settings
  logic express_enable;
  logic [7:0] bucket_rate;
  logic [3:0] bucket_depth;
  cld_endpoint_t [Flows-1:0] tx_dst;
  logic [Flows-1:0] tx_express;
  logic [Flows-1:0][StreamWindowWidth-1:0] tx_window;
  logic [Flows-1:0] tx_load;
  logic [StreamWindowWidth-1:0] tx_load_window;
  logic [Flows-1:0][StreamSeqWidth-1:0] tx_seq;
  cld_endpoint_t [Flows-1:0] rx_src;
  logic [Flows-1:0] rx_enable;
  logic [Flows-1:0][SlotWidth-1:0] rx_base;
  logic [Flows-1:0][StreamWindowWidth-1:0] rx_size;
  logic [Flows-1:0] rx_load;
  logic [StreamSeqWidth-1:0] rx_expected_load;
  logic [Flows-1:0] rx_load_window;
  logic [SlotWidth-1:0] rx_load_base;
  logic [StreamWindowWidth-1:0] rx_load_size;
  logic [Flows-1:0][StreamSeqWidth-1:0] rx_expected;
  logic [Flows-1:0] rx_busy;

  // Between the two directions
  logic return_valid;
  cld_endpoint_t return_src;
  logic [StreamWindowWidth-1:0] return_count;
  logic credit_packet_valid;
  cld_stream_header_t credit_packet;
  logic credit_packet_taken;
  logic frame_discard;
  logic packet_discard;
  logic tx_idle;
  logic rx_idle;

  // Registers
  cld_ni_stream_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (node_id_i),
      .port_i          (port_i),
      .cfg_req_i       (cfg_req_i),
      .cfg_rsp_o       (cfg_rsp_o),
      .express_enable_o(express_enable),
      .bucket_rate_o   (bucket_rate),
      .bucket_depth_o  (bucket_depth),
      .tx_dst_o        (tx_dst),
      .tx_express_o    (tx_express),
      .tx_window_o     (tx_window),
      .tx_load_o       (tx_load),
      .tx_load_window_o(tx_load_window),
      .tx_seq_i        (tx_seq),
      .rx_src_o        (rx_src),
      .rx_enable_o     (rx_enable),
      .rx_base_o       (rx_base),
      .rx_size_o       (rx_size),
      .rx_load_o       (rx_load),
      .rx_expected_o   (rx_expected_load),
      .rx_load_window_o(rx_load_window),
      .rx_load_base_o  (rx_load_base),
      .rx_load_size_o  (rx_load_size),
      .rx_expected_i   (rx_expected),
      .rx_busy_i       (rx_busy),
      .frame_discard_i (frame_discard),
      .packet_discard_i(packet_discard)
  );

  // Transmit
  cld_ni_stream_tx #(
      .CFG     (CFG),
      .flit_t  (flit_t),
      .credit_t(credit_t)
  ) u_tx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .node_id_i            (node_id_i),
      .port_i               (port_i),
      .word_i               (tx_word_i),
      .valid_i              (tx_valid_i),
      .ready_o              (tx_ready_o),
      .side_reset_i         (side_reset_i),
      .drain_i              (drain_q),
      .express_enable_i     (express_enable),
      .bucket_rate_i        (bucket_rate),
      .bucket_depth_i       (bucket_depth),
      .flow_dst_i           (tx_dst),
      .flow_express_i       (tx_express),
      .flow_window_i        (tx_window),
      .flow_load_i          (tx_load),
      .flow_load_window_i   (tx_load_window),
      .flow_seq_o           (tx_seq),
      .return_valid_i       (return_valid),
      .return_src_i         (return_src),
      .return_count_i       (return_count),
      .credit_packet_valid_i(credit_packet_valid),
      .credit_packet_i      (credit_packet),
      .credit_packet_taken_o(credit_packet_taken),
      .dest_valid_i         (dest_valid_i),
      .flit_o               (inj_flit_o),
      .link_credit_i        (inj_credit_i),
      .frame_discard_o      (frame_discard),
      .unroute_o            (unroute_o),
      .idle_o               (tx_idle)
  );

  // Receive
  cld_ni_stream_rx #(
      .flit_t  (flit_t),
      .credit_t(credit_t)
  ) u_rx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .node_id_i            (node_id_i),
      .port_i               (port_i),
      .flit_i               (ej_flit_i),
      .credit_o             (ej_credit_o),
      .word_o               (rx_word_o),
      .valid_o              (rx_valid_o),
      .ready_i              (rx_ready_i),
      .side_reset_i         (side_reset_i),
      .flow_src_i           (rx_src),
      .flow_enable_i        (rx_enable),
      .flow_base_i          (rx_base),
      .flow_size_i          (rx_size),
      .flow_load_i          (rx_load),
      .flow_expected_i      (rx_expected_load),
      .flow_load_window_i   (rx_load_window),
      .flow_load_base_i     (rx_load_base),
      .flow_load_size_i     (rx_load_size),
      .flow_expected_o      (rx_expected),
      .flow_busy_o          (rx_busy),
      .return_valid_o       (return_valid),
      .return_src_o         (return_src),
      .return_count_o       (return_count),
      .credit_packet_valid_o(credit_packet_valid),
      .credit_packet_o      (credit_packet),
      .credit_packet_taken_i(credit_packet_taken),
      .packet_discard_o     (packet_discard),
      .idle_o               (rx_idle)
  );

  // Report drain
  // Credit packets still leave while DRAIN is set, because a sender waiting for them could
  // otherwise never become idle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b1;
      idle_q  <= 1'b0;
    end else begin
      drain_q <= cfg_req_i.drain;
      idle_q  <= drain_q && tx_idle && rx_idle;
    end
  end

  assign idle_o = idle_q;

  // No stream monitor raises an interrupt
  assign irq_o  = 1'b0;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   side_reset_i |-> !tx_ready_o && !rx_valid_o)
  else $error("cld_ni_stream_net: endpoint side in reset sees a transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rx_valid_o && !rx_ready_i |=> side_reset_i || (rx_valid_o && $stable(
      rx_word_o
  )))
  else $error("cld_ni_stream_net: receive word changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> $past(drain_q))
  else $error("cld_ni_stream_net: idle without drain");
`endif

endmodule
