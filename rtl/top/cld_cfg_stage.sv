// Configuration tree stage

module cld_cfg_stage
  import cld_pkg::*;
#(
    localparam int unsigned Children = 4
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Toward cld_cfg
    input  cld_cfgbus_req_t cfg_req_i,
    output cld_cfg_status_t status_o,

    // Toward the nodes, children south-west, south-east, north-west, north-east
    output logic                           rst_no,
    output cld_cfgbus_req_t                cfg_req_o,
    input  cld_cfg_status_t [Children-1:0] status_i
);

  // verilator lint_off SYNCASYNCNET
  logic rst_stage_n;
  // verilator lint_on SYNCASYNCNET
  cld_cfgbus_req_t req_q;
  cld_cfg_status_t merged;
  cld_cfg_status_t status_q;
  // Only the assertions read the acknowledges
  // verilator lint_off UNUSEDSIGNAL
  logic [Children-1:0] child_ack;
  // verilator lint_on UNUSEDSIGNAL

  // Release the reset one cycle after the parent
  cld_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_stage_n)
  );

  assign rst_no = rst_stage_n;

  // Pass the request on
  always_ff @(posedge clk_i or negedge rst_stage_n) begin
    if (!rst_stage_n) begin
      req_q <= CfgBusReqReset;
    end else begin
      req_q <= cfg_req_i;
    end
  end

  assign cfg_req_o = req_q;

  // Merge the children
  always_comb begin
    merged = cfg_status_merge(cfg_status_merge(status_i[0], status_i[1]),
                              cfg_status_merge(status_i[2], status_i[3]));
  end

  always_ff @(posedge clk_i or negedge rst_stage_n) begin
    if (!rst_stage_n) begin
      status_q <= '0;
    end else begin
      status_q <= merged;
    end
  end

  assign status_o = status_q;

  for (genvar child = 0; child < Children; child++) begin : g_ack
    assign child_ack[child] = status_i[child].rsp.ack;
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_stage_n) $onehot0(child_ack))
  else $error("cld_cfg_stage: two children answered one access");

  assert property (@(posedge clk_i) disable iff (!rst_stage_n)
                   merged.route_err.valid == (|{
    status_i[3].route_err.valid,
    status_i[2].route_err.valid,
    status_i[1].route_err.valid,
    status_i[0].route_err.valid
  }))
  else $error("cld_cfg_stage: route error report lost");

  assert property (@(posedge clk_i) disable iff (!rst_stage_n)
                   merged.unroute.valid == (|{
    status_i[3].unroute.valid,
    status_i[2].unroute.valid,
    status_i[1].unroute.valid,
    status_i[0].unroute.valid
  }))
  else $error("cld_cfg_stage: unroutable report lost");

  assert property (@(posedge clk_i) disable iff (!rst_stage_n) cfg_req_o.valid |=> !cfg_req_o.valid)
  else $error("cld_cfg_stage: request held for more than one cycle");
`endif

endmodule
