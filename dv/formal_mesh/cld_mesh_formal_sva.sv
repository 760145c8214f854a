// Mesh proof properties for simulation

module cld_mesh_formal_sva #(
    parameter int unsigned NODES = 9,
    parameter int unsigned PORTS = 5,
    parameter int unsigned VCS = 6,
    parameter int unsigned DIRS = 4,
    parameter int unsigned CLASSES = 2,
    parameter int unsigned ENDPOINTS = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NODES-1:0][PORTS-1:0][VCS-1:0] overflow,
    input logic [NODES-1:0][PORTS-1:0][VCS-1:0] spare_credit,
    input logic [NODES-1:0][PORTS-1:0][VCS-1:0] interleave,
    input logic [NODES-1:0][PORTS-1:0][VCS-1:0] misorder,
    input logic [NODES-1:0][PORTS-1:0] wrong_port,
    input logic [NODES-1:0][PORTS-1:0] wrong_vc,
    input logic [NODES-1:0][DIRS-1:0][CLASSES-1:0] reuse_early,
    input logic [NODES-1:0][DIRS-1:0][CLASSES-1:0] report_stray,
    input logic [NODES-1:0][DIRS-1:0][CLASSES-1:0] report_late,
    input logic [ENDPOINTS-1:0] src_spare,
    input logic [ENDPOINTS-1:0] misdelivered,
    input logic mark_lost,
    input logic mark_extra,
    input logic created,
    input logic undelivered
);

  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow == '0)
  else $error("cld_mesh_formal: flit sent to a full VC or level above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_credit == '0 && src_spare == '0)
  else $error("cld_mesh_formal: credit returned beyond buffer depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) interleave == '0)
  else $error("cld_mesh_formal: packets interleaved on a VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) misorder == '0)
  else $error("cld_mesh_formal: flit lost, repeated or reordered in a packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_port == '0)
  else $error("cld_mesh_formal: head left by a port the table does not give");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_vc == '0)
  else $error("cld_mesh_formal: tracked head changed class or left escape or express");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_early == '0)
  else $error("cld_mesh_formal: adaptive head sent behind an unreported head");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_stray == '0)
  else $error("cld_mesh_formal: report without an unreported head on its link");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_late == '0)
  else $error("cld_mesh_formal: head not reported by the credit that empties its VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) misdelivered == '0)
  else $error("cld_mesh_formal: flit delivered to another endpoint");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !mark_lost && !mark_extra)
  else $error("cld_mesh_formal: tracked packet lost, repeated or reordered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !created)
  else $error("cld_mesh_formal: more flits delivered than injected");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !undelivered)
  else $error("cld_mesh_formal: packets still in the mesh at the delivery bound");

endmodule

bind cld_mesh_formal cld_mesh_formal_sva #(
    .NODES(Nodes),
    .PORTS(NumPorts),
    .VCS(NumVcs),
    .DIRS(NumDirs),
    .CLASSES(NumClasses),
    .ENDPOINTS(Endpoints)
) u_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .overflow(overflow),
    .spare_credit(spare_credit),
    .interleave(interleave),
    .misorder(misorder),
    .wrong_port(wrong_port),
    .wrong_vc(wrong_vc),
    .reuse_early(reuse_early),
    .report_stray(report_stray),
    .report_late(report_late),
    .src_spare(src_spare),
    .misdelivered(misdelivered),
    .mark_lost(mark_lost),
    .mark_extra(mark_extra),
    .created(created),
    .undelivered(undelivered)
);
