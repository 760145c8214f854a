// Reorder buffer proof harness

module cld_rob_formal
  import cld_pkg::*;
  import cld_ni_net_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned MAX_CHUNKS = 2,
    // Proof tasks hold one side or the second ID off to reach deeper
    parameter bit READS = 1'b1,
    parameter bit WRITES = 1'b1,
    parameter bit TWO_IDS = 1'b1,
    parameter bit CHECKS = 1'b1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Free choices of the read splitter
    input logic       rd_valid_i,
    input logic       rd_id_i,
    input logic [1:0] rd_word_i,
    input logic       rd_pair_i,
    input logic       rd_last_i,
    input logic       rd_local_i,
    input logic [1:0] rd_resp_i,

    // Free choices of the write collector
    input logic       wr_valid_i,
    input logic       wr_id_i,
    input logic       wr_last_i,
    input logic       wr_local_i,
    input logic [1:0] wr_resp_i,

    // Free choices of the network
    input logic                       net_valid_i,
    input logic [                1:0] net_vc_i,
    input logic                       net_write_i,
    input logic [  $clog2(SLOTS)-1:0] net_slot_i,
    input logic [$clog2(ENTRIES)-1:0] net_entry_i,
    input logic [                1:0] net_resp_i,

    // Free choices of the tile
    input logic r_ready_i,
    input logic b_ready_i
);

  localparam cld_cfg_t RobCfg = '{
      mesh_x: CldDefaultCfg.mesh_x,
      mesh_y: CldDefaultCfg.mesh_y,
      num_regions: CldDefaultCfg.num_regions,
      regions: CldDefaultCfg.regions,
      flit_width: CldDefaultCfg.flit_width,
      tile_data_width: CldDefaultCfg.tile_data_width,
      region_data_width: CldDefaultCfg.region_data_width,
      rob_read_slots: SLOTS,
      rob_write_entries: ENTRIES,
      targ_entries: CldDefaultCfg.targ_entries,
      targ_express_entries: CldDefaultCfg.targ_express_entries,
      tile_fifo_depth: CldDefaultCfg.tile_fifo_depth,
      stream_flows: CldDefaultCfg.stream_flows,
      stream_slots: CldDefaultCfg.stream_slots
  };

  localparam int unsigned Ids = 2;
  localparam int unsigned SlotWidth = $clog2(SLOTS);
  localparam int unsigned EntryWidth = $clog2(ENTRIES);
  localparam int unsigned SeqWidth = 4;
  localparam int unsigned ChunkWidth = $clog2(MAX_CHUNKS + 1);
  localparam int unsigned RspVcs = 3;
  localparam int unsigned DataTagWidth = 8;
  localparam int unsigned PendingWidth = $clog2(4096 / BlockBytes + 1);

  // Narrow R entry with the fields of cld_rpack_t
  typedef struct packed {
    logic [TileIdWidth-1:0] id;
    logic [DataTagWidth-1:0] data;
    logic second;
    logic [1:0] half;
    logic [1:0][1:0] resp;
    logic [1:0] last;
  } rpack_t;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // Response severity, DECERR over SLVERR over OKAY
  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    if (a == RespDecErr || b == RespDecErr) return RespDecErr;
    if (a == RespSlvErr || b == RespSlvErr) return RespSlvErr;
    return RespOkay;
  endfunction

  // Data tag of a chunk; zero is left for chunks answered locally
  function automatic logic [DataTagWidth-1:0] tag_of(logic id, seq_t seq);
    return {2'b01, 1'b0, id, seq};
  endfunction

  // Reservation ports
  logic                                               rd_rsv_valid;
  logic                                               rd_rsv_ready;
  logic        [     TileIdWidth-1:0]                 rd_rsv_id;
  logic        [BlockOffsetWidth-1:0]                 rd_rsv_offset;
  logic        [ ChunkBeatsWidth-1:0]                 rd_rsv_beats;
  logic                                               rd_rsv_first;
  slot_t                                              rd_rsv_slot;
  logic                                               rd_fire;
  logic                                               wr_rsv_valid;
  logic                                               wr_rsv_ready;
  logic        [     TileIdWidth-1:0]                 wr_rsv_id;
  logic                                               wr_rsv_first;
  logic                                               wr_rsv_last;
  entry_t                                             wr_rsv_entry;
  logic                                               wr_fire;

  // Network and tile ports
  cld_flit_t                                          rsp_flit;
  cld_header_t                                        header;
  logic                                               r_valid;
  rpack_t                                             r_pack;
  logic                                               b_valid;
  cld_tile_b_t                                        b_pack;
  // verilator lint_off UNUSEDSIGNAL
  logic        [           SLOTS-1:0]                 rd_waiting;
  logic        [         ENTRIES-1:0]                 wr_pending;
  logic                                               empty;
  logic                                               lat_rd_valid;
  logic        [                15:0]                 lat_rd;
  logic                                               lat_wr_valid;
  logic        [                15:0]                 lat_wr;
  // verilator lint_on UNUSEDSIGNAL

  // Open bursts of the splitter and collector
  logic                                               rd_open_q;
  logic                                               rd_open_id_q;
  logic                                               wr_open_q;
  logic                                               wr_open_id_q;
  entry_t                                             wr_open_entry_q;
  logic        [      ChunkWidth-1:0]                 wr_chunks_q;

  // Reference state per slot
  logic        [           SLOTS-1:0]                 slot_held_q;
  logic        [           SLOTS-1:0]                 slot_asked_q;
  logic        [           SLOTS-1:0]                 slot_arrived_q;
  logic        [           SLOTS-1:0]                 slot_id_q;
  seq_t        [           SLOTS-1:0]                 slot_seq_q;
  logic        [           SLOTS-1:0][           1:0] slot_word_q;
  logic        [           SLOTS-1:0]                 slot_pair_q;
  logic        [           SLOTS-1:0]                 slot_last_q;
  logic        [           SLOTS-1:0]                 slot_local_q;
  logic        [           SLOTS-1:0][           1:0] slot_resp_q;

  // Reference state per write entry
  logic        [         ENTRIES-1:0]                 entry_held_q;
  logic        [         ENTRIES-1:0]                 entry_closed_q;
  logic        [         ENTRIES-1:0]                 entry_id_q;
  seq_t        [         ENTRIES-1:0]                 entry_seq_q;
  logic        [         ENTRIES-1:0][ChunkWidth-1:0] entry_asked_q;
  logic        [         ENTRIES-1:0][ChunkWidth-1:0] entry_answered_q;
  logic        [         ENTRIES-1:0][           1:0] entry_resp_q;

  // Per-ID order
  seq_t        [             Ids-1:0]                 rd_in_q;
  seq_t        [             Ids-1:0]                 rd_out_q;
  seq_t        [             Ids-1:0]                 wr_in_q;
  seq_t        [             Ids-1:0]                 wr_out_q;
  logic                                               r_open_q;
  logic        [     TileIdWidth-1:0]                 r_open_id_q;
  logic        [         ENTRIES-1:0][           1:0] entry_resp_next;

  // Network packets per response VC
  logic        [          RspVcs-1:0]                 vc_open_q;
  slot_t       [          RspVcs-1:0]                 vc_slot_q;
  logic                                               net_read;
  logic                                               net_write;
  logic                                               net_data;
  logic        [                 1:0]                 net_vc_index;

  // Matches at the tile outputs
  logic        [           SLOTS-1:0]                 r_match;
  logic        [         ENTRIES-1:0]                 b_match;
  slot_t                                              r_slot;
  entry_t                                             b_entry;

  // Checks
  logic                                               slot_reused;
  logic                                               entry_reused;
  logic                                               entry_wrong;
  logic                                               r_unknown;
  logic                                               r_early;
  logic                                               r_wrong;
  logic                                               r_interleave;
  logic                                               b_unknown;
  logic                                               b_early;
  logic                                               b_wrong;

  // Write-side invariants
  seq_t        [             Ids-1:0]                 wr_count;
  logic        [             Ids-1:0]                 b_hold;
  seq_t        [         ENTRIES-1:0]                 entry_offset;
  logic        [         ENTRIES-1:0]                 entry_listed;
  logic                                               wr_state_wrong;
  logic                                               wr_order_wrong;
  logic                                               wr_list_wrong;
  logic                                               wr_b_wrong;

  // Shape reservations from the free choices
  assign rd_rsv_valid = READS && rd_valid_i;
  assign rd_rsv_id = TileIdWidth'(rd_open_q ? rd_open_id_q : TWO_IDS && rd_id_i);
  assign rd_rsv_offset = {rd_word_i, 5'd0};
  assign rd_rsv_beats = rd_pair_i ? ChunkBeatsWidth'(2) : ChunkBeatsWidth'(1);
  assign rd_rsv_first = !rd_open_q;
  assign rd_fire = rd_rsv_valid && rd_rsv_ready;

  assign wr_rsv_valid = WRITES && wr_valid_i;
  assign wr_rsv_id = TileIdWidth'(wr_open_q ? wr_open_id_q : TWO_IDS && wr_id_i);
  assign wr_rsv_first = !wr_open_q;
  assign wr_rsv_last = wr_last_i || wr_chunks_q == ChunkWidth'(MAX_CHUNKS - 1);
  assign wr_fire = wr_rsv_valid && wr_rsv_ready;

  // Fold the fourth VC choice onto the first
  assign net_vc_index = (net_vc_i == 2'd3) ? 2'd0 : net_vc_i;

  // Return one flit from the network, packets of a VC in order, VCs in any order
  always_comb begin
    logic          open;
    cld_vc_t       vc;
    logic    [1:0] vc_index;
    vc_index = net_vc_index;
    vc = VcRspEscape + cld_vc_t'(vc_index);
    open = READS && vc_open_q[vc_index];
    header = '0;
    rsp_flit = '0;
    net_read = 1'b0;
    net_write = 1'b0;
    net_data = 1'b0;
    if (net_valid_i) begin
      if (open) begin
        net_data = 1'b1;
        rsp_flit.valid = 1'b1;
        rsp_flit.tail = 1'b1;
        rsp_flit.payload =
            FlitWidth'(tag_of(slot_id_q[vc_slot_q[vc_index]], slot_seq_q[vc_slot_q[vc_index]]));
      end else if (!(WRITES && net_write_i)) begin
        net_read = READS && slot_held_q[net_slot_i] && !slot_local_q[net_slot_i] && !slot_asked_q[net_slot_i];
        header.pkt_type = PktReadRsp;
        header.tag = cld_pkg::TagWidth'(net_slot_i);
        header.word_first = slot_word_q[net_slot_i];
        header.word_last = slot_word_q[net_slot_i];
        header.rresp = {WordsPerBlock{net_resp_i}};
        rsp_flit.valid = net_read;
        rsp_flit.head = 1'b1;
        rsp_flit.payload = FlitWidth'(header);
      end else begin
        net_write = WRITES && entry_held_q[net_entry_i] &&
            entry_answered_q[net_entry_i] != entry_asked_q[net_entry_i];
        header.pkt_type = PktWriteRsp;
        header.tag = cld_pkg::TagWidth'(net_entry_i);
        header.bresp = net_resp_i;
        rsp_flit.valid = net_write;
        rsp_flit.head = 1'b1;
        rsp_flit.tail = 1'b1;
        rsp_flit.payload = FlitWidth'(header);
      end
    end
    rsp_flit.vc = vc;
  end

  // Let the entry picker take fewer than eight entries
  // Its groups are eight wide in the product. The write proof runs at four entries, where
  // induction closes, and a group as wide as the entries gives the same lowest free index.
  // Only the proof sets it, because the simulator rejects a parameter expression here and its run
  // keeps eight entries.
`ifdef FORMAL
  defparam u_rob.u_entry_pick.GROUP = (ENTRIES < 8) ? ENTRIES : 8;
`endif

  cld_ni_rob #(
      .CFG(RobCfg),
      .rpack_t(rpack_t)
  ) u_rob (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_rsv_valid_i(rd_rsv_valid),
      .rd_rsv_ready_o(rd_rsv_ready),
      .rd_rsv_id_i(rd_rsv_id),
      .rd_rsv_offset_i(rd_rsv_offset),
      .rd_rsv_size_i(3'd4),
      .rd_rsv_beats_i(rd_rsv_beats),
      .rd_rsv_first_i(rd_rsv_first),
      .rd_rsv_last_i(rd_last_i),
      .rd_rsv_local_i(rd_local_i),
      .rd_rsv_resp_i(rd_resp_i),
      .rd_rsv_slot_o(rd_rsv_slot),
      .wr_rsv_valid_i(wr_rsv_valid),
      .wr_rsv_ready_o(wr_rsv_ready),
      .wr_rsv_id_i(wr_rsv_id),
      .wr_rsv_first_i(wr_rsv_first),
      .wr_rsv_last_i(wr_rsv_last),
      .wr_rsv_local_i(wr_local_i),
      .wr_rsv_resp_i(wr_resp_i),
      .wr_rsv_entry_o(wr_rsv_entry),
      .wr_cut_i(1'b0),
      .rsp_flit_i(rsp_flit),
      .r_valid_o(r_valid),
      .r_ready_i(r_ready_i),
      .r_o(r_pack),
      .b_valid_o(b_valid),
      .b_ready_i(b_ready_i),
      .b_o(b_pack),
      .flush_i(1'b0),
      .rd_waiting_o(rd_waiting),
      .wr_pending_o(wr_pending),
      .empty_o(empty),
      .lat_rd_valid_o(lat_rd_valid),
      .lat_rd_o(lat_rd),
      .lat_wr_valid_o(lat_wr_valid),
      .lat_wr_o(lat_wr)
  );

  // Find the chunk and burst that the tile outputs must carry next
  always_comb begin
    r_slot  = '0;
    b_entry = '0;
    for (int s = 0; s < SLOTS; s++) begin
      r_match[s] = slot_held_q[s] && TileIdWidth'(slot_id_q[s]) == r_pack.id &&
          r_pack.id < TileIdWidth'(Ids) && slot_seq_q[s] == rd_out_q[r_pack.id[0]];
      if (r_match[s]) r_slot = slot_t'(s);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      b_match[e] = entry_held_q[e] && TileIdWidth'(entry_id_q[e]) == b_pack.id &&
          b_pack.id < TileIdWidth'(Ids) && entry_seq_q[e] == wr_out_q[b_pack.id[0]];
      if (b_match[e]) b_entry = entry_t'(e);
    end
  end

  // Follow reservations, network answers and tile responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q <= 1'b0;
      rd_open_id_q <= 1'b0;
      r_open_q <= 1'b0;
      r_open_id_q <= '0;
      wr_open_q <= 1'b0;
      wr_open_id_q <= 1'b0;
      wr_open_entry_q <= '0;
      wr_chunks_q <= '0;
      slot_held_q <= '0;
      slot_asked_q <= '0;
      slot_arrived_q <= '0;
      entry_held_q <= '0;
      entry_closed_q <= '0;
      entry_asked_q <= '0;
      entry_answered_q <= '0;
      rd_in_q <= '0;
      rd_out_q <= '0;
      wr_in_q <= '0;
      wr_out_q <= '0;
      vc_open_q <= '0;
    end else begin
      if (rd_fire) begin
        rd_open_q <= !rd_last_i;
        rd_open_id_q <= rd_rsv_id[0];
        slot_held_q[rd_rsv_slot] <= 1'b1;
        slot_asked_q[rd_rsv_slot] <= 1'b0;
        slot_arrived_q[rd_rsv_slot] <= rd_local_i;
        rd_in_q[rd_rsv_id[0]] <= rd_in_q[rd_rsv_id[0]] + 1'b1;
      end
      if (wr_fire) begin
        wr_open_q <= !wr_rsv_last;
        wr_open_id_q <= wr_rsv_id[0];
        wr_open_entry_q <= wr_rsv_entry;
        wr_chunks_q <= wr_rsv_last ? '0 : wr_chunks_q + 1'b1;
        entry_closed_q[wr_rsv_entry] <= wr_rsv_last;
        if (wr_rsv_first) begin
          entry_held_q[wr_rsv_entry] <= 1'b1;
          entry_asked_q[wr_rsv_entry] <= ChunkWidth'(!wr_local_i);
          entry_answered_q[wr_rsv_entry] <= '0;
          wr_in_q[wr_rsv_id[0]] <= wr_in_q[wr_rsv_id[0]] + 1'b1;
        end else if (!wr_local_i) begin
          entry_asked_q[wr_rsv_entry] <= entry_asked_q[wr_rsv_entry] + 1'b1;
        end
      end
      if (net_read) begin
        vc_open_q[net_vc_index]  <= 1'b1;
        slot_asked_q[net_slot_i] <= 1'b1;
      end
      if (net_data) begin
        vc_open_q[net_vc_index] <= 1'b0;
        slot_arrived_q[vc_slot_q[net_vc_index]] <= 1'b1;
      end
      if (net_write) begin
        entry_answered_q[net_entry_i] <= entry_answered_q[net_entry_i] + 1'b1;
      end
      if (r_valid && r_ready_i && r_pack.id < TileIdWidth'(Ids)) begin
        rd_out_q[r_pack.id[0]] <= rd_out_q[r_pack.id[0]] + 1'b1;
        slot_held_q[r_slot] <= 1'b0;
      end
      if (r_valid && r_ready_i) begin
        r_open_q <= !(r_pack.last[0] || (r_pack.second && r_pack.last[1]));
        r_open_id_q <= r_pack.id;
      end
      if (b_valid && b_ready_i && b_pack.id < TileIdWidth'(Ids)) begin
        wr_out_q[b_pack.id[0]] <= wr_out_q[b_pack.id[0]] + 1'b1;
        entry_held_q[b_entry]  <= 1'b0;
      end
    end
  end

  // Store what each reservation and answer carries
  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      slot_id_q[rd_rsv_slot] <= rd_rsv_id[0];
      slot_seq_q[rd_rsv_slot] <= rd_in_q[rd_rsv_id[0]];
      slot_word_q[rd_rsv_slot] <= rd_word_i;
      slot_pair_q[rd_rsv_slot] <= rd_pair_i;
      slot_last_q[rd_rsv_slot] <= rd_last_i;
      slot_local_q[rd_rsv_slot] <= rd_local_i;
      slot_resp_q[rd_rsv_slot] <= rd_local_i ? rd_resp_i : RespOkay;
    end
    if (net_read) begin
      vc_slot_q[net_vc_index] <= net_slot_i;
      slot_resp_q[net_slot_i] <= (net_resp_i == RespExOkay) ? RespOkay : net_resp_i;
    end
    if (wr_fire && wr_rsv_first) begin
      entry_id_q[wr_rsv_entry]  <= wr_rsv_id[0];
      entry_seq_q[wr_rsv_entry] <= wr_in_q[wr_rsv_id[0]];
    end
    entry_resp_q <= entry_resp_next;
  end

  // Merge local and network answers into each burst's response
  always_comb begin
    entry_resp_next = entry_resp_q;
    if (wr_fire && wr_rsv_first) begin
      entry_resp_next[wr_rsv_entry] = RespOkay;
    end
    if (wr_fire && wr_local_i) begin
      entry_resp_next[wr_rsv_entry] = worst(entry_resp_next[wr_rsv_entry], wr_resp_i);
    end
    if (net_write) begin
      entry_resp_next[net_entry_i] = worst(entry_resp_next[net_entry_i], net_resp_i);
    end
  end

  // Evaluate the checks
  always_comb begin
    // Space is reserved before a request leaves
    slot_reused = rd_fire && slot_held_q[rd_rsv_slot];
    entry_reused = wr_fire && wr_rsv_first && entry_held_q[wr_rsv_entry];
    entry_wrong = wr_fire && !wr_rsv_first && wr_rsv_entry != wr_open_entry_q;

    // Read data leaves in per-ID order, once, after its answer
    r_unknown = r_valid && r_match == '0;
    r_early = r_valid && r_match != '0 && !slot_arrived_q[r_slot];
    r_wrong = r_valid && r_match != '0 &&
        (r_pack.second != slot_pair_q[r_slot] ||
         r_pack.data[DataTagWidth-1:0] != (slot_local_q[r_slot] ? '0 :
                                       tag_of(slot_id_q[r_slot], slot_seq_q[r_slot])) ||
        r_pack.resp[0] != slot_resp_q[r_slot] ||
        r_pack.last[0] != (slot_last_q[r_slot] && !slot_pair_q[r_slot]) ||
        (slot_pair_q[r_slot] &&
         (r_pack.resp[1] != slot_resp_q[r_slot] || r_pack.last[1] != slot_last_q[r_slot])));

    r_interleave = r_valid && r_open_q && r_pack.id != r_open_id_q;

    // Write responses leave in per-ID order, once, after every chunk has answered
    b_unknown = b_valid && b_match == '0;
    b_early = b_valid && b_match != '0 &&
        (!entry_closed_q[b_entry] || entry_answered_q[b_entry] != entry_asked_q[b_entry]);
    b_wrong = b_valid && b_match != '0 && b_pack.resp != entry_resp_q[b_entry];
  end

  // Relate the write side of the reorder buffer to the reference
  // The bursts of an ID that are held, in sequence order from wr_out_q, are the B register first
  // when it holds that ID and then the entry list from its head to its tail.
  always_comb begin
    wr_state_wrong = u_rob.entry_busy_q != entry_held_q ||
        u_rob.open_valid_q != wr_open_q || (!wr_open_q && wr_chunks_q != '0) ||
        (wr_open_q && (u_rob.open_entry_q != wr_open_entry_q || !entry_held_q[wr_open_entry_q] ||
                       entry_id_q[wr_open_entry_q] != wr_open_id_q ||
                       entry_seq_q[wr_open_entry_q] != wr_in_q[wr_open_id_q] - 1'b1 ||
                       32'(wr_chunks_q) >= MAX_CHUNKS ||
                       entry_asked_q[wr_open_entry_q] > wr_chunks_q));
    wr_order_wrong = 1'b0;
    wr_list_wrong = 1'b0;
    wr_b_wrong = 1'b0;

    for (int i = 0; i < Ids; i++) begin
      wr_count[i] = wr_in_q[i] - wr_out_q[i];
      b_hold[i]   = u_rob.b_valid_q && u_rob.b_q.id == TileIdWidth'(i);
    end

    // Check each held entry against the hardware
    for (int e = 0; e < ENTRIES; e++) begin
      entry_offset[e] = entry_seq_q[e] - wr_out_q[entry_id_q[e]];
      entry_listed[e] = entry_held_q[e] && !(b_hold[entry_id_q[e]] && entry_offset[e] == '0);
      if (entry_held_q[e]) begin
        if (u_rob.entry_closed_q[e] != entry_closed_q[e] ||
            entry_closed_q[e] == (wr_open_q && wr_open_entry_q == entry_t'(e)) ||
            entry_answered_q[e] > entry_asked_q[e] || 32'(entry_asked_q[e]) > MAX_CHUNKS ||
            u_rob.entry_pending_q[e] != PendingWidth'(entry_asked_q[e] - entry_answered_q[e]) ||
            u_rob.entry_resp_q[e] != entry_resp_q[e]) begin
          wr_state_wrong = 1'b1;
        end
        if (entry_offset[e] >= wr_count[entry_id_q[e]]) begin
          wr_order_wrong = 1'b1;
        end
        for (int g = 0; g < e; g++) begin
          if (entry_held_q[g] && entry_id_q[g] == entry_id_q[e] && entry_seq_q[g] == entry_seq_q[e]) begin
            wr_order_wrong = 1'b1;
          end
        end
      end
    end

    // Count the held bursts of each ID
    for (int i = 0; i < Ids; i++) begin
      logic [EntryWidth:0] held_count;
      held_count = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        held_count += (EntryWidth + 1)'(entry_held_q[e] && entry_id_q[e] == 1'(i));
      end
      if (32'(held_count) != 32'(wr_count[i])) begin
        wr_order_wrong = 1'b1;
      end
    end

    // Check the list of each ID
    for (int i = 0; i < 2 ** TileIdWidth; i++) begin
      if (i >= Ids) begin
        if (u_rob.u_wr_list.nonempty_q[i]) wr_list_wrong = 1'b1;
      end else begin
        if (u_rob.u_wr_list.nonempty_q[i] != (wr_count[i] != seq_t'(b_hold[i]))) begin
          wr_list_wrong = 1'b1;
        end
        if (u_rob.u_wr_list.nonempty_q[i] &&
            (!entry_held_q[u_rob.u_wr_list.head_q[i]] ||
             entry_id_q[u_rob.u_wr_list.head_q[i]] != 1'(i) ||
             entry_seq_q[u_rob.u_wr_list.head_q[i]] != wr_out_q[i] + seq_t'(b_hold[i]) ||
             !entry_held_q[u_rob.u_wr_list.tail_q[i]] ||
             entry_id_q[u_rob.u_wr_list.tail_q[i]] != 1'(i) ||
             entry_seq_q[u_rob.u_wr_list.tail_q[i]] != wr_in_q[i] - 1'b1)) begin
          wr_list_wrong = 1'b1;
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_listed[e] && entry_offset[e] != wr_count[entry_id_q[e]] - 1'b1 &&
          (!entry_held_q[u_rob.u_wr_list.next_q[e]] ||
           entry_id_q[u_rob.u_wr_list.next_q[e]] != entry_id_q[e] ||
           entry_seq_q[u_rob.u_wr_list.next_q[e]] != entry_seq_q[e] + 1'b1)) begin
        wr_list_wrong = 1'b1;
      end
    end

    // Check the B register
    if (u_rob.b_valid_q &&
        (u_rob.b_q.id >= TileIdWidth'(Ids) || !entry_held_q[u_rob.b_entry_q] ||
         TileIdWidth'(entry_id_q[u_rob.b_entry_q]) != u_rob.b_q.id ||
         entry_seq_q[u_rob.b_entry_q] != wr_out_q[u_rob.b_q.id[0]] ||
         !entry_closed_q[u_rob.b_entry_q] ||
         entry_answered_q[u_rob.b_entry_q] != entry_asked_q[u_rob.b_entry_q] ||
         u_rob.b_q.resp != entry_resp_q[u_rob.b_entry_q])) begin
      wr_b_wrong = 1'b1;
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

  // Reach two network chunks of one ID that arrive in reverse order and leave in order
  logic first_waiting;
  logic reversed_q;

  always_comb begin
    first_waiting = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_held_q[s] && !slot_local_q[s] && !slot_arrived_q[s] && !slot_id_q[s] &&
          slot_seq_q[s] == '0) begin
        first_waiting = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reversed_q <= 1'b0;
    end else if (net_data && !slot_id_q[vc_slot_q[net_vc_index]] &&
                 slot_seq_q[vc_slot_q[net_vc_index]] == seq_t'(1) && first_waiting) begin
      reversed_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (reversed_q && r_valid && r_ready_i && r_pack.id == '0 && rd_out_q[0] == seq_t'(1));
    end
  end

  // Read checks, bounded
  if (CHECKS && READS) begin : gen_read_checks
    always_comb begin
      if (started_q && rst_ni) begin
        assert (!slot_reused);
        assert (!r_unknown);
        assert (!r_early);
        assert (!r_wrong);
        assert (!r_interleave);
      end
    end
  end

  // Write checks and their invariants, proved by induction
  if (CHECKS && WRITES) begin : gen_write_checks
    always_comb begin
      if (started_q && rst_ni) begin
        assert (!entry_reused);
        assert (!entry_wrong);
        assert (!b_unknown);
        assert (!b_early);
        assert (!b_wrong);
        assert (!wr_state_wrong);
        assert (!wr_order_wrong);
        assert (!wr_list_wrong);
        assert (!wr_b_wrong);
      end
    end
  end
`endif

endmodule
