// Random run of the stream receiver proof harness

module cld_stream_rx_formal_tb
  import cld_pkg::*;
;

  localparam int unsigned Episodes = 20;
  localparam int unsigned EpisodeCycles = 10000;

  logic clk;
  logic rst_n;
  logic [1:0] cfg_enable;
  cld_endpoint_t [1:0] cfg_src;
  logic [1:0][1:0] cfg_base;
  logic [1:0][1:0] cfg_size;
  logic [1:0][1:0] cfg_tx_window;
  cld_endpoint_t cfg_stray;
  logic net_valid;
  logic [2:0] net_vc;
  logic net_stray;
  logic net_flow;
  logic [1:0] net_pick;
  logic [1:0] net_word_last;
  logic net_frame_last;
  logic net_last_single;
  logic net_abort;
  logic [6:0] net_credits;
  logic ready;
  logic credit_taken;
  int unsigned words_out;
  int unsigned refused;

  cld_stream_rx_formal u_harness (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_enable_i(cfg_enable),
      .cfg_src_i(cfg_src),
      .cfg_base_i(cfg_base),
      .cfg_size_i(cfg_size),
      .cfg_tx_window_i(cfg_tx_window),
      .cfg_stray_i(cfg_stray),
      .net_valid_i(net_valid),
      .net_vc_i(net_vc),
      .net_stray_i(net_stray),
      .net_flow_i(net_flow),
      .net_pick_i(net_pick),
      .net_word_last_i(net_word_last),
      .net_frame_last_i(net_frame_last),
      .net_last_single_i(net_last_single),
      .net_abort_i(net_abort),
      .net_credits_i(net_credits),
      .ready_i(ready),
      .credit_taken_i(credit_taken)
  );

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Draw receive contexts
  task automatic draw_cfg();
    cfg_enable = ($urandom_range(3) == 0) ? 2'($urandom) : 2'b11;
    for (int f = 0; f < 2; f++) begin
      cfg_src[f] = cld_endpoint_t'($urandom_range(3));
      cfg_base[f] = 2'($urandom);
      cfg_size[f] = 2'($urandom_range(2));
      cfg_tx_window[f] = 2'($urandom_range(2));
    end
    cfg_stray = cld_endpoint_t'($urandom_range(4));
  endtask

  // Draw free inputs after every rising edge
  task automatic draw();
    net_valid = ($urandom_range(3) != 0);
    net_vc = 3'($urandom_range(5));
    net_stray = ($urandom_range(15) == 0);
    net_flow = 1'($urandom);
    net_pick = 2'($urandom);
    net_word_last = 2'($urandom);
    net_frame_last = ($urandom_range(3) == 0);
    net_last_single = 1'($urandom);
    net_abort = ($urandom_range(15) == 0);
    net_credits = 7'($urandom);
    ready = ($urandom_range(4) != 0);
    credit_taken = ($urandom_range(2) != 0);
  endtask

  // Count receive words and refusals
  always @(posedge clk) begin
    if (rst_n && u_harness.valid && ready) words_out++;
    if (rst_n && u_harness.packet_discard) refused++;
  end

  initial begin
    words_out = 0;
    refused   = 0;
    draw();
    rst_n = 1'b1;
    #1;
    for (int e = 0; e < Episodes; e++) begin
      // Reset with a new set of contexts that the register block accepts
      rst_n = 1'b0;
      draw_cfg();
      @(posedge clk);
      #1;
      while (!u_harness.cfg_legal) begin
        draw_cfg();
        @(posedge clk);
        #1;
      end
      rst_n = 1'b1;
      $display("cld_stream_rx_formal_tb: episode %0d, enable %b, base %b, size %b", e, cfg_enable,
               cfg_base, cfg_size);
      for (int c = 0; c < EpisodeCycles; c++) begin
        @(posedge clk);
        #1 draw();
      end
      $display("cld_stream_rx_formal_tb: %0d receive words and %0d refusals so far", words_out,
               refused);
    end
    if (words_out < Episodes * EpisodeCycles / 50 || refused < Episodes * 5) begin
      $error("cld_stream_rx_formal_tb: only %0d receive words and %0d refusals", words_out,
             refused);
    end
    $display("cld_stream_rx_formal_tb: %0d receive words, %0d refusals, PASS", words_out, refused);
    $finish;
  end

endmodule
