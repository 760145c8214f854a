// Initiator interface, network side

module cld_ni_init_net
  import cld_pkg::*;
  import cld_ni_net_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    parameter type ax_t = cld_tile_ax_t,
    parameter type wpack_t = cld_wpack_t,
    parameter type rpack_t = cld_rpack_t,
    parameter type tile_b_t = cld_tile_b_t
) (
    input logic      clk_i,
    input logic      rst_ni,
    input cld_node_t node_id_i,

    // Tile crossings
    input  ax_t     aw_i,
    input  logic    aw_valid_i,
    output logic    aw_ready_o,
    input  ax_t     ar_i,
    input  logic    ar_valid_i,
    output logic    ar_ready_o,
    input  wpack_t  w_i,
    input  logic    w_valid_i,
    output logic    w_ready_o,
    output rpack_t  r_o,
    output logic    r_valid_o,
    input  logic    r_ready_i,
    output tile_b_t b_o,
    output logic    b_valid_o,
    input  logic    b_ready_i,
    input  logic    tile_active_i,
    output logic    tile_open_o,

    // Local link
    output flit_t                  inj_flit_o,
    input  credit_t                inj_credit_i,
    input  flit_t                  ej_flit_i,
    output credit_t                ej_credit_o,
    input  logic    [MaxNodes-1:0] dest_valid_i,

    // Configuration and status
    input  cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic            idle_o,
    output cld_unroute_t    unroute_o,
    output logic            irq_o
);

  localparam int unsigned Slots = CFG.rob_read_slots;
  localparam int unsigned Entries = CFG.rob_write_entries;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned ApWidth = 4;
  localparam int unsigned ApEntries = 8;
  localparam int unsigned LatencyWidth = 16;
  localparam int unsigned PageLow = 12;
  localparam int unsigned BlocksPerPage = 2 ** (PageLow - BlockOffsetWidth);
  localparam int unsigned DataWidth = WordBytes * 8;

  typedef logic [AddrWidth-1:PageLow] page_t;
  typedef logic [$clog2(BlocksPerPage)-1:0] page_block_t;

  // Port state
  logic open_q;
  logic flush_q;
  logic tile_open_q;
  logic drain_q;
  logic idle_q;

  // Settings
  logic express_enable;
  logic [3:0] qos_threshold;
  logic [7:0] bucket_rate;
  logic [3:0] bucket_depth;
  logic [MaxRegions-1:0][ApEntries-1:0][ApWidth-1:0] ap_table;

  // Chunks
  logic ar_split_ready;
  logic aw_collect_ready;
  logic w_collect_ready;
  cld_rd_chunk_t rd_chunk;
  logic rd_chunk_valid;
  cld_wr_chunk_t wr_chunk;
  logic wr_chunk_valid;
  logic [AddrWidth-1:0] wr_addr;

  // Decode
  logic rd_hazard;
  logic wr_hazard;
  logic rd_issuable;
  logic wr_issuable;
  logic rd_unroutable;
  logic wr_unroutable;
  cld_endpoint_t rd_dst;
  cld_endpoint_t wr_dst;

  // Ordering state
  logic [Slots-1:0][TileIdWidth-1:0] slot_id_q;
  cld_block_t [Slots-1:0] slot_block_q;
  logic [Slots-1:0][BlockOffsetWidth-1:0] slot_low_q;
  logic [Slots-1:0][BlockOffsetWidth-1:0] slot_high_q;
  logic [Entries-1:0][TileIdWidth-1:0] entry_id_q;
  page_t [Entries-1:0] entry_page_q;
  logic [Entries-1:0][BlocksPerPage-1:0] entry_blocks_q;
  logic [EntryWidth-1:0] open_entry_q;
  page_t wr_page;
  page_block_t wr_page_block;

  // Issue
  logic rd_local;
  logic wr_local;
  logic [1:0] rd_resp;
  logic [1:0] wr_resp;
  logic rd_lane;
  logic wr_lane;
  logic rd_can;
  logic wr_can;
  logic rd_issue;
  logic wr_issue;
  logic prefer_write_q;
  logic issue_allowed;
  logic rd_rsv_ready;
  logic [SlotWidth-1:0] rd_rsv_slot;
  logic wr_rsv_ready;
  logic [EntryWidth-1:0] wr_rsv_entry;
  cld_header_t rd_header;
  cld_header_t wr_header;
  cld_inj_desc_t desc;
  logic [1:0] desc_valid;
  logic [1:0] desc_ready;
  cld_unroute_t unroute_q;

  // Reorder buffer and link
  logic [Slots-1:0] rd_waiting;
  logic [Entries-1:0] wr_pending;
  logic rob_empty;
  logic lat_rd_valid;
  logic [LatencyWidth-1:0] lat_rd;
  logic lat_wr_valid;
  logic [LatencyWidth-1:0] lat_wr;
  flit_t rsp_flit;
  logic inject_idle;
  logic [WriteBuffers-1:0] release_buffers;
  logic [WriteBuffers-1:0][WordsPerBlock-1:0][DataWidth-1:0] write_data;

  // Registers
  cld_ni_net_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (node_id_i),
      .cfg_req_i       (cfg_req_i),
      .cfg_rsp_o       (cfg_rsp_o),
      .express_enable_o(express_enable),
      .qos_threshold_o (qos_threshold),
      .bucket_rate_o   (bucket_rate),
      .bucket_depth_o  (bucket_depth),
      .ap_table_o      (ap_table),
      .lat_rd_valid_i  (lat_rd_valid),
      .lat_rd_i        (lat_rd),
      .lat_wr_valid_i  (lat_wr_valid),
      .lat_wr_i        (lat_wr),
      .irq_o           (irq_o)
  );

  // Open and close the tile port
  // After a tile reset the crossings stay in reset until every answer owed to the old
  // bursts has been retired, so none of them can reach a master that starts again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      flush_q <= 1'b0;
      tile_open_q <= 1'b1;
    end else if (open_q && !tile_active_i) begin
      open_q <= 1'b0;
      flush_q <= 1'b1;
      tile_open_q <= 1'b0;
    end else if (flush_q) begin
      if (rob_empty && inject_idle) begin
        flush_q <= 1'b0;
        tile_open_q <= 1'b1;
      end
    end else if (tile_active_i) begin
      open_q <= 1'b1;
    end
  end

  assign tile_open_o = tile_open_q;

  // Accept from the crossings only while open
  assign ar_ready_o  = ar_split_ready && open_q;
  assign aw_ready_o  = aw_collect_ready && open_q;
  assign w_ready_o   = w_collect_ready && open_q;

  // Split reads
  cld_ni_net_read_split #(
      .ax_t(ax_t)
  ) u_read_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (flush_q),
      .ar_i         (ar_i),
      .ar_valid_i   (ar_valid_i && open_q),
      .ar_ready_o   (ar_split_ready),
      .chunk_o      (rd_chunk),
      .chunk_valid_o(rd_chunk_valid),
      .chunk_ready_i(rd_issue)
  );

  // Collect write chunks
  cld_ni_net_write_collect #(
      .ax_t(ax_t),
      .wpack_t(wpack_t)
  ) u_write_collect (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (flush_q),
      .aw_i         (aw_i),
      .aw_valid_i   (aw_valid_i && open_q),
      .aw_ready_o   (aw_collect_ready),
      .w_i          (w_i),
      .w_valid_i    (w_valid_i && open_q),
      .w_ready_o    (w_collect_ready),
      .chunk_o      (wr_chunk),
      .chunk_valid_o(wr_chunk_valid),
      .chunk_ready_i(wr_issue),
      .chunk_keep_i (!wr_local),
      .release_i    (release_buffers),
      .data_o       (write_data)
  );

  // Find ordering hazards
  // A read waits for an older same-ID read that overlaps its bytes. A write waits for an
  // older same-ID write burst still owing an answer for the same block.
  assign wr_addr = {wr_chunk.block, BlockOffsetWidth'(0)};
  assign wr_page = wr_addr[AddrWidth-1:PageLow];
  assign wr_page_block = wr_addr[PageLow-1:BlockOffsetWidth];

  always_comb begin
    rd_hazard = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (rd_waiting[s] && slot_id_q[s] == rd_chunk.id &&
          slot_block_q[s] == rd_chunk.addr[AddrWidth-1:BlockOffsetWidth] &&
          slot_low_q[s] <= rd_chunk.last_byte &&
          rd_chunk.addr[BlockOffsetWidth-1:0] <= slot_high_q[s]) begin
        rd_hazard = 1'b1;
      end
    end
  end

  always_comb begin
    wr_hazard = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (wr_pending[e] && entry_id_q[e] == wr_chunk.id && entry_page_q[e] == wr_page &&
          entry_blocks_q[e][wr_page_block]) begin
        wr_hazard = 1'b1;
      end
    end
    // A burst that runs into the next page restarts its block record, once it is answered.
    if (!wr_chunk.first && wr_pending[open_entry_q] && entry_page_q[open_entry_q] != wr_page) begin
      wr_hazard = 1'b1;
    end
  end

  // Decode each stream
  cld_ni_net_decode #(
      .CFG(CFG)
  ) u_rd_decode (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (rd_chunk_valid),
      .issue_i         (rd_issue),
      .clear_i         (flush_q),
      .addr_i          (rd_chunk.addr),
      .qos_i           (rd_chunk.qos),
      .forbidden_i     (rd_chunk.forbidden),
      .hazard_i        (rd_hazard),
      .ap_table_i      (ap_table),
      .dest_valid_i    (dest_valid_i),
      .express_enable_i(express_enable),
      .qos_threshold_i (qos_threshold),
      .issuable_o      (rd_issuable),
      .local_o         (rd_local),
      .resp_o          (rd_resp),
      .unroutable_o    (rd_unroutable),
      .dst_o           (rd_dst),
      .express_o       (rd_lane)
  );

  cld_ni_net_decode #(
      .CFG(CFG)
  ) u_wr_decode (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (wr_chunk_valid),
      .issue_i         (wr_issue),
      .clear_i         (flush_q),
      .addr_i          (wr_addr),
      .qos_i           (wr_chunk.qos),
      .forbidden_i     (wr_chunk.forbidden),
      .hazard_i        (wr_hazard),
      .ap_table_i      (ap_table),
      .dest_valid_i    (dest_valid_i),
      .express_enable_i(express_enable),
      .qos_threshold_i (qos_threshold),
      .issuable_o      (wr_issuable),
      .local_o         (wr_local),
      .resp_o          (wr_resp),
      .unroutable_o    (wr_unroutable),
      .dst_o           (wr_dst),
      .express_o       (wr_lane)
  );

  // Issue one chunk per cycle
  assign issue_allowed = open_q && !flush_q && !drain_q;
  assign rd_can = issue_allowed && rd_issuable && rd_rsv_ready && (rd_local || desc_ready[rd_lane]);
  assign wr_can = issue_allowed && wr_issuable && wr_rsv_ready && (wr_local || desc_ready[wr_lane]);
  assign rd_issue = rd_can && (!wr_can || !prefer_write_q);
  assign wr_issue = wr_can && (!rd_can || prefer_write_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
    end else if (rd_issue || wr_issue) begin
      prefer_write_q <= rd_issue;
    end
  end

  // Build request headers
  always_comb begin
    rd_header = '0;
    rd_header.word_first = rd_chunk.addr[BlockOffsetWidth-1:WordOffsetWidth];
    rd_header.word_last = rd_chunk.last_byte[BlockOffsetWidth-1:WordOffsetWidth];
    rd_header.addr = rd_chunk.addr;
    rd_header.qos = rd_chunk.qos;
    rd_header.cache = rd_chunk.cache;
    rd_header.prot = rd_chunk.prot;
    rd_header.express = rd_lane;
    rd_header.tag = TagWidth'(rd_rsv_slot);
    rd_header.pkt_type = PktReadReq;
    rd_header.src = '{port: PortLocal, node: node_id_i};
    rd_header.dst = rd_dst;
  end

  always_comb begin
    wr_header = '0;
    wr_header.strb = wr_chunk.strb;
    wr_header.word_first = wr_chunk.word_first;
    wr_header.word_last = wr_chunk.word_last;
    wr_header.addr = {wr_chunk.block, wr_chunk.word_first, WordOffsetWidth'(0)};
    wr_header.qos = wr_chunk.qos;
    wr_header.cache = wr_chunk.cache;
    wr_header.prot = wr_chunk.prot;
    wr_header.express = wr_lane;
    wr_header.tag = {1'b1, (TagWidth - 1)'(wr_rsv_entry)};
    wr_header.pkt_type = PktWriteReq;
    wr_header.src = '{port: PortLocal, node: node_id_i};
    wr_header.dst = wr_dst;
  end

  always_comb begin
    desc = '0;
    desc_valid = '0;
    if (wr_issue) begin
      desc.header = wr_header;
      desc.write = 1'b1;
      desc.buffer = wr_chunk.buffer;
      desc_valid[wr_lane] = !wr_local;
    end else begin
      desc.header = rd_header;
      desc_valid[rd_lane] = rd_issue && !rd_local;
    end
  end

  // Record what later chunks must wait for
  // The records are read only under their waiting or pending bit, so they are not reset.
  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      slot_id_q[rd_rsv_slot] <= rd_chunk.id;
      slot_block_q[rd_rsv_slot] <= rd_chunk.addr[AddrWidth-1:BlockOffsetWidth];
      slot_low_q[rd_rsv_slot] <= rd_chunk.addr[BlockOffsetWidth-1:0];
      slot_high_q[rd_rsv_slot] <= rd_chunk.last_byte;
    end
    if (wr_issue) begin
      if (wr_chunk.first || entry_page_q[wr_rsv_entry] != wr_page) begin
        entry_id_q[wr_rsv_entry] <= wr_chunk.id;
        entry_page_q[wr_rsv_entry] <= wr_page;
        entry_blocks_q[wr_rsv_entry] <= BlocksPerPage'(1) << wr_page_block;
      end else begin
        entry_blocks_q[wr_rsv_entry][wr_page_block] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_entry_q <= '0;
    end else if (wr_issue) begin
      open_entry_q <= wr_rsv_entry;
    end
  end

  // Report unroutable destinations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unroute_q <= '0;
    end else begin
      unroute_q <= '0;
      if (rd_issue && rd_unroutable) begin
        unroute_q <= '{valid: 1'b1, node: node_id_i, dst: rd_dst};
      end else if (wr_issue && wr_unroutable) begin
        unroute_q <= '{valid: 1'b1, node: node_id_i, dst: wr_dst};
      end
    end
  end

  assign unroute_o = unroute_q;

  // Reorder buffer
  cld_ni_rob #(
      .CFG(CFG),
      .flit_t(flit_t),
      .rpack_t(rpack_t),
      .tile_b_t(tile_b_t)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_rsv_valid_i (rd_issue),
      .rd_rsv_ready_o (rd_rsv_ready),
      .rd_rsv_id_i    (rd_chunk.id),
      .rd_rsv_offset_i(rd_chunk.addr[BlockOffsetWidth-1:0]),
      .rd_rsv_size_i  (rd_chunk.size),
      .rd_rsv_beats_i (rd_chunk.beats),
      .rd_rsv_first_i (rd_chunk.first),
      .rd_rsv_last_i  (rd_chunk.last),
      .rd_rsv_local_i (rd_local),
      .rd_rsv_resp_i  (rd_resp),
      .rd_rsv_slot_o  (rd_rsv_slot),
      .wr_rsv_valid_i (wr_issue),
      .wr_rsv_ready_o (wr_rsv_ready),
      .wr_rsv_id_i    (wr_chunk.id),
      .wr_rsv_first_i (wr_chunk.first),
      .wr_rsv_last_i  (wr_chunk.last),
      .wr_rsv_local_i (wr_local),
      .wr_rsv_resp_i  (wr_resp),
      .wr_rsv_entry_o (wr_rsv_entry),
      .wr_cut_i       (flush_q),
      .rsp_flit_i     (rsp_flit),
      .r_valid_o      (r_valid_o),
      .r_ready_i      (r_ready_i),
      .r_o            (r_o),
      .b_valid_o      (b_valid_o),
      .b_ready_i      (b_ready_i),
      .b_o            (b_o),
      .flush_i        (flush_q),
      .rd_waiting_o   (rd_waiting),
      .wr_pending_o   (wr_pending),
      .empty_o        (rob_empty),
      .lat_rd_valid_o (lat_rd_valid),
      .lat_rd_o       (lat_rd),
      .lat_wr_valid_o (lat_wr_valid),
      .lat_wr_o       (lat_wr)
  );

  // Inject packets
  cld_ni_net_inject #(
      .flit_t  (flit_t),
      .credit_t(credit_t)
  ) u_inject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_i        (desc),
      .desc_valid_i  (desc_valid),
      .desc_ready_o  (desc_ready),
      .wdata_i       (write_data),
      .release_o     (release_buffers),
      .bucket_rate_i (bucket_rate),
      .bucket_depth_i(bucket_depth),
      .flit_o        (inj_flit_o),
      .credit_i      (inj_credit_i),
      .idle_o        (inject_idle)
  );

  // Eject responses
  cld_ni_net_eject #(
      .flit_t  (flit_t),
      .credit_t(credit_t)
  ) u_eject (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flit_i    (ej_flit_i),
      .credit_o  (ej_credit_o),
      .rsp_flit_o(rsp_flit)
  );

  // Report drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b1;
      idle_q  <= 1'b0;
    end else begin
      drain_q <= cfg_req_i.drain;
      idle_q  <= drain_q && inject_idle && (rd_waiting == '0) && (wr_pending == '0);
    end
  end

  assign idle_o = idle_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_issue && wr_issue))
  else $error("cld_ni_init_net: two chunks issued in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_issue || wr_issue) |-> !drain_q && open_q && !flush_q)
  else $error("cld_ni_init_net: chunk issued while drained or closed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ar_ready_o && ar_valid_i) || (aw_ready_o && aw_valid_i) ||
                   (w_ready_o && w_valid_i) |-> open_q)
  else $error("cld_ni_init_net: tile transfer accepted while the port is closed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (r_valid_o || b_valid_o) |-> !flush_q)
  else $error("cld_ni_init_net: response sent to a tile in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !tile_open_q |-> !open_q)
  else $error("cld_ni_init_net: port open while the crossings are held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_issue && !wr_chunk.first |-> wr_rsv_entry == open_entry_q)
  else $error("cld_ni_init_net: write chunk joined the wrong entry");
`endif

endmodule
