// Reorder buffer read engine

module cld_ni_rob_read
  import cld_pkg::*;
  import cld_ni_net_pkg::*;
#(
    parameter int unsigned SLOTS = 64,
    parameter type rpack_t = cld_rpack_t,
    localparam int unsigned SlotWidth = $clog2(SLOTS),
    localparam int unsigned Ids = 2 ** TileIdWidth,
    localparam int unsigned LatencyWidth = 16,
    localparam int unsigned AgeWidth = 2,
    localparam int unsigned DataWidth = WordBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic [LatencyWidth-1:0] timer_i,
    input logic timer_wrap_i,

    // Heads of the per-ID slot lists, flagged when complete
    input logic [Ids-1:0] head_ready_i,
    input logic [Ids-1:0][SlotWidth-1:0] head_slot_i,
    output logic load_o,
    output logic [TileIdWidth-1:0] load_id_o,

    // Slot contents
    input cld_rob_slot_meta_t [SLOTS-1:0] meta_i,
    input logic [SLOTS-1:0][WordsPerBlock-1:0][1:0] rresp_i,
    input logic [SLOTS-1:0][LatencyWidth-1:0] stamp_i,
    input logic [SLOTS-1:0][AgeWidth-1:0] age_i,

    // Response words from ejection
    input logic word_valid_i,
    input logic [SlotWidth-1:0] word_slot_i,
    input logic [WordIndexWidth-1:0] word_index_i,
    input logic [DataWidth-1:0] word_data_i,

    // Chunk read from the RAM
    output logic done_o,
    output logic [SlotWidth-1:0] done_slot_o,
    output logic done_last_o,
    output logic [TileIdWidth-1:0] done_id_o,

    // Slot free once its last entry has left
    output logic free_o,
    output logic [SlotWidth-1:0] free_slot_o,

    // Reservations, seen only by the checks
    // verilator lint_off UNUSEDSIGNAL
    input logic reserve_i,
    input logic [SlotWidth-1:0] reserve_slot_i,
    // verilator lint_on UNUSEDSIGNAL

    // Tile read data
    output logic r_valid_o,
    input logic r_ready_i,
    output rpack_t r_o,
    output logic busy_o,
    output logic lat_valid_o,
    output logic [LatencyWidth-1:0] lat_o
);

  localparam int unsigned OffsetWidth = BlockOffsetWidth;
  localparam int unsigned BeatsWidth = ChunkBeatsWidth;
  localparam int unsigned OutDepth = 3;

  typedef logic [TileIdWidth-1:0] id_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [LatencyWidth-1:0] stamp_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [WordIndexWidth-1:0] word_t;
  typedef logic [WordsPerBlock-1:0][1:0] rresp_t;

  // R entry with the slot it comes from
  typedef struct packed {
    rpack_t pack;
    logic   frees_slot;
    slot_t  slot;
  } out_entry_t;

  function automatic age_t age_step(age_t age, logic wrap);
    return (wrap && age != 2'd2) ? age + 1'b1 : age;
  endfunction

  function automatic stamp_t latency_of(stamp_t start, age_t age, stamp_t now);
    if (age >= 2'd2 || (age == 2'd1 && now >= start)) return '1;
    return now - start;
  endfunction

  logic [Ids-1:0] rd_candidate;
  logic [Ids-1:0] rd_grant;
  id_t load_id;
  slot_t load_slot;
  logic load_allowed;
  logic load_any;
  logic load;
  logic lock_valid_q;
  id_t lock_id_q;
  logic cur_valid_q;
  slot_t cur_slot_q;
  id_t cur_id_q;
  logic [OffsetWidth-1:0] cur_addr_q;
  logic [2:0] cur_size_q;
  logic [BeatsWidth-1:0] cur_left_q;
  logic cur_last_q;
  logic cur_local_q;
  rresp_t cur_rresp_q;
  stamp_t burst_stamp_q;
  age_t burst_age_q;
  logic [OffsetWidth:0] size_bytes;
  logic [OffsetWidth:0] beat_aligned;
  logic [OffsetWidth:0] pair_addr;
  // The carry of the address after a pair marks the end of the block and is not needed.
  // verilator lint_off UNUSEDSIGNAL
  logic [OffsetWidth:0] after_pair_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic pair;
  logic [BeatsWidth-1:0] beats_used;
  logic chunk_end;
  logic [WordsPerBlock-1:0] read_word;
  logic bank_conflict;
  logic out_space;
  logic issue;
  logic cur_finish;
  word_t cur_word;
  logic [WordsPerBlock-1:0] bank_write;
  logic [WordsPerBlock-1:0] bank_read;
  logic [WordsPerBlock-1:0][DataWidth-1:0] bank_rdata;
  logic form_valid_q;
  logic form_local_q;
  word_t form_word_q;
  logic form_frees_q;
  slot_t form_slot_q;
  rpack_t form_pack_q;
  out_entry_t form_entry;
  rpack_t issue_pack;
  logic [$clog2(OutDepth+1)-1:0] out_level;
  logic out_valid;
  logic out_push_ready;
  logic out_pop;
  out_entry_t out_head;

  // Candidate heads per ID
  // A burst is never interleaved, so while one is open only its ID may load.
  always_comb begin
    for (int id = 0; id < Ids; id++) begin
      rd_candidate[id] = head_ready_i[id] && (!lock_valid_q || flush_i || lock_id_q == id_t'(id));
    end
  end

  // Update the ages on every load opportunity
  // The grant is empty when no ID is a candidate, so this equals an update on a load and
  // keeps the arbiter off the late load signal.
  cld_arb_prio_age #(
      .N(Ids),
      .LEVELS(2)
  ) u_rd_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(rd_candidate),
      .level_i('0),
      .gnt_o(rd_grant),
      .update_i(load_allowed)
  );

  assign load_id = id_t'(onehot_index(64'(rd_grant)));

  // Select the loaded slot by the one-hot grant, to keep the encoder out of the path
  always_comb begin
    load_slot = '0;
    for (int id = 0; id < Ids; id++) begin
      load_slot |= head_slot_i[id] & {SlotWidth{rd_grant[id]}};
    end
  end
  assign load_allowed = !cur_valid_q || cur_finish;
  assign load_any = (rd_candidate != '0);
  assign load = load_allowed && load_any;

  // Form the next entry of the chunk
  assign size_bytes = (OffsetWidth + 1)'(1) << cur_size_q;
  assign beat_aligned = {1'b0, cur_addr_q} & ~(size_bytes - 1'b1);
  assign pair_addr = beat_aligned + size_bytes;
  assign after_pair_addr = pair_addr + size_bytes;
  assign cur_word = cur_addr_q[OffsetWidth-1-:WordIndexWidth];
  assign pair = (cur_left_q >= BeatsWidth'(2)) && !pair_addr[OffsetWidth] &&
      (pair_addr[OffsetWidth-1-:WordIndexWidth] == cur_word);
  assign beats_used = pair ? BeatsWidth'(2) : BeatsWidth'(1);
  assign chunk_end = (cur_left_q == beats_used);

  // Give ejection writes the bank
  // The ejection word arrives late in the cycle, so it only selects a compare that is
  // made ahead on the chunk registers.
  for (genvar w = 0; w < WordsPerBlock; w++) begin : gen_read_word
    assign read_word[w] = !cur_local_q && (cur_word == word_t'(w));
  end

  assign bank_conflict = word_valid_i && read_word[word_index_i];
  assign out_space = (32'(out_level) + 32'(form_valid_q)) < OutDepth;
  assign issue = cur_valid_q && out_space && !bank_conflict;
  assign cur_finish = issue && chunk_end;

  always_comb begin
    issue_pack = '0;
    issue_pack.id = cur_id_q;
    issue_pack.second = pair;
    issue_pack.half[0] = cur_addr_q[WordOffsetWidth-1];
    issue_pack.resp[0] = cur_rresp_q[cur_word];
    issue_pack.last[0] = cur_last_q && (cur_left_q == BeatsWidth'(1));
    if (pair) begin
      issue_pack.half[1] = pair_addr[WordOffsetWidth-1];
      issue_pack.resp[1] = cur_rresp_q[cur_word];
      issue_pack.last[1] = cur_last_q && (cur_left_q == BeatsWidth'(2));
    end
  end

  // Walk the current chunk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_left_q <= '0;
      lock_valid_q <= 1'b0;
      lock_id_q <= '0;
    end else begin
      if (load_allowed) begin
        cur_valid_q <= load_any;
        cur_left_q  <= meta_i[load_slot].beats;
      end else if (issue) begin
        cur_valid_q <= !chunk_end;
        cur_left_q  <= cur_left_q - beats_used;
      end
      if (load) begin
        lock_valid_q <= !meta_i[load_slot].last;
        lock_id_q <= load_id;
      end
      if (flush_i) begin
        lock_valid_q <= 1'b0;
      end
    end
  end

  // Load the chunk geometry
  // The chunk registers are written at every load opportunity, with or without a candidate.
  // They are unused while no chunk is open, and their enables then stay off the late load signal.
  always_ff @(posedge clk_i) begin
    if (load_allowed) begin
      cur_slot_q <= load_slot;
      cur_id_q <= load_id;
      cur_addr_q <= meta_i[load_slot].offset;
      cur_size_q <= meta_i[load_slot].size;
      cur_last_q <= meta_i[load_slot].last;
      cur_local_q <= meta_i[load_slot].answered_here;
      cur_rresp_q <= rresp_i[load_slot];
    end else if (issue) begin
      cur_addr_q <= pair ? after_pair_addr[OffsetWidth-1:0] : pair_addr[OffsetWidth-1:0];
    end
  end

  // Start the burst's latency count
  always_ff @(posedge clk_i) begin
    burst_age_q <= age_step(burst_age_q, timer_wrap_i);
    if (load && meta_i[load_slot].first) begin
      burst_stamp_q <= stamp_i[load_slot];
      burst_age_q   <= age_step(age_i[load_slot], timer_wrap_i);
    end
  end

  // Read the word from its bank
  for (genvar w = 0; w < WordsPerBlock; w++) begin : gen_bank
    assign bank_write[w] = word_valid_i && (word_index_i == word_t'(w));
    assign bank_read[w]  = issue && !cur_local_q && (cur_word == word_t'(w));

    cld_ram_1p #(
        .WORDS(SLOTS),
        .WIDTH(DataWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_write[w] | bank_read[w]),
        .we_i   (bank_write[w]),
        .addr_i (bank_write[w] ? word_slot_i : cur_slot_q),
        .wdata_i(word_data_i),
        .rdata_o(bank_rdata[w])
    );
  end

  // Form the entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_valid_q <= 1'b0;
      lat_valid_o  <= 1'b0;
    end else begin
      form_valid_q <= issue;
      lat_valid_o  <= issue && cur_last_q && chunk_end && !flush_i;
    end
  end

  // Take the entry fields in every cycle
  // They are read only with form_valid_q or lat_valid_o, so leaving the issue out of their
  // enables spares the late issue signal about sixty loads.
  always_ff @(posedge clk_i) begin
    form_local_q <= cur_local_q;
    form_word_q  <= cur_word;
    form_frees_q <= chunk_end;
    form_slot_q  <= cur_slot_q;
    form_pack_q  <= issue_pack;
    if (cur_valid_q && cur_last_q && chunk_end) begin
      lat_o <= latency_of(burst_stamp_q, burst_age_q, timer_i);
    end
  end

  // Attach the data
  always_comb begin
    form_entry.pack = form_pack_q;
    form_entry.pack.data = form_local_q ? '0 : bank_rdata[form_word_q];
    form_entry.frees_slot = form_frees_q;
    form_entry.slot = form_slot_q;
  end

  cld_fifo #(
      .T(out_entry_t),
      .DEPTH(OutDepth)
  ) u_r_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .push_valid_i(form_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i(form_entry),
      .pop_valid_o(out_valid),
      .pop_ready_i(r_ready_i | flush_i),
      .pop_data_o(out_head),
      .level_o(out_level)
  );

  assign r_valid_o = out_valid && !flush_i;
  assign r_o = out_head.pack;
  assign out_pop = out_valid && (r_ready_i || flush_i);

  // Free the slot with its last entry
  // The slot stays busy while its entries wait in the output queue. It is then free for a
  // reservation in the cycle after that entry leaves or is discarded by a flush.
  assign free_o = out_pop && out_head.frees_slot;
  assign free_slot_o = out_head.slot;

  assign load_o = load;
  assign load_id_o = load_id;
  assign done_o = cur_finish;
  assign done_slot_o = cur_slot_q;
  assign done_last_o = cur_last_q;
  assign done_id_o = cur_id_q;
  assign busy_o = cur_valid_q || form_valid_q || out_valid;

`ifndef SYNTHESIS
  // Assertions
  localparam int unsigned PipePtrWidth = $clog2(OutDepth + 1);
  localparam int unsigned PipeDepth = 2 ** PipePtrWidth;

  logic [SLOTS-1:0][WordsPerBlock-1:0] words_seen_q;
  slot_t [PipeDepth-1:0] pipe_slot_q;
  logic [PipePtrWidth-1:0] pipe_write_q;
  logic [PipePtrWidth-1:0] pipe_read_q;
  logic [PipePtrWidth:0] pipe_count_q;
  logic [SLOTS-1:0] pipe_holds;
  logic [WordsPerBlock-1:0] bank_read_q;

  // Track arrived words for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_seen_q <= '0;
    end else begin
      if (word_valid_i) begin
        words_seen_q[word_slot_i][word_index_i] <= 1'b1;
      end
      if (cur_finish) begin
        words_seen_q[cur_slot_q] <= '0;
      end
    end
  end

  // Note the banks read in the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_read_q <= '0;
    end else begin
      bank_read_q <= bank_read;
    end
  end

  // Follow the slots of entries between the RAM read and the R handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_slot_q  <= '0;
      pipe_write_q <= '0;
      pipe_read_q  <= '0;
      pipe_count_q <= '0;
    end else begin
      if (issue) begin
        pipe_slot_q[pipe_write_q] <= cur_slot_q;
        pipe_write_q <= pipe_write_q + 1'b1;
      end
      if (out_pop) begin
        pipe_read_q <= pipe_read_q + 1'b1;
      end
      pipe_count_q <= pipe_count_q + (PipePtrWidth + 1)'(issue) - (PipePtrWidth + 1)'(out_pop);
    end
  end

  always_comb begin
    pipe_holds = '0;
    for (int k = 0; k < PipeDepth; k++) begin
      if (32'(k) < 32'(pipe_count_q)) begin
        pipe_holds[pipe_slot_q[pipe_read_q+PipePtrWidth'(k)]] = 1'b1;
      end
    end
    if (cur_valid_q) begin
      pipe_holds[cur_slot_q] = 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !reserve_i || !pipe_holds[reserve_slot_i])
  else $error("cld_ni_rob_read: slot reserved while its data is still in the read pipeline");

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pipe_count_q) <= OutDepth)
  else $error("cld_ni_rob_read: more entries in flight than the output holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_pop |-> pipe_count_q != '0 && out_head.slot == pipe_slot_q[pipe_read_q])
  else $error("cld_ni_rob_read: entry left from the wrong slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue && !cur_local_q |-> words_seen_q[cur_slot_q][cur_word])
  else $error("cld_ni_rob_read: slot read before its word arrived");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   form_valid_q && !form_local_q |-> bank_read_q[form_word_q])
  else $error("cld_ni_rob_read: read data taken outside the cycle after its bank read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   word_valid_i && cur_valid_q |-> word_slot_i != cur_slot_q)
  else $error("cld_ni_rob_read: word written into the slot being read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) form_valid_q |-> out_push_ready)
  else $error("cld_ni_rob_read: R output overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_o && !r_ready_i |=> flush_i || (r_valid_o && $stable(
      r_o
  )))
  else $error("cld_ni_rob_read: R output changed while stalled");
`endif

endmodule
