// Switch allocator and crossbar lemmas

module cld_sw_alloc_xbar_lemma
  import cld_pkg::*;
#(
    parameter int unsigned NUM_PORTS = cld_pkg::NumPorts,
    parameter type flit_t = cld_pkg::cld_flit_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Inputs of the switch
    input logic       [NUM_PORTS-1:0][NumVcs-1:0] req_i,
    input logic       [NUM_PORTS-1:0][NumVcs-1:0] req_spec_i,
    input logic       [NUM_PORTS-1:0][NumVcs-1:0] req_sink_i,
    input logic       [NUM_PORTS-1:0][NumVcs-1:0] req_vc_first_i,
    input logic       [NUM_PORTS-1:0][NumVcs-1:0] req_head_i,
    input logic       [NUM_PORTS-1:0][NumVcs-1:0] req_tail_i,
    input cld_port_t  [NUM_PORTS-1:0][NumVcs-1:0] req_port_i,
    input cld_vc_t    [NUM_PORTS-1:0][NumVcs-1:0] req_vc_i,
    input logic       [NUM_PORTS-1:0][NumVcs-1:0] vc_gnt_i,
    input flit_t      [NUM_PORTS-1:0]             read_flit_i,
    input cld_route_t [NUM_PORTS-1:0]             next_route_i,

    // Outputs of the switch
    input logic    [NUM_PORTS-1:0][NumVcs-1:0] pop_i,
    input logic    [NUM_PORTS-1:0]             sent_i,
    input cld_vc_t [NUM_PORTS-1:0]             sent_vc_i,
    input logic    [NUM_PORTS-1:0]             sent_head_i,
    input logic    [NUM_PORTS-1:0]             sent_tail_i,
    input flit_t   [NUM_PORTS-1:0]             out_flit_i,

    // Switch state
    input logic    [NUM_PORTS-1:0][NUM_PORTS-1:0] view_select_i,
    input cld_vc_t [NUM_PORTS-1:0]                view_switch_vc_i,

    // Lemmas, one bit per port
    output logic [NUM_PORTS-1:0] input_twice_o,
    output logic [NUM_PORTS-1:0] output_twice_o,
    output logic [NUM_PORTS-1:0] pop_stray_o,
    output logic [NUM_PORTS-1:0] sent_bad_o,
    output logic [NUM_PORTS-1:0] cross_bad_o,
    output logic [NUM_PORTS-1:0] select_bad_o
);

  // Flits switched in the previous cycle and the output each should give next
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] select;
  cld_vc_t [NUM_PORTS-1:0]              select_vc;
  logic  [NUM_PORTS-1:0][NUM_PORTS-1:0] select_q;
  cld_vc_t [NUM_PORTS-1:0]              select_vc_q;
  flit_t [NUM_PORTS-1:0]                expected;
  flit_t [NUM_PORTS-1:0]                expected_q;

  // Derive the switching of each cycle from the pops alone
  always_comb begin
    select = '0;
    select_vc = '0;
    input_twice_o = '0;
    output_twice_o = '0;
    pop_stray_o = '0;
    sent_bad_o = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      input_twice_o[p] = (pop_i[p] & (pop_i[p] - 1'b1)) != '0;
      for (int v = 0; v < NumVcs; v++) begin
        // A flit leaves only on request, and a speculative or express head only with its VC
        pop_stray_o[p] |= pop_i[p][v] && (!req_i[p][v] ||
            (!req_sink_i[p][v] && (req_spec_i[p][v] || req_vc_first_i[p][v]) && !vc_gnt_i[p][v]));
        if (pop_i[p][v] && !req_sink_i[p][v]) begin
          if (int'(req_port_i[p][v]) < NUM_PORTS) begin
            output_twice_o[req_port_i[p][v]] |= select[req_port_i[p][v]] != '0;
            select[req_port_i[p][v]][p] = 1'b1;
            select_vc[req_port_i[p][v]] = req_vc_i[p][v];
          end else begin
            pop_stray_o[p] = 1'b1;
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
          if (pop_i[p][v] && !req_sink_i[p][v] && req_port_i[p][v] == cld_port_t'(o)) begin
            head = req_head_i[p][v];
            tail = req_tail_i[p][v];
          end
        end
      end
      sent_bad_o[o] = sent_i[o] != (select[o] != '0) ||
          (sent_i[o] && (sent_vc_i[o] != select_vc[o] || sent_head_i[o] != head ||
                         sent_tail_i[o] != tail));
    end
  end

  // Build the flit each output must give from the buffer read of its input
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      expected[o] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (select_q[o][p]) begin
          expected[o] = read_flit_i[p];
          expected[o].valid = 1'b1;
          expected[o].vc = select_vc_q[o];
          if (read_flit_i[p].head) begin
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
      cross_bad_o[o] = out_flit_i[o].valid != expected_q[o].valid ||
          (expected_q[o].valid && out_flit_i[o] != expected_q[o]);
      select_bad_o[o] = view_select_i[o] != select_q[o] ||
          (select_q[o] & (select_q[o] - 1'b1)) != '0 ||
          (used & select_q[o]) != '0;
      used |= select_q[o];
      for (int p = 0; p < NUM_PORTS; p++) begin
        select_bad_o[o] |= select_q[o][p] && view_switch_vc_i[p] != select_vc_q[o];
      end
    end
  end

`ifndef SYNTHESIS
  // Same lemmas for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) input_twice_o == '0)
  else $error("cld_sw_alloc_xbar_lemma: two flits leave one input");

  assert property (@(posedge clk_i) disable iff (!rst_ni) output_twice_o == '0)
  else $error("cld_sw_alloc_xbar_lemma: two flits switched to one output");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_stray_o == '0)
  else $error("cld_sw_alloc_xbar_lemma: flit granted without its request or VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_bad_o == '0)
  else $error("cld_sw_alloc_xbar_lemma: sent report differs from the flit switched");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cross_bad_o == '0)
  else $error("cld_sw_alloc_xbar_lemma: output flit differs from the flit switched to it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) select_bad_o == '0)
  else $error("cld_sw_alloc_xbar_lemma: crossbar selects differ from the flits switched");
`endif

endmodule
