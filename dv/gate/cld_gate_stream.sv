// Gate-level stream build

// Every struct field is a port of its own, so that a netlist testbench needs no package.
module cld_gate_stream
  import cld_pkg::*;
  import cld_gate_pkg::*;
(
    input logic clk_noc,
    input logic rst_noc_n,
    input logic clk_tile,
    input logic rst_tile_n,

    // Tile transmit port
    input  logic tile_tx_tvalid,
    input  logic [TileDataWidth-1:0] tile_tx_tdata,
    input  logic [TileDataWidth/8-1:0] tile_tx_tkeep,
    input  logic tile_tx_tlast,
    input  logic [EndpointWidth-1:0] tile_tx_tdest,
    output logic tile_tx_tready,

    // Tile receive port
    output logic tile_rx_tvalid,
    output logic [TileDataWidth-1:0] tile_rx_tdata,
    output logic [TileDataWidth/8-1:0] tile_rx_tkeep,
    output logic tile_rx_tlast,
    output logic [EndpointWidth-1:0] tile_rx_tdest,
    output logic [EndpointWidth-1:0] tile_rx_tid,
    output logic tile_rx_tuser,
    input  logic tile_rx_tready,

    // Access-point transmit port
    input  logic ap_tx_tvalid,
    input  logic [RegionDataWidth-1:0] ap_tx_tdata,
    input  logic [RegionDataWidth/8-1:0] ap_tx_tkeep,
    input  logic ap_tx_tlast,
    input  logic [EndpointWidth-1:0] ap_tx_tdest,
    output logic ap_tx_tready,

    // Access-point receive port
    output logic ap_rx_tvalid,
    output logic [RegionDataWidth-1:0] ap_rx_tdata,
    output logic [RegionDataWidth/8-1:0] ap_rx_tkeep,
    output logic ap_rx_tlast,
    output logic [EndpointWidth-1:0] ap_rx_tdest,
    output logic [EndpointWidth-1:0] ap_rx_tid,
    output logic ap_rx_tuser,
    input  logic ap_rx_tready,

    // APB port
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic apb_psel,
    input  logic apb_penable,
    input  logic apb_pwrite,
    input  logic [RegWidth-1:0] apb_pwdata,
    input  logic [RegWidth/8-1:0] apb_pstrb,
    output logic apb_pready,
    output logic [RegWidth-1:0] apb_prdata,
    output logic apb_pslverr,

    output logic irq
);

  cld_tile_axis_t tile_tx;
  cld_axis_ready_t tile_tx_ready;
  cld_tile_axis_t tile_rx;
  cld_axis_ready_t tile_rx_ready;
  cld_ap_axis_t ap_tx;
  cld_axis_ready_t ap_tx_ready;
  cld_ap_axis_t ap_rx;
  cld_axis_ready_t ap_rx_ready;
  cld_apb_req_t apb_req;
  cld_apb_rsp_t apb_rsp;

  // Pack the transmit ports
  always_comb begin
    tile_tx = '0;
    tile_tx.tvalid = tile_tx_tvalid;
    tile_tx.tdata = tile_tx_tdata;
    tile_tx.tkeep = tile_tx_tkeep;
    tile_tx.tlast = tile_tx_tlast;
    tile_tx.tdest = tile_tx_tdest;
  end

  always_comb begin
    ap_tx = '0;
    ap_tx.tvalid = ap_tx_tvalid;
    ap_tx.tdata = ap_tx_tdata;
    ap_tx.tkeep = ap_tx_tkeep;
    ap_tx.tlast = ap_tx_tlast;
    ap_tx.tdest = ap_tx_tdest;
  end

  assign tile_tx_tready = tile_tx_ready.tready;
  assign ap_tx_tready = ap_tx_ready.tready;

  // Unpack the receive ports
  assign tile_rx_tvalid = tile_rx.tvalid;
  assign tile_rx_tdata = tile_rx.tdata;
  assign tile_rx_tkeep = tile_rx.tkeep;
  assign tile_rx_tlast = tile_rx.tlast;
  assign tile_rx_tdest = tile_rx.tdest;
  assign tile_rx_tid = tile_rx.tid;
  assign tile_rx_tuser = tile_rx.tuser;
  assign tile_rx_ready.tready = tile_rx_tready;

  assign ap_rx_tvalid = ap_rx.tvalid;
  assign ap_rx_tdata = ap_rx.tdata;
  assign ap_rx_tkeep = ap_rx.tkeep;
  assign ap_rx_tlast = ap_rx.tlast;
  assign ap_rx_tdest = ap_rx.tdest;
  assign ap_rx_tid = ap_rx.tid;
  assign ap_rx_tuser = ap_rx.tuser;
  assign ap_rx_ready.tready = ap_rx_tready;

  // Pack the APB request
  always_comb begin
    apb_req = '0;
    apb_req.paddr = apb_paddr;
    apb_req.psel = apb_psel;
    apb_req.penable = apb_penable;
    apb_req.pwrite = apb_pwrite;
    apb_req.pwdata = apb_pwdata;
    apb_req.pstrb = apb_pstrb;
  end

  assign apb_pready = apb_rsp.pready;
  assign apb_prdata = apb_rsp.prdata;
  assign apb_pslverr = apb_rsp.pslverr;

  cld_noc_stream #(
      .CFG(CldGateCfg)
  ) u_noc (
      .clk_noc        (clk_noc),
      .rst_noc_n      (rst_noc_n),
      .clk_tile       (clk_tile),
      .rst_tile_n     (rst_tile_n),
      .tile_tx_i      (tile_tx),
      .tile_tx_ready_o(tile_tx_ready),
      .tile_rx_o      (tile_rx),
      .tile_rx_ready_i(tile_rx_ready),
      .ap_tx_i        (ap_tx),
      .ap_tx_ready_o  (ap_tx_ready),
      .ap_rx_o        (ap_rx),
      .ap_rx_ready_i  (ap_rx_ready),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .irq_o          (irq)
  );

endmodule
