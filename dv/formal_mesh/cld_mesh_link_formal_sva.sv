// Mesh link proof properties for simulation

module cld_mesh_link_formal_sva #(
    parameter int unsigned NODES = 9,
    parameter int unsigned PORTS = 5,
    parameter int unsigned APS = 4
) (
    input logic clk_i,
    input logic [NODES-1:0][PORTS-1:0] flit_wrong,
    input logic [NODES-1:0][PORTS-1:0] credit_wrong,
    input logic [NODES-1:0] eject_wrong,
    input logic [APS-1:0] ap_wrong,
    input logic [NODES-1:0] strap_wrong,
    input logic [NODES-1:0] status_wrong
);

  assert property (@(posedge clk_i) flit_wrong == '0)
  else $error("cld_mesh_link_formal: router input differs from its sender");

  assert property (@(posedge clk_i) credit_wrong == '0)
  else $error("cld_mesh_link_formal: credit or report differs from its receiver");

  assert property (@(posedge clk_i) eject_wrong == '0 && ap_wrong == '0)
  else $error("cld_mesh_link_formal: tile or access-point link miswired");

  assert property (@(posedge clk_i) strap_wrong == '0)
  else $error("cld_mesh_link_formal: wrong strap, reset or configuration request");

  assert property (@(posedge clk_i) status_wrong == '0)
  else $error("cld_mesh_link_formal: router status not passed to the mesh outputs");

endmodule

bind cld_mesh_link_formal cld_mesh_link_formal_sva #(
    .NODES(Nodes),
    .PORTS(NumPorts),
    .APS(NumAps)
) u_sva (
    .clk_i(clk_i),
    .flit_wrong(flit_wrong),
    .credit_wrong(credit_wrong),
    .eject_wrong(eject_wrong),
    .ap_wrong(ap_wrong),
    .strap_wrong(strap_wrong),
    .status_wrong(status_wrong)
);
