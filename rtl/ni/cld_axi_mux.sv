// Region AXI port mux

module cld_axi_mux
  import cld_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 2,
    parameter type axi_req_t = cld_region_req_t,
    parameter type axi_rsp_t = cld_region_rsp_t,
    localparam int unsigned SelWidth = clog2_min1(NUM_INPUTS)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Target interfaces, ids in the low TargIdWidth bits
    // verilator lint_off UNUSEDSIGNAL
    input  axi_req_t [NUM_INPUTS-1:0] in_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output axi_rsp_t [NUM_INPUTS-1:0] in_rsp_o,

    // Region port, ids are {input index, target id}
    output axi_req_t out_req_o,
    input  axi_rsp_t out_rsp_i
);

  localparam int unsigned PrefixWidth = RegionIdWidth - TargIdWidth;
  localparam int unsigned OrderDepth = 2 * NUM_INPUTS;

  typedef logic [SelWidth-1:0] sel_t;

  // Check parameters
  if (NUM_INPUTS < 1 || NUM_INPUTS > (1 << PrefixWidth)) begin : gen_inputs_check
    $error("cld_axi_mux needs between one input and as many as the id prefix can name");
  end

  // Pick the next requester: highest QoS, then round robin after the last grant
  function automatic logic [NUM_INPUTS-1:0] pick(input logic [NUM_INPUTS-1:0] request,
                                                 input logic [NUM_INPUTS-1:0][3:0] qos,
                                                 input sel_t last);
    logic [NUM_INPUTS-1:0] top;
    logic [NUM_INPUTS-1:0] grant;
    int unsigned index;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      top[i] = request[i];
      for (int unsigned j = 0; j < NUM_INPUTS; j++) begin
        if (request[j] && (qos[j] > qos[i])) begin
          top[i] = 1'b0;
        end
      end
    end
    grant = '0;
    for (int unsigned k = NUM_INPUTS; k >= 1; k--) begin
      index = int'(last) + k;
      if (index >= NUM_INPUTS) begin
        index -= NUM_INPUTS;
      end
      if (top[index]) begin
        grant = '0;
        grant[index] = 1'b1;
      end
    end
    return grant;
  endfunction

  // Add the input index above the target id
  function automatic cld_region_ax_t tag_id(input cld_region_ax_t ax, input sel_t index);
    cld_region_ax_t result;
    result = ax;
    result.id = {PrefixWidth'(index), ax.id[TargIdWidth-1:0]};
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Read addresses

  logic [NUM_INPUTS-1:0] ar_request;
  logic [NUM_INPUTS-1:0][3:0] ar_qos;
  logic [NUM_INPUTS-1:0] ar_grant;
  sel_t ar_sel;
  sel_t ar_last_q;
  logic ar_push;
  logic ar_push_ready;
  cld_region_ax_t ar_in;
  cld_region_ax_t ar_head;
  logic ar_valid;
  // Queue levels are not needed.
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] ar_level;
  logic [1:0] aw_level;
  logic [1:0] w_level;
  logic [$clog2(OrderDepth+1)-1:0] order_level;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : gen_ar_request
    assign ar_request[i] = in_req_i[i].ar_valid;
    assign ar_qos[i] = in_req_i[i].ar.qos;
  end

  assign ar_grant = pick(ar_request, ar_qos, ar_last_q);
  assign ar_sel = sel_t'(onehot_index(64'(ar_grant)));
  assign ar_push = |ar_grant;
  assign ar_in = tag_id(in_req_i[ar_sel].ar, ar_sel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_last_q <= sel_t'(NUM_INPUTS - 1);
    end else if (ar_push && ar_push_ready) begin
      ar_last_q <= ar_sel;
    end
  end

  cld_fifo #(
      .T(cld_region_ax_t),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i(ar_in),
      .pop_valid_o(ar_valid),
      .pop_ready_i(out_rsp_i.ar_ready),
      .pop_data_o(ar_head),
      .level_o(ar_level)
  );

  // ---------------------------------------------------------------------------
  // Write addresses, with W order kept in a queue of input indices

  logic [NUM_INPUTS-1:0] aw_request;
  logic [NUM_INPUTS-1:0][3:0] aw_qos;
  logic [NUM_INPUTS-1:0] aw_grant;
  sel_t aw_sel;
  sel_t aw_last_q;
  logic aw_push;
  logic aw_push_ready;
  logic aw_accept;
  cld_region_ax_t aw_in;
  cld_region_ax_t aw_head;
  logic aw_valid;
  logic order_push_ready;
  logic order_valid;
  sel_t order_head;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : gen_aw_request
    assign aw_request[i] = in_req_i[i].aw_valid;
    assign aw_qos[i] = in_req_i[i].aw.qos;
  end

  assign aw_grant = pick(aw_request, aw_qos, aw_last_q);
  assign aw_sel = sel_t'(onehot_index(64'(aw_grant)));
  assign aw_push = (|aw_grant) && order_push_ready;
  assign aw_accept = aw_push && aw_push_ready;
  assign aw_in = tag_id(in_req_i[aw_sel].aw, aw_sel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_last_q <= sel_t'(NUM_INPUTS - 1);
    end else if (aw_accept) begin
      aw_last_q <= aw_sel;
    end
  end

  cld_fifo #(
      .T(cld_region_ax_t),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(aw_push),
      .push_ready_o(aw_push_ready),
      .push_data_i(aw_in),
      .pop_valid_o(aw_valid),
      .pop_ready_i(out_rsp_i.aw_ready),
      .pop_data_o(aw_head),
      .level_o(aw_level)
  );

  // ---------------------------------------------------------------------------
  // Write data

  logic w_push;
  logic w_push_ready;
  logic w_done;
  cld_region_w_t w_head;
  logic w_valid;

  assign w_push = order_valid && in_req_i[order_head].w_valid;
  assign w_done = w_push && w_push_ready && in_req_i[order_head].w.last;

  cld_fifo #(
      .T(sel_t),
      .DEPTH(OrderDepth)
  ) u_order_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(aw_accept),
      .push_ready_o(order_push_ready),
      .push_data_i(aw_sel),
      .pop_valid_o(order_valid),
      .pop_ready_i(w_done),
      .pop_data_o(order_head),
      .level_o(order_level)
  );

  cld_fifo #(
      .T(cld_region_w_t),
      .DEPTH(2)
  ) u_w_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(w_push),
      .push_ready_o(w_push_ready),
      .push_data_i(in_req_i[order_head].w),
      .pop_valid_o(w_valid),
      .pop_ready_i(out_rsp_i.w_ready),
      .pop_data_o(w_head),
      .level_o(w_level)
  );

  // ---------------------------------------------------------------------------
  // Responses, steered by the id prefix

  logic [PrefixWidth-1:0] r_prefix;
  logic [PrefixWidth-1:0] b_prefix;
  sel_t r_sel;
  sel_t b_sel;
  logic r_known;
  logic b_known;

  assign r_prefix = out_rsp_i.r.id[RegionIdWidth-1:TargIdWidth];
  assign b_prefix = out_rsp_i.b.id[RegionIdWidth-1:TargIdWidth];
  assign r_known = (32'(r_prefix) < NUM_INPUTS);
  assign b_known = (32'(b_prefix) < NUM_INPUTS);
  assign r_sel = sel_t'(r_prefix);
  assign b_sel = sel_t'(b_prefix);

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : gen_in_rsp
    always_comb begin
      in_rsp_o[i] = '0;
      in_rsp_o[i].ar_ready = ar_grant[i] && ar_push_ready;
      in_rsp_o[i].aw_ready = aw_grant[i] && order_push_ready && aw_push_ready;
      in_rsp_o[i].w_ready = order_valid && (order_head == sel_t'(i)) && w_push_ready;
      in_rsp_o[i].r.id[TargIdWidth-1:0] = out_rsp_i.r.id[TargIdWidth-1:0];
      in_rsp_o[i].r.data = out_rsp_i.r.data;
      in_rsp_o[i].r.resp = out_rsp_i.r.resp;
      in_rsp_o[i].r.last = out_rsp_i.r.last;
      in_rsp_o[i].r_valid = out_rsp_i.r_valid && r_known && (r_sel == sel_t'(i));
      in_rsp_o[i].b.id[TargIdWidth-1:0] = out_rsp_i.b.id[TargIdWidth-1:0];
      in_rsp_o[i].b.resp = out_rsp_i.b.resp;
      in_rsp_o[i].b_valid = out_rsp_i.b_valid && b_known && (b_sel == sel_t'(i));
    end
  end

  always_comb begin
    out_req_o = '0;
    out_req_o.ar = ar_head;
    out_req_o.ar_valid = ar_valid;
    out_req_o.aw = aw_head;
    out_req_o.aw_valid = aw_valid;
    out_req_o.w = w_head;
    out_req_o.w_valid = w_valid;

    // Gate the ready of the named target with VALID
    // The ID is meaningless while VALID is low, and a region may drive it unknown then.
    out_req_o.r_ready = out_rsp_i.r_valid && r_known && in_req_i[r_sel].r_ready;
    out_req_o.b_ready = out_rsp_i.b_valid && b_known && in_req_i[b_sel].b_ready;
  end

`ifndef SYNTHESIS
  // Assertions
  logic r_in_burst_q;
  logic [RegionIdWidth-1:0] r_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_in_burst_q <= 1'b0;
      r_id_q <= '0;
    end else if (out_rsp_i.r_valid && out_req_o.r_ready) begin
      r_in_burst_q <= !out_rsp_i.r.last;
      r_id_q <= out_rsp_i.r.id;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_rsp_i.r_valid && r_in_burst_q |-> out_rsp_i.r.id == r_id_q)
  else $error("cld_axi_mux: region interleaved read bursts");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_rsp_i.r_valid |-> r_known)
  else $error("cld_axi_mux: R id names no input");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_rsp_i.b_valid |-> b_known)
  else $error("cld_axi_mux: B id names no input");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_rsp_i.r_valid |-> !out_req_o.r_ready)
  else $error("cld_axi_mux: RREADY high with RVALID low");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_rsp_i.b_valid |-> !out_req_o.b_ready)
  else $error("cld_axi_mux: BREADY high with BVALID low");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ar_grant) && $onehot0(aw_grant))
  else $error("cld_axi_mux: grant not one-hot");

  // Region port handshakes
  cld_axi_chan_check #(
      .T(cld_region_ax_t)
  ) u_ar_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(out_req_o.ar_valid),
      .ready_i(out_rsp_i.ar_ready),
      .payload_i(out_req_o.ar)
  );

  cld_axi_chan_check #(
      .T(cld_region_ax_t)
  ) u_aw_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(out_req_o.aw_valid),
      .ready_i(out_rsp_i.aw_ready),
      .payload_i(out_req_o.aw)
  );

  cld_axi_chan_check #(
      .T(cld_region_w_t)
  ) u_w_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(out_req_o.w_valid),
      .ready_i(out_rsp_i.w_ready),
      .payload_i(out_req_o.w)
  );

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : gen_input_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ar_push && ar_request[i] |-> ar_qos[i] <= ar_qos[ar_sel])
    else $error("cld_axi_mux: AR grant below the highest QoS");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     aw_push && aw_request[i] |-> aw_qos[i] <= aw_qos[aw_sel])
    else $error("cld_axi_mux: AW grant below the highest QoS");
  end
`endif

endmodule
