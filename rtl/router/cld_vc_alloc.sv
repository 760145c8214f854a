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
    input  logic      [NUM_PORTS-1:0][NumVcs-1:0] req_valid_i,
    input  cld_port_t [NUM_PORTS-1:0][NumVcs-1:0] req_port_i,
    input  cld_vc_t   [NUM_PORTS-1:0][NumVcs-1:0] req_vc_i,
    output logic      [NUM_PORTS-1:0][NumVcs-1:0] gnt_o,

    // Flits leaving each output port, and credits coming back
    input logic    [NUM_PORTS-1:0] sent_i,
    input cld_vc_t [NUM_PORTS-1:0] sent_vc_i,
    input logic    [NUM_PORTS-1:0] sent_head_i,
    input logic    [NUM_PORTS-1:0] sent_tail_i,
    input credit_t [NUM_PORTS-1:0] credit_i,

    // Output VC state
    output logic [NUM_PORTS-1:0][NumVcs-1:0]                  grantable_o,
    output logic [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] credit_o,
    output logic                                              idle_o
);

  localparam int unsigned Requesters = 2 * NUM_PORTS;
  localparam logic [CreditWidth-1:0] FullCredit = CreditWidth'(VcDepth);

  logic [NUM_PORTS-1:0][NumVcs-1:0]                  busy_q;
  logic [NUM_PORTS-1:0][NumVcs-1:0][CreditWidth-1:0] credit_q;
  logic [NUM_PORTS-1:0][NumVcs-1:0]                  grantable;
  logic [NUM_PORTS-1:0][NumVcs-1:0]                  allocated;
  logic [NUM_PORTS-1:0][NumVcs-1:0][ Requesters-1:0] arb_req;
  logic [NUM_PORTS-1:0][NumVcs-1:0][ Requesters-1:0] arb_gnt;
  logic [NUM_PORTS-1:0][NumVcs-1:0]                  send;
  logic [NUM_PORTS-1:0][NumVcs-1:0]                  back;

  // Mark grantable output VCs
  // An adaptive VC on a router link waits until the downstream buffer is empty, so a
  // head never sits behind another packet there, unable to fall back to escape.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        if (w == int'(VcReqAdaptive) || w == int'(VcRspAdaptive)) begin
          grantable[o][w] = !busy_q[o][w] && (ejection_i[o] || credit_q[o][w] == FullCredit);
        end else begin
          grantable[o][w] = !busy_q[o][w];
        end
      end
    end
  end

  // Gather requests per output VC
  // Requester 2p is the same-kind input VC of port p, 2p+1 is its adaptive VC
  // falling back to escape.
  always_comb begin
    arb_req = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (req_valid_i[p][v] && int'(req_port_i[p][v]) < NUM_PORTS) begin
          if (req_vc_i[p][v] == cld_vc_t'(v)) begin
            arb_req[req_port_i[p][v]][v][2*p] = grantable[req_port_i[p][v]][v];
          end else begin
            arb_req[req_port_i[p][v]][req_vc_i[p][v]][2*p+1] =
                grantable[req_port_i[p][v]][req_vc_i[p][v]];
          end
        end
      end
    end
  end

  // Arbitrate each output VC
  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_out_port
    for (genvar w = 0; w < NumVcs; w++) begin : gen_out_vc
      logic [Requesters-1:0] express;

      for (genvar r = 0; r < Requesters; r++) begin : gen_level
        assign express[r] = (w == int'(VcReqExpress) || w == int'(VcRspExpress));
      end

      cld_arb_prio_age #(
          .N(Requesters),
          .LEVELS(2)
      ) u_arb (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .req_i(arb_req[o][w]),
          .level_i(express),
          .gnt_o(arb_gnt[o][w]),
          .update_i(|arb_gnt[o][w])
      );

      assign allocated[o][w] = |arb_gnt[o][w];
    end
  end

  // Return grants to input VCs
  always_comb begin
    gnt_o = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (req_valid_i[p][v] && int'(req_port_i[p][v]) < NUM_PORTS) begin
          if (req_vc_i[p][v] == cld_vc_t'(v)) begin
            gnt_o[p][v] = arb_gnt[req_port_i[p][v]][v][2*p];
          end else begin
            gnt_o[p][v] = arb_gnt[req_port_i[p][v]][req_vc_i[p][v]][2*p+1];
          end
        end
      end
    end
  end

  // Track holders and credits
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        send[o][w] = sent_i[o] && sent_vc_i[o] == cld_vc_t'(w);
        back[o][w] = credit_i[o].valid && credit_i[o].vc == cld_vc_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      credit_q <= {(NUM_PORTS * NumVcs) {FullCredit}};
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int w = 0; w < NumVcs; w++) begin
          if (send[o][w] && sent_tail_i[o]) begin
            busy_q[o][w] <= 1'b0;
          end else if (allocated[o][w]) begin
            busy_q[o][w] <= 1'b1;
          end

          if (send[o][w] && !back[o][w]) begin
            credit_q[o][w] <= credit_q[o][w] - 1'b1;
          end else if (back[o][w] && !send[o][w]) begin
            credit_q[o][w] <= credit_q[o][w] + 1'b1;
          end
        end
      end
    end
  end

  // Summaries
  always_comb begin
    idle_o = 1'b1;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        if (busy_q[o][w] || credit_q[o][w] != FullCredit) begin
          idle_o = 1'b0;
        end
      end
    end
  end

  assign grantable_o = grantable;
  assign credit_o    = credit_q;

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

  // Assertions
  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_checks
    for (genvar w = 0; w < NumVcs; w++) begin : gen_vc
      assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q[o][w] <= FullCredit)
      else $error("cld_vc_alloc: credit count above buffer depth");

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       sent_i[o] && sent_vc_i[o] == cld_vc_t'(w) |-> credit_q[o][w] != '0)
      else $error("cld_vc_alloc: flit sent without a credit");

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       credit_i[o].valid && credit_i[o].vc == cld_vc_t'(w) |->
                       credit_q[o][w] != FullCredit || (sent_i[o] && sent_vc_i[o] == cld_vc_t'(w)))
      else $error("cld_vc_alloc: credit returned for an empty VC");

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       sent_i[o] && sent_vc_i[o] == cld_vc_t'(w) && sent_head_i[o] |-> !open_q[o][w])
      else $error("cld_vc_alloc: second packet started on an output VC before the tail");

      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       sent_i[o] && sent_vc_i[o] == cld_vc_t'(w) && !sent_head_i[o] |-> open_q[o][w])
      else $error("cld_vc_alloc: body flit on an output VC with no packet open");

      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(arb_gnt[o][w]))
      else $error("cld_vc_alloc: output VC granted twice");

      assert property (@(posedge clk_i) disable iff (!rst_ni) allocated[o][w] |-> grantable[o][w])
      else $error("cld_vc_alloc: output VC granted while not grantable");
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_input_checks
    for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
      assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o[p][v] |-> req_valid_i[p][v])
      else $error("cld_vc_alloc: grant to an input VC that did not request");
    end
  end
`endif

endmodule
