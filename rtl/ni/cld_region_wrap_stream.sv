// Region stream wrapper

module cld_region_wrap_stream
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter int unsigned REGION = 0,
    parameter type ap_axis_t = cld_ap_axis_t,
    parameter type ready_t = cld_axis_ready_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned NumAps = num_aps(CFG, REGION)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Access-point links, in the region's access-point order
    input  flit_t   [NumAps-1:0] ap_flit_i,
    output credit_t [NumAps-1:0] ap_credit_o,
    output flit_t   [NumAps-1:0] ap_flit_o,
    input  credit_t [NumAps-1:0] ap_credit_i,

    // Access-point stream ports
    input  ap_axis_t [NumAps-1:0] ap_tx_i,
    output ready_t   [NumAps-1:0] ap_tx_ready_o,
    output ap_axis_t [NumAps-1:0] ap_rx_o,
    input  ready_t   [NumAps-1:0] ap_rx_ready_i,

    // Valid bits of each access point's router
    input logic [NumAps-1:0][MaxNodes-1:0] dest_valid_i,

    // Configuration and status
    input  cld_cfgbus_req_t              cfg_req_i,
    output cld_cfgbus_rsp_t [NumAps-1:0] cfg_rsp_o,
    output logic            [NumAps-1:0] idle_o,
    output cld_unroute_t    [NumAps-1:0] unroute_o,
    output logic            [NumAps-1:0] irq_o
);

  // Check parameters
  if (REGION >= CFG.num_regions) begin : gen_region_check
    $error("cld_region_wrap_stream: region index outside the configuration");
  end

  // Access-point endpoints
  for (genvar ap = 0; ap < NumAps; ap++) begin : gen_ap
    localparam cld_endpoint_t Endpoint = '{
        port: cld_port_t'(ap_dir(CFG, REGION, ap)),
        node: cld_node_t'(ap_node(CFG, REGION, ap))
    };

    cld_stream_word_t tx_word;
    logic             tx_ready;
    cld_stream_word_t rx_word;
    logic             rx_valid;
    logic             unused_rx_single;

    // Map beats to words
    // A beat whose high half keeps nothing ends a frame as a single tile beat, which is the
    // 256-to-128 rule. The receive port is 256 bits wide and needs no such mark.
    assign tx_word.data = ap_tx_i[ap].tdata;
    assign tx_word.keep = ap_tx_i[ap].tkeep;
    assign tx_word.last = ap_tx_i[ap].tlast;
    assign tx_word.single = ap_tx_i[ap].tlast && ap_tx_i[ap].tkeep[WordBytes/2+:WordBytes/2] == '0;
    assign tx_word.error = 1'b0;
    assign tx_word.peer = ap_tx_i[ap].tdest;
    assign ap_tx_ready_o[ap].tready = tx_ready;
    assign unused_rx_single = rx_word.single;

    always_comb begin
      ap_rx_o[ap]        = '0;
      ap_rx_o[ap].tvalid = rx_valid;
      ap_rx_o[ap].tdata  = rx_word.data;
      ap_rx_o[ap].tkeep  = rx_word.keep;
      ap_rx_o[ap].tlast  = rx_word.last;
      ap_rx_o[ap].tdest  = Endpoint;
      ap_rx_o[ap].tid    = rx_word.peer;
      ap_rx_o[ap].tuser  = rx_word.error;
    end

    cld_ni_stream_net #(
        .CFG     (CFG),
        .flit_t  (flit_t),
        .credit_t(credit_t)
    ) u_net (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .node_id_i   (Endpoint.node),
        .port_i      (Endpoint.port),
        .tx_word_i   (tx_word),
        .tx_valid_i  (ap_tx_i[ap].tvalid),
        .tx_ready_o  (tx_ready),
        .rx_word_o   (rx_word),
        .rx_valid_o  (rx_valid),
        .rx_ready_i  (ap_rx_ready_i[ap].tready),
        .side_reset_i(1'b0),
        .inj_flit_o  (ap_flit_o[ap]),
        .inj_credit_i(ap_credit_i[ap]),
        .ej_flit_i   (ap_flit_i[ap]),
        .ej_credit_o (ap_credit_o[ap]),
        .dest_valid_i(dest_valid_i[ap]),
        .cfg_req_i   (cfg_req_i),
        .cfg_rsp_o   (cfg_rsp_o[ap]),
        .idle_o      (idle_o[ap]),
        .unroute_o   (unroute_o[ap]),
        .irq_o       (irq_o[ap])
    );
  end

`ifndef SYNTHESIS
  // Assertions
  for (genvar ap = 0; ap < NumAps; ap++) begin : gen_ap_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ap_rx_o[ap].tvalid && !ap_rx_ready_i[ap].tready |=> ap_rx_o[ap].tvalid)
    else $error("cld_region_wrap_stream: receive TVALID dropped before TREADY");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ap_rx_o[ap].tvalid && !ap_rx_ready_i[ap].tready |=> $stable(
        {
          ap_rx_o[ap].tdata,
          ap_rx_o[ap].tkeep,
          ap_rx_o[ap].tlast,
          ap_rx_o[ap].tid,
          ap_rx_o[ap].tuser
        }
    ))
    else $error("cld_region_wrap_stream: receive payload changed while stalled");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ap_tx_i[ap].tvalid && !ap_tx_ready_o[ap].tready |=> ap_tx_i[ap].tvalid)
    else $error("cld_region_wrap_stream: transmit TVALID dropped before TREADY");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ap_tx_i[ap].tvalid && !ap_tx_ready_o[ap].tready |=> $stable(
        {ap_tx_i[ap].tdata, ap_tx_i[ap].tkeep, ap_tx_i[ap].tlast, ap_tx_i[ap].tdest}
    ))
    else $error("cld_region_wrap_stream: transmit payload changed while stalled");

    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {ap_flit_o[ap].valid, ap_credit_o[ap].valid, ap_rx_o[ap].tvalid, ap_tx_ready_o[ap].tready}
    ))
    else $error("cld_region_wrap_stream: unknown handshake signal");
  end
`endif

endmodule
