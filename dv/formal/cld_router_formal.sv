// Router proof harness

module cld_router_formal
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter int unsigned NODE = 25,
    parameter logic [cld_pkg::NumPorts-1:0] SENDERS = '1,
    parameter logic [cld_pkg::NumVcs-1:0] VCS = '1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Free choices of the upstream senders
    input logic          [NumPorts-1:0] send_i,
    input cld_vc_t       [NumPorts-1:0] send_vc_i,
    input logic          [NumPorts-1:0] send_tail_i,
    input cld_route_t    [NumPorts-1:0] send_route_i,
    input cld_endpoint_t [NumPorts-1:0] send_dst_i,

    // Free choices of the downstream receivers
    input logic    [NumPorts-1:0] return_i,
    input cld_vc_t [NumPorts-1:0] return_vc_i,

    input logic [PatienceWidth-1:0] patience_i
);

  localparam logic [NumPorts-1:0] Present = port_present(CFG, NODE);
  localparam logic [NumPorts-1:0] Region = port_region(CFG, NODE);
  localparam logic [CreditWidth-1:0] FullCredit = CreditWidth'(VcDepth);
  localparam int unsigned LevelWidth = CreditWidth + 1;
  localparam int unsigned SeqWidth = 2;

  // Narrow payload; the destination stays at the low bits, where the router reads it.
  // The upper fields tag every flit with its source and expected escape port.
  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    cld_vc_t source_vc;
    cld_port_t source_port;
    cld_port_t escape;
    cld_endpoint_t dst;
  } tag_t;

  localparam int unsigned PayloadWidth = $bits(tag_t);

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [PayloadWidth-1:0] payload;
  } narrow_flit_t;

  narrow_flit_t    [NumPorts-1:0]                              in_flit;
  cld_credit_t     [NumPorts-1:0]                              in_credit;
  narrow_flit_t    [NumPorts-1:0]                              out_flit;
  cld_credit_t     [NumPorts-1:0]                              out_credit;
  cld_cfgbus_req_t                                             cfg_req;
  cld_cfgbus_rsp_t                                             cfg_rsp;
  logic            [MaxNodes-1:0]                              dest_valid;
  logic                                                        idle;
  cld_route_err_t                                              route_err;

  // Upstream state per input VC
  logic            [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] up_credit_q;
  logic            [NumPorts-1:0][NumVcs-1:0]                  up_open_q;
  logic            [NumPorts-1:0][NumVcs-1:0][   SeqWidth-1:0] up_seq_q;

  // Downstream state per output VC
  logic            [NumPorts-1:0][NumVcs-1:0][ LevelWidth-1:0] down_level_q;
  logic            [NumPorts-1:0][NumVcs-1:0]                  down_open_q;
  cld_port_t       [NumPorts-1:0][NumVcs-1:0]                  down_port_q;
  cld_vc_t         [NumPorts-1:0][NumVcs-1:0]                  down_vc_q;
  logic            [NumPorts-1:0][NumVcs-1:0][   SeqWidth-1:0] down_seq_q;

  // Checks, one bit per input or output VC
  logic            [NumPorts-1:0][NumVcs-1:0]                  credit_spare;
  logic            [NumPorts-1:0][NumVcs-1:0]                  overflow;
  logic            [NumPorts-1:0][NumVcs-1:0]                  level_high;
  logic            [NumPorts-1:0][NumVcs-1:0]                  interleave;
  logic            [NumPorts-1:0][NumVcs-1:0]                  misorder;
  logic            [NumPorts-1:0][NumVcs-1:0]                  wrong_port;
  logic            [NumPorts-1:0][NumVcs-1:0]                  wrong_vc;
  logic            [NumPorts-1:0]                              vc_range;

  // Keep the table and the bus idle
  always_comb begin
    cfg_req          = '0;
    cfg_req.patience = patience_i;
  end

  // Shape legal flits from the free choices
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      tag_t      tag;
      logic      head;
      cld_port_t escape;

      head = !up_open_q[p][send_vc_i[p]];
      if (p == int'(PortLocal) || Region[p]) begin
        // The table is empty, so only a head for this node gets a route.
        escape = (send_dst_i[p].node == cld_node_t'(NODE)) ? send_dst_i[p].port : '0;
      end else begin
        escape = send_route_i[p].escape;
      end

      tag.seq = head ? '0 : up_seq_q[p][send_vc_i[p]];
      tag.source_vc = send_vc_i[p];
      tag.source_port = cld_port_t'(p);
      tag.escape = escape;
      tag.dst = send_dst_i[p];

      in_flit[p].valid = send_i[p] && Present[p] && SENDERS[p] && send_vc_i[p] < cld_vc_t'(NumVcs) &&
          VCS[send_vc_i[p]] &&
          up_credit_q[p][send_vc_i[p]] != '0;
      in_flit[p].vc = send_vc_i[p];
      in_flit[p].head = head;
      in_flit[p].tail = send_tail_i[p];
      in_flit[p].route = send_route_i[p];
      in_flit[p].payload = tag;
    end
  end

  // Return credits only for buffered flits
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      out_credit[o].valid = return_i[o] && return_vc_i[o] < cld_vc_t'(NumVcs) &&
          down_level_q[o][return_vc_i[o]] != '0;
      out_credit[o].vc = return_vc_i[o];
    end
  end

  cld_router #(
      .CFG(CFG),
      .flit_t(narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_router (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(cld_node_t'(NODE)),
      .port_present_i(Present),
      .port_region_i(Region),
      .in_flit_i(in_flit),
      .in_credit_o(in_credit),
      .out_flit_o(out_flit),
      .out_credit_i(out_credit),
      .cfg_req_i(cfg_req),
      .cfg_rsp_o(cfg_rsp),
      .dest_valid_o(dest_valid),
      .idle_o(idle),
      .route_err_o(route_err)
  );

  // Track upstream credits and packets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_credit_q <= {(NumPorts * NumVcs) {FullCredit}};
      up_open_q   <= '0;
      up_seq_q    <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          logic sent;
          logic back;
          tag_t tag;
          tag  = tag_t'(in_flit[p].payload);
          sent = in_flit[p].valid && in_flit[p].vc == cld_vc_t'(v);
          back = in_credit[p].valid && in_credit[p].vc == cld_vc_t'(v);
          if (sent && !back) begin
            up_credit_q[p][v] <= up_credit_q[p][v] - 1'b1;
          end else if (back && !sent) begin
            up_credit_q[p][v] <= up_credit_q[p][v] + 1'b1;
          end
          if (sent) begin
            up_open_q[p][v] <= !in_flit[p].tail;
            up_seq_q[p][v]  <= tag.seq + 1'b1;
          end
        end
      end
    end
  end

  // Track downstream buffers and packets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_level_q <= '0;
      down_open_q  <= '0;
      down_port_q  <= '0;
      down_vc_q    <= '0;
      down_seq_q   <= '0;
    end else begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int w = 0; w < NumVcs; w++) begin
          logic arrive;
          logic leave;
          tag_t tag;
          arrive = out_flit[o].valid && out_flit[o].vc == cld_vc_t'(w);
          leave  = out_credit[o].valid && out_credit[o].vc == cld_vc_t'(w);
          tag    = tag_t'(out_flit[o].payload);
          if (arrive && !leave) begin
            down_level_q[o][w] <= down_level_q[o][w] + 1'b1;
          end else if (leave && !arrive) begin
            down_level_q[o][w] <= down_level_q[o][w] - 1'b1;
          end
          if (arrive) begin
            down_open_q[o][w] <= !out_flit[o].tail;
            down_seq_q[o][w]  <= tag.seq + 1'b1;
            if (out_flit[o].head) begin
              down_port_q[o][w] <= tag.source_port;
              down_vc_q[o][w]   <= tag.source_vc;
            end
          end
        end
      end
    end
  end

  // Evaluate the checks
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      vc_range[p] = (in_credit[p].valid && in_credit[p].vc >= cld_vc_t'(NumVcs)) ||
          (out_flit[p].valid && out_flit[p].vc >= cld_vc_t'(NumVcs));
      for (int v = 0; v < NumVcs; v++) begin
        logic arrive;
        logic leave;
        logic express;
        logic adaptive;
        tag_t tag;
        cld_vc_t class_base;

        tag = tag_t'(out_flit[p].payload);
        arrive = out_flit[p].valid && out_flit[p].vc == cld_vc_t'(v);
        leave = out_credit[p].valid && out_credit[p].vc == cld_vc_t'(v);
        express = (tag.source_vc == VcReqExpress || tag.source_vc == VcRspExpress);
        adaptive = (tag.source_vc == VcReqAdaptive || tag.source_vc == VcRspAdaptive);
        class_base = (tag.source_vc >= VcRspEscape) ? VcRspEscape : VcReqEscape;

        credit_spare[p][v] = up_credit_q[p][v] > FullCredit;
        level_high[p][v] = down_level_q[p][v] > LevelWidth'(VcDepth);
        overflow[p][v] = arrive && !leave && down_level_q[p][v] == LevelWidth'(VcDepth);

        interleave[p][v] = arrive && (out_flit[p].head ? down_open_q[p][v] :
            (!down_open_q[p][v] || down_port_q[p][v] != tag.source_port ||
             down_vc_q[p][v] != tag.source_vc));
        misorder[p][v] = arrive && !out_flit[p].head && tag.seq != down_seq_q[p][v];

        // Escape and express heads keep their VC and leave by the escape port
        wrong_port[p][v] = arrive && out_flit[p].head && !adaptive && tag.escape != cld_port_t'(p);
        wrong_vc[p][v] = arrive && out_flit[p].head &&
            (adaptive ? (cld_vc_t'(v) != class_base && cld_vc_t'(v) != class_base + 1'b1) :
                        cld_vc_t'(v) != tag.source_vc);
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

  // Proved properties
  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      assert (credit_spare == '0);
      assert (overflow == '0);
      assert (level_high == '0);
      assert (vc_range == '0);
      assert (interleave == '0);
      assert (misorder == '0);
      assert (wrong_port == '0);
      assert (wrong_vc == '0);
    end
  end
`endif

`ifndef SYNTHESIS
  // Same properties for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_spare == '0)
  else $error("cld_router_formal: credit returned upstream beyond buffer depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow == '0)
  else $error("cld_router_formal: flit sent to a full downstream VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) level_high == '0)
  else $error("cld_router_formal: downstream level above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) vc_range == '0)
  else $error("cld_router_formal: flit or credit on a VC that does not exist");

  assert property (@(posedge clk_i) disable iff (!rst_ni) interleave == '0)
  else $error("cld_router_formal: packets interleaved on an output VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) misorder == '0)
  else $error("cld_router_formal: flit lost, repeated or reordered in a packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_port == '0)
  else $error("cld_router_formal: escape or express head left by another port");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_vc == '0)
  else $error("cld_router_formal: head changed VC kind or class");
`endif

endmodule
