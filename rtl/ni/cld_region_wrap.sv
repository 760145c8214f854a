// Region wrapper

module cld_region_wrap
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter int unsigned REGION = 0,
    parameter type axi_req_t = cld_region_req_t,
    parameter type axi_rsp_t = cld_region_rsp_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned NumAps = num_aps(CFG, REGION),
    localparam int unsigned NumAxiPorts = CFG.regions[REGION].num_ports
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Access-point links, in the region's access-point order
    input  flit_t   [NumAps-1:0] ap_flit_i,
    output credit_t [NumAps-1:0] ap_credit_o,
    output flit_t   [NumAps-1:0] ap_flit_o,
    input  credit_t [NumAps-1:0] ap_credit_i,

    // Region AXI ports
    output axi_req_t [NumAxiPorts-1:0] axi_req_o,
    input  axi_rsp_t [NumAxiPorts-1:0] axi_rsp_i,

    output logic [NumAps-1:0] idle_o
);

  // First access point served by an AXI port
  function automatic int first_ap(int port);
    int found;
    found = NumAps;
    for (int ap = NumAps - 1; ap >= 0; ap--) begin
      if (ap_axi_port(CFG, REGION, ap) == port) found = ap;
    end
    return found;
  endfunction

  function automatic int port_aps(int port);
    int count;
    count = 0;
    for (int ap = 0; ap < NumAps; ap++) count += (ap_axi_port(CFG, REGION, ap) == port) ? 1 : 0;
    return count;
  endfunction

  // Check parameters
  if (REGION >= CFG.num_regions) begin : gen_region_check
    $error("cld_region_wrap: region index outside the configuration");
  end

  axi_req_t [NumAps-1:0] targ_req;
  axi_rsp_t [NumAps-1:0] targ_rsp;

  // Target interfaces
  for (genvar ap = 0; ap < NumAps; ap++) begin : gen_targ
    localparam cld_endpoint_t Endpoint = '{
        port: cld_port_t'(ap_dir(CFG, REGION, ap)),
        node: cld_node_t'(ap_node(CFG, REGION, ap))
    };

    cld_ni_axi_targ #(
        .CFG(CFG),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t),
        .flit_t(flit_t),
        .credit_t(credit_t)
    ) u_targ (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .endpoint_i(Endpoint),
        .ej_flit_i(ap_flit_i[ap]),
        .ej_credit_o(ap_credit_o[ap]),
        .inj_flit_o(ap_flit_o[ap]),
        .inj_credit_i(ap_credit_i[ap]),
        .axi_req_o(targ_req[ap]),
        .axi_rsp_i(targ_rsp[ap]),
        .idle_o(idle_o[ap])
    );
  end

  // Port muxes
  for (genvar port = 0; port < NumAxiPorts; port++) begin : gen_port
    localparam int unsigned First = first_ap(port);
    localparam int unsigned Count = port_aps(port);

    if (Count == 0) begin : gen_count_check
      $error("cld_region_wrap: an AXI port serves no access point");
    end

    cld_axi_mux #(
        .NUM_INPUTS(Count),
        .axi_req_t (axi_req_t),
        .axi_rsp_t (axi_rsp_t)
    ) u_mux (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_req_i(targ_req[First+:Count]),
        .in_rsp_o(targ_rsp[First+:Count]),
        .out_req_o(axi_req_o[port]),
        .out_rsp_i(axi_rsp_i[port])
    );
  end

`ifndef SYNTHESIS
  // Assertions
  for (genvar port = 0; port < NumAxiPorts; port++) begin : gen_port_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {
          axi_req_o[port].ar_valid,
          axi_req_o[port].aw_valid,
          axi_req_o[port].w_valid,
          axi_req_o[port].r_ready,
          axi_req_o[port].b_ready
        }
    ))
    else $error("cld_region_wrap: unknown handshake signal");
  end

  for (genvar ap = 0; ap < NumAps; ap++) begin : gen_ap_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {ap_flit_o[ap].valid, ap_credit_o[ap].valid}
    ))
    else $error("cld_region_wrap: unknown link valid");
  end
`endif

endmodule
