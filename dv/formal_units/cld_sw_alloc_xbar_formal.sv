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
    input logic       [NUM_PORTS-1:0]                    read_valid_i,
    input cld_vc_t    [NUM_PORTS-1:0]                    read_vc_i,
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
      read_flit[p].valid   = read_valid_i[p];
      read_flit[p].vc      = read_vc_i[p];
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

  // Check the switch against the pops of each cycle
  cld_sw_alloc_xbar_lemma #(
      .NUM_PORTS(NUM_PORTS),
      .flit_t(narrow_flit_t)
  ) u_lemma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .req_spec_i(req_spec_i),
      .req_sink_i(req_sink_i),
      .req_vc_first_i(req_vc_first_i),
      .req_head_i(req_head_i),
      .req_tail_i(req_tail_i),
      .req_port_i(req_port_i),
      .req_vc_i(req_vc_i),
      .vc_gnt_i(vc_gnt_i),
      .read_flit_i(read_flit),
      .next_route_i(next_route_i),
      .pop_i(pop),
      .sent_i(sent),
      .sent_vc_i(sent_vc),
      .sent_head_i(sent_head),
      .sent_tail_i(sent_tail),
      .out_flit_i(out_flit),
      .view_select_i(view_select),
      .view_switch_vc_i(view_switch_vc),
      .input_twice_o(input_twice),
      .output_twice_o(output_twice),
      .pop_stray_o(pop_stray),
      .sent_bad_o(sent_bad),
      .cross_bad_o(cross_bad),
      .select_bad_o(select_bad)
  );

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

endmodule
