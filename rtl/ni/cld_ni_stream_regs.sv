// Stream endpoint registers

module cld_ni_stream_regs
  import cld_pkg::*;
#(
    localparam int unsigned Flows = StreamFlows,
    localparam int unsigned SlotWidth = $clog2(StreamSlots)
) (
    input logic      clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input cld_node_t node_id_i,
    input cld_port_t port_i,

    // Configuration bus
    // Drain and patience are taken elsewhere.
    // verilator lint_off UNUSEDSIGNAL
    input  cld_cfgbus_req_t cfg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output cld_cfgbus_rsp_t cfg_rsp_o,

    // Endpoint settings
    output logic       express_enable_o,
    output logic [7:0] bucket_rate_o,
    output logic [3:0] bucket_depth_o,

    // Transmit contexts
    output cld_endpoint_t [            Flows-1:0]                        tx_dst_o,
    output logic          [            Flows-1:0]                        tx_express_o,
    output logic          [            Flows-1:0][StreamWindowWidth-1:0] tx_window_o,
    output logic          [            Flows-1:0]                        tx_load_o,
    output logic          [StreamWindowWidth-1:0]                        tx_load_window_o,
    input  logic          [            Flows-1:0][   StreamSeqWidth-1:0] tx_seq_i,

    // Receive contexts
    output cld_endpoint_t [            Flows-1:0]                        rx_src_o,
    output logic          [            Flows-1:0]                        rx_enable_o,
    output logic          [            Flows-1:0][        SlotWidth-1:0] rx_base_o,
    output logic          [            Flows-1:0][StreamWindowWidth-1:0] rx_size_o,
    output logic          [            Flows-1:0]                        rx_load_o,
    output logic          [   StreamSeqWidth-1:0]                        rx_expected_o,
    output logic          [            Flows-1:0]                        rx_load_window_o,
    output logic          [        SlotWidth-1:0]                        rx_load_base_o,
    output logic          [StreamWindowWidth-1:0]                        rx_load_size_o,
    input  logic          [            Flows-1:0][   StreamSeqWidth-1:0] rx_expected_i,
    input  logic          [            Flows-1:0]                        rx_busy_i,

    // Status events
    input logic frame_discard_i,
    input logic packet_discard_i
);

  localparam int unsigned FlowIndexWidth = $clog2(Flows);
  localparam logic [3:0] BlockPage = OffsetStreamBase[CfgOffsetWidth-1-:4];
  localparam logic [StreamWindowWidth-1:0] SlotCount = StreamWindowWidth'(StreamSlots);

  typedef logic [StreamWindowWidth-1:0] window_t;

  // A window size is a power of two no larger than the slot count
  function automatic logic window_legal(window_t size);
    return (size != '0) && ((size & (size - 1'b1)) == '0) && (size <= SlotCount);
  endfunction

  logic                                                 mine;
  logic                                                 write;
  logic          [                  7:0]                offset;
  // Every register leaves some bus bits unused.
  // verilator lint_off UNUSEDSIGNAL
  logic          [         RegWidth-1:0]                wdata;
  // verilator lint_on UNUSEDSIGNAL
  logic          [   FlowIndexWidth-1:0]                tx_index;
  logic          [   FlowIndexWidth-1:0]                rx_index;
  logic                                                 tx_access;
  logic                                                 rx_flow_access;
  logic                                                 rx_window_access;
  window_t                                              new_tx_window;
  window_t                                              new_rx_size;
  logic          [        SlotWidth-1:0]                new_rx_base;
  logic          [StreamWindowWidth-1:0]                window_end;
  logic                                                 window_moves;
  logic                                                 hit;
  logic                                                 refused;
  logic          [         RegWidth-1:0]                rdata;

  logic                                                 express_enable_q;
  logic          [                  7:0]                bucket_rate_q;
  logic          [                  3:0]                bucket_depth_q;
  logic          [                  1:0]                status_q;
  cld_endpoint_t [            Flows-1:0]                tx_dst_q;
  logic          [            Flows-1:0]                tx_express_q;
  window_t       [            Flows-1:0]                tx_window_q;
  cld_endpoint_t [            Flows-1:0]                rx_src_q;
  logic          [            Flows-1:0]                rx_enable_q;
  logic          [            Flows-1:0][SlotWidth-1:0] rx_base_q;
  window_t       [            Flows-1:0]                rx_size_q;

  // Decode the access
  assign mine = cfg_req_i.valid && (cfg_req_i.node == node_id_i) &&
      (cfg_req_i.offset[CfgOffsetWidth-1-:4] == BlockPage + 4'(port_i));
  assign write = cfg_req_i.write;
  assign offset = cfg_req_i.offset[7:0];
  assign wdata = cfg_req_i.wdata;
  assign tx_index = offset[2+:FlowIndexWidth];
  assign rx_index = offset[3+:FlowIndexWidth];
  assign tx_access = offset[7:5] == OffsetStreamTxFlow[7:5];
  assign rx_flow_access = (offset[7:6] == OffsetStreamRxFlow[7:6]) && !offset[2];
  assign rx_window_access = (offset[7:6] == OffsetStreamRxWindow[7:6]) && offset[2];

  // Check new windows
  assign new_tx_window = wdata[16+:StreamWindowWidth];
  assign new_rx_size = wdata[16+:StreamWindowWidth];
  assign new_rx_base = wdata[SlotWidth-1:0];
  assign window_end = StreamWindowWidth'(new_rx_base) + new_rx_size;
  assign window_moves = (new_rx_base != rx_base_q[rx_index]) || (new_rx_size != rx_size_q[rx_index]);

  always_comb begin
    hit = 1'b1;
    refused = 1'b0;
    rdata = '0;
    if (offset[1:0] != 2'b00) begin
      hit = 1'b0;
    end else if (tx_access) begin
      refused = write && (new_tx_window != '0) && !window_legal(new_tx_window);
      rdata = {
        tx_seq_i[tx_index],
        1'b0,
        tx_window_q[tx_index],
        tx_express_q[tx_index],
        6'b0,
        tx_dst_q[tx_index]
      };
    end else if (rx_flow_access) begin
      rdata = {8'b0, rx_expected_i[rx_index], rx_enable_q[rx_index], 6'b0, rx_src_q[rx_index]};
    end else if (rx_window_access) begin
      // A window moves only while no packet of its flow is in the receiver
      refused = write && (!window_legal(new_rx_size) || (window_end > SlotCount) ||
                          (window_moves && rx_busy_i[rx_index]));
      rdata = {9'b0, rx_size_q[rx_index], 10'b0, rx_base_q[rx_index]};
    end else begin
      unique case (offset)
        OffsetStreamCtrl: rdata = {31'b0, express_enable_q};
        OffsetStreamBucketRate: rdata = {24'b0, bucket_rate_q};
        OffsetStreamBucketDepth: rdata = {28'b0, bucket_depth_q};
        OffsetStreamStatus: rdata = {30'b0, status_q};
        default: hit = 1'b0;
      endcase
    end
  end

  // Answer the access
  cld_cfgbus_answer u_answer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(mine && hit),
      .write_i (write),
      .refuse_i(refused),
      .rdata_i (rdata),
      .rsp_o   (cfg_rsp_o)
  );

  // Load flow state with the write
  // The flow contexts take the new window and sequence number from the bus at the same edge as
  // the registers, so a context never pairs its credits with another write's window.
  always_comb begin
    tx_load_o = '0;
    rx_load_o = '0;
    rx_load_window_o = '0;
    if (mine && write && hit && !refused) begin
      tx_load_o[tx_index] = tx_access;
      rx_load_o[rx_index] = rx_flow_access;
      rx_load_window_o[rx_index] = rx_window_access;
    end
  end

  assign tx_load_window_o = new_tx_window;
  assign rx_expected_o = wdata[16+:StreamSeqWidth];
  assign rx_load_base_o = new_rx_base;
  assign rx_load_size_o = new_rx_size;

  // Write settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_enable_q <= 1'b0;
      bucket_rate_q <= 8'd13;
      bucket_depth_q <= 4'd4;
      tx_dst_q <= '0;
      tx_express_q <= '0;
      tx_window_q <= '0;
      rx_src_q <= '0;
      rx_enable_q <= '0;
      rx_base_q <= '0;
      rx_size_q <= '0;
    end else begin
      if (mine && write && hit && !refused) begin
        if (tx_access) begin
          tx_dst_q[tx_index] <= wdata[EndpointWidth-1:0];
          tx_express_q[tx_index] <= wdata[15];
          tx_window_q[tx_index] <= new_tx_window;
        end else if (rx_flow_access) begin
          rx_src_q[rx_index] <= wdata[EndpointWidth-1:0];
          rx_enable_q[rx_index] <= wdata[15];
        end else if (rx_window_access) begin
          rx_base_q[rx_index] <= new_rx_base;
          rx_size_q[rx_index] <= new_rx_size;
        end else begin
          unique case (offset)
            OffsetStreamCtrl:        express_enable_q <= wdata[0];
            OffsetStreamBucketRate:  bucket_rate_q <= wdata[7:0];
            OffsetStreamBucketDepth: bucket_depth_q <= wdata[3:0];
            default:                 ;
          endcase
        end
      end
    end
  end

  // Collect status events
  // An event in the cycle of a clearing write stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      if (mine && write && offset == OffsetStreamStatus) begin
        status_q <= status_q & ~wdata[1:0];
      end
      if (frame_discard_i) begin
        status_q[0] <= 1'b1;
      end
      if (packet_discard_i) begin
        status_q[1] <= 1'b1;
      end
    end
  end

  assign express_enable_o = express_enable_q;
  assign bucket_rate_o = bucket_rate_q;
  assign bucket_depth_o = bucket_depth_q;
  assign tx_dst_o = tx_dst_q;
  assign tx_express_o = tx_express_q;
  assign tx_window_o = tx_window_q;
  assign rx_src_o = rx_src_q;
  assign rx_enable_o = rx_enable_q;
  assign rx_base_o = rx_base_q;
  assign rx_size_o = rx_size_q;

`ifndef SYNTHESIS
  // Assertions
  for (genvar f = 0; f < Flows; f++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) tx_window_q[f] == '0 || window_legal(
        tx_window_q[f]
    ))
    else $error("cld_ni_stream_regs: illegal transmit window");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(rx_base_q[f]) + 32'(rx_size_q[f]) <= StreamSlots)
    else $error("cld_ni_stream_regs: receive window past the last slot");
  end
`endif

endmodule
