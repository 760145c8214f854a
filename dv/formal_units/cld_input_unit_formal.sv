// Input unit proof harness

module cld_input_unit_formal
  import cld_pkg::*;
#(
    parameter int unsigned PAYLOAD_WIDTH = cld_pkg::EndpointWidth
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Free choices of the upstream sender
    input logic                     send_i,
    input cld_vc_t                  send_vc_i,
    input logic                     send_head_i,
    input logic                     send_tail_i,
    input cld_route_t               send_route_i,
    input logic [PAYLOAD_WIDTH-1:0] send_payload_i,
    input logic                     mark_i,

    // Straps, held constant
    input logic                report_enable_i,
    input logic [NumPorts-1:0] region_port_i,

    // Free choices of stage 1
    input logic                    pop_i,
    input cld_vc_t                 pop_vc_i,
    input logic       [NumVcs-1:0] alloc_i,
    input cld_port_t  [NumVcs-1:0] alloc_port_i,
    input cld_vc_t    [NumVcs-1:0] alloc_vc_i,
    input logic       [NumVcs-1:0] wait_i
);

  localparam int unsigned LevelWidth = $clog2(VcDepth + 1);

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [PAYLOAD_WIDTH-1:0] payload;
  } narrow_flit_t;

  narrow_flit_t                                  flit;
  cld_credit_t                                   credit;
  logic         [NumVcs-1:0]                     front_valid;
  cld_front_t   [NumVcs-1:0]                     front;
  logic         [NumVcs-1:0]                     active;
  logic         [NumVcs-1:0]                     sink;
  cld_port_t    [NumVcs-1:0]                     out_port;
  cld_vc_t      [NumVcs-1:0]                     out_vc;
  logic         [NumVcs-1:0][PatienceWidth-1:0]  wait_count;
  logic         [NumVcs-1:0]                     pop;
  logic         [NumVcs-1:0]                     alloc;
  narrow_flit_t                                  read_flit;
  logic                                          bad_vc;
  cld_endpoint_t                                 bad_vc_dst;
  logic                                          idle;

  // Upstream credits and open packets, and flits not yet popped
  logic         [NumVcs-1:0][   LevelWidth-1:0]  up_level_q;
  logic         [NumVcs-1:0]                     up_open_q;
  logic         [NumVcs-1:0][              2:0]  up_flits_q;
  logic         [NumVcs-1:0][   LevelWidth-1:0]  held_q;

  // Checks
  logic                                          env_bad;
  logic                                          track_bad;
  logic         [NumVcs-1:0]                     front_bad;
  logic         [NumVcs-1:0]                     empty_bad;
  logic         [NumVcs-1:0]                     level_bad;
  logic                                          credit_bad;
  logic                                          drop_bad;
  logic                                          idle_bad;
  logic         [NumVcs-1:0]                     count_bad;
  logic         [NumVcs-1:0]                     slot_bad;
  logic                                          place_bad;
  logic         [NumClasses-1:0]                 report_bad;

  // Send legal flits within the upstream credits
  // A flit on VC 6 or 7 is let through, because the unit must drop it without a credit. A
  // packet ends at its fifth flit, the longest that adaptive VC reuse allows. The marks of a
  // flit that is not valid are free.
  always_comb begin
    logic known;
    known = send_vc_i < cld_vc_t'(NumVcs);
    flit.valid = send_i && (!known || up_level_q[send_vc_i] < LevelWidth'(VcDepth));
    flit.vc = send_vc_i;
    flit.head = flit.valid ? !known || !up_open_q[send_vc_i] : send_head_i;
    flit.tail = send_tail_i ||
        (flit.valid && known && !flit.head && up_flits_q[send_vc_i] == 3'(MaxPacketFlits - 1));
    flit.route = send_route_i;
    flit.payload = send_payload_i;
  end

  // Pop and allocate as the router does
  // A VC is popped only with a flit at its front, and only while it holds an output VC, is
  // sinking, or has a head that is allocated or sunk in this cycle.
  always_comb begin
    alloc = '0;
    pop   = '0;
    for (int v = 0; v < NumVcs; v++) begin
      logic waiting;
      waiting = front_valid[v] && !active[v] && !sink[v] && front[v].head;
      alloc[v] = alloc_i[v] && waiting && !front[v].route.unroutable;
      pop[v] = pop_i && pop_vc_i == cld_vc_t'(v) && front_valid[v] &&
          (active[v] || sink[v] || alloc[v] || (waiting && front[v].route.unroutable));
    end
  end

  cld_input_unit #(
      .flit_t  (narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flit_i(flit),
      .credit_o(credit),
      .report_enable_i(report_enable_i),
      .region_port_i({1'b0, region_port_i[NumDirs-1:0]}),
      .front_valid_o(front_valid),
      .front_o(front),
      .active_o(active),
      .sink_o(sink),
      .out_port_o(out_port),
      .out_vc_o(out_vc),
      .wait_count_o(wait_count),
      .pop_i(pop),
      .alloc_i(alloc),
      .alloc_port_i(alloc_port_i),
      .alloc_vc_i(alloc_vc_i),
      .wait_i(wait_i),
      .read_flit_o(read_flit),
      .bad_vc_o(bad_vc),
      .bad_vc_dst_o(bad_vc_dst),
      .idle_o(idle)
  );

  // Check the unit against the flits sent and popped
  cld_input_unit_lemma #(
      .flit_t  (narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_lemma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flit_i(flit),
      .credit_i(credit),
      .report_enable_i(report_enable_i),
      .region_port_i({1'b0, region_port_i[NumDirs-1:0]}),
      .front_valid_i(front_valid),
      .front_i(front),
      .active_i(active),
      .sink_i(sink),
      .pop_i(pop),
      .alloc_i(alloc),
      .read_flit_i(read_flit),
      .bad_vc_i(bad_vc),
      .idle_i(idle),
      .view_in_i(u_unit.in_q),
      .view_in_here_i(u_unit.in_here_q),
      .view_in_valid_i(u_unit.in_valid_q),
      .view_in_vc_i(u_unit.in_vc_q),
      .view_level_i(u_unit.level_q),
      .view_read_slot_i(u_unit.read_slot_q),
      .view_write_slot_i(u_unit.write_slot_q),
      .view_storage_i(u_unit.storage_q),
      .view_buffered_i(u_unit.buffered_q),
      .view_front_i(u_unit.front_q),
      .view_pending_i(u_unit.pending),
      .view_state_i(u_unit.state_q),
      .view_out_port_i(u_unit.out_port_q),
      .mark_i(mark_i),
      .up_level_o(up_level_q),
      .up_open_o(up_open_q),
      .up_flits_o(up_flits_q),
      .held_o(held_q),
      .env_bad_o(env_bad),
      .track_bad_o(track_bad),
      .front_bad_o(front_bad),
      .empty_bad_o(empty_bad),
      .level_bad_o(level_bad),
      .credit_bad_o(credit_bad),
      .drop_bad_o(drop_bad),
      .idle_bad_o(idle_bad),
      .count_bad_o(count_bad),
      .slot_bad_o(slot_bad),
      .place_bad_o(place_bad),
      .report_bad_o(report_bad)
  );

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  logic                report_enable_q;
  logic [NumPorts-1:0] region_port_q;

  always_ff @(posedge clk_i) begin
    started_q       <= 1'b1;
    report_enable_q <= report_enable_i;
    region_port_q   <= region_port_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (report_enable_i == report_enable_q);
      assume (region_port_i == region_port_q);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (!track_bad);
      assert (front_bad == '0);
      assert (empty_bad == '0);
      assert (level_bad == '0);
      assert (!credit_bad);
      assert (!drop_bad);
      assert (!idle_bad);
      assert (count_bad == '0);
      assert (slot_bad == '0);
      assert (!place_bad);
      assert (report_bad == '0);
      assert (!env_bad);
    end
  end
`endif

endmodule
