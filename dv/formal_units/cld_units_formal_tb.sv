// Random run of the router unit proof harnesses

module cld_units_formal_tb;
  import cld_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned PayloadWidth = EndpointWidth;
  localparam int unsigned SwitchPayloadWidth = 4;

  logic clk;
  logic rst_n;

  // Input unit choices
  logic                                           iu_send;
  cld_vc_t                                        iu_send_vc;
  logic                                           iu_send_head;
  logic                                           iu_send_tail;
  cld_route_t                                     iu_send_route;
  logic         [PayloadWidth-1:0]                iu_send_payload;
  logic                                           iu_mark;
  logic                                           iu_pop;
  cld_vc_t                                        iu_pop_vc;
  logic         [NumVcs-1:0]                      iu_alloc;
  cld_port_t    [NumVcs-1:0]                      iu_alloc_port;
  cld_vc_t      [NumVcs-1:0]                      iu_alloc_vc;
  logic         [NumVcs-1:0]                      iu_wait;
  logic                                           iu_report_enable;
  logic         [NumPorts-1:0]                    iu_region_port;

  // Switch choices
  logic         [NumPorts-1:0][NumVcs-1:0]        sw_req;
  logic         [NumPorts-1:0][NumVcs-1:0]        sw_spec;
  logic         [NumPorts-1:0][NumVcs-1:0]        sw_sink;
  logic         [NumPorts-1:0][NumVcs-1:0]        sw_vc_first;
  logic         [NumPorts-1:0][NumVcs-1:0]        sw_head;
  logic         [NumPorts-1:0][NumVcs-1:0]        sw_tail;
  logic         [NumPorts-1:0][NumVcs-1:0][2:0]   sw_level;
  cld_port_t    [NumPorts-1:0][NumVcs-1:0]        sw_port;
  cld_vc_t      [NumPorts-1:0][NumVcs-1:0]        sw_vc;
  logic         [NumPorts-1:0][NumVcs-1:0]        sw_vc_gnt;
  logic         [NumPorts-1:0]                    sw_read_valid;
  cld_vc_t      [NumPorts-1:0]                    sw_read_vc;
  logic         [NumPorts-1:0]                    sw_read_head;
  logic         [NumPorts-1:0]                    sw_read_tail;
  cld_route_t   [NumPorts-1:0]                    sw_read_route;
  logic         [NumPorts-1:0][SwitchPayloadWidth-1:0] sw_read_payload;
  cld_route_t   [NumPorts-1:0]                    sw_next_route;

  // VC allocator choices
  logic         [NumPorts-1:0]                    va_ejection;
  logic         [NumPorts-1:0][NumVcs-1:0]        va_req_valid;
  cld_port_t    [NumPorts-1:0][NumVcs-1:0]        va_req_port;
  cld_vc_t      [NumPorts-1:0][NumVcs-1:0]        va_req_vc;
  cld_urgency_t [NumPorts-1:0][NumVcs-1:0]        va_req_urgency;
  logic         [NumPorts-1:0]                    va_send;
  cld_vc_t      [NumPorts-1:0]                    va_send_vc;
  logic         [NumPorts-1:0]                    va_send_tail;
  logic         [NumPorts-1:0]                    va_return;
  cld_vc_t      [NumPorts-1:0]                    va_return_vc;
  logic         [NumPorts-1:0][NumClasses-1:0]    va_report;

  // Route unit choices
  cld_node_t                                      rt_node;
  logic         [NumPorts-1:0]                    rt_present;
  logic         [NumPorts-1:0]                    rt_region;
  cld_node_t                                      rt_watch_node;
  logic         [2:0]                             rt_watch_table;
  cld_cfgbus_req_t                                rt_cfg;
  logic         [NumPorts-1:0]                    rt_in_valid;
  logic         [NumPorts-1:0]                    rt_in_head;
  logic         [NumPorts-1:0]                    rt_in_tail;
  cld_vc_t      [NumPorts-1:0]                    rt_in_vc;
  cld_route_t   [NumPorts-1:0]                    rt_in_route;
  cld_endpoint_t [NumPorts-1:0]                   rt_in_dst;
  cld_endpoint_t [NumPorts-1:0]                   rt_next_dst;
  cld_port_t    [NumPorts-1:0]                    rt_next_port;
  logic         [NumPorts-1:0]                    rt_next_rsp;
  cld_due_t     [NumPorts-1:0]                    rt_next_due;
  logic         [NumPorts-1:0][NumVcs-1:0]        rt_head;
  cld_route_t   [NumPorts-1:0][NumVcs-1:0]        rt_head_route;
  logic         [NumPorts-1:0][NumVcs-1:0][PatienceWidth-1:0] rt_wait_count;
  logic         [NumPorts-1:0][NumVcs-1:0]        rt_ready;
  logic         [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] rt_credit;

  // Activity counts
  int unsigned tracked_reads;
  int unsigned unit_pops;
  int unsigned switched;
  int unsigned granted;
  int unsigned requests;
  int unsigned reports;

  cld_input_unit_formal u_input (
      .clk_i(clk),
      .rst_ni(rst_n),
      .send_i(iu_send),
      .send_vc_i(iu_send_vc),
      .send_head_i(iu_send_head),
      .send_tail_i(iu_send_tail),
      .send_route_i(iu_send_route),
      .send_payload_i(iu_send_payload),
      .mark_i(iu_mark),
      .report_enable_i(iu_report_enable),
      .region_port_i(iu_region_port),
      .pop_i(iu_pop),
      .pop_vc_i(iu_pop_vc),
      .alloc_i(iu_alloc),
      .alloc_port_i(iu_alloc_port),
      .alloc_vc_i(iu_alloc_vc),
      .wait_i(iu_wait)
  );

  cld_sw_alloc_xbar_formal #(
      .PAYLOAD_WIDTH(SwitchPayloadWidth)
  ) u_switch (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(sw_req),
      .req_spec_i(sw_spec),
      .req_sink_i(sw_sink),
      .req_vc_first_i(sw_vc_first),
      .req_head_i(sw_head),
      .req_tail_i(sw_tail),
      .req_level_i(sw_level),
      .req_port_i(sw_port),
      .req_vc_i(sw_vc),
      .vc_gnt_i(sw_vc_gnt),
      .read_valid_i(sw_read_valid),
      .read_vc_i(sw_read_vc),
      .read_head_i(sw_read_head),
      .read_tail_i(sw_read_tail),
      .read_route_i(sw_read_route),
      .read_payload_i(sw_read_payload),
      .next_route_i(sw_next_route)
  );

  cld_vc_alloc_formal u_vc_alloc (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ejection_i(va_ejection),
      .req_valid_i(va_req_valid),
      .req_port_i(va_req_port),
      .req_vc_i(va_req_vc),
      .req_urgency_i(va_req_urgency),
      .send_i(va_send),
      .send_vc_i(va_send_vc),
      .send_tail_i(va_send_tail),
      .return_i(va_return),
      .return_vc_i(va_return_vc),
      .report_i(va_report)
  );

  cld_route_formal u_route (
      .clk_i(clk),
      .rst_ni(rst_n),
      .node_id_i(rt_node),
      .port_present_i(rt_present),
      .port_region_i(rt_region),
      .watch_node_i(rt_watch_node),
      .watch_table_i(rt_watch_table),
      .cfg_req_i(rt_cfg),
      .in_valid_i(rt_in_valid),
      .in_head_i(rt_in_head),
      .in_tail_i(rt_in_tail),
      .in_vc_i(rt_in_vc),
      .in_route_i(rt_in_route),
      .in_dst_i(rt_in_dst),
      .next_dst_i(rt_next_dst),
      .next_port_i(rt_next_port),
      .next_rsp_i(rt_next_rsp),
      .next_due_i(rt_next_due),
      .head_i(rt_head),
      .head_route_i(rt_head_route),
      .wait_count_i(rt_wait_count),
      .out_ready_i(rt_ready),
      .out_credit_i(rt_credit)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw a route with a small escape port and a sparse mask
  function automatic cld_route_t draw_route(int unsigned last_port);
    cld_route_t route;
    route = cld_route_t'($urandom);
    route.unroutable = ($urandom_range(7) == 0);
    route.escape = cld_port_t'($urandom_range(last_port));
    route.adaptive = ($urandom_range(1) == 0) ? '0 : 4'($urandom);
    return route;
  endfunction

  // Draw a node near the route unit's position
  function automatic cld_node_t draw_node();
    case ($urandom_range(
        3
    ))
      0: return rt_node;
      1: return rt_node + cld_node_t'(1);
      2: return rt_node - cld_node_t'(CldDefaultCfg.mesh_x);
      default: return cld_node_t'($urandom);
    endcase
  endfunction

  // Draw the input unit choices
  task automatic draw_input();
    iu_send = ($urandom_range(2) != 0);
    iu_send_vc = ($urandom_range(31) == 0) ? cld_vc_t'(6 + $urandom_range(1)) :
        cld_vc_t'($urandom_range(NumVcs - 1));
    iu_send_head = 1'($urandom);
    iu_send_tail = ($urandom_range(2) == 0);
    iu_send_route = draw_route(NumPorts);
    iu_send_payload = PayloadWidth'($urandom);
    iu_mark = ($urandom_range(3) == 0);
    iu_pop = ($urandom_range(3) != 0);
    iu_pop_vc = cld_vc_t'($urandom_range(NumVcs - 1));
    for (int v = 0; v < NumVcs; v++) begin
      iu_alloc[v] = ($urandom_range(1) == 0);
      iu_alloc_port[v] = cld_port_t'($urandom_range(NumPorts - 1));
      iu_alloc_vc[v] = cld_vc_t'(v);
    end
    iu_wait = NumVcs'($urandom);
  endtask

  // Draw the switch choices
  task automatic draw_switch();
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        sw_req[p][v] = ($urandom_range(2) == 0);
        sw_spec[p][v] = ($urandom_range(1) == 0);
        sw_sink[p][v] = ($urandom_range(7) == 0);
        sw_vc_first[p][v] = ($urandom_range(3) == 0);
        sw_head[p][v] = 1'($urandom);
        sw_tail[p][v] = 1'($urandom);
        sw_level[p][v] = 3'($urandom_range(4));
        sw_port[p][v] = cld_port_t'($urandom_range(NumPorts - 1));
        sw_vc[p][v] = cld_vc_t'($urandom_range(NumVcs - 1));
        sw_vc_gnt[p][v] = ($urandom_range(2) != 0);
      end
      sw_read_valid[p] = 1'($urandom);
      sw_read_vc[p] = cld_vc_t'($urandom);
      sw_read_head[p] = 1'($urandom);
      sw_read_tail[p] = 1'($urandom);
      sw_read_route[p] = draw_route(NumPorts);
      sw_read_payload[p] = SwitchPayloadWidth'($urandom);
      sw_next_route[p] = draw_route(NumPorts);
    end
  endtask

  // Draw the VC allocator choices
  task automatic draw_vc_alloc();
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        va_req_valid[p][v] = ($urandom_range(3) == 0);
        va_req_port[p][v] = cld_port_t'($urandom_range(NumPorts - 1));
        va_req_vc[p][v] = (v == int'(VcReqAdaptive) || v == int'(VcRspAdaptive)) ?
            cld_vc_t'(v - $urandom_range(1)) : cld_vc_t'(v);
        va_req_urgency[p][v] = cld_urgency_t'($urandom_range(2));
      end
      va_send[p] = ($urandom_range(2) != 0);
      va_send_vc[p] = cld_vc_t'($urandom_range(NumVcs - 1));
      va_send_tail[p] = ($urandom_range(3) == 0);
      va_return[p] = ($urandom_range(2) != 0);
      va_return_vc[p] = cld_vc_t'($urandom_range(NumVcs - 1));
      va_report[p] = NumClasses'($urandom) & NumClasses'($urandom);
    end
  endtask

  // Draw the route unit choices
  task automatic draw_route_unit();
    rt_cfg = '0;
    rt_cfg.valid = ($urandom_range(3) == 0);
    rt_cfg.write = ($urandom_range(3) != 0);
    rt_cfg.node = draw_node();
    rt_cfg.offset = ($urandom_range(1) == 0) ? CfgOffsetWidth'({rt_watch_node, 2'b00}) :
        CfgOffsetWidth'($urandom_range(12'h13f));
    rt_cfg.wdata = $urandom;
    rt_cfg.patience = PatienceWidth'($urandom_range(8));
    for (int p = 0; p < NumPorts; p++) begin
      rt_in_valid[p] = 1'($urandom);
      rt_in_head[p] = 1'($urandom);
      rt_in_tail[p] = 1'($urandom);
      rt_in_vc[p] = cld_vc_t'($urandom_range(NumVcs - 1));
      rt_in_route[p] = draw_route(NumPorts);
      rt_in_dst[p].node = draw_node();
      rt_in_dst[p].port = cld_port_t'($urandom_range(NumPorts));
      rt_next_dst[p].node = draw_node();
      rt_next_dst[p].port = cld_port_t'($urandom_range(NumPorts));
      rt_next_port[p] = cld_port_t'($urandom_range(NumPorts));
      rt_next_rsp[p] = 1'($urandom);
      rt_next_due[p] = cld_due_t'($urandom);
      for (int v = 0; v < NumVcs; v++) begin
        rt_head[p][v] = ($urandom_range(1) == 0);
        // A waiting head is routable, so its escape port exists
        rt_head_route[p][v] = draw_route(NumPorts - 1);
        rt_wait_count[p][v] = PatienceWidth'($urandom_range(10));
        rt_ready[p][v] = ($urandom_range(2) != 0);
        rt_credit[p][v] = CreditWidth'($urandom_range(VcDepth));
      end
    end
  endtask

  // Count the activity that the run must reach
  always @(posedge clk) begin
    if (rst_n) begin
      tracked_reads += 32'(u_input.u_lemma.track_popped_q);
      unit_pops += 32'(u_input.pop != '0);
      reports += 32'(u_input.credit.report != '0) + 32'(u_vc_alloc.u_lemma.report != '0);
      for (int o = 0; o < NumPorts; o++) begin
        switched += 32'(u_switch.sent[o]);
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          granted += 32'(u_vc_alloc.gnt[p][v]);
          requests += 32'(u_route.req_valid[p][v]);
        end
      end
    end
  end

  initial begin
    tracked_reads = 0;
    unit_pops = 0;
    switched = 0;
    granted = 0;
    requests = 0;
    reports = 0;

    // Pick the straps and the watched entry
    rt_node = cld_node_t'($urandom_range(8, 55));
    rt_present = {1'b1, 4'($urandom) | 4'b0001};
    rt_region = {1'b0, 4'($urandom) & rt_present[NumDirs-1:0] & 4'b1010};
    rt_watch_node = draw_node();
    rt_watch_table = 3'($urandom_range(4));
    va_ejection = {1'b1, 4'($urandom) & 4'b0110};
    iu_report_enable = 1'b1;
    iu_region_port = {1'b0, 4'($urandom) & 4'b1010};

    rst_n = 1'b0;
    draw_input();
    draw_switch();
    draw_vc_alloc();
    draw_route_unit();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;

    $display("[run] %0d cycles of random unit traffic", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      draw_input();
      draw_switch();
      draw_vc_alloc();
      draw_route_unit();
      if (cycle % 10000 == 9999) begin
        $display("[run] cycle %0d: %0d tracked reads, %0d flits switched, %0d VC grants",
                 cycle + 1, tracked_reads, switched, granted);
      end
    end

    $display("[done] %0d pops, %0d tracked reads, %0d flits switched, %0d VC grants, %0d requests",
             unit_pops, tracked_reads, switched, granted, requests);
    $display("[done] %0d cycles with allocation reports", reports);
    if (tracked_reads < 500 || switched < 10000 || granted < 1000 || requests < 10000 ||
        reports < 1000) begin
      $display("FAIL: too little activity");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
