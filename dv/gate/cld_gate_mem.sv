// Gate-level memory build

// Every struct field is a port of its own, so that a netlist testbench needs no package.
module cld_gate_mem
  import cld_pkg::*;
  import cld_gate_pkg::*;
(
    input logic clk_noc,
    input logic rst_noc_n,
    input logic clk_tile,
    input logic rst_tile_n,

    // Tile AXI port
    input  logic [TileIdWidth-1:0] tile_aw_id,
    input  logic [AddrWidth-1:0] tile_aw_addr,
    input  logic [7:0] tile_aw_len,
    input  logic [2:0] tile_aw_size,
    input  logic [1:0] tile_aw_burst,
    input  logic [3:0] tile_aw_qos,
    input  logic tile_aw_valid,
    output logic tile_aw_ready,
    input  logic [TileDataWidth-1:0] tile_w_data,
    input  logic [TileDataWidth/8-1:0] tile_w_strb,
    input  logic tile_w_last,
    input  logic tile_w_valid,
    output logic tile_w_ready,
    output logic [TileIdWidth-1:0] tile_b_id,
    output logic [1:0] tile_b_resp,
    output logic tile_b_valid,
    input  logic tile_b_ready,
    input  logic [TileIdWidth-1:0] tile_ar_id,
    input  logic [AddrWidth-1:0] tile_ar_addr,
    input  logic [7:0] tile_ar_len,
    input  logic [2:0] tile_ar_size,
    input  logic [1:0] tile_ar_burst,
    input  logic [3:0] tile_ar_qos,
    input  logic tile_ar_valid,
    output logic tile_ar_ready,
    output logic [TileIdWidth-1:0] tile_r_id,
    output logic [TileDataWidth-1:0] tile_r_data,
    output logic [1:0] tile_r_resp,
    output logic tile_r_last,
    output logic tile_r_valid,
    input  logic tile_r_ready,

    // Region AXI port
    output logic [RegionIdWidth-1:0] region_aw_id,
    output logic [AddrWidth-1:0] region_aw_addr,
    output logic [7:0] region_aw_len,
    output logic [2:0] region_aw_size,
    output logic [1:0] region_aw_burst,
    output logic region_aw_valid,
    input  logic region_aw_ready,
    output logic [RegionDataWidth-1:0] region_w_data,
    output logic [RegionDataWidth/8-1:0] region_w_strb,
    output logic region_w_last,
    output logic region_w_valid,
    input  logic region_w_ready,
    input  logic [RegionIdWidth-1:0] region_b_id,
    input  logic [1:0] region_b_resp,
    input  logic region_b_valid,
    output logic region_b_ready,
    output logic [RegionIdWidth-1:0] region_ar_id,
    output logic [AddrWidth-1:0] region_ar_addr,
    output logic [7:0] region_ar_len,
    output logic [2:0] region_ar_size,
    output logic [1:0] region_ar_burst,
    output logic region_ar_valid,
    input  logic region_ar_ready,
    input  logic [RegionIdWidth-1:0] region_r_id,
    input  logic [RegionDataWidth-1:0] region_r_data,
    input  logic [1:0] region_r_resp,
    input  logic region_r_last,
    input  logic region_r_valid,
    output logic region_r_ready,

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

  cld_tile_req_t tile_req;
  cld_tile_rsp_t tile_rsp;
  cld_region_req_t region_req;
  cld_region_rsp_t region_rsp;
  cld_apb_req_t apb_req;
  cld_apb_rsp_t apb_rsp;

  // Pack the tile request
  always_comb begin
    tile_req = '0;
    tile_req.aw.id = tile_aw_id;
    tile_req.aw.addr = tile_aw_addr;
    tile_req.aw.len = tile_aw_len;
    tile_req.aw.size = tile_aw_size;
    tile_req.aw.burst = tile_aw_burst;
    tile_req.aw.qos = tile_aw_qos;
    tile_req.aw_valid = tile_aw_valid;
    tile_req.w.data = tile_w_data;
    tile_req.w.strb = tile_w_strb;
    tile_req.w.last = tile_w_last;
    tile_req.w_valid = tile_w_valid;
    tile_req.b_ready = tile_b_ready;
    tile_req.ar.id = tile_ar_id;
    tile_req.ar.addr = tile_ar_addr;
    tile_req.ar.len = tile_ar_len;
    tile_req.ar.size = tile_ar_size;
    tile_req.ar.burst = tile_ar_burst;
    tile_req.ar.qos = tile_ar_qos;
    tile_req.ar_valid = tile_ar_valid;
    tile_req.r_ready = tile_r_ready;
  end

  // Unpack the tile response
  assign tile_aw_ready = tile_rsp.aw_ready;
  assign tile_w_ready = tile_rsp.w_ready;
  assign tile_b_id = tile_rsp.b.id;
  assign tile_b_resp = tile_rsp.b.resp;
  assign tile_b_valid = tile_rsp.b_valid;
  assign tile_ar_ready = tile_rsp.ar_ready;
  assign tile_r_id = tile_rsp.r.id;
  assign tile_r_data = tile_rsp.r.data;
  assign tile_r_resp = tile_rsp.r.resp;
  assign tile_r_last = tile_rsp.r.last;
  assign tile_r_valid = tile_rsp.r_valid;

  // Unpack the region request
  assign region_aw_id = region_req.aw.id;
  assign region_aw_addr = region_req.aw.addr;
  assign region_aw_len = region_req.aw.len;
  assign region_aw_size = region_req.aw.size;
  assign region_aw_burst = region_req.aw.burst;
  assign region_aw_valid = region_req.aw_valid;
  assign region_w_data = region_req.w.data;
  assign region_w_strb = region_req.w.strb;
  assign region_w_last = region_req.w.last;
  assign region_w_valid = region_req.w_valid;
  assign region_b_ready = region_req.b_ready;
  assign region_ar_id = region_req.ar.id;
  assign region_ar_addr = region_req.ar.addr;
  assign region_ar_len = region_req.ar.len;
  assign region_ar_size = region_req.ar.size;
  assign region_ar_burst = region_req.ar.burst;
  assign region_ar_valid = region_req.ar_valid;
  assign region_r_ready = region_req.r_ready;

  // Pack the region response
  always_comb begin
    region_rsp = '0;
    region_rsp.aw_ready = region_aw_ready;
    region_rsp.w_ready = region_w_ready;
    region_rsp.b.id = region_b_id;
    region_rsp.b.resp = region_b_resp;
    region_rsp.b_valid = region_b_valid;
    region_rsp.ar_ready = region_ar_ready;
    region_rsp.r.id = region_r_id;
    region_rsp.r.data = region_r_data;
    region_rsp.r.resp = region_r_resp;
    region_rsp.r.last = region_r_last;
    region_rsp.r_valid = region_r_valid;
  end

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

  cld_noc_mem #(
      .CFG(CldGateCfg)
  ) u_noc (
      .clk_noc     (clk_noc),
      .rst_noc_n   (rst_noc_n),
      .clk_tile    (clk_tile),
      .rst_tile_n  (rst_tile_n),
      .tile_req_i  (tile_req),
      .tile_rsp_o  (tile_rsp),
      .region_req_o(region_req),
      .region_rsp_i(region_rsp),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .irq_o       (irq)
  );

endmodule
