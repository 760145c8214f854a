// Random run of the mesh proof harness

module cld_mesh_formal_tb;
  import cld_pkg::*;

  localparam int unsigned Endpoints = 12;
  localparam int unsigned Harnesses = 4;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Episode = 64;

  // Escape and adaptive tables, each with free sinks and with the delivery bound
  localparam bit [Harnesses-1:0] Adaptive = 4'b1010;
  localparam bit [Harnesses-1:0] Delivery = 4'b1100;

  typedef struct packed {
    logic [Endpoints-1:0] send;
    cld_vc_t [Endpoints-1:0] send_vc;
    logic [Endpoints-1:0] send_tail;
    logic [Endpoints-1:0][3:0] send_dst;
    logic [Endpoints-1:0] mark;
    logic [Endpoints-1:0] return_credit;
    cld_vc_t [Endpoints-1:0] return_vc;
  } choice_t;

  logic clk;
  logic [Harnesses-1:0] rst_n;
  choice_t [Harnesses-1:0] choice;
  int unsigned delivered[Harnesses];

  for (genvar h = 0; h < Harnesses; h++) begin : gen_harness
    cld_mesh_formal #(
        .ADAPTIVE(Adaptive[h]),
        .SINKS_READY(Delivery[h]),
        .STOP(Delivery[h] ? 4 : 0),
        .PACKETS(Delivery[h] ? 4 : 0),
        .BOUND(Delivery[h] ? 24 : 0)
    ) u_harness (
        .clk_i(clk),
        .rst_ni(rst_n[h]),
        .send_i(choice[h].send),
        .send_vc_i(choice[h].send_vc),
        .send_tail_i(choice[h].send_tail),
        .send_dst_i(choice[h].send_dst),
        .mark_i(choice[h].mark),
        .return_i(choice[h].return_credit),
        .return_vc_i(choice[h].return_vc)
    );

    // Count delivered flits
    always_ff @(posedge clk) begin
      if (rst_n[h]) begin
        for (int n = 0; n < 9; n++) begin
          if (u_harness.local_out_flit[n].valid) delivered[h]++;
        end
        for (int a = 0; a < 4; a++) begin
          if (u_harness.ap_out_flit[a].valid) delivered[h]++;
        end
      end
    end
  end

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw free inputs after every rising edge
  task automatic draw();
    for (int h = 0; h < Harnesses; h++) begin
      for (int e = 0; e < Endpoints; e++) begin
        choice[h].send[e] = ($urandom_range(3) != 0);
        choice[h].send_vc[e] = cld_vc_t'($urandom_range(NumVcs - 1));
        choice[h].send_tail[e] = ($urandom_range(2) == 0);
        choice[h].send_dst[e] = 4'($urandom_range(Endpoints - 1));
        choice[h].mark[e] = ($urandom_range(15) == 0);
        choice[h].return_credit[e] = ($urandom_range(2) != 0);
        choice[h].return_vc[e] = cld_vc_t'($urandom_range(NumVcs - 1));
      end
    end
  endtask

  initial begin
    for (int h = 0; h < Harnesses; h++) delivered[h] = 0;
    rst_n = '0;
    draw();
    repeat (3) @(posedge clk);
    #1 rst_n = '1;
    $display("cld_mesh_formal_tb: reset released, running %0d cycles", Cycles);
    for (int c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1 draw();

      // Restart the delivery harnesses for a new episode after their table load
      if (c % (Episode + 81) == Episode + 80) begin
        for (int h = 0; h < Harnesses; h++) begin
          if (Delivery[h]) rst_n[h] = 1'b0;
        end
        @(posedge clk);
        #1 rst_n = '1;
      end
      if (c % 5000 == 4999) begin
        $display("cld_mesh_formal_tb: cycle %0d, flits delivered %0d %0d %0d %0d", c + 1,
                 delivered[0], delivered[1], delivered[2], delivered[3]);
      end
    end
    for (int h = 0; h < Harnesses; h++) begin
      if (delivered[h] < (Delivery[h] ? Cycles / 40 : Cycles / 4)) begin
        $error("cld_mesh_formal_tb: harness %0d delivered only %0d flits", h, delivered[h]);
      end
    end
    $display("cld_mesh_formal_tb: PASS");
    $finish;
  end

endmodule
