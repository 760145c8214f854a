// VC allocator proof harness

module cld_vc_alloc_formal
  import cld_pkg::*;
#(
    parameter int unsigned NUM_PORTS = cld_pkg::NumPorts
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Output ports whose receiver is a sink, held constant
    input logic [NUM_PORTS-1:0] ejection_i,

    // Free requests of the waiting heads
    input logic         [NUM_PORTS-1:0][NumVcs-1:0] req_valid_i,
    input cld_port_t    [NUM_PORTS-1:0][NumVcs-1:0] req_port_i,
    input cld_vc_t      [NUM_PORTS-1:0][NumVcs-1:0] req_vc_i,
    input cld_urgency_t [NUM_PORTS-1:0][NumVcs-1:0] req_urgency_i,

    // Free choices of the switch and of the downstream receivers
    input logic    [NUM_PORTS-1:0] send_i,
    input cld_vc_t [NUM_PORTS-1:0] send_vc_i,
    input logic    [NUM_PORTS-1:0] send_tail_i,
    input logic    [NUM_PORTS-1:0]                 return_i,
    input cld_vc_t [NUM_PORTS-1:0]                 return_vc_i,
    input logic    [NUM_PORTS-1:0][NumClasses-1:0] report_i
);

  localparam int unsigned LevelWidth = CreditWidth;

  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  gnt;
  logic        [NUM_PORTS-1:0]                              sent;
  logic        [NUM_PORTS-1:0]                              sent_head;
  cld_credit_t [NUM_PORTS-1:0]                              credit;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  grantable;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  has_credit;
  logic        [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] credit_count;
  logic                                                     idle;

  // Output VCs granted in this cycle, held, open, and flits downstream
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  granted;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  held_q;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  open_q;
  logic        [NUM_PORTS-1:0][NumVcs-1:0][ LevelWidth-1:0] down_level_q;
  logic        [NUM_PORTS-1:0][NumVcs-1:0][            1:0] unreported_q;
  logic        [NUM_PORTS-1:0][NumClasses-1:0]              credit_report;

  // Allocator state read by the invariants
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  view_busy;
  logic        [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] view_credit;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  view_allocated;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  view_charge;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  view_unreported;

  // Checks
  logic        [NUM_PORTS-1:0]                              env_bad;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  grant_twice;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  grant_held;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  hold_bad;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  credit_bad;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  kind_bad;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  reuse_early;
  logic        [NUM_PORTS-1:0][NumVcs-1:0]                  report_bad;
  logic                                                     idle_bad;

  assign view_busy      = u_alloc.busy_q;
  assign view_credit    = u_alloc.credit_q;
  assign view_allocated = u_alloc.allocated;
  assign view_charge    = u_alloc.charge;
  assign view_unreported = u_alloc.unreported_q;

  // Send only on a held or newly granted output VC that has a credit, head first
  cld_vc_t     [NUM_PORTS-1:0] sent_vc;
  logic        [NUM_PORTS-1:0] sent_tail;

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      cld_vc_t w;
      w = send_vc_i[o];
      sent_vc[o] = w;
      sent_tail[o] = send_tail_i[o];
      sent[o] = send_i[o] && w < cld_vc_t'(NumVcs) && credit_count[o][w] != '0 &&
          (held_q[o][w] || granted[o][w]);
      sent_head[o] = w < cld_vc_t'(NumVcs) && !open_q[o][w];
    end
  end

  // Return credits only for flits downstream
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      credit[o] = '0;
      credit[o].vc = return_vc_i[o];
      credit[o].valid = return_i[o] && return_vc_i[o] < cld_vc_t'(NumVcs) &&
          down_level_q[o][return_vc_i[o]] != '0;
      credit[o].report = credit_report[o];
    end
  end

  // Report allocations as a downstream router would
  // A router reports a head only while one sent on the VC is unreported, and at the latest
  // with the credit of its packet's tail, which empties the VC once the tail has been sent.
  // Reports from an ejection port are free, because the allocator must ignore them.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned w;
        logic        last;
        w = c * ClassVcs + 1;
        last = !open_q[o][w] && down_level_q[o][w] == LevelWidth'(1) && return_i[o] &&
            return_vc_i[o] == cld_vc_t'(w);
        if (ejection_i[o]) begin
          credit_report[o][c] = report_i[o][c];
        end else begin
          credit_report[o][c] = unreported_q[o][w] != '0 && (report_i[o][c] || last);
        end
      end
    end
  end

  cld_vc_alloc #(
      .NUM_PORTS(NUM_PORTS),
      .credit_t (cld_credit_t)
  ) u_alloc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ejection_i(ejection_i),
      .req_valid_i(req_valid_i),
      .req_port_i(req_port_i),
      .req_vc_i(req_vc_i),
      .req_urgency_i(req_urgency_i),
      .gnt_o(gnt),
      .sent_i(sent),
      .sent_vc_i(sent_vc),
      .sent_head_i(sent_head),
      .sent_tail_i(sent_tail),
      .credit_i(credit),
      .grantable_o(grantable),
      .has_credit_o(has_credit),
      .credit_o(credit_count),
      .idle_o(idle)
  );

  // Check the allocator against the flits sent and the credits back
  cld_vc_alloc_lemma #(
      .NUM_PORTS(NUM_PORTS),
      .credit_t (cld_credit_t)
  ) u_lemma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ejection_i(ejection_i),
      .req_valid_i(req_valid_i),
      .req_port_i(req_port_i),
      .req_vc_i(req_vc_i),
      .gnt_i(gnt),
      .sent_i(sent),
      .sent_vc_i(sent_vc),
      .sent_head_i(sent_head),
      .sent_tail_i(sent_tail),
      .credit_i(credit),
      .grantable_i(grantable),
      .has_credit_i(has_credit),
      .credit_count_i(credit_count),
      .idle_i(idle),
      .view_busy_i(view_busy),
      .view_credit_i(view_credit),
      .view_allocated_i(view_allocated),
      .view_charge_i(view_charge),
      .view_unreported_i(view_unreported),
      .granted_o(granted),
      .held_o(held_q),
      .open_o(open_q),
      .down_level_o(down_level_q),
      .unreported_o(unreported_q),
      .env_bad_o(env_bad),
      .grant_twice_o(grant_twice),
      .grant_held_o(grant_held),
      .hold_bad_o(hold_bad),
      .credit_bad_o(credit_bad),
      .kind_bad_o(kind_bad),
      .reuse_early_o(reuse_early),
      .report_bad_o(report_bad),
      .idle_bad_o(idle_bad)
  );

`ifdef FORMAL
  // Hold reset in the first cycle only, and the straps for good
  logic                 started_q = 1'b0;
  logic [NUM_PORTS-1:0] ejection_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    ejection_q <= ejection_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (ejection_i == ejection_q);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (grant_twice == '0);
      assert (grant_held == '0);
      assert (hold_bad == '0);
      assert (credit_bad == '0);
      assert (kind_bad == '0);
      assert (!idle_bad);
      assert (reuse_early == '0);
      assert (report_bad == '0);
      assert (env_bad == '0);
    end
  end
`endif

endmodule
