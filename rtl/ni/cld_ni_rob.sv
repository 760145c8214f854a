// Initiator reorder buffer

module cld_ni_rob
  import cld_pkg::*;
  import cld_ni_net_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type rpack_t = cld_rpack_t,
    parameter type tile_b_t = cld_tile_b_t,
    localparam int unsigned Slots = CFG.rob_read_slots,
    localparam int unsigned Entries = CFG.rob_write_entries,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned OffsetWidth = $clog2(BlockBytes),
    localparam int unsigned BeatsWidth = OffsetWidth + 1,
    localparam int unsigned LatencyWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Read chunk reservation
    input  logic                   rd_rsv_valid_i,
    output logic                   rd_rsv_ready_o,
    input  logic [TileIdWidth-1:0] rd_rsv_id_i,
    input  logic [OffsetWidth-1:0] rd_rsv_offset_i,
    input  logic [            2:0] rd_rsv_size_i,
    input  logic [ BeatsWidth-1:0] rd_rsv_beats_i,
    input  logic                   rd_rsv_first_i,
    input  logic                   rd_rsv_last_i,
    input  logic                   rd_rsv_local_i,
    input  logic [            1:0] rd_rsv_resp_i,
    output logic [  SlotWidth-1:0] rd_rsv_slot_o,

    // Write chunk reservation
    input  logic                   wr_rsv_valid_i,
    output logic                   wr_rsv_ready_o,
    input  logic [TileIdWidth-1:0] wr_rsv_id_i,
    input  logic                   wr_rsv_first_i,
    input  logic                   wr_rsv_last_i,
    input  logic                   wr_rsv_local_i,
    input  logic [            1:0] wr_rsv_resp_i,
    output logic [ EntryWidth-1:0] wr_rsv_entry_o,
    input  logic                   wr_cut_i,

    // Response flits from ejection
    // Route sideband and unused header fields are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input flit_t rsp_flit_i,
    // verilator lint_on UNUSEDSIGNAL

    // Tile responses
    output logic    r_valid_o,
    input  logic    r_ready_i,
    output rpack_t  r_o,
    output logic    b_valid_o,
    input  logic    b_ready_i,
    output tile_b_t b_o,

    // Tile reset and status
    input  logic                    flush_i,
    output logic [       Slots-1:0] rd_waiting_o,
    output logic [     Entries-1:0] wr_pending_o,
    output logic                    empty_o,
    output logic                    lat_rd_valid_o,
    output logic [LatencyWidth-1:0] lat_rd_o,
    output logic                    lat_wr_valid_o,
    output logic [LatencyWidth-1:0] lat_wr_o
);

  localparam int unsigned Ids = 2 ** TileIdWidth;
  localparam int unsigned MaxBurstChunks = 4096 / BlockBytes;
  localparam int unsigned PendingWidth = $clog2(MaxBurstChunks + 1);
  localparam int unsigned AgeWidth = 2;
  localparam int unsigned RspVcs = 3;
  localparam int unsigned DataWidth = WordBytes * 8;

  typedef logic [TileIdWidth-1:0] id_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [LatencyWidth-1:0] stamp_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [WordIndexWidth-1:0] word_t;
  typedef logic [WordsPerBlock-1:0][1:0] rresp_t;
  typedef logic [PendingWidth-1:0] pending_t;

  // Response severity, DECERR over SLVERR over OKAY
  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    if (a == RespDecErr || b == RespDecErr) return RespDecErr;
    if (a == RespSlvErr || b == RespSlvErr) return RespSlvErr;
    return RespOkay;
  endfunction

  function automatic age_t age_step(age_t age, logic wrap);
    return (wrap && age != 2'd2) ? age + 1'b1 : age;
  endfunction

  // A timestamp is one full timer period old once its age reaches two, or one with the timer
  // past it again, and the latency then saturates.
  function automatic stamp_t latency_of(stamp_t start, age_t age, stamp_t now);
    if (age >= 2'd2 || (age == 2'd1 && now >= start)) return '1;
    return now - start;
  endfunction

  // Time base
  stamp_t timer_q;
  logic timer_wrap;

  // Slot state
  logic [Slots-1:0] slot_busy_q;
  logic [Slots-1:0] slot_complete_q;
  logic [Slots-1:0] slot_waiting_q;
  cld_rob_slot_meta_t [Slots-1:0] slot_meta_q;
  rresp_t [Slots-1:0] slot_rresp_q;
  stamp_t [Slots-1:0] slot_stamp_q;
  age_t [Slots-1:0] slot_age_q;
  logic [Slots-1:0] slot_ready;
  logic [Ids-1:0] rd_nonempty;
  logic [Ids-1:0] rd_head_ready;
  slot_t [Ids-1:0] rd_head;
  logic slot_free_found;
  slot_t slot_free_index;
  logic rd_fire;

  // Entry state
  logic [Entries-1:0] entry_busy_q;
  logic [Entries-1:0] entry_closed_q;
  pending_t [Entries-1:0] entry_pending_q;
  logic [Entries-1:0][1:0] entry_resp_q;
  stamp_t [Entries-1:0] entry_stamp_q;
  age_t [Entries-1:0] entry_age_q;
  logic [Ids-1:0] wr_nonempty;
  entry_t [Ids-1:0] wr_head;
  // The B engine looks up its list heads itself and leaves these flags unused.
  // verilator lint_off UNUSEDSIGNAL
  logic [Ids-1:0] wr_head_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic entry_free_found;
  entry_t entry_free_index;
  logic [Entries-1:0] entry_reserve;
  logic [Entries-1:0] entry_answer;
  logic [Entries-1:0][1:0] entry_resp_d;
  pending_t [Entries-1:0] entry_pending_d;
  logic open_valid_q;
  entry_t open_entry_q;
  logic wr_fire;

  // Ejection
  // verilator lint_off UNUSEDSIGNAL
  cld_header_t rsp_header;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0] rsp_vc_index;
  logic [RspVcs-1:0] vc_active_q;
  slot_t [RspVcs-1:0] vc_slot_q;
  word_t [RspVcs-1:0] vc_word_q;
  word_t [RspVcs-1:0] vc_word_last_q;
  logic rsp_read_head;
  logic rsp_write;
  logic rsp_data;
  logic rsp_done;
  slot_t rsp_data_slot;
  word_t rsp_data_word;
  slot_t rsp_head_slot;
  entry_t rsp_entry;

  // Read engine
  logic load;
  id_t load_id;
  slot_t load_slot;
  logic chunk_done;
  slot_t done_slot;
  logic done_last;
  id_t done_id;
  logic slot_free;
  slot_t free_slot;
  logic read_busy;

  // B engine
  logic [Entries-1:0] entry_done;
  logic [Ids-1:0] wr_candidate;
  logic [Ids-1:0] wr_grant;
  id_t b_load_id;
  entry_t b_load_entry;
  logic b_take;
  logic b_load;
  logic b_valid_q;
  entry_t b_entry_q;
  logic b_leave;
  logic b_drop;
  logic b_lat_valid_q;
  stamp_t b_stamp_q;
  age_t b_age_q;
  tile_b_t b_q;

  // Count cycles
  assign timer_wrap = (timer_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // Find free slot and entry
  cld_ni_rob_pick #(
      .N(Slots)
  ) u_slot_pick (
      .free_i (~slot_busy_q),
      .found_o(slot_free_found),
      .index_o(slot_free_index)
  );

  cld_ni_rob_pick #(
      .N(Entries)
  ) u_entry_pick (
      .free_i (~entry_busy_q),
      .found_o(entry_free_found),
      .index_o(entry_free_index)
  );

  // Reservation handshakes
  assign rd_rsv_ready_o = slot_free_found;
  assign rd_rsv_slot_o = slot_free_index;
  assign rd_fire = rd_rsv_valid_i & rd_rsv_ready_o;

  assign wr_rsv_ready_o = wr_rsv_first_i ? entry_free_found : 1'b1;
  assign wr_rsv_entry_o = wr_rsv_first_i ? entry_free_index : open_entry_q;
  assign wr_fire = wr_rsv_valid_i & wr_rsv_ready_o;

  // Decode response flits
  assign rsp_header = cld_header_t'(rsp_flit_i.payload[HeaderWidth-1:0]);
  assign rsp_vc_index = 2'(rsp_flit_i.vc - VcRspEscape);
  assign rsp_read_head = rsp_flit_i.valid && rsp_flit_i.head && rsp_header.pkt_type == PktReadRsp;
  assign rsp_write = rsp_flit_i.valid && rsp_flit_i.head && rsp_header.pkt_type == PktWriteRsp;
  assign rsp_data = rsp_flit_i.valid && !rsp_flit_i.head;
  assign rsp_done = rsp_data && rsp_flit_i.tail;
  assign rsp_data_slot = vc_slot_q[rsp_vc_index];
  assign rsp_data_word = vc_word_q[rsp_vc_index];
  assign rsp_head_slot = rsp_header.tag[SlotWidth-1:0];
  assign rsp_entry = rsp_header.tag[EntryWidth-1:0];

  // Track packets per response VC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc_active_q <= '0;
    end else if (rsp_read_head) begin
      vc_active_q[rsp_vc_index] <= 1'b1;
    end else if (rsp_data) begin
      vc_active_q[rsp_vc_index] <= !rsp_flit_i.tail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_read_head) begin
      vc_slot_q[rsp_vc_index] <= rsp_head_slot;
      vc_word_q[rsp_vc_index] <= rsp_header.word_first;
      vc_word_last_q[rsp_vc_index] <= rsp_header.word_last;
    end else if (rsp_data) begin
      vc_word_q[rsp_vc_index] <= rsp_data_word + 1'b1;
    end
  end

  // Read data engine
  cld_ni_rob_read #(
      .SLOTS  (Slots),
      .rpack_t(rpack_t)
  ) u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .timer_i(timer_q),
      .timer_wrap_i(timer_wrap),
      .head_ready_i(rd_head_ready),
      .head_slot_i(rd_head),
      .load_o(load),
      .load_id_o(load_id),
      .meta_i(slot_meta_q),
      .rresp_i(slot_rresp_q),
      .stamp_i(slot_stamp_q),
      .age_i(slot_age_q),
      .word_valid_i(rsp_data),
      .word_slot_i(rsp_data_slot),
      .word_index_i(rsp_data_word),
      .word_data_i(rsp_flit_i.payload[DataWidth-1:0]),
      .done_o(chunk_done),
      .done_slot_o(done_slot),
      .done_last_o(done_last),
      .done_id_o(done_id),
      .free_o(slot_free),
      .free_slot_o(free_slot),
      .reserve_i(rd_fire),
      .reserve_slot_i(rd_rsv_slot_o),
      .r_valid_o(r_valid_o),
      .r_ready_i(r_ready_i),
      .r_o(r_o),
      .busy_o(read_busy),
      .lat_valid_o(lat_rd_valid_o),
      .lat_o(lat_rd_o)
  );

  assign load_slot = rd_head[load_id];

  // Update slots
  // A slot stays busy until the R entry that ends its chunk has left, so no reservation can
  // take it while its data is still in the read engine or its output queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_complete_q <= '0;
      slot_waiting_q <= '0;
    end else begin
      if (rd_fire) begin
        slot_busy_q[rd_rsv_slot_o] <= 1'b1;
        slot_complete_q[rd_rsv_slot_o] <= rd_rsv_local_i;
        slot_waiting_q[rd_rsv_slot_o] <= !rd_rsv_local_i;
      end
      if (rsp_done) begin
        slot_complete_q[rsp_data_slot] <= 1'b1;
        slot_waiting_q[rsp_data_slot]  <= 1'b0;
      end
      if (chunk_done) begin
        slot_complete_q[done_slot] <= 1'b0;
      end
      if (slot_free) begin
        slot_busy_q[free_slot] <= 1'b0;
      end
    end
  end

  // Store the chunk geometry and answers
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      slot_age_q[s] <= age_step(slot_age_q[s], timer_wrap);
    end
    if (rd_fire) begin
      slot_meta_q[rd_rsv_slot_o] <= '{
          offset: rd_rsv_offset_i,
          size: rd_rsv_size_i,
          beats: rd_rsv_beats_i,
          first: rd_rsv_first_i,
          last: rd_rsv_last_i,
          answered_here: rd_rsv_local_i
      };
      slot_rresp_q[rd_rsv_slot_o] <= {WordsPerBlock{rd_rsv_resp_i}};
      slot_stamp_q[rd_rsv_slot_o] <= timer_q;
      slot_age_q[rd_rsv_slot_o] <= AgeWidth'(timer_wrap);
    end
    if (rsp_read_head) begin
      for (int w = 0; w < WordsPerBlock; w++) begin
        // EXOKAY is never returned, because exclusives are plain accesses here
        slot_rresp_q[rsp_head_slot][w] <=
            (rsp_header.rresp[w] == RespExOkay) ? RespOkay : rsp_header.rresp[w];
      end
    end
  end

  // Mark the slots complete in the next cycle
  // The clear at the end of a chunk is left out. That slot left its list when it was loaded
  // and stays busy until its data has gone, so it is never the head of a list in the next cycle.
  always_comb begin
    slot_ready = slot_complete_q;
    if (rd_fire && rd_rsv_local_i) begin
      slot_ready[rd_rsv_slot_o] = 1'b1;
    end
    if (rsp_done) begin
      slot_ready[rsp_data_slot] = 1'b1;
    end
  end

  // Keep per-ID slot lists
  cld_ni_rob_list #(
      .ENTRIES(Slots),
      .IDS(Ids)
  ) u_rd_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(rd_fire),
      .push_id_i(rd_rsv_id_i),
      .push_index_i(rd_rsv_slot_o),
      .pop_i(load),
      .pop_id_i(load_id),
      .ready_i(slot_ready),
      .nonempty_o(rd_nonempty),
      .head_o(rd_head),
      .head_ready_o(rd_head_ready)
  );

  // Merge chunk answers into each entry
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_reserve[e] = wr_fire && wr_rsv_entry_o == entry_t'(e);
      entry_answer[e] = rsp_write && rsp_entry == entry_t'(e);
      entry_resp_d[e] = entry_resp_q[e];
      entry_pending_d[e] = entry_pending_q[e];
      if (entry_reserve[e] && wr_rsv_first_i) begin
        entry_resp_d[e] = RespOkay;
        entry_pending_d[e] = '0;
      end
      if (entry_reserve[e]) begin
        if (wr_rsv_local_i) begin
          entry_resp_d[e] = worst(entry_resp_d[e], wr_rsv_resp_i);
        end else begin
          entry_pending_d[e] = entry_pending_d[e] + 1'b1;
        end
      end
      if (entry_answer[e]) begin
        entry_resp_d[e] = worst(entry_resp_d[e], rsp_header.bresp);
        entry_pending_d[e] = entry_pending_d[e] - 1'b1;
      end
    end
  end

  // Update entries
  // An entry stays busy until its B response has left or a flush has discarded it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_busy_q <= '0;
      entry_closed_q <= '0;
      entry_pending_q <= '0;
      open_valid_q <= 1'b0;
      open_entry_q <= '0;
    end else begin
      entry_pending_q <= entry_pending_d;
      for (int e = 0; e < Entries; e++) begin
        if (entry_reserve[e] && wr_rsv_first_i) begin
          entry_busy_q[e]   <= 1'b1;
          entry_closed_q[e] <= 1'b0;
        end
        if (entry_reserve[e] && wr_rsv_last_i) begin
          entry_closed_q[e] <= 1'b1;
        end
        if (wr_cut_i && open_valid_q && open_entry_q == entry_t'(e)) begin
          entry_closed_q[e] <= 1'b1;
        end
        if ((b_leave && b_entry_q == entry_t'(e)) || (b_drop && b_load_entry == entry_t'(e))) begin
          entry_busy_q[e] <= 1'b0;
        end
      end
      if (wr_fire) begin
        open_valid_q <= !wr_rsv_last_i;
        open_entry_q <= wr_rsv_entry_o;
      end else if (wr_cut_i) begin
        open_valid_q <= 1'b0;
      end
    end
  end

  // Store answers and start times
  always_ff @(posedge clk_i) begin
    entry_resp_q <= entry_resp_d;
    for (int e = 0; e < Entries; e++) begin
      entry_age_q[e] <= age_step(entry_age_q[e], timer_wrap);
      if (entry_reserve[e] && wr_rsv_first_i) begin
        entry_stamp_q[e] <= timer_q;
        entry_age_q[e]   <= AgeWidth'(timer_wrap);
      end
    end
  end

  // Keep per-ID entry lists
  cld_ni_rob_list #(
      .ENTRIES(Entries),
      .IDS(Ids)
  ) u_wr_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wr_fire && wr_rsv_first_i),
      .push_id_i(wr_rsv_id_i),
      .push_index_i(wr_rsv_entry_o),
      .pop_i(b_load),
      .pop_id_i(b_load_id),
      .ready_i('0),
      .nonempty_o(wr_nonempty),
      .head_o(wr_head),
      .head_ready_o(wr_head_ready)
  );

  // Pick a finished burst
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_done[e] = entry_busy_q[e] && entry_closed_q[e] && (entry_pending_q[e] == '0);
    end
    for (int id = 0; id < Ids; id++) begin
      wr_candidate[id] = wr_nonempty[id] && entry_done[wr_head[id]];
    end
  end

  cld_arb_prio_age #(
      .N(Ids),
      .LEVELS(2)
  ) u_wr_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(wr_candidate),
      .level_i('0),
      .gnt_o(wr_grant),
      .update_i(b_load)
  );

  assign b_load_id = id_t'(onehot_index(64'(wr_grant)));

  assign b_load_entry = wr_head[b_load_id];
  assign b_take = !b_valid_q || b_ready_i || flush_i;
  assign b_load = b_take && (wr_candidate != '0);

  // Free entries with their B
  // A response that is loaded during a flush is discarded at once and frees its entry in the
  // same cycle as the one it replaces.
  assign b_leave = b_valid_q && (b_ready_i || flush_i);
  assign b_drop = b_load && flush_i;

  // Send the write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_lat_valid_q <= 1'b0;
    end else begin
      b_lat_valid_q <= b_load && !flush_i;
      if (b_load) begin
        b_valid_q <= !flush_i;
      end else if (b_take) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_entry_q <= b_load_entry;
      b_q.id <= b_load_id;
      b_q.resp <= entry_resp_q[b_load_entry];
      b_stamp_q <= entry_stamp_q[b_load_entry];
      b_age_q <= age_step(entry_age_q[b_load_entry], timer_wrap);
    end
  end

  // Measure the write latency
  // The subtraction is done one cycle after the response is picked, in the cycle it is
  // presented, to keep it out of the selection path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_wr_valid_o <= 1'b0;
    end else begin
      lat_wr_valid_o <= b_lat_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_lat_valid_q) begin
      lat_wr_o <= latency_of(b_stamp_q, b_age_q, timer_q);
    end
  end

  assign b_valid_o = b_valid_q && !flush_i;
  assign b_o = b_q;

  // Status
  assign rd_waiting_o = slot_waiting_q;
  for (genvar e = 0; e < Entries; e++) begin : gen_pending
    assign wr_pending_o[e] = entry_busy_q[e] && (entry_pending_q[e] != '0);
  end
  assign empty_o = (slot_busy_q == '0) && (entry_busy_q == '0) && !read_busy && !b_valid_q;

`ifndef SYNTHESIS
  // Assertions
  logic [Ids-1:0][15:0] rd_bursts_in_q;
  logic [Ids-1:0][15:0] rd_bursts_out_q;
  logic [Slots-1:0][15:0] slot_burst_q;
  logic [Ids-1:0][15:0] wr_bursts_in_q;
  logic [Ids-1:0][15:0] wr_bursts_out_q;
  logic [Entries-1:0][15:0] entry_burst_q;

  // Track words and burst order for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bursts_in_q <= '0;
      rd_bursts_out_q <= '0;
      slot_burst_q <= '0;
      wr_bursts_in_q <= '0;
      wr_bursts_out_q <= '0;
      entry_burst_q <= '0;
    end else begin
      if (rd_fire) begin
        slot_burst_q[rd_rsv_slot_o] <= rd_bursts_in_q[rd_rsv_id_i];
        if (rd_rsv_last_i) begin
          rd_bursts_in_q[rd_rsv_id_i] <= rd_bursts_in_q[rd_rsv_id_i] + 1'b1;
        end
      end
      if (chunk_done && done_last) begin
        rd_bursts_out_q[done_id] <= rd_bursts_out_q[done_id] + 1'b1;
      end
      if (wr_fire && wr_rsv_first_i) begin
        entry_burst_q[wr_rsv_entry_o] <= wr_bursts_in_q[wr_rsv_id_i];
        wr_bursts_in_q[wr_rsv_id_i]   <= wr_bursts_in_q[wr_rsv_id_i] + 1'b1;
      end
      if (b_load) begin
        wr_bursts_out_q[b_load_id] <= wr_bursts_out_q[b_load_id] + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire |-> !slot_busy_q[rd_rsv_slot_o])
  else $error("cld_ni_rob: slot reserved twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_fire && wr_rsv_first_i |-> !entry_busy_q[wr_rsv_entry_o])
  else $error("cld_ni_rob: entry reserved twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_fire && !wr_rsv_first_i |-> open_valid_q)
  else $error("cld_ni_rob: write chunk without an open entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_fire && wr_rsv_first_i |-> !open_valid_q)
  else $error("cld_ni_rob: write burst opened while another is open");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_fire || wr_fire) |-> !flush_i)
  else $error("cld_ni_rob: reservation during flush");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_fire |-> rd_rsv_beats_i != '0 && rd_rsv_size_i <= 3'd4)
  else $error("cld_ni_rob: bad read chunk geometry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_flit_i.valid |->
                   rsp_flit_i.vc >= VcRspEscape && rsp_flit_i.vc <= VcRspExpress)
  else $error("cld_ni_rob: request-class flit at the reorder buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_read_head |-> slot_waiting_q[rsp_head_slot] && !vc_active_q[rsp_vc_index] &&
                   !rsp_flit_i.tail && rsp_header.word_first <= rsp_header.word_last)
  else $error("cld_ni_rob: read response without its reserved slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_data |-> vc_active_q[rsp_vc_index] &&
                   rsp_data_word <= vc_word_last_q[rsp_vc_index] &&
                   rsp_flit_i.tail == (rsp_data_word == vc_word_last_q[rsp_vc_index]))
  else $error("cld_ni_rob: read data outside its packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_write |-> rsp_flit_i.tail && entry_busy_q[rsp_entry] &&
                   entry_pending_q[rsp_entry] != '0)
  else $error("cld_ni_rob: write response without its reserved entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_flit_i.valid && rsp_flit_i.head |-> rsp_read_head || rsp_write)
  else $error("cld_ni_rob: request packet at the reorder buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_free |-> slot_busy_q[free_slot])
  else $error("cld_ni_rob: slot freed twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (b_leave || b_drop) |-> entry_busy_q[b_leave ? b_entry_q : b_load_entry])
  else $error("cld_ni_rob: entry freed twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_fire && wr_rsv_first_i |->
                   !(b_valid_q && b_entry_q == wr_rsv_entry_o) &&
                   !(b_load && b_load_entry == wr_rsv_entry_o))
  else $error("cld_ni_rob: entry reserved while its B is still waiting to leave");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load |-> slot_busy_q[load_slot] && slot_complete_q[load_slot])
  else $error("cld_ni_rob: slot loaded before it was complete");

  for (genvar id = 0; id < Ids; id++) begin : gen_head_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rd_head_ready[id] == (rd_nonempty[id] && slot_complete_q[rd_head[id]]))
    else $error("cld_ni_rob: head ready flag differs from the head's slot");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load && slot_meta_q[load_slot].first && !flush_i |->
                   slot_burst_q[load_slot] == rd_bursts_out_q[load_id] +
                   16'(chunk_done && done_last && done_id == load_id))
  else $error("cld_ni_rob: read bursts of one ID out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_load |-> entry_burst_q[b_load_entry] == wr_bursts_out_q[b_load_id])
  else $error("cld_ni_rob: write responses of one ID out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_fire && !wr_rsv_local_i && !wr_rsv_first_i |->
                   entry_pending_q[wr_rsv_entry_o] != '1)
  else $error("cld_ni_rob: pending count overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o && !b_ready_i |=> flush_i || (b_valid_o && $stable(
      b_o
  )))
  else $error("cld_ni_rob: B output changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_fire && rsp_read_head |-> rd_rsv_slot_o != rsp_head_slot)
  else $error("cld_ni_rob: response for a slot being reserved");
`endif

endmodule
