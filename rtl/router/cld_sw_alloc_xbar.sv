// Switch allocator and crossbar

module cld_sw_alloc_xbar
  import cld_pkg::*;
#(
    parameter int unsigned NUM_PORTS = NumPorts,
    parameter type flit_t = cld_flit_t,
    localparam int unsigned LevelWidth = 3
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Requests per input VC
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                 req_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                 req_spec_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                 req_sink_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                 req_vc_first_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                 req_head_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]                 req_tail_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0][LevelWidth-1:0] req_level_i,
    input cld_port_t [NUM_PORTS-1:0][NumVcs-1:0]                 req_port_i,
    input cld_vc_t   [NUM_PORTS-1:0][NumVcs-1:0]                 req_vc_i,

    // VC allocation of the same cycle, for speculative heads
    input logic [NUM_PORTS-1:0][NumVcs-1:0] vc_gnt_i,

    // Winner of each input port
    output logic [NUM_PORTS-1:0][NumVcs-1:0] win_o,

    // Flits granted to leave the input VCs
    output logic [NUM_PORTS-1:0][NumVcs-1:0] pop_o,

    // Flits read from the input buffers in stage 2, and the next-hop route of each
    input flit_t      [NUM_PORTS-1:0] read_flit_i,
    input cld_route_t [NUM_PORTS-1:0] next_route_i,

    // Flits leaving each output port
    output logic    [NUM_PORTS-1:0] sent_o,
    output cld_vc_t [NUM_PORTS-1:0] sent_vc_o,
    output logic    [NUM_PORTS-1:0] sent_head_o,
    output logic    [NUM_PORTS-1:0] sent_tail_o,

    // Output register
    output flit_t [NUM_PORTS-1:0] out_flit_o
);

  localparam int unsigned Levels = 5;

  logic      [NUM_PORTS-1:0][    NumVcs-1:0]                 input_gnt;
  logic      [NUM_PORTS-1:0]                                 input_any;
  logic      [NUM_PORTS-1:0]                                 win_spec;
  logic      [NUM_PORTS-1:0]                                 win_sink;
  logic      [NUM_PORTS-1:0]                                 win_vc_first;
  logic      [NUM_PORTS-1:0]                                 win_head;
  logic      [NUM_PORTS-1:0]                                 win_tail;
  logic      [NUM_PORTS-1:0]                                 win_vc_ok;
  logic      [NUM_PORTS-1:0][LevelWidth-1:0]                 win_level;
  cld_port_t [NUM_PORTS-1:0]                                 win_port;
  cld_vc_t   [NUM_PORTS-1:0]                                 win_vc;
  logic      [NUM_PORTS-1:0][ NUM_PORTS-1:0]                 output_req;
  logic      [NUM_PORTS-1:0][ NUM_PORTS-1:0][LevelWidth-1:0] output_level;
  logic      [NUM_PORTS-1:0][ NUM_PORTS-1:0]                 output_gnt;
  logic      [   NumVcs-1:0][ NUM_PORTS-1:0]                 vc_request;
  logic      [   NumVcs-1:0][ NUM_PORTS-1:0][LevelWidth-1:0] vc_level;
  logic      [   NumVcs-1:0][ NUM_PORTS-1:0]                 vc_grant;
  logic      [NUM_PORTS-1:0][ NUM_PORTS-1:0]                 port_req;
  logic      [NUM_PORTS-1:0][ NUM_PORTS-1:0][LevelWidth-1:0] port_level;
  logic      [NUM_PORTS-1:0][ NUM_PORTS-1:0]                 port_gnt;
  logic      [NUM_PORTS-1:0]                                 input_sent;
  logic      [NUM_PORTS-1:0]                                 input_used;
  logic      [NUM_PORTS-1:0][ NUM_PORTS-1:0]                 select_d;
  logic      [NUM_PORTS-1:0][ NUM_PORTS-1:0]                 select_q;
  cld_vc_t   [NUM_PORTS-1:0]                                 switch_vc_q;
  flit_t     [NUM_PORTS-1:0]                                 switch_route;
  flit_t     [NUM_PORTS-1:0]                                 out_d;
  flit_t     [NUM_PORTS-1:0]                                 out_data_q;
  logic      [NUM_PORTS-1:0]                                 out_valid_q;
  cld_vc_t   [NUM_PORTS-1:0]                                 out_vc_q;
  logic      [NUM_PORTS-1:0]                                 out_head_q;
  logic      [NUM_PORTS-1:0]                                 out_tail_q;

  // Check parameters
  if (NUM_PORTS < 2 || NUM_PORTS > 6) begin : gen_size_check
    $error("cld_sw_alloc_xbar supports 2 to 6 ports");
  end

  // Pick one VC per input port
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        vc_request[v][p] = req_i[p][v];
        vc_level[v][p]   = req_level_i[p][v];
      end
    end
  end

  cld_arb_bank #(
      .N(NumVcs),
      .SLICES(NUM_PORTS),
      .LEVELS(Levels)
  ) u_input_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(vc_request),
      .level_i(vc_level),
      .gnt_o(vc_grant),
      .update_i(input_used)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_input_any
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      assign input_gnt[p][v] = vc_grant[v][p];
    end

    assign input_any[p] = |input_gnt[p];
  end

  // Collect the winner of each input port
  // The grant is one-hot, so the fields are merged by AND-OR rather than a priority chain.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      win_spec[p]  = |(input_gnt[p] & req_spec_i[p]);
      win_sink[p]  = |(input_gnt[p] & req_sink_i[p]);
      win_vc_ok[p] = |(input_gnt[p] & vc_gnt_i[p]);
      win_vc_first[p] = |(input_gnt[p] & req_vc_first_i[p]);
      win_head[p]  = |(input_gnt[p] & req_head_i[p]);
      win_tail[p]  = |(input_gnt[p] & req_tail_i[p]);
      win_level[p] = '0;
      win_port[p]  = '0;
      win_vc[p]    = '0;
      for (int v = 0; v < NumVcs; v++) begin
        win_level[p] |= req_level_i[p][v] & {LevelWidth{input_gnt[p][v]}};
        win_port[p] |= req_port_i[p][v] & {$bits(cld_port_t) {input_gnt[p][v]}};
        win_vc[p] |= req_vc_i[p][v] & {$bits(cld_vc_t) {input_gnt[p][v]}};
      end
    end
  end

  assign win_o = input_gnt;

  // Request output ports
  // An express head asks for its output only with its VC grant of this cycle, so the output
  // arbiter never picks an express head that VC allocation passed over.
  always_comb begin
    output_req   = '0;
    output_level = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (input_any[p] && !win_sink[p] && int'(win_port[p]) < NUM_PORTS) begin
        output_req[win_port[p]][p]   = !win_vc_first[p] || win_vc_ok[p];
        output_level[win_port[p]][p] = win_level[p];
      end
    end
  end

  // Pick one input per output port
  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_output_swap
    for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_input
      assign port_req[p][o]   = output_req[o][p];
      assign port_level[p][o] = output_level[o][p];
      assign output_gnt[o][p] = port_gnt[p][o];
    end
  end

  cld_arb_bank #(
      .N(NUM_PORTS),
      .SLICES(NUM_PORTS),
      .LEVELS(Levels)
  ) u_output_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(port_req),
      .level_i(port_level),
      .gnt_o(port_gnt),
      .update_i(sent_o)
  );

  // Keep a speculative grant only if its output VC was granted too
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      input_sent[p] = (port_gnt[p] != '0) && (!win_spec[p] || win_vc_ok[p]);
      input_used[p] = input_sent[p] || (input_any[p] && win_sink[p]);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_pop
    assign pop_o[p] = input_used[p] ? input_gnt[p] : '0;
  end

  // Report the flit of each output
  // The selects are one-hot, so the fields are merged by AND-OR.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      sent_vc_o[o]   = '0;
      sent_head_o[o] = 1'b0;
      sent_tail_o[o] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        select_d[o][p] = output_gnt[o][p] && input_sent[p];
        sent_vc_o[o] |= win_vc[p] & {$bits(cld_vc_t) {select_d[o][p]}};
        sent_head_o[o] |= win_head[p] && select_d[o][p];
        sent_tail_o[o] |= win_tail[p] && select_d[o][p];
      end
      sent_o[o] = |select_d[o];
    end
  end

  // Register the crossbar selects and the output VC of each input winner
  // The flit itself is read from its input buffer in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q    <= '0;
      switch_vc_q <= '0;
    end else begin
      select_q <= select_d;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (input_sent[p]) begin
          switch_vc_q[p] <= win_vc[p];
        end
      end
    end
  end

  // Merge the output VC and the lookahead route into the flits read in stage 2
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      switch_route[p]       = read_flit_i[p];
      switch_route[p].valid = 1'b1;
      switch_route[p].vc    = switch_vc_q[p];
      if (read_flit_i[p].head) begin
        switch_route[p].route = next_route_i[p];
      end
    end
  end

  // Cross to the output registers
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      out_d[o] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_d[o] |= switch_route[p] & {$bits(flit_t) {select_q[o][p]}};
      end
    end
  end

  // Reset only the control fields of the output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_vc_q    <= '0;
      out_head_q  <= '0;
      out_tail_q  <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        out_valid_q[o] <= out_d[o].valid;
        out_vc_q[o]    <= out_d[o].vc;
        out_head_q[o]  <= out_d[o].head;
        out_tail_q[o]  <= out_d[o].tail;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (out_d[o].valid) begin
        out_data_q[o] <= out_d[o];
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      out_flit_o[o]       = out_data_q[o];
      out_flit_o[o].valid = out_valid_q[o];
      out_flit_o[o].vc    = out_vc_q[o];
      out_flit_o[o].head  = out_head_q[o];
      out_flit_o[o].tail  = out_tail_q[o];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_output_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select_d[o]))
    else $error("cld_sw_alloc_xbar: two inputs switched to one output");

    assert property (@(posedge clk_i) disable iff (!rst_ni) (output_gnt[o] & ~output_req[o]) == '0)
    else $error("cld_sw_alloc_xbar: output granted to an input that did not request");
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_input_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(input_gnt[p]))
    else $error("cld_sw_alloc_xbar: two VCs of one input granted");

    assert property (@(posedge clk_i) disable iff (!rst_ni) (input_gnt[p] & ~req_i[p]) == '0)
    else $error("cld_sw_alloc_xbar: input VC granted without a request");

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_o[p]))
    else $error("cld_sw_alloc_xbar: two flits leave one input");
  end
`endif

endmodule
