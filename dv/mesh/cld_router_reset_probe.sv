// Router reset probe

module cld_router_reset_probe
  import cld_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cld_node_t node_id_i
);

  // Record the reset mid-cycle, so that the harness reads it at the next edge without a race
  always @(negedge clk_i) cld_mesh_tb_pkg::router_in_reset[node_id_i] = !rst_ni;

endmodule
