// Random run of the mesh proof harness

module cld_mesh_formal_tb;
  import cld_pkg::*;

  localparam int unsigned Endpoints = 12;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned LoadCycles = 81;
  localparam int unsigned Episode = LoadCycles + 40;

  typedef struct packed {
    logic [Endpoints-1:0] send;
    cld_vc_t [Endpoints-1:0] send_vc;
    logic [Endpoints-1:0] send_tail;
    logic [Endpoints-1:0][3:0] send_dst;
    logic [Endpoints-1:0] mark;
    logic ready;
    logic [Endpoints-1:0] return_credit;
    cld_vc_t [Endpoints-1:0] return_vc;
  } choice_t;

  logic clk;
  logic [1:0] rst_n;
  logic [1:0] adaptive;
  choice_t [1:0] choice;
  logic episode_ready;
  int unsigned delivered[2];
  int unsigned reports;
  int unsigned episodes;

  // Free traffic without a stop
  cld_mesh_formal #(
      .STOP(2),
      .PACKETS(2),
      .BOUND(26)
  ) u_free (
      .clk_i(clk),
      .rst_ni(rst_n[0]),
      .send_i(choice[0].send),
      .send_vc_i(choice[0].send_vc),
      .send_tail_i(choice[0].send_tail),
      .send_dst_i(choice[0].send_dst),
      .mark_i(choice[0].mark),
      .adaptive_i(adaptive[0]),
      .endless_i(1'b1),
      .ready_i(choice[0].ready),
      .return_i(choice[0].return_credit),
      .return_vc_i(choice[0].return_vc)
  );

  // Short episodes with the delivery bound of the proof
  cld_mesh_formal #(
      .STOP(2),
      .PACKETS(2),
      .BOUND(26)
  ) u_bound (
      .clk_i(clk),
      .rst_ni(rst_n[1]),
      .send_i(choice[1].send),
      .send_vc_i(choice[1].send_vc),
      .send_tail_i(choice[1].send_tail),
      .send_dst_i(choice[1].send_dst),
      .mark_i(choice[1].mark),
      .adaptive_i(adaptive[1]),
      .endless_i(1'b0),
      .ready_i(choice[1].ready),
      .return_i(choice[1].return_credit),
      .return_vc_i(choice[1].return_vc)
  );

  // Count delivered flits
  always @(posedge clk) begin
    for (int n = 0; n < 9; n++) begin
      if (rst_n[0] && u_free.local_out_flit[n].valid) delivered[0]++;
      if (rst_n[1] && u_bound.local_out_flit[n].valid) delivered[1]++;
    end
    for (int a = 0; a < 4; a++) begin
      if (rst_n[0] && u_free.ap_out_flit[a].valid) delivered[0]++;
      if (rst_n[1] && u_bound.ap_out_flit[a].valid) delivered[1]++;
    end
  end

  // Count allocation reports between routers in the free run
  always @(posedge clk) begin
    for (int n = 0; n < 9; n++) begin
      for (int d = 0; d < 4; d++) begin
        if (rst_n[0]) reports += $countones(u_free.out_credit[n][d].report);
      end
    end
  end

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw free inputs after every rising edge
  task automatic draw();
    for (int h = 0; h < 2; h++) begin
      for (int e = 0; e < Endpoints; e++) begin
        choice[h].send[e] = ($urandom_range(3) != 0);
        choice[h].send_vc[e] = cld_vc_t'($urandom_range(NumVcs - 1));
        choice[h].send_tail[e] = ($urandom_range(2) == 0);
        choice[h].send_dst[e] = 4'($urandom_range(Endpoints - 1));
        choice[h].mark[e] = ($urandom_range(15) == 0);
        choice[h].return_credit[e] = ($urandom_range(2) != 0);
        choice[h].return_vc[e] = cld_vc_t'($urandom_range(NumVcs - 1));
      end
      choice[h].ready = ($urandom_range(7) == 0);
    end
    // Keep the sinks of most bounded episodes ready, so the bound is checked
    if (episode_ready) choice[1].ready = 1'b1;
  endtask

  // Reset one harness and load its tables again
  task automatic restart(int h, logic adaptive_tables);
    rst_n[h] = 1'b0;
    adaptive[h] = adaptive_tables;
    @(posedge clk);
    #1 rst_n[h] = 1'b1;
  endtask

  initial begin
    delivered[0] = 0;
    delivered[1] = 0;
    reports = 0;
    episodes = 0;
    episode_ready = 1'b1;
    adaptive = 2'b00;
    rst_n = '1;
    #1;
    rst_n = '0;
    draw();
    repeat (3) @(posedge clk);
    #1 rst_n = '1;
    $display("cld_mesh_formal_tb: reset released, running %0d cycles", Cycles);
    for (int c = 1; c <= Cycles; c++) begin
      @(posedge clk);
      #1 draw();

      // Switch the free run to the adaptive tables halfway
      if (c == Cycles / 2) begin
        $display("cld_mesh_formal_tb: free run switches to the adaptive tables");
        restart(0, 1'b1);
      end

      // Start a new bounded episode, alternating the tables
      if (c % Episode == 0) begin
        episodes++;
        episode_ready = ($urandom_range(3) != 0);
        restart(1, !adaptive[1]);
      end
      if (c % 5000 == 0) begin
        $display(
            "cld_mesh_formal_tb: cycle %0d, %0d flits and %0d reports in the free run, %0d flits in %0d episodes",
            c, delivered[0], reports, delivered[1], episodes);
      end
    end
    if (delivered[0] < Cycles / 4 || delivered[1] < episodes) begin
      $error("cld_mesh_formal_tb: only %0d and %0d flits delivered", delivered[0], delivered[1]);
    end
    if (reports < Cycles / 20) begin
      $error("cld_mesh_formal_tb: only %0d allocation reports between routers", reports);
    end
    $display("cld_mesh_formal_tb: PASS");
    $finish;
  end

endmodule
