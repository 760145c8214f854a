// Random run of the reorder buffer proof harness

module cld_rob_formal_tb;

  localparam int unsigned Cycles = 50000;

  logic clk;
  logic rst_n;
  logic rd_valid;
  logic rd_id;
  logic [1:0] rd_word;
  logic rd_pair;
  logic rd_last;
  logic rd_local;
  logic [1:0] rd_resp;
  logic wr_valid;
  logic wr_id;
  logic wr_last;
  logic wr_local;
  logic [1:0] wr_resp;
  logic net_valid;
  logic [1:0] net_vc;
  logic net_write;
  logic [2:0] net_slot;
  logic [2:0] net_entry;
  logic [1:0] net_resp;
  logic r_ready;
  logic b_ready;
  int unsigned reads_out;
  int unsigned writes_out;

  cld_rob_formal u_harness (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_valid_i(rd_valid),
      .rd_id_i(rd_id),
      .rd_word_i(rd_word),
      .rd_pair_i(rd_pair),
      .rd_last_i(rd_last),
      .rd_local_i(rd_local),
      .rd_resp_i(rd_resp),
      .wr_valid_i(wr_valid),
      .wr_id_i(wr_id),
      .wr_last_i(wr_last),
      .wr_local_i(wr_local),
      .wr_resp_i(wr_resp),
      .net_valid_i(net_valid),
      .net_vc_i(net_vc),
      .net_write_i(net_write),
      .net_slot_i(net_slot),
      .net_entry_i(net_entry),
      .net_resp_i(net_resp),
      .r_ready_i(r_ready),
      .b_ready_i(b_ready)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw free inputs after every rising edge
  task automatic draw();
    rd_valid = ($urandom_range(2) == 0);
    rd_id = 1'($urandom);
    rd_word = 2'($urandom);
    rd_pair = 1'($urandom);
    rd_last = ($urandom_range(2) != 0);
    rd_local = ($urandom_range(7) == 0);
    rd_resp = 2'($urandom);
    wr_valid = ($urandom_range(2) == 0);
    wr_id = 1'($urandom);
    wr_last = ($urandom_range(2) != 0);
    wr_local = ($urandom_range(7) == 0);
    wr_resp = 2'($urandom);
    net_valid = ($urandom_range(3) != 0);
    net_vc = 2'($urandom);
    net_write = 1'($urandom);
    net_slot = 3'($urandom);
    net_entry = 3'($urandom);
    net_resp = ($urandom_range(7) == 0) ? 2'($urandom) : 2'b00;
    r_ready = ($urandom_range(3) != 0);
    b_ready = ($urandom_range(3) != 0);
  endtask

  // Count tile responses
  always @(posedge clk) begin
    if (rst_n && u_harness.r_valid && r_ready) reads_out++;
    if (rst_n && u_harness.b_valid && b_ready) writes_out++;
  end

  initial begin
    reads_out = 0;
    writes_out = 0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    draw();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("cld_rob_formal_tb: reset released, running %0d cycles", Cycles);
    for (int c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1 draw();
      if (c % 10000 == 9999) begin
        $display("cld_rob_formal_tb: cycle %0d, %0d R entries and %0d B responses out", c + 1,
                 reads_out, writes_out);
      end
    end
    if (reads_out < Cycles / 20 || writes_out < Cycles / 40) begin
      $error("cld_rob_formal_tb: only %0d R entries and %0d B responses left", reads_out,
             writes_out);
    end
    $display("cld_rob_formal_tb: %0d R entries, %0d B responses, PASS", reads_out, writes_out);
    $finish;
  end

endmodule
