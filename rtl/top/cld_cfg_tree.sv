// Configuration and reset tree

module cld_cfg_tree
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    localparam int unsigned Nodes = num_nodes(CFG)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Root, beside cld_cfg
    input  cld_cfgbus_req_t cfg_req_i,
    output cld_cfg_status_t status_o,

    // Node stages, by node id
    output logic            [Nodes-1:0] node_rst_no,
    output cld_cfgbus_req_t [Nodes-1:0] node_cfg_req_o,
    input  cld_cfg_status_t [Nodes-1:0] node_status_i
);

  localparam int Levels = cfg_tree_levels(CFG);
  localparam bit Repeaters = cfg_tree_repeaters(CFG);
  localparam int Children = 4;

  // Blocks of one level across and up the mesh
  function automatic int blocks_x(int level);
    return (int'(CFG.mesh_x) + (1 << level) - 1) >> level;
  endfunction

  function automatic int blocks_y(int level);
    return (int'(CFG.mesh_y) + (1 << level) - 1) >> level;
  endfunction

  // Stages are numbered by level, nodes first, then the repeaters
  function automatic int level_base(int level);
    int base;
    base = 0;
    for (int below = 0; below < level; below++) base += blocks_x(below) * blocks_y(below);
    return base;
  endfunction

  localparam int Root = level_base(Levels);
  localparam int RepeaterBase = level_base(Levels + 1);
  localparam int NumRepeaters = Repeaters ? blocks_x(2) * blocks_y(2) : 0;
  localparam int Stages = RepeaterBase + NumRepeaters;

  function automatic int stage_level(int stage);
    int level;
    level = 0;
    while (level < Levels && stage >= level_base(level + 1)) level++;
    return level;
  endfunction

  // Stage feeding child c of a stage, or -1 for a child outside the mesh
  function automatic int child_stage(int stage, int child);
    int level;
    int index;
    int child_x;
    int child_y;
    if (stage >= RepeaterBase) begin
      return (child == 0) ? level_base(2) + stage - RepeaterBase : -1;
    end
    level   = stage_level(stage);
    index   = stage - level_base(level);
    child_x = 2 * (index % blocks_x(level)) + child % 2;
    child_y = 2 * (index / blocks_x(level)) + child / 2;
    if (child_x >= blocks_x(level - 1) || child_y >= blocks_y(level - 1)) return -1;
    if (Repeaters && level == Levels) return RepeaterBase + child_y * blocks_x(2) + child_x;
    return level_base(level - 1) + child_y * blocks_x(level - 1) + child_x;
  endfunction

  // Inputs and outputs of every stage, node stages included
  // The outputs of the node stages lead to their units, outside this tree, and are not read.
  // verilator lint_off SYNCASYNCNET
  logic [Stages-1:0] stage_rst_in_n;
  // verilator lint_off UNUSEDSIGNAL
  logic [Stages-1:0] stage_rst_out_n;
  // verilator lint_on SYNCASYNCNET
  cld_cfgbus_req_t [Stages-1:0] stage_req_out;
  // verilator lint_on UNUSEDSIGNAL
  cld_cfgbus_req_t [Stages-1:0] stage_req_in;
  cld_cfg_status_t [Stages-1:0] stage_status;

  // Connect the root and the node stages
  assign stage_rst_in_n[Root] = rst_ni;
  assign stage_req_in[Root] = cfg_req_i;
  assign status_o = stage_status[Root];

  for (genvar node = 0; node < Nodes; node++) begin : g_node
    assign node_rst_no[node] = stage_rst_in_n[node];
    assign node_cfg_req_o[node] = stage_req_in[node];
    assign stage_status[node] = node_status_i[node];
    assign stage_rst_out_n[node] = 1'b1;
    assign stage_req_out[node] = CfgBusReqReset;
  end

  // Place the block stages and repeaters
  for (genvar stage = Nodes; stage < Stages; stage++) begin : g_stage
    cld_cfg_status_t [Children-1:0] child_status;

    for (genvar child = 0; child < Children; child++) begin : g_child
      localparam int Child = child_stage(stage, child);

      if (Child >= 0) begin : g_used
        assign stage_rst_in_n[Child] = stage_rst_out_n[stage];
        assign stage_req_in[Child]   = stage_req_out[stage];
        assign child_status[child]   = stage_status[Child];
      end else begin : g_empty
        assign child_status[child] = CfgStatusIdle;
      end
    end

    cld_cfg_stage u_stage (
        .clk_i    (clk_i),
        .rst_ni   (stage_rst_in_n[stage]),
        .cfg_req_i(stage_req_in[stage]),
        .status_o (stage_status[stage]),
        .rst_no   (stage_rst_out_n[stage]),
        .cfg_req_o(stage_req_out[stage]),
        .status_i (child_status)
    );
  end

endmodule
