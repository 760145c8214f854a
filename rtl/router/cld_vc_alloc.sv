// Virtual-channel allocator

module cld_vc_alloc
  import cld_pkg::*;
#(
    parameter int unsigned NUM_PORTS = NumPorts,
    parameter type credit_t = cld_credit_t
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Output ports whose receiver is a sink (local or access point)
    input logic [NUM_PORTS-1:0] ejection_i,

    // One request per input VC
    input  logic         [NUM_PORTS-1:0][NumVcs-1:0] req_valid_i,
    input  cld_port_t    [NUM_PORTS-1:0][NumVcs-1:0] req_port_i,
    input  cld_vc_t      [NUM_PORTS-1:0][NumVcs-1:0] req_vc_i,
    input  cld_urgency_t [NUM_PORTS-1:0][NumVcs-1:0] req_urgency_i,
    output logic         [NUM_PORTS-1:0][NumVcs-1:0] gnt_o,

    // Flits leaving each output port, and credits coming back
    input logic    [NUM_PORTS-1:0] sent_i,
    input cld_vc_t [NUM_PORTS-1:0] sent_vc_i,
    input logic    [NUM_PORTS-1:0] sent_head_i,
    input logic    [NUM_PORTS-1:0] sent_tail_i,
    input credit_t [NUM_PORTS-1:0] credit_i,

    // Output VC state
    output logic [NUM_PORTS-1:0][NumVcs-1:0]                  grantable_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0]                  has_credit_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] credit_o,
    output logic                                              idle_o
);

  localparam int unsigned OutVcs = NUM_PORTS * NumVcs;
  localparam logic [CreditWidth-1:0] FullCredit = CreditWidth'(VcDepth);

  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  busy_q;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  busy_d;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0][CreditWidth-1:0] credit_q;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0][CreditWidth-1:0] credit_d;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  tracked;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  report;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  unreported_q;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  unreported_d;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  grantable_q;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  grantable_d;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  has_credit_q;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  has_credit_d;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0][CreditWidth-1:0] credit_count;
  logic         [NUM_PORTS-1:0]                                  sent_q;
  cld_vc_t      [NUM_PORTS-1:0]                                  sent_vc_q;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  charge;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  grantable;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  allocated;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  send;
  logic         [NUM_PORTS-1:0][    NumVcs-1:0]                  back;

  // Requests and grants seen from each input port, one bit per output VC
  logic         [NUM_PORTS-1:0][ NUM_PORTS-1:0][     NumVcs-1:0] escape_own;
  logic         [NUM_PORTS-1:0][ NUM_PORTS-1:0][     NumVcs-1:0] escape_fallback;
  logic         [NUM_PORTS-1:0][ NUM_PORTS-1:0][     NumVcs-1:0] pick_fallback;
  logic         [NUM_PORTS-1:0][ NUM_PORTS-1:0][     NumVcs-1:0] port_req;
  logic         [NUM_PORTS-1:0][ NUM_PORTS-1:0][     NumVcs-1:0] port_gnt;
  cld_urgency_t [NUM_PORTS-1:0][ NUM_PORTS-1:0][     NumVcs-1:0] port_level;
  logic         [NUM_PORTS-1:0][NumClasses-1:0]                  fallback_first_q;

  // Mark grantable output VCs
  // The flags are registered from the state of the next cycle, so the arbiters start from
  // flops.
  assign grantable = grantable_q;

  // Decode requests per input port
  // An escape output VC hears both the escape head of a port and its adaptive head
  // falling back. Adaptive and express output VCs hear only their own kind.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_req_port
    for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_out_port
      for (genvar c = 0; c < NumClasses; c++) begin : gen_class
        localparam int unsigned EscapeVc = c * ClassVcs;
        localparam int unsigned AdaptiveVc = EscapeVc + 1;
        localparam int unsigned ExpressVc = EscapeVc + 2;

        assign escape_own[p][o][EscapeVc] = req_valid_i[p][EscapeVc] &&
            req_port_i[p][EscapeVc] == cld_port_t'(o) &&
            req_vc_i[p][EscapeVc] == cld_vc_t'(EscapeVc);
        assign escape_fallback[p][o][EscapeVc] = req_valid_i[p][AdaptiveVc] &&
            req_port_i[p][AdaptiveVc] == cld_port_t'(o) &&
            req_vc_i[p][AdaptiveVc] == cld_vc_t'(EscapeVc);

        // Pick between the two heads of this port by age, so neither is starved
        assign pick_fallback[p][o][EscapeVc] = escape_fallback[p][o][EscapeVc] &&
            (!escape_own[p][o][EscapeVc] || fallback_first_q[p][c]);

        assign port_req[p][o][EscapeVc] = grantable[o][EscapeVc] &&
            (escape_own[p][o][EscapeVc] || escape_fallback[p][o][EscapeVc]);
        assign port_req[p][o][AdaptiveVc] = grantable[o][AdaptiveVc] &&
            req_valid_i[p][AdaptiveVc] && req_port_i[p][AdaptiveVc] == cld_port_t'(o) &&
            req_vc_i[p][AdaptiveVc] == cld_vc_t'(AdaptiveVc);
        assign port_req[p][o][ExpressVc] = grantable[o][ExpressVc] &&
            req_valid_i[p][ExpressVc] && req_port_i[p][ExpressVc] == cld_port_t'(o) &&
            req_vc_i[p][ExpressVc] == cld_vc_t'(ExpressVc);

        // Rank express requesters by lateness, best-effort ones all on one level
        assign port_level[p][o][EscapeVc] = '0;
        assign port_level[p][o][AdaptiveVc] = '0;
        assign port_level[p][o][ExpressVc] = req_urgency_i[p][ExpressVc];

        assign escape_own[p][o][AdaptiveVc] = 1'b0;
        assign escape_own[p][o][ExpressVc] = 1'b0;
        assign escape_fallback[p][o][AdaptiveVc] = 1'b0;
        assign escape_fallback[p][o][ExpressVc] = 1'b0;
        assign pick_fallback[p][o][AdaptiveVc] = 1'b0;
        assign pick_fallback[p][o][ExpressVc] = 1'b0;
      end
    end
  end

  // Serve the other head of a port first after a contested grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fallback_first_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NumClasses; c++) begin
          for (int o = 0; o < NUM_PORTS; o++) begin
            if (port_gnt[p][o][c*ClassVcs] && escape_own[p][o][c*ClassVcs] &&
                escape_fallback[p][o][c*ClassVcs]) begin
              fallback_first_q[p][c] <= !pick_fallback[p][o][c*ClassVcs];
            end
          end
        end
      end
    end
  end

  // Arbitrate every output VC by lateness, then by age over the input ports
  // Requesters of one output VC are all of one kind. Express priority over best-effort
  // is applied in switch allocation.
  cld_arb_bank #(
      .N(NUM_PORTS),
      .SLICES(OutVcs),
      .LEVELS(3)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(port_req),
      .level_i(port_level),
      .gnt_o(port_gnt),
      .update_i('1)
  );

  // Mark allocated output VCs
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        allocated[o][w] = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          allocated[o][w] = allocated[o][w] || port_gnt[p][o][w];
        end
      end
    end
  end

  // Return grants to input VCs
  // Every input VC requests one output VC at a time, so an OR over the ports is exact.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_gnt
    for (genvar c = 0; c < NumClasses; c++) begin : gen_class
      localparam int unsigned EscapeVc = c * ClassVcs;

      logic [NUM_PORTS-1:0] escape_hit;
      logic [NUM_PORTS-1:0] adaptive_hit;
      logic [NUM_PORTS-1:0] express_hit;

      for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_out
        assign escape_hit[o] = port_gnt[p][o][EscapeVc] && !pick_fallback[p][o][EscapeVc];
        assign adaptive_hit[o] = (port_gnt[p][o][EscapeVc] && pick_fallback[p][o][EscapeVc]) ||
            port_gnt[p][o][EscapeVc+1];
        assign express_hit[o] = port_gnt[p][o][EscapeVc+2];
      end

      assign gnt_o[p][EscapeVc]   = |escape_hit;
      assign gnt_o[p][EscapeVc+1] = |adaptive_hit;
      assign gnt_o[p][EscapeVc+2] = |express_hit;
    end
  end

  // Track holders and credits
  // The holder is updated at the grant. The credit count is charged in the next cycle from a
  // register, which keeps the counter off the end of the switch grant path, and the count
  // that allocation sees has the pending charge taken off.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        send[o][w] = sent_i[o] && sent_vc_i[o] == cld_vc_t'(w);
        charge[o][w] = sent_q[o] && sent_vc_q[o] == cld_vc_t'(w);
        back[o][w] = credit_i[o].valid && credit_i[o].vc == cld_vc_t'(w);
        credit_count[o][w] = credit_q[o][w] - CreditWidth'(charge[o][w]);

        credit_d[o][w] = credit_q[o][w];
        if (charge[o][w] && !back[o][w]) begin
          credit_d[o][w] = credit_q[o][w] - 1'b1;
        end else if (back[o][w] && !charge[o][w]) begin
          credit_d[o][w] = credit_q[o][w] + 1'b1;
        end

        busy_d[o][w] = busy_q[o][w];
        if (send[o][w] && sent_tail_i[o]) begin
          busy_d[o][w] = 1'b0;
        end else if (allocated[o][w]) begin
          busy_d[o][w] = 1'b1;
        end
      end
    end
  end

  // Count unreported heads on adaptive VCs to routers
  // At most one head per VC is unreported, so the count is one bit. A report in the cycle
  // of a new head's switch grant belongs to the head before it.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        tracked[o][w] = (w == int'(VcReqAdaptive) || w == int'(VcRspAdaptive)) && !ejection_i[o];
        report[o][w] = tracked[o][w] && credit_i[o].report[w/ClassVcs];

        unreported_d[o][w] = unreported_q[o][w];
        if (send[o][w] && sent_head_i[o] && tracked[o][w]) begin
          unreported_d[o][w] = 1'b1;
        end else if (report[o][w]) begin
          unreported_d[o][w] = 1'b0;
        end
      end
    end
  end

  // Derive the flags of the next cycle
  // Next cycle's count is the updated count less this cycle's send, which is charged then.
  // An adaptive VC to a router is grantable again with all credits back or with every head
  // on it allocated onward downstream. It also needs a credit, so an allocated head always
  // moves into the next buffer, which the deadlock argument for this reuse rests on.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        logic full;
        full = credit_d[o][w] == FullCredit && !send[o][w];
        has_credit_d[o][w] = credit_d[o][w] > CreditWidth'(1) ||
            (credit_d[o][w] == CreditWidth'(1) && !send[o][w]);
        grantable_d[o][w] = !busy_d[o][w] &&
            (!tracked[o][w] || (has_credit_d[o][w] && (full || !unreported_d[o][w])));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      credit_q     <= {(NUM_PORTS * NumVcs) {FullCredit}};
      sent_q       <= '0;
      sent_vc_q    <= '0;
      unreported_q <= '0;
      grantable_q  <= '1;
      has_credit_q <= '1;
    end else begin
      sent_q       <= sent_i;
      sent_vc_q    <= sent_vc_i;
      busy_q       <= busy_d;
      credit_q     <= credit_d;
      unreported_q <= unreported_d;
      grantable_q  <= grantable_d;
      has_credit_q <= has_credit_d;
    end
  end

  // Summaries
  always_comb begin
    idle_o = 1'b1;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        if (busy_q[o][w] || credit_q[o][w] != FullCredit || charge[o][w]) begin
          idle_o = 1'b0;
        end
      end
    end
  end

  assign grantable_o  = grantable;
  assign has_credit_o = has_credit_q;
  assign credit_o     = credit_count;

`ifndef SYNTHESIS
  // Track packets open on each output VC
  logic [NUM_PORTS-1:0][NumVcs-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int w = 0; w < NumVcs; w++) begin
          if (send[o][w] && sent_tail_i[o]) begin
            open_q[o][w] <= 1'b0;
          end else if (send[o][w] && sent_head_i[o]) begin
            open_q[o][w] <= 1'b1;
          end
        end
      end
    end
  end

  // Collect violations per output VC
  // Each check is gathered into one vector and asserted once, which keeps the router
  // cheap to elaborate.
  logic [NUM_PORTS-1:0][NumVcs-1:0] credit_high;
  logic [NUM_PORTS-1:0][NumVcs-1:0] sent_dry;
  logic [NUM_PORTS-1:0][NumVcs-1:0] credit_spare;
  logic [NUM_PORTS-1:0][NumVcs-1:0] head_early;
  logic [NUM_PORTS-1:0][NumVcs-1:0] body_stray;
  logic [NUM_PORTS-1:0][NumVcs-1:0] grant_blocked;
  logic [NUM_PORTS-1:0][NumVcs-1:0] grant_twice;
  logic [NUM_PORTS-1:0][NumVcs-1:0] grantable_wrong;
  logic [NUM_PORTS-1:0][NumVcs-1:0] has_credit_wrong;
  logic [NUM_PORTS-1:0][NumVcs-1:0] report_stray;
  logic [NUM_PORTS-1:0][NumVcs-1:0] reuse_early;
  logic [NUM_PORTS-1:0][NumVcs-1:0] reuse_dry;
  logic [NUM_PORTS-1:0][NumVcs-1:0][1:0] heads_out_q;

  // Count heads sent and not yet reported, up to three, without the one-bit limit of the design
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heads_out_q <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int w = 0; w < NumVcs; w++) begin
          if (send[o][w] && sent_head_i[o] && tracked[o][w] && !report[o][w]) begin
            if (heads_out_q[o][w] != '1) begin
              heads_out_q[o][w] <= heads_out_q[o][w] + 1'b1;
            end
          end else if (report[o][w] && !(send[o][w] && sent_head_i[o]) && heads_out_q[o][w] != '0) begin
            heads_out_q[o][w] <= heads_out_q[o][w] - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        credit_high[o][w]   = credit_q[o][w] > FullCredit;
        sent_dry[o][w]      = send[o][w] && credit_count[o][w] == '0;
        credit_spare[o][w]  = back[o][w] && !charge[o][w] && credit_q[o][w] == FullCredit;
        head_early[o][w]    = send[o][w] && sent_head_i[o] && open_q[o][w];
        body_stray[o][w]    = send[o][w] && !sent_head_i[o] && !open_q[o][w];
        grant_blocked[o][w] = allocated[o][w] && !grantable[o][w];
        grant_twice[o][w]   = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int q = p + 1; q < NUM_PORTS; q++) begin
            if (port_gnt[p][o][w] && port_gnt[q][o][w]) begin
              grant_twice[o][w] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Check the reuse state
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        grantable_wrong[o][w] = grantable_q[o][w] != (!busy_q[o][w] && (!tracked[o][w] ||
            (credit_count[o][w] != '0 &&
             (credit_count[o][w] == FullCredit || !unreported_q[o][w]))));
        has_credit_wrong[o][w] = has_credit_q[o][w] != (credit_count[o][w] != '0);
        report_stray[o][w] = report[o][w] && heads_out_q[o][w] == '0;
        reuse_early[o][w] = allocated[o][w] && tracked[o][w] &&
            credit_count[o][w] != FullCredit && heads_out_q[o][w] != '0;
        reuse_dry[o][w] = allocated[o][w] && tracked[o][w] && credit_count[o][w] == '0;
      end
    end
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_high == '0)
  else $error("cld_vc_alloc: credit count above buffer depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_dry == '0)
  else $error("cld_vc_alloc: flit sent without a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_spare == '0)
  else $error("cld_vc_alloc: credit returned for an empty VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_early == '0)
  else $error("cld_vc_alloc: second packet started on an output VC before the tail");

  assert property (@(posedge clk_i) disable iff (!rst_ni) body_stray == '0)
  else $error("cld_vc_alloc: body flit on an output VC with no packet open");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_blocked == '0)
  else $error("cld_vc_alloc: output VC granted while not grantable");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_twice == '0)
  else $error("cld_vc_alloc: output VC granted twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_valid_i) == '0)
  else $error("cld_vc_alloc: grant to an input VC that did not request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grantable_wrong == '0)
  else $error("cld_vc_alloc: grantable flag differs from the output VC state");

  assert property (@(posedge clk_i) disable iff (!rst_ni) has_credit_wrong == '0)
  else $error("cld_vc_alloc: credit flag differs from the credit count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_stray == '0)
  else $error("cld_vc_alloc: allocation report with no head outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_early == '0)
  else $error("cld_vc_alloc: adaptive VC granted into a non-empty buffer with a head unreported");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_dry == '0)
  else $error("cld_vc_alloc: adaptive VC to a router granted without a credit");
`endif

endmodule
