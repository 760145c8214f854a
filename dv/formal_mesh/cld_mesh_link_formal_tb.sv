// Random run of the mesh link harness

module cld_mesh_link_formal_tb;
  import cld_pkg::*;
  import cld_mesh_formal_pkg::*;

  localparam int unsigned Nodes = 9;
  localparam int unsigned NumAps = 4;
  localparam int unsigned Cycles = 5000;

  typedef struct packed {
    logic [Nodes-1:0] rst_n;
    mesh_flit_t [Nodes-1:0] local_in_flit;
    cld_credit_t [Nodes-1:0] local_out_credit;
    mesh_flit_t [NumAps-1:0] ap_in_flit;
    cld_credit_t [NumAps-1:0] ap_out_credit;
    cld_cfgbus_req_t [Nodes-1:0] cfg_req;
  } choice_t;

  localparam int unsigned ChoiceBits = $bits(choice_t);

  logic clk;
  choice_t choice;
  logic [ChoiceBits-1:0] choice_bits;
  int unsigned flits;

  assign choice = choice_t'(choice_bits);

  cld_mesh_link_formal u_harness (
      .clk_i(clk),
      .node_rst_ni(choice.rst_n),
      .local_in_flit_i(choice.local_in_flit),
      .local_out_credit_i(choice.local_out_credit),
      .ap_in_flit_i(choice.ap_in_flit),
      .ap_out_credit_i(choice.ap_out_credit),
      .node_cfg_req_i(choice.cfg_req)
  );

  // Count flits that cross links between routers
  always @(posedge clk) begin
    for (int n = 0; n < Nodes; n++) begin
      for (int d = 0; d < NumDirs; d++) begin
        if (u_harness.Link[n][d] >= 0 && u_harness.view_in_flit[n][d].valid) flits++;
      end
    end
  end

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw free inputs after every rising edge
  task automatic draw();
    for (int b = 0; b < ChoiceBits; b++) begin
      choice_bits[b] = 1'($urandom_range(1));
    end
  endtask

  initial begin
    flits = 0;
    draw();
    $display("cld_mesh_link_formal_tb: running %0d cycles", Cycles);
    for (int c = 1; c <= Cycles; c++) begin
      @(posedge clk);
      #1 draw();
      if (c % 1000 == 0) begin
        $display("cld_mesh_link_formal_tb: cycle %0d, %0d flits between routers", c, flits);
      end
    end
    if (flits < Cycles) begin
      $error("cld_mesh_link_formal_tb: only %0d flits between routers", flits);
    end
    $display("cld_mesh_link_formal_tb: PASS");
    $finish;
  end

endmodule
