// Initiator packetizer and injection

module cld_ni_net_inject
  import cld_pkg::*;
  import cld_ni_net_pkg::*;
#(
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned DataWidth = WordBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Packets from issue, lane 0 best effort and lane 1 express
    input  cld_inj_desc_t       desc_i,
    input  logic          [1:0] desc_valid_i,
    output logic          [1:0] desc_ready_o,

    // Write data
    input  logic [WriteBuffers-1:0][WordsPerBlock-1:0][DataWidth-1:0] wdata_i,
    output logic [WriteBuffers-1:0]                                   release_o,

    // Express regulation
    input logic [7:0] bucket_rate_i,
    input logic [3:0] bucket_depth_i,

    // Local link
    output flit_t   flit_o,
    // An interface ignores the allocation reports beside its credits.
    // verilator lint_off UNUSEDSIGNAL
    input  credit_t credit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    idle_o
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned LaneDepth = 2;
  localparam int unsigned LaneExpress = 1;
  localparam logic [CreditWidth-1:0] FullCredits = CreditWidth'(VcDepth);

  typedef logic [WordIndexWidth-1:0] word_t;

  cld_inj_desc_t [Lanes-1:0] lane_head;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0] lane_pop;
  logic [Lanes-1:0][$clog2(LaneDepth+1)-1:0] lane_level;
  logic [Lanes-1:0] in_data_q;
  word_t [Lanes-1:0] word_q;
  logic [Lanes-1:0][CreditWidth-1:0] credits_q;
  cld_vc_t [Lanes-1:0] lane_vc;
  logic [Lanes-1:0] credit_back;
  logic [Lanes-1:0] can_send;
  logic [Lanes-1:0] send;
  logic [Lanes-1:0] lane_tail;
  logic [Lanes-1:0][FlitWidth-1:0] lane_payload;
  logic bucket_ready;
  logic flit_valid_q;
  cld_vc_t flit_vc_q;
  logic flit_head_q;
  logic flit_tail_q;
  logic [FlitWidth-1:0] flit_payload_q;

  assign lane_vc[0] = VcReqAdaptive;
  assign lane_vc[LaneExpress] = VcReqExpress;

  // Queue packets per lane
  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    cld_fifo #(
        .T(cld_inj_desc_t),
        .DEPTH(LaneDepth)
    ) u_lane_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .push_valid_i(desc_valid_i[l]),
        .push_ready_o(desc_ready_o[l]),
        .push_data_i(desc_i),
        .pop_valid_o(lane_valid[l]),
        .pop_ready_i(lane_pop[l]),
        .pop_data_o(lane_head[l]),
        .level_o(lane_level[l])
    );

    // Form the lane's next flit
    always_comb begin
      if (!in_data_q[l]) begin
        lane_payload[l] = FlitWidth'(lane_head[l].header);
        lane_tail[l] = !lane_head[l].write;
      end else begin
        lane_payload[l] = wdata_i[lane_head[l].buffer][word_q[l]];
        lane_tail[l] = (word_q[l] == lane_head[l].header.word_last);
      end
    end

    assign lane_pop[l] = send[l] && lane_tail[l];
  end

  // Regulate express flits
  cld_ni_net_bucket u_bucket (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rate_i (bucket_rate_i),
      .depth_i(bucket_depth_i),
      .spend_i(send[LaneExpress]),
      .ready_o(bucket_ready)
  );

  // Pick a lane, express first
  // Lanes use different VCs, so their flits may interleave on the link.
  assign can_send[0] = lane_valid[0] && (credits_q[0] != '0);
  assign can_send[LaneExpress] = lane_valid[LaneExpress] && (credits_q[LaneExpress] != '0) &&
      bucket_ready;
  assign send[LaneExpress] = can_send[LaneExpress];
  assign send[0] = can_send[0] && !can_send[LaneExpress];

  // Step through each packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_data_q <= '0;
      word_q <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        if (send[l]) begin
          if (lane_tail[l]) begin
            in_data_q[l] <= 1'b0;
          end else if (!in_data_q[l]) begin
            in_data_q[l] <= 1'b1;
            word_q[l] <= lane_head[l].header.word_first;
          end else begin
            word_q[l] <= word_q[l] + 1'b1;
          end
        end
      end
    end
  end

  // Count credits per VC
  for (genvar l = 0; l < Lanes; l++) begin : gen_credit
    assign credit_back[l] = credit_i.valid && credit_i.vc == lane_vc[l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= {Lanes{FullCredits}};
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        if (credit_back[l] && !send[l]) begin
          credits_q[l] <= credits_q[l] + 1'b1;
        end else if (!credit_back[l] && send[l]) begin
          credits_q[l] <= credits_q[l] - 1'b1;
        end
      end
    end
  end

  // Drive the link
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
      flit_vc_q <= '0;
      flit_head_q <= 1'b0;
      flit_tail_q <= 1'b0;
    end else begin
      flit_valid_q <= 1'b0;
      flit_vc_q <= '0;
      flit_head_q <= 1'b0;
      flit_tail_q <= 1'b0;
      for (int l = 0; l < Lanes; l++) begin
        if (send[l]) begin
          flit_valid_q <= 1'b1;
          flit_vc_q <= lane_vc[l];
          flit_head_q <= !in_data_q[l];
          flit_tail_q <= lane_tail[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      if (send[l]) begin
        flit_payload_q <= lane_payload[l];
      end
    end
  end

  always_comb begin
    flit_o = '0;
    flit_o.valid = flit_valid_q;
    flit_o.vc = flit_vc_q;
    flit_o.head = flit_head_q;
    flit_o.tail = flit_tail_q;
    flit_o.payload = flit_payload_q;
  end


  // Free a write buffer after its last data flit
  always_comb begin
    release_o = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (lane_pop[l] && lane_head[l].write) begin
        release_o[lane_head[l].buffer] = 1'b1;
      end
    end
  end

  assign idle_o = !flit_valid_q && (lane_valid == '0);

`ifndef SYNTHESIS
  // Assertions
  for (genvar l = 0; l < Lanes; l++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q[l] <= FullCredits)
    else $error("cld_ni_net_inject: credit count above buffer depth");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     credit_i.valid && credit_i.vc == lane_vc[l] |-> credits_q[l] < FullCredits)
    else $error("cld_ni_net_inject: credit returned that was never taken");

    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(lane_level[l]) <= LaneDepth)
    else $error("cld_ni_net_inject: lane above depth");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lane_valid[l] && lane_head[l].write |->
                     lane_head[l].header.word_first <= lane_head[l].header.word_last)
    else $error("cld_ni_net_inject: write packet without data words");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(send))
  else $error("cld_ni_net_inject: two flits in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_i.valid |-> credit_i.vc == VcReqAdaptive || credit_i.vc == VcReqExpress)
  else $error("cld_ni_net_inject: credit on a VC the interface never uses");
`endif

endmodule
