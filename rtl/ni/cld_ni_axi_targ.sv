// Target network interface

module cld_ni_axi_targ
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type axi_req_t = cld_region_req_t,
    parameter type axi_rsp_t = cld_region_rsp_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Own endpoint strap (router node and the port that faces the region)
    input cld_endpoint_t endpoint_i,

    // Access-point link: requests in, responses out
    // The route sideband is not used at an ejection port.
    // verilator lint_off UNUSEDSIGNAL
    input  flit_t   ej_flit_i,
    // verilator lint_on UNUSEDSIGNAL
    output credit_t ej_credit_o,
    output flit_t   inj_flit_o,
    input  credit_t inj_credit_i,

    // Region side, ids are tracking entries in the low TargIdWidth bits
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic idle_o
);

  localparam int unsigned NumEntries = CFG.targ_entries;
  localparam int unsigned ExpressEntries = CFG.targ_express_entries;
  localparam int unsigned BestEffortLimit = NumEntries - ExpressEntries;
  localparam int unsigned EntryWidth = TargIdWidth;
  localparam int unsigned CountWidth = EntryWidth + 1;
  localparam int unsigned NumReqVcs = 3;
  localparam int unsigned BeatWidth = 2;
  localparam int unsigned WordStrbWidth = WordBytes;
  localparam logic [CountWidth-1:0] BestEffortMax = CountWidth'(BestEffortLimit);

  localparam int unsigned ReqEscape = 0;
  localparam int unsigned ReqAdaptive = 1;
  localparam int unsigned ReqExpress = 2;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [1:0] req_vc_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [RegionDataWidth-1:0] word_t;

  typedef struct packed {
    logic head;
    logic tail;
    logic [FlitWidth-1:0] payload;
  } ej_entry_t;

  typedef enum logic [0:0] {
    ReqIdle = 1'b0,
    ReqData = 1'b1
  } req_state_e;

  typedef enum logic [1:0] {
    BufFree = 2'd0,
    BufFill = 2'd1,
    BufFull = 2'd2
  } wbuf_state_e;

  // Write chunk held until its W burst has left
  typedef struct packed {
    entry_t entry;
    logic [AddrWidth-1:0] addr;
    beat_t len;
    beat_t word_first;
    logic [3:0] qos;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [BlockBytes-1:0] strb;
  } wbuf_meta_t;

  // Check parameters
  if (NumEntries != (1 << EntryWidth)) begin : gen_entries_check
    $error("cld_ni_axi_targ needs targ_entries equal to 2**TargIdWidth");
  end
  if (ExpressEntries >= NumEntries) begin : gen_express_check
    $error("cld_ni_axi_targ needs fewer express entries than entries");
  end
  if (HeaderWidth > FlitWidth) begin : gen_header_check
    $error("cld_ni_axi_targ needs the header to fit one flit");
  end

  // Reset release
  // Ready outputs are held low until the first cycle out of reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ejection buffers, one per request VC

  logic [NumReqVcs-1:0] ej_push;
  logic [NumReqVcs-1:0] ej_push_ready;
  logic [NumReqVcs-1:0] ej_valid;
  logic [NumReqVcs-1:0] ej_pop;
  ej_entry_t [NumReqVcs-1:0] ej_data;
  ej_entry_t ej_in;
  credit_t ej_credit_q;
  // Queue levels are not needed here.
  // verilator lint_off UNUSEDSIGNAL
  logic [NumReqVcs-1:0][$clog2(VcDepth+1)-1:0] ej_level;
  logic [1:0] ar_level;
  logic [1:0] aw_level;
  // verilator lint_on UNUSEDSIGNAL

  assign ej_in.head = ej_flit_i.head;
  assign ej_in.tail = ej_flit_i.tail;
  assign ej_in.payload = ej_flit_i.payload;

  for (genvar v = 0; v < NumReqVcs; v++) begin : gen_ej_vc
    assign ej_push[v] = ej_flit_i.valid && (ej_flit_i.vc == VcWidth'(v));

    cld_fifo #(
        .T(ej_entry_t),
        .DEPTH(VcDepth)
    ) u_ej_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .push_valid_i(ej_push[v]),
        .push_ready_o(ej_push_ready[v]),
        .push_data_i(ej_in),
        .pop_valid_o(ej_valid[v]),
        .pop_ready_i(ej_pop[v]),
        .pop_data_o(ej_data[v]),
        .level_o(ej_level[v])
    );
  end

  // Return one credit per consumed flit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ej_credit_q <= '0;
    end else begin
      ej_credit_q.valid <= |ej_pop;
      ej_credit_q.vc <= ej_pop[ReqExpress] ? VcReqExpress :
                        ej_pop[ReqAdaptive] ? VcReqAdaptive : VcReqEscape;
    end
  end

  assign ej_credit_o = ej_credit_q;

  // ---------------------------------------------------------------------------
  // Tracking table

  logic [NumEntries-1:0] entry_valid_q;
  logic [NumEntries-1:0] entry_express_q;
  logic [NumEntries-1:0] entry_write_q;
  logic [NumEntries-1:0] entry_wait_q;
  logic [NumEntries-1:0] entry_done_q;
  cld_endpoint_t [NumEntries-1:0] entry_src_q;
  logic [NumEntries-1:0][TagWidth-1:0] entry_tag_q;
  beat_t [NumEntries-1:0] entry_first_q;
  beat_t [NumEntries-1:0] entry_last_q;
  logic [NumEntries-1:0][1:0] entry_bresp_q;
  logic [CountWidth-1:0] best_effort_count_q;

  logic alloc;
  logic alloc_express;
  logic alloc_write;
  entry_t alloc_entry;
  logic free_entry;
  logic free_express;
  entry_t free_index;
  logic any_free;
  logic best_effort_room;
  logic r_ready;
  logic rsp_idle;

  // Find the lowest free entry
  cld_targ_find_first #(
      .WIDTH(NumEntries)
  ) u_free_entry (
      .bits_i (~entry_valid_q),
      .index_o(alloc_entry),
      .found_o(any_free)
  );

  assign best_effort_room = any_free && (best_effort_count_q < BestEffortMax);

  // ---------------------------------------------------------------------------
  // Request stage

  req_state_e req_state_q;
  req_vc_t lock_vc_q;
  beat_t data_beat_q;
  logic rr_adaptive_q;
  logic [NumReqVcs-1:0] start_ok;
  logic [NumReqVcs-1:0] start_pick;
  cld_header_t [NumReqVcs-1:0] vc_header;
  req_vc_t pick_vc;
  // Response fields and routing bits of a request header are not needed here.
  // verilator lint_off UNUSEDSIGNAL
  cld_header_t pick_header;
  // verilator lint_on UNUSEDSIGNAL
  logic pick_write;
  logic ar_push;
  logic ar_push_ready;
  logic aw_push;
  logic aw_push_ready;
  logic data_pop;
  logic data_tail;

  wbuf_state_e [1:0] wbuf_state_q;
  wbuf_meta_t [1:0] wbuf_meta_q;
  word_t [1:0][WordsPerBlock-1:0] wbuf_data_q;
  logic fill_ptr_q;
  logic w_ptr_q;
  beat_t w_beat_q;
  logic w_fire;
  logic w_done;

  // Decide which VC heads can start
  // An express head may take any free entry, a best-effort head only while best effort
  // holds fewer than its limit, so the last entries stay reserved for express.
  for (genvar v = 0; v < NumReqVcs; v++) begin : gen_start
    logic class_room;
    logic resource_room;

    assign vc_header[v] = cld_header_t'(ej_data[v].payload[HeaderWidth-1:0]);
    assign class_room = (v == ReqExpress) ? any_free : best_effort_room;
    assign resource_room = (vc_header[v].pkt_type == PktWriteReq) ?
        (wbuf_state_q[fill_ptr_q] == BufFree) : ar_push_ready;
    assign start_ok[v] = ej_valid[v] && class_room && resource_room;
  end

  // Pick express first, then alternate escape and adaptive
  always_comb begin
    start_pick = '0;
    if (req_state_q == ReqIdle) begin
      if (start_ok[ReqExpress]) begin
        start_pick[ReqExpress] = 1'b1;
      end else if (start_ok[ReqEscape] && (!start_ok[ReqAdaptive] || !rr_adaptive_q)) begin
        start_pick[ReqEscape] = 1'b1;
      end else if (start_ok[ReqAdaptive]) begin
        start_pick[ReqAdaptive] = 1'b1;
      end
    end
  end

  assign pick_vc = start_pick[ReqExpress] ? req_vc_t'(ReqExpress) :
                   start_pick[ReqAdaptive] ? req_vc_t'(ReqAdaptive) : req_vc_t'(ReqEscape);
  assign pick_header = vc_header[pick_vc];
  assign pick_write = (pick_header.pkt_type == PktWriteReq);
  assign alloc = |start_pick;
  assign alloc_express = start_pick[ReqExpress];
  assign alloc_write = pick_write;
  assign ar_push = alloc && !pick_write;

  // Collect write data into the filling buffer
  assign data_pop = (req_state_q == ReqData) && ej_valid[lock_vc_q] &&
      (!ej_data[lock_vc_q].tail || aw_push_ready);
  assign data_tail = data_pop && ej_data[lock_vc_q].tail;
  assign aw_push = data_tail;

  // Pop the ejection buffers
  always_comb begin
    ej_pop = start_pick;
    if (data_pop) begin
      ej_pop[lock_vc_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= ReqIdle;
      lock_vc_q <= '0;
      data_beat_q <= '0;
      rr_adaptive_q <= 1'b0;
    end else begin
      if (alloc && !alloc_express) begin
        rr_adaptive_q <= start_pick[ReqEscape];
      end
      if (alloc && pick_write) begin
        req_state_q <= ReqData;
        lock_vc_q   <= pick_vc;
        data_beat_q <= '0;
      end else if (data_tail) begin
        req_state_q <= ReqIdle;
      end else if (data_pop) begin
        data_beat_q <= data_beat_q + 1'b1;
      end
    end
  end

  // Update entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_wait_q <= '0;
      entry_done_q <= '0;
      best_effort_count_q <= '0;
    end else begin
      if (free_entry) begin
        entry_valid_q[free_index] <= 1'b0;
        entry_done_q[free_index]  <= 1'b0;
      end
      if (alloc) begin
        entry_valid_q[alloc_entry] <= 1'b1;
        entry_wait_q[alloc_entry]  <= 1'b1;
      end
      if (axi_req_o.b_ready && axi_rsp_i.b_valid) begin
        entry_wait_q[axi_rsp_i.b.id[EntryWidth-1:0]] <= 1'b0;
        entry_done_q[axi_rsp_i.b.id[EntryWidth-1:0]] <= 1'b1;
      end
      if (axi_req_o.r_ready && axi_rsp_i.r_valid && axi_rsp_i.r.last) begin
        entry_wait_q[axi_rsp_i.r.id[EntryWidth-1:0]] <= 1'b0;
      end
      if ((alloc && !alloc_express) && !(free_entry && !free_express)) begin
        best_effort_count_q <= best_effort_count_q + 1'b1;
      end else if (!(alloc && !alloc_express) && (free_entry && !free_express)) begin
        best_effort_count_q <= best_effort_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      entry_express_q[alloc_entry] <= alloc_express;
      entry_write_q[alloc_entry] <= alloc_write;
      entry_src_q[alloc_entry] <= pick_header.src;
      entry_tag_q[alloc_entry] <= pick_header.tag;
      entry_first_q[alloc_entry] <= pick_header.word_first;
      entry_last_q[alloc_entry] <= pick_header.word_last;
    end
    if (axi_req_o.b_ready && axi_rsp_i.b_valid) begin
      entry_bresp_q[axi_rsp_i.b.id[EntryWidth-1:0]] <= axi_rsp_i.b.resp;
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests

  cld_region_ax_t ar_in;
  cld_region_ax_t ar_head;
  logic ar_valid;

  always_comb begin
    ar_in = '0;
    ar_in.id[EntryWidth-1:0] = alloc_entry;
    ar_in.addr = {
      pick_header.addr[AddrWidth-1:$clog2(BlockBytes)], pick_header.word_first, WordOffsetWidth'(0)
    };
    ar_in.len = 8'(pick_header.word_last - pick_header.word_first);
    ar_in.size = 3'(WordOffsetWidth);
    ar_in.burst = BurstIncr;
    ar_in.cache = pick_header.cache;
    ar_in.prot = pick_header.prot;
    ar_in.qos = pick_header.qos;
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
      .pop_ready_i(axi_rsp_i.ar_ready),
      .pop_data_o(ar_head),
      .level_o(ar_level)
  );

  // ---------------------------------------------------------------------------
  // Write chunk buffers

  cld_region_ax_t aw_in;
  cld_region_ax_t aw_head;
  logic aw_valid;
  // Each use reads part of the buffer fields.
  // verilator lint_off UNUSEDSIGNAL
  wbuf_meta_t fill_meta;
  wbuf_meta_t w_meta;
  // verilator lint_on UNUSEDSIGNAL
  beat_t w_word;

  assign fill_meta = wbuf_meta_q[fill_ptr_q];

  always_comb begin
    aw_in = '0;
    aw_in.id[EntryWidth-1:0] = fill_meta.entry;
    aw_in.addr = fill_meta.addr;
    aw_in.len = 8'(fill_meta.len);
    aw_in.size = 3'(WordOffsetWidth);
    aw_in.burst = BurstIncr;
    aw_in.cache = fill_meta.cache;
    aw_in.prot = fill_meta.prot;
    aw_in.qos = fill_meta.qos;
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
      .pop_ready_i(axi_rsp_i.aw_ready),
      .pop_data_o(aw_head),
      .level_o(aw_level)
  );

  // Fill and drain buffer states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbuf_state_q <= {BufFree, BufFree};
      fill_ptr_q <= 1'b0;
      w_ptr_q <= 1'b0;
      w_beat_q <= '0;
    end else begin
      if (alloc && pick_write) begin
        wbuf_state_q[fill_ptr_q] <= BufFill;
      end
      if (data_tail) begin
        wbuf_state_q[fill_ptr_q] <= BufFull;
        fill_ptr_q <= !fill_ptr_q;
      end
      if (w_done) begin
        wbuf_state_q[w_ptr_q] <= BufFree;
        w_ptr_q <= !w_ptr_q;
        w_beat_q <= '0;
      end else if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  // Store header fields and data words
  always_ff @(posedge clk_i) begin
    if (alloc && pick_write) begin
      wbuf_meta_q[fill_ptr_q].entry <= alloc_entry;
      wbuf_meta_q[fill_ptr_q].addr <= {
        pick_header.addr[AddrWidth-1:$clog2(BlockBytes)],
        pick_header.word_first,
        WordOffsetWidth'(0)
      };
      wbuf_meta_q[fill_ptr_q].len <= pick_header.word_last - pick_header.word_first;
      wbuf_meta_q[fill_ptr_q].word_first <= pick_header.word_first;
      wbuf_meta_q[fill_ptr_q].qos <= pick_header.qos;
      wbuf_meta_q[fill_ptr_q].cache <= pick_header.cache;
      wbuf_meta_q[fill_ptr_q].prot <= pick_header.prot;
      wbuf_meta_q[fill_ptr_q].strb <= pick_header.strb;
    end
    if (data_pop) begin
      wbuf_data_q[fill_ptr_q][data_beat_q] <= ej_data[lock_vc_q].payload[RegionDataWidth-1:0];
    end
  end

  // Drive W from the oldest full buffer
  assign w_meta = wbuf_meta_q[w_ptr_q];
  assign w_word = w_meta.word_first + w_beat_q;
  assign w_fire = (wbuf_state_q[w_ptr_q] == BufFull) && axi_rsp_i.w_ready;
  assign w_done = w_fire && (w_beat_q == w_meta.len);

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar = ar_head;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.aw = aw_head;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w.data = wbuf_data_q[w_ptr_q][w_beat_q];
    axi_req_o.w.strb = w_meta.strb[w_word*WordStrbWidth+:WordStrbWidth];
    axi_req_o.w.last = (w_beat_q == w_meta.len);
    axi_req_o.w_valid = (wbuf_state_q[w_ptr_q] == BufFull);
    axi_req_o.b_ready = active_q;
    axi_req_o.r_ready = r_ready;
  end

  // ---------------------------------------------------------------------------
  // Read collection and response injection

  cld_targ_inject #(
      .CFG(CFG),
      .axi_rsp_t(axi_rsp_t),
      .flit_t(flit_t),
      .credit_t(credit_t)
  ) u_inject (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(active_q),
      .endpoint_i(endpoint_i),
      .axi_rsp_i(axi_rsp_i),
      .r_ready_o(r_ready),
      .entry_valid_i(entry_valid_q),
      .entry_wait_i(entry_wait_q),
      .entry_done_i(entry_done_q),
      .entry_express_i(entry_express_q),
      .entry_src_i(entry_src_q),
      .entry_tag_i(entry_tag_q),
      .entry_first_i(entry_first_q),
      .entry_last_i(entry_last_q),
      .entry_bresp_i(entry_bresp_q),
      .free_o(free_entry),
      .free_express_o(free_express),
      .free_index_o(free_index),
      .inj_flit_o(inj_flit_o),
      .inj_credit_i(inj_credit_i),
      .idle_o(rsp_idle)
  );

  // Report idle for the drained status
  assign idle_o = (entry_valid_q == '0) && !(|ej_valid) && rsp_idle && !ej_credit_q.valid &&
      (req_state_q == ReqIdle);

`ifndef SYNTHESIS
  // Assertions
  logic [CountWidth-1:0] best_effort_held;

  always_comb begin
    best_effort_held = '0;
    for (int e = 0; e < NumEntries; e++) begin
      best_effort_held += CountWidth'(entry_valid_q[e] && !entry_express_q[e]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) best_effort_held == best_effort_count_q)
  else $error("cld_ni_axi_targ: best-effort count out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) best_effort_count_q <= BestEffortMax)
  else $error("cld_ni_axi_targ: best effort holds a reserved entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ej_flit_i.valid |-> ej_flit_i.vc < VcWidth'(NumReqVcs))
  else $error("cld_ni_axi_targ: request flit on a response VC");

  for (genvar v = 0; v < NumReqVcs; v++) begin : gen_ej_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) ej_push[v] |-> ej_push_ready[v])
    else $error("cld_ni_axi_targ: ejection flit without a credit");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc |-> ej_data[pick_vc].head &&
                   (pick_write ? !ej_data[pick_vc].tail : ej_data[pick_vc].tail))
  else $error("cld_ni_axi_targ: request packet framing");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc |-> (pick_header.pkt_type == PktReadReq ||
                              pick_header.pkt_type == PktWriteReq) &&
                   pick_header.word_first <= pick_header.word_last)
  else $error("cld_ni_axi_targ: malformed request header");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_pop |-> !ej_data[lock_vc_q].head &&
                   (ej_data[lock_vc_q].tail == (data_beat_q == fill_meta.len)))
  else $error("cld_ni_axi_targ: write data count differs from the header");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_push |-> aw_push_ready)
  else $error("cld_ni_axi_targ: AW queue overflow");

  // AXI handshakes
  cld_axi_chan_check #(
      .T(cld_region_ax_t)
  ) u_ar_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(axi_req_o.ar_valid),
      .ready_i(axi_rsp_i.ar_ready),
      .payload_i(axi_req_o.ar)
  );

  cld_axi_chan_check #(
      .T(cld_region_ax_t)
  ) u_aw_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(axi_req_o.aw_valid),
      .ready_i(axi_rsp_i.aw_ready),
      .payload_i(axi_req_o.aw)
  );

  cld_axi_chan_check #(
      .T(cld_region_w_t)
  ) u_w_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(axi_req_o.w_valid),
      .ready_i(axi_rsp_i.w_ready),
      .payload_i(axi_req_o.w)
  );

  // Skip the first clock edge in the reset check, as the channel checks do
  assert property (@(posedge clk_i) 1'b1 ##1 !rst_ni |-> !axi_req_o.r_ready && !axi_req_o.b_ready)
  else $error("cld_ni_axi_targ: response ready in reset");

  // One response per request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.b_valid |-> entry_valid_q[axi_rsp_i.b.id[EntryWidth-1:0]] &&
                   entry_write_q[axi_rsp_i.b.id[EntryWidth-1:0]] &&
                   entry_wait_q[axi_rsp_i.b.id[EntryWidth-1:0]])
  else $error("cld_ni_axi_targ: B without an outstanding write");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.b_valid |-> axi_rsp_i.b.id[RegionIdWidth-1:EntryWidth] == '0)
  else $error("cld_ni_axi_targ: B id outside the tracking table");

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !entry_valid_q[alloc_entry])
  else $error("cld_ni_axi_targ: entry allocated twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_entry |-> entry_valid_q[free_index] && !entry_wait_q[free_index])
  else $error("cld_ni_axi_targ: entry freed before its response");
`endif

endmodule
