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

  function automatic logic [Nodes-1:0] live_nodes();
    logic [Nodes-1:0] live;
    for (int n = 0; n < int'(Nodes); n++) live[n] = node_live(CFG, n);
    return live;
  endfunction

  // Take the live-node mask from the configuration at elaboration, because a
  // call of node_live per node and cycle costs more than the count itself
  localparam logic [Nodes-1:0] LiveNodes = live_nodes();

  logic [ Nodes-1:0] local_in_valid;
  logic [ Nodes-1:0] local_out_valid;
  logic [NumAps-1:0] ap_in_valid;
  logic [NumAps-1:0] ap_out_valid;

  for (genvar n = 0; n < int'(Nodes); n++) begin : g_node
    assign local_in_valid[n]  = LiveNodes[n] && local_in_flit_i[n].valid;
    assign local_out_valid[n] = LiveNodes[n] && local_out_flit_o[n].valid;
  end

  for (genvar a = 0; a < int'(NumAps); a++) begin : g_ap
    assign ap_in_valid[a]  = ap_in_flit_i[a].valid;
    assign ap_out_valid[a] = ap_out_flit_o[a].valid;
  end

  // Count the flits on the edge links in the middle of each cycle, clear of the clock edge
  always @(negedge clk_i) begin
    int flits_in;
    int flits_out;
    flits_in  = $countones(local_in_valid) + $countones(ap_in_valid);
    flits_out = $countones(local_out_valid) + $countones(ap_out_valid);
    cld_tb_pkg::mesh_flits_in += flits_in;
    cld_tb_pkg::mesh_flits_out += flits_out;

    // Note every cycle with a flit in the mesh or on its edge
    if (flits_in + flits_out > 0 || cld_tb_pkg::mesh_flits_in != cld_tb_pkg::mesh_flits_out)
      cld_tb_pkg::mesh_busy = 1'b1;
  end

endmodule
