// Mesh router

module cld_router
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    parameter int unsigned TABLE_NODES = MaxNodes
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Position straps
    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,

    // Links
    input  flit_t   [NumPorts-1:0] in_flit_i,
    output credit_t [NumPorts-1:0] in_credit_o,
    output flit_t   [NumPorts-1:0] out_flit_o,
    input  credit_t [NumPorts-1:0] out_credit_i,

    // Configuration and status
    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  localparam int unsigned SwLevelWidth = 3;
  localparam logic [SwLevelWidth-1:0] LevelSpeculative = 3'd0;
  localparam logic [SwLevelWidth-1:0] LevelActive = 3'd1;
  localparam logic [SwLevelWidth-1:0] LevelExpress = 3'd2;
  localparam logic [SwLevelWidth-1:0] LevelExpressTop = 3'd4;

  // Arriving flits
  cld_route_t     [NumPorts-1:0]                                in_route;
  flit_t          [NumPorts-1:0]                                in_flit;

  // Input VC state
  logic           [NumPorts-1:0][NumVcs-1:0]                    front_valid;
  cld_front_t     [NumPorts-1:0][NumVcs-1:0]                    front;
  flit_t          [NumPorts-1:0]                                read_flit;
  logic           [NumPorts-1:0][NumVcs-1:0]                    active;
  logic           [NumPorts-1:0][NumVcs-1:0]                    sink;
  cld_port_t      [NumPorts-1:0][NumVcs-1:0]                    out_port;
  cld_vc_t        [NumPorts-1:0][NumVcs-1:0]                    out_vc;
  logic           [NumPorts-1:0][NumVcs-1:0][PatienceWidth-1:0] wait_count;
  logic           [NumPorts-1:0]                                input_idle;
  logic           [NumPorts-1:0]                                bad_vc;
  cld_endpoint_t  [NumPorts-1:0]                                bad_vc_dst;

  // Heads and their output VC requests
  logic           [NumPorts-1:0][NumVcs-1:0]                    head_waiting;
  logic           [NumPorts-1:0][NumVcs-1:0]                    head_routable;
  logic           [NumPorts-1:0][NumVcs-1:0]                    head_unroutable;
  cld_route_t     [NumPorts-1:0][NumVcs-1:0]                    head_route;
  logic           [NumPorts-1:0][NumVcs-1:0]                    vc_req;
  cld_port_t      [NumPorts-1:0][NumVcs-1:0]                    vc_req_port;
  cld_vc_t        [NumPorts-1:0][NumVcs-1:0]                    vc_req_vc;
  logic           [NumPorts-1:0][NumVcs-1:0]                    vc_gnt;
  cld_urgency_t   [NumPorts-1:0][NumVcs-1:0]                    urgency;

  // Output VC state
  logic           [NumPorts-1:0][NumVcs-1:0]                    out_grantable;
  logic           [NumPorts-1:0]                                report_enable;
  credit_t        [NumPorts-1:0]                                credit_back;
  logic           [NumPorts-1:0]                                region_port;
  logic           [NumPorts-1:0][NumVcs-1:0][  CreditWidth-1:0] out_credit;
  logic           [NumPorts-1:0][NumVcs-1:0]                    out_has_credit;
  logic           [NumPorts-1:0][NumVcs-1:0]                    out_ready;
  logic                                                         outputs_idle;
  logic           [NumPorts-1:0]                                ejection;

  // Switch requests and results
  logic           [NumPorts-1:0][NumVcs-1:0]                    sw_req;
  logic           [NumPorts-1:0][NumVcs-1:0]                    sw_spec;
  logic           [NumPorts-1:0][NumVcs-1:0]                    sw_sink;
  logic           [NumPorts-1:0][NumVcs-1:0]                    sw_vc_first;
  logic           [NumPorts-1:0][NumVcs-1:0]                    sw_head;
  logic           [NumPorts-1:0][NumVcs-1:0]                    sw_tail;
  logic           [NumPorts-1:0][NumVcs-1:0][ SwLevelWidth-1:0] sw_level;
  cld_port_t      [NumPorts-1:0][NumVcs-1:0]                    sw_port;
  cld_vc_t        [NumPorts-1:0][NumVcs-1:0]                    sw_vc;
  logic           [NumPorts-1:0][NumVcs-1:0]                    sw_win;
  logic           [NumPorts-1:0][NumVcs-1:0]                    pop;
  logic           [NumPorts-1:0]                                sent;
  cld_vc_t        [NumPorts-1:0]                                sent_vc;
  logic           [NumPorts-1:0]                                sent_head;
  logic           [NumPorts-1:0]                                sent_tail;

  // Lookahead
  cld_endpoint_t  [NumPorts-1:0]                                next_dst;
  cld_port_t      [NumPorts-1:0]                                next_port;
  logic           [NumPorts-1:0]                                next_rsp;
  cld_due_t       [NumPorts-1:0]                                next_due;
  cld_port_t      [NumPorts-1:0]                                next_port_q;
  logic           [NumPorts-1:0]                                next_rsp_q;
  cld_route_t     [NumPorts-1:0]                                next_route;

  // Route errors
  logic           [NumPorts-1:0]                                error_port;
  cld_route_err_t                                               route_err_d;
  cld_route_err_t                                               bad_err_d;
  cld_route_err_t                                               bad_err_q;
  cld_route_err_t                                               route_err_out;
  logic                                                         idle_q;

  assign ejection = {1'b1, port_region_i[NumDirs-1:0]};
  assign region_port = {1'b0, port_region_i[NumDirs-1:0]};

  // Report allocations only towards routers
  for (genvar p = 0; p < NumPorts; p++) begin : gen_report_enable
    if (p == int'(PortLocal)) begin : gen_local
      assign report_enable[p] = 1'b0;
    end else begin : gen_dir
      assign report_enable[p] = port_present_i[p] && !port_region_i[p];
    end
  end

  // Tables, lookahead and port selection
  cld_route #(
      .CFG(CFG),
      .flit_t(flit_t),
      .TABLE_NODES(TABLE_NODES)
  ) u_route (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(node_id_i),
      .port_present_i(port_present_i),
      .port_region_i(port_region_i),
      .cfg_req_i(cfg_req_i),
      .cfg_rsp_o(cfg_rsp_o),
      .dest_valid_o(dest_valid_o),
      .in_flit_i(in_flit_i),
      .in_route_o(in_route),
      .next_dst_i(next_dst),
      .next_port_i(next_port_q),
      .next_rsp_i(next_rsp_q),
      .next_due_i(next_due),
      .next_route_o(next_route),
      .head_i(head_routable),
      .head_route_i(head_route),
      .wait_count_i(wait_count),
      .out_ready_i(out_ready),
      .out_credit_i(out_credit),
      .req_valid_o(vc_req),
      .req_port_o(vc_req_port),
      .req_vc_o(vc_req_vc),
      .urgency_o(urgency)
  );

  // Input units
  for (genvar p = 0; p < NumPorts; p++) begin : gen_input
    always_comb begin
      in_flit[p] = in_flit_i[p];
      in_flit[p].valid = in_flit_i[p].valid && port_present_i[p];
      in_flit[p].route = in_route[p];
    end

    cld_input_unit #(
        .flit_t  (flit_t),
        .credit_t(credit_t)
    ) u_input (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flit_i(in_flit[p]),
        .credit_o(in_credit_o[p]),
        .report_enable_i(report_enable[p]),
        .region_port_i(region_port),
        .front_valid_o(front_valid[p]),
        .front_o(front[p]),
        .active_o(active[p]),
        .sink_o(sink[p]),
        .out_port_o(out_port[p]),
        .out_vc_o(out_vc[p]),
        .wait_count_o(wait_count[p]),
        .pop_i(pop[p]),
        .alloc_i(vc_gnt[p]),
        .alloc_port_i(vc_req_port[p]),
        .alloc_vc_i(vc_req_vc[p]),
        .wait_i(head_routable[p] & ~vc_gnt[p]),
        .read_flit_o(read_flit[p]),
        .bad_vc_o(bad_vc[p]),
        .bad_vc_dst_o(bad_vc_dst[p]),
        .idle_o(input_idle[p])
    );
  end

  // Classify front flits
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        head_waiting[p][v]    = front_valid[p][v] && !active[p][v] && !sink[p][v];
        head_route[p][v]      = front[p][v].route;
        head_unroutable[p][v] = head_waiting[p][v] && front[p][v].route.unroutable;
        head_routable[p][v]   = head_waiting[p][v] && !front[p][v].route.unroutable;
      end
    end
  end

  // Let one port at a time sink an unroutable head, so every error is reported
  always_comb begin
    error_port = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (head_unroutable[p] != '0) begin
        error_port = '0;
        error_port[p] = 1'b1;
      end
    end
  end

  // Summarize output VCs
  assign out_ready = out_grantable & out_has_credit;

  // Ignore credits and reports on absent ports
  for (genvar o = 0; o < NumPorts; o++) begin : gen_credit_back
    assign credit_back[o] = port_present_i[o] ? out_credit_i[o] : '0;
  end

  // Build switch requests
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic express;
        express = (v == int'(VcReqExpress) || v == int'(VcRspExpress));

        sw_req[p][v]   = 1'b0;
        sw_spec[p][v]  = 1'b0;
        sw_sink[p][v]  = 1'b0;
        sw_vc_first[p][v] = 1'b0;
        sw_head[p][v]  = front[p][v].head;
        sw_tail[p][v]  = front[p][v].tail;
        sw_level[p][v] = express ? LevelExpressTop : LevelActive;
        sw_port[p][v]  = active[p][v] ? out_port[p][v] : vc_req_port[p][v];
        sw_vc[p][v]    = active[p][v] ? out_vc[p][v] : vc_req_vc[p][v];

        if (active[p][v]) begin
          sw_req[p][v] = front_valid[p][v] && out_has_credit[out_port[p][v]][out_vc[p][v]];
        end else if (sink[p][v]) begin
          sw_req[p][v]  = front_valid[p][v];
          sw_sink[p][v] = 1'b1;
        end else if (head_unroutable[p][v]) begin
          sw_req[p][v]  = error_port[p];
          sw_sink[p][v] = 1'b1;
        end else if (head_routable[p][v] && vc_req[p][v]) begin
          // Request only an output VC that can be granted now, so a head waiting for a
          // held VC never takes the input port from the other VCs.
          sw_req[p][v]  = out_ready[vc_req_port[p][v]][vc_req_vc[p][v]];
          sw_spec[p][v] = 1'b1;
          if (express) begin
            sw_level[p][v] = LevelExpress + SwLevelWidth'(urgency[p][v]);
            sw_vc_first[p][v] = 1'b1;
          end else begin
            sw_level[p][v] = LevelSpeculative;
          end
        end
      end
    end
  end

  // Allocate output VCs
  cld_vc_alloc #(
      .NUM_PORTS(NumPorts),
      .credit_t (credit_t)
  ) u_vc_alloc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ejection_i(ejection),
      .req_valid_i(vc_req),
      .req_port_i(vc_req_port),
      .req_vc_i(vc_req_vc),
      .req_urgency_i(urgency),
      .gnt_o(vc_gnt),
      .sent_i(sent),
      .sent_vc_i(sent_vc),
      .sent_head_i(sent_head),
      .sent_tail_i(sent_tail),
      .credit_i(credit_back),
      .grantable_o(out_grantable),
      .has_credit_o(out_has_credit),
      .credit_o(out_credit),
      .idle_o(outputs_idle)
  );

  // Allocate the switch and cross it
  cld_sw_alloc_xbar #(
      .NUM_PORTS(NumPorts),
      .flit_t(flit_t)
  ) u_switch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(sw_req),
      .req_spec_i(sw_spec),
      .req_sink_i(sw_sink),
      .req_vc_first_i(sw_vc_first),
      .req_head_i(sw_head),
      .req_tail_i(sw_tail),
      .req_level_i(sw_level),
      .req_port_i(sw_port),
      .req_vc_i(sw_vc),
      .vc_gnt_i(vc_gnt),
      .win_o(sw_win),
      .pop_o(pop),
      .read_flit_i(read_flit),
      .next_route_i(next_route),
      .sent_o(sent),
      .sent_vc_o(sent_vc),
      .sent_head_o(sent_head),
      .sent_tail_o(sent_tail),
      .out_flit_o(out_flit_o)
  );

  // Register the output port and class of each input winner for the lookahead
  // They load with the input grant and are used only with a crossbar select, so they have no
  // reset.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (sw_win[p] != '0) begin
        next_port_q[p] <= next_port[p];
        next_rsp_q[p]  <= next_rsp[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      next_port[p] = '0;
      next_rsp[p]  = 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        next_port[p] |= sw_port[p][v] & {$bits(cld_port_t) {sw_win[p][v]}};
        next_rsp[p] |= sw_win[p][v] && (v >= int'(VcRspEscape));
      end
    end
  end

  // Take the destination and schedule stamp from the flit read in stage 2
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      next_dst[p] = cld_endpoint_t'(read_flit[p].payload[EndpointWidth-1:0]);
      next_due[p] = read_flit[p].route.due;
    end
  end

  // Report sunk heads
  // Every head read with an unroutable mark is being sunk, and at most one is sunk per cycle,
  // so the fields are merged by AND-OR.
  always_comb begin
    route_err_d = '0;
    for (int p = 0; p < NumPorts; p++) begin
      logic sunk;
      sunk = in_credit_o[p].valid && read_flit[p].head && read_flit[p].route.unroutable;
      route_err_d.valid |= sunk;
      route_err_d.in_port |= cld_port_t'(p) & {$bits(cld_port_t) {sunk}};
      route_err_d.dst |= cld_endpoint_t'(read_flit[p].payload[EndpointWidth-1:0]) &
          {EndpointWidth{sunk}};
      route_err_d.rsp_class |= sunk && (in_credit_o[p].vc >= VcRspEscape);
    end
    route_err_d.node = route_err_d.valid ? node_id_i : '0;
  end

  // Report a flit on VC 6 or 7, lowest port first
  always_comb begin
    bad_err_d = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (bad_vc[p]) begin
        bad_err_d.valid = 1'b1;
        bad_err_d.in_port = cld_port_t'(p);
        bad_err_d.dst = bad_vc_dst[p];
        bad_err_d.rsp_class = 1'b1;
      end
    end
    bad_err_d.node = bad_err_d.valid ? node_id_i : '0;
  end

  // Register the report, so it appears in the cycle a routable head would have reached the
  // output link
  // A flit on VC 6 or 7 is registered once more to reach the same cycle, and gives way to a
  // head sunk in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_err_q     <= '0;
      route_err_out <= '0;
      idle_q        <= 1'b0;
    end else begin
      bad_err_q     <= bad_err_d;
      route_err_out <= route_err_d.valid ? route_err_d : bad_err_q;
      idle_q        <= (input_idle == '1) && outputs_idle;
    end
  end

  assign route_err_o = route_err_out;
  assign idle_o      = idle_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (vc_gnt & ~(vc_req & head_routable)) == '0)
  else $error("cld_router: output VC granted without a routable head");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop & head_unroutable))
  else $error("cld_router: two unroutable heads sunk in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pop & head_unroutable) == (sw_win & head_unroutable))
  else $error("cld_router: unroutable head granted but not sunk");

  for (genvar p = 0; p < NumPorts; p++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_credit_o[p].valid |-> port_present_i[p])
    else $error("cld_router: credit returned on an absent port");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     out_flit_o[p].valid |-> port_present_i[p])
    else $error("cld_router: flit sent to an absent port");
  end
`endif

endmodule
