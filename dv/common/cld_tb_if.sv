// Testbench port bundles

interface cld_tile_if (
    input logic clk,
    input logic rst_n
);
  cld_pkg::cld_tile_req_t req;
  cld_pkg::cld_tile_rsp_t rsp;
endinterface

interface cld_region_if (
    input logic clk,
    input logic rst_n
);
  cld_pkg::cld_region_req_t req;
  cld_pkg::cld_region_rsp_t rsp;
endinterface

interface cld_apb_if (
    input logic clk,
    input logic rst_n
);
  cld_pkg::cld_apb_req_t req;
  cld_pkg::cld_apb_rsp_t rsp;
endinterface
