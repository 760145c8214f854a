// Router property checker binding

bind cld_router cld_router_checker #(
    .CFG(CFG),
    .flit_t(flit_t),
    .credit_t(credit_t)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .node_id_i(node_id_i),
    .port_present_i(port_present_i),
    .port_region_i(port_region_i),
    .in_flit_i(in_flit_i),
    .in_credit_o(in_credit_o),
    .out_flit_o(out_flit_o),
    .out_credit_i(out_credit_i),
    .table_q(u_route.table_q),
    .copy_q(u_route.copy_q),
    .out_credit(out_credit),
    .out_ready(out_ready),
    .busy_q(u_vc_alloc.busy_q),
    .allocated(u_vc_alloc.allocated),
    .head_routable(head_routable),
    .vc_req(vc_req),
    .vc_req_port(vc_req_port),
    .vc_req_vc(vc_req_vc),
    .vc_gnt(vc_gnt)
);
