// Random run of the router proof harness

module cld_router_formal_tb;
  import cld_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Node = 25;
  localparam int unsigned NextNode = 26;
  localparam int unsigned FarNode = 0;
  localparam int unsigned RouterNodes = 4;
  localparam int unsigned Destinations = 3;

  logic                               clk;
  logic                               rst_n;
  logic            [    NumPorts-1:0] send;
  cld_vc_t         [    NumPorts-1:0] send_vc;
  logic            [    NumPorts-1:0] send_tail;
  cld_endpoint_t   [    NumPorts-1:0] send_dst;
  logic            [    NumPorts-1:0] send_track;
  logic            [    NumPorts-1:0] return_credit;
  cld_vc_t         [    NumPorts-1:0] return_vc;
  logic            [    NumPorts-1:0][NumClasses-1:0] report;
  cld_cfgbus_req_t                    cfg_req;
  int unsigned                        flits_out;
  int unsigned                        tracked_out;
  int unsigned                        heads_refused;

  cld_router_formal #(
      .NODE(Node),
      .NEXT_NODE(NextNode),
      .FAR_NODE(FarNode)
  ) u_harness (
      .clk_i(clk),
      .rst_ni(rst_n),
      .send_i(send),
      .send_vc_i(send_vc),
      .send_tail_i(send_tail),
      .send_dst_i(send_dst),
      .send_track_i(send_track),
      .return_i(return_credit),
      .return_vc_i(return_vc),
      .report_i(report),
      .cfg_req_i(cfg_req)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw a table entry, mostly one that routes
  function automatic cld_table_entry_t draw_entry();
    cld_table_entry_t entry;
    entry = cld_table_entry_t'($urandom);
    entry.req_valid = ($urandom_range(9) != 0);
    entry.rsp_valid = ($urandom_range(9) != 0);
    entry.req_escape = cld_port_t'($urandom_range(NumPorts - 1));
    entry.rsp_escape = cld_port_t'($urandom_range(NumPorts - 1));
    entry.adaptive = NumDirs'($urandom) & NumDirs'(u_harness.RouterLinks);
    return entry;
  endfunction

  // Load the own table and the neighbours' entries over the bus
  task automatic load_tables();
    int unsigned routers[RouterNodes] = '{Node, Node + 8, Node + 1, Node - 8};
    int unsigned targets[Destinations] = '{Node, NextNode, FarNode};
    foreach (routers[r]) begin
      foreach (targets[d]) begin
        @(posedge clk);
        #1;
        cfg_req.valid = 1'b1;
        cfg_req.write = 1'b1;
        cfg_req.node = cld_node_t'(routers[r]);
        cfg_req.offset = CfgOffsetWidth'(targets[d] * 4);
        cfg_req.wdata = RegWidth'(draw_entry());
      end
    end
    @(posedge clk);
    #1 cfg_req.valid = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Draw free inputs after every rising edge; a quiet phase lets the router drain
  task automatic draw(bit quiet);
    int unsigned targets[Destinations] = '{Node, NextNode, FarNode};
    for (int p = 0; p < NumPorts; p++) begin
      send[p] = ($urandom_range(3) != 0);
      send_vc[p] = cld_vc_t'($urandom_range(NumVcs - 1));
      send_tail[p] = ($urandom_range(2) == 0);
      send_dst[p].node = cld_node_t'(targets[$urandom_range(Destinations - 1)]);
      send_dst[p].port = ($urandom_range(3) == 0) ? cld_port_t'($urandom_range(7)) :
          (($urandom_range(1) == 0) ? PortLocal : PortWest);
      send_track[p] = ($urandom_range(3) == 0);
      return_credit[p] = ($urandom_range(2) != 0);
      return_vc[p] = cld_vc_t'($urandom_range(NumVcs - 1));
      report[p] = NumClasses'($urandom) & NumClasses'($urandom);
    end
    cfg_req.patience = PatienceWidth'($urandom_range(8));
    // Close open packets and return credits, so a sunk tracked packet can be let go
    if (quiet) begin
      return_credit = '1;
      for (int p = 0; p < NumPorts; p++) begin
        send[p] = 1'b0;
        for (int v = NumVcs - 1; v >= 0; v--) begin
          if (u_harness.up_open[p][v]) begin
            send[p] = 1'b1;
            send_vc[p] = cld_vc_t'(v);
            send_tail[p] = 1'b1;
          end
        end
      end
    end
  endtask

  // Count flits leaving the router
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (u_harness.out_flit[o].valid) begin
          flits_out++;
          if (u_harness.out_flit[o].payload[u_harness.PayloadWidth-1]) tracked_out++;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (u_harness.u_grant_wait.denied[p][v]) heads_refused++;
        end
      end
    end
  end

  initial begin
    flits_out = 0;
    tracked_out = 0;
    heads_refused = 0;
    cfg_req = '0;
    send = '0;
    send_vc = '0;
    send_tail = '0;
    send_dst = '0;
    send_track = '0;
    return_credit = '0;
    return_vc = '0;
    report = '0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    load_tables();
    $display("cld_router_formal_tb: tables loaded, running %0d cycles", Cycles);
    for (int c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1 draw(c % 1000 >= 800);
      if (c % 5000 == 4999) begin
        $display("cld_router_formal_tb: cycle %0d, %0d flits out, %0d tracked", c + 1, flits_out,
                 tracked_out);
      end
    end
    if (flits_out < Cycles / 4 || tracked_out < Cycles / 400) begin
      $error("cld_router_formal_tb: only %0d flits and %0d tracked flits left the router", flits_out,
             tracked_out);
    end
    $display("cld_router_formal_tb: %0d flits out, %0d tracked, %0d refused head cycles, PASS",
             flits_out, tracked_out, heads_refused);
    $finish;
  end

endmodule
