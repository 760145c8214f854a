// Mesh flit counter

module cld_flight_monitor
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    localparam int unsigned Nodes = num_nodes(CFG),
    localparam int unsigned NumAps = num_aps_total(CFG)
) (
    input logic clk_i,
    input cld_flit_t [Nodes-1:0] local_in_flit_i,
    input cld_flit_t [Nodes-1:0] local_out_flit_o,
    input cld_flit_t [NumAps-1:0] ap_in_flit_i,
    input cld_flit_t [NumAps-1:0] ap_out_flit_o
);

  // Count the flits on the edge links in the middle of each cycle, clear of the clock edge
  always @(negedge clk_i) begin
    int moved;
    moved = 0;
    for (int n = 0; n < int'(Nodes); n++) begin
      if (!node_live(CFG, n)) continue;
      moved += local_in_flit_i[n].valid + local_out_flit_o[n].valid;
      cld_tb_pkg::mesh_flits_in += local_in_flit_i[n].valid;
      cld_tb_pkg::mesh_flits_out += local_out_flit_o[n].valid;
    end
    for (int a = 0; a < int'(NumAps); a++) begin
      moved += ap_in_flit_i[a].valid + ap_out_flit_o[a].valid;
      cld_tb_pkg::mesh_flits_in += ap_in_flit_i[a].valid;
      cld_tb_pkg::mesh_flits_out += ap_out_flit_o[a].valid;
    end

    // Note every cycle with a flit in the mesh or on its edge
    if (moved > 0 || cld_tb_pkg::mesh_flits_in != cld_tb_pkg::mesh_flits_out)
      cld_tb_pkg::mesh_busy = 1'b1;
  end

endmodule
