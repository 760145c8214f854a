// Switch allocator and crossbar proof harness

module cld_sw_alloc_xbar_formal
  import cld_pkg::*;
#(
    parameter int unsigned NUM_PORTS = cld_pkg::NumPorts,
    parameter int unsigned PAYLOAD_WIDTH = 4
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Free requests of stage 1
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]       req_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]       req_spec_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]       req_sink_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]       req_vc_first_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]       req_head_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]       req_tail_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0][ 2:0] req_level_i,
    input cld_port_t [NUM_PORTS-1:0][NumVcs-1:0]       req_port_i,
    input cld_vc_t   [NUM_PORTS-1:0][NumVcs-1:0]       req_vc_i,
    input logic      [NUM_PORTS-1:0][NumVcs-1:0]       vc_gnt_i,

    // Free flits read in stage 2 and their next-hop routes
    input logic       [NUM_PORTS-1:0]                    read_head_i,
    input logic       [NUM_PORTS-1:0]                    read_tail_i,
    input cld_route_t [NUM_PORTS-1:0]                    read_route_i,
    input logic       [NUM_PORTS-1:0][PAYLOAD_WIDTH-1:0] read_payload_i,
    input cld_route_t [NUM_PORTS-1:0]                    next_route_i
);

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [PAYLOAD_WIDTH-1:0] payload;
  } narrow_flit_t;

  logic         [NUM_PORTS-1:0][NumVcs-1:0]    win;
  logic         [NUM_PORTS-1:0][NumVcs-1:0]    pop;
  narrow_flit_t [NUM_PORTS-1:0]                read_flit;
  logic         [NUM_PORTS-1:0]                sent;
  cld_vc_t      [NUM_PORTS-1:0]                sent_vc;
  logic         [NUM_PORTS-1:0]                sent_head;
  logic         [NUM_PORTS-1:0]                sent_tail;
  narrow_flit_t [NUM_PORTS-1:0]                out_flit;

  // Flits switched in the previous cycle and the output each should give next
  logic         [NUM_PORTS-1:0][NUM_PORTS-1:0] select;
  cld_vc_t      [NUM_PORTS-1:0]                select_vc;
  logic         [NUM_PORTS-1:0][NUM_PORTS-1:0] select_q;
  cld_vc_t      [NUM_PORTS-1:0]                select_vc_q;
  narrow_flit_t [NUM_PORTS-1:0]                expected;
  narrow_flit_t [NUM_PORTS-1:0]                expected_q;

  // Switch state read by the invariants
  logic         [NUM_PORTS-1:0][NUM_PORTS-1:0] view_select;
  cld_vc_t      [NUM_PORTS-1:0]                view_switch_vc;

  // Checks
  logic         [NUM_PORTS-1:0]                input_twice;
  logic         [NUM_PORTS-1:0]                output_twice;
  logic         [NUM_PORTS-1:0]                pop_stray;
  logic         [NUM_PORTS-1:0]                sent_bad;
  logic         [NUM_PORTS-1:0]                cross_bad;
  logic         [NUM_PORTS-1:0]                select_bad;

  assign view_select    = u_switch.select_q;
  assign view_switch_vc = u_switch.switch_vc_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_flit[p]         = '0;
      read_flit[p].head    = read_head_i[p];
      read_flit[p].tail    = read_tail_i[p];
      read_flit[p].route   = read_route_i[p];
      read_flit[p].payload = read_payload_i[p];
    end
  end

  cld_sw_alloc_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .flit_t(narrow_flit_t)
  ) u_switch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .req_spec_i(req_spec_i),
      .req_sink_i(req_sink_i),
      .req_vc_first_i(req_vc_first_i),
      .req_head_i(req_head_i),
      .req_tail_i(req_tail_i),
      .req_level_i(req_level_i),
      .req_port_i(req_port_i),
      .req_vc_i(req_vc_i),
      .vc_gnt_i(vc_gnt_i),
      .win_o(win),
      .pop_o(pop),
      .read_flit_i(read_flit),
      .next_route_i(next_route_i),
      .sent_o(sent),
      .sent_vc_o(sent_vc),
      .sent_head_o(sent_head),
      .sent_tail_o(sent_tail),
      .out_flit_o(out_flit)
  );

  // Derive the switching of each cycle from the pops alone
  always_comb begin
    select = '0;
    select_vc = '0;
    input_twice = '0;
    output_twice = '0;
    pop_stray = '0;
    sent_bad = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      input_twice[p] = (pop[p] & (pop[p] - 1'b1)) != '0;
      for (int v = 0; v < NumVcs; v++) begin
        // A flit leaves only on request, and a speculative or express head only with its VC
        pop_stray[p] |= pop[p][v] && (!req_i[p][v] ||
            (!req_sink_i[p][v] && (req_spec_i[p][v] || req_vc_first_i[p][v]) && !vc_gnt_i[p][v]));
        if (pop[p][v] && !req_sink_i[p][v]) begin
          if (int'(req_port_i[p][v]) < NUM_PORTS) begin
            output_twice[req_port_i[p][v]] |= select[req_port_i[p][v]] != '0;
            select[req_port_i[p][v]][p] = 1'b1;
            select_vc[req_port_i[p][v]] = req_vc_i[p][v];
          end else begin
            pop_stray[p] = 1'b1;
          end
        end
      end
    end

    // The sent report names the VC and marks of the flit switched to each output
    for (int o = 0; o < NUM_PORTS; o++) begin
      logic head;
      logic tail;
      head = 1'b0;
      tail = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (pop[p][v] && !req_sink_i[p][v] && req_port_i[p][v] == cld_port_t'(o)) begin
            head = req_head_i[p][v];
            tail = req_tail_i[p][v];
          end
        end
      end
      sent_bad[o] = sent[o] != (select[o] != '0) ||
          (sent[o] && (sent_vc[o] != select_vc[o] || sent_head[o] != head || sent_tail[o] != tail));
    end
  end

  // Build the flit each output must give from the buffer read of its input
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      expected[o] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (select_q[o][p]) begin
          expected[o] = read_flit[p];
          expected[o].valid = 1'b1;
          expected[o].vc = select_vc_q[o];
          if (read_flit[p].head) begin
            expected[o].route = next_route_i[p];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q    <= '0;
      select_vc_q <= '0;
      expected_q  <= '0;
    end else begin
      select_q    <= select;
      select_vc_q <= select_vc;
      expected_q  <= expected;
    end
  end

  // Compare each output with the flit switched to it, and the registers with the pops
  always_comb begin
    logic [NUM_PORTS-1:0] used;
    used = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      cross_bad[o] = out_flit[o].valid != expected_q[o].valid ||
          (expected_q[o].valid && out_flit[o] != expected_q[o]);
      select_bad[o] = view_select[o] != select_q[o] || (select_q[o] & (select_q[o] - 1'b1)) != '0 ||
          (used & select_q[o]) != '0;
      used |= select_q[o];
      for (int p = 0; p < NUM_PORTS; p++) begin
        select_bad[o] |= select_q[o][p] && view_switch_vc[p] != select_vc_q[o];
      end
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (input_twice == '0);
      assert (output_twice == '0);
      assert (pop_stray == '0);
      assert (sent_bad == '0);
      assert (cross_bad == '0);
      assert (select_bad == '0);
    end
  end
`endif

`ifndef SYNTHESIS
  // Same properties for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) input_twice == '0)
  else $error("cld_sw_alloc_xbar_formal: two flits leave one input");

  assert property (@(posedge clk_i) disable iff (!rst_ni) output_twice == '0)
  else $error("cld_sw_alloc_xbar_formal: two flits switched to one output");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_stray == '0)
  else $error("cld_sw_alloc_xbar_formal: flit granted without its request or VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_bad == '0)
  else $error("cld_sw_alloc_xbar_formal: sent report differs from the flit switched");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cross_bad == '0)
  else $error("cld_sw_alloc_xbar_formal: output flit differs from the flit switched to it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) select_bad == '0)
  else $error("cld_sw_alloc_xbar_formal: crossbar selects differ from the flits switched");
`endif

endmodule
