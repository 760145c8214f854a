// Random run of the router proof harness

module cld_router_formal_tb;
  import cld_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic                              clk;
  logic                              rst_n;
  logic          [     NumPorts-1:0] send;
  cld_vc_t       [     NumPorts-1:0] send_vc;
  logic          [     NumPorts-1:0] send_tail;
  cld_route_t    [     NumPorts-1:0] send_route;
  cld_endpoint_t [     NumPorts-1:0] send_dst;
  logic          [     NumPorts-1:0] return_credit;
  cld_vc_t       [     NumPorts-1:0] return_vc;
  logic          [PatienceWidth-1:0] patience;
  int unsigned                       flits_out;

  cld_router_formal u_harness (
      .clk_i(clk),
      .rst_ni(rst_n),
      .send_i(send),
      .send_vc_i(send_vc),
      .send_tail_i(send_tail),
      .send_route_i(send_route),
      .send_dst_i(send_dst),
      .return_i(return_credit),
      .return_vc_i(return_vc),
      .patience_i(patience)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw free inputs after every rising edge
  task automatic draw();
    for (int p = 0; p < NumPorts; p++) begin
      send[p] = ($urandom_range(3) != 0);
      send_vc[p] = cld_vc_t'($urandom_range(NumVcs - 1));
      send_tail[p] = ($urandom_range(2) == 0);
      send_route[p] = cld_route_t'($urandom);
      // Aim most routes at a port that exists, so heads are forwarded, not sunk
      send_route[p].unroutable = 1'b0;
      send_route[p].adaptive = NumDirs'($urandom) & NumDirs'(u_harness.Present) &
          ~NumDirs'(u_harness.Region);
      send_route[p].escape = cld_port_t'($urandom_range(NumPorts - 1));
      send_dst[p] = cld_endpoint_t'($urandom);
      if ($urandom_range(3) == 0) begin
        send_dst[p].node = cld_node_t'(u_harness.NODE);
        send_dst[p].port = ($urandom_range(1) == 0) ? PortLocal : PortWest;
      end
      return_credit[p] = ($urandom_range(2) != 0);
      return_vc[p]     = cld_vc_t'($urandom_range(NumVcs - 1));
    end
    patience = PatienceWidth'($urandom_range(8));
  endtask

  // Count flits leaving the router
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (u_harness.out_flit[o].valid) flits_out++;
      end
    end
  end

  initial begin
    flits_out = 0;
    rst_n = 1'b0;
    draw();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("cld_router_formal_tb: reset released, running %0d cycles", Cycles);
    for (int c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1 draw();
      if (c % 5000 == 4999) begin
        $display("cld_router_formal_tb: cycle %0d, %0d flits out", c + 1, flits_out);
      end
    end
    if (flits_out < Cycles / 4) begin
      $error("cld_router_formal_tb: only %0d flits left the router", flits_out);
    end
    $display("cld_router_formal_tb: %0d flits out, PASS", flits_out);
    $finish;
  end

endmodule
