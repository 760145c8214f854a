// Router stand-in of the link proof

module cld_router
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    parameter int unsigned TABLE_NODES = MaxNodes
) (
    input logic clk_i,
    // verilator lint_off UNUSEDSIGNAL
    input logic rst_ni,
    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,
    input flit_t [NumPorts-1:0] in_flit_i,
    // verilator lint_on UNUSEDSIGNAL
    output credit_t [NumPorts-1:0] in_credit_o,
    output flit_t [NumPorts-1:0] out_flit_o,
    // verilator lint_off UNUSEDSIGNAL
    input credit_t [NumPorts-1:0] out_credit_i,
    input cld_cfgbus_req_t cfg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  localparam int unsigned OutBits = $bits(in_credit_o) + $bits(out_flit_o) + $bits(cfg_rsp_o) +
      $bits(dest_valid_o) + 1 + $bits(route_err_o);

  logic [OutBits-1:0] free_out;

  // Leave the outputs free
  // The proof script turns the undriven bits into free inputs of every cycle, and the
  // simulation draws them after every rising edge.
`ifndef FORMAL
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < OutBits; b++) begin
      free_out[b] <= 1'($urandom_range(1));
    end
  end
`endif

  assign {in_credit_o, out_flit_o, cfg_rsp_o, dest_valid_o, idle_o, route_err_o} = free_out;

endmodule
