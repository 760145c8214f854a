// Reorder buffer testbench

module cld_rob_tb;
  import cld_pkg::*;
  import cld_rob_model_pkg::*;

  localparam cld_cfg_t CFG = CldDefaultCfg;
  localparam int unsigned Slots = CFG.rob_read_slots;
  localparam int unsigned Entries = CFG.rob_write_entries;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned OffsetWidth = $clog2(BlockBytes);
  localparam int unsigned BeatsWidth = OffsetWidth + 1;
  localparam int unsigned LatencyWidth = 16;
  localparam int unsigned StallLimit = 5000;
  localparam longint CycleLimit = 2000000;
  localparam int unsigned RspVcs = 3;

  // Network answer still owed for a reserved chunk
  typedef struct {
    bit write;
    int tag;
    int word_first;
    int word_last;
    int serial;
    int id;
  } owed_t;

  // Clock, reset and DUT ports
  logic clk = 0;
  logic rst_n = 1;
  always #1000 clk = ~clk;

  logic rd_rsv_valid;
  logic rd_rsv_ready;
  logic [TileIdWidth-1:0] rd_rsv_id;
  logic [OffsetWidth-1:0] rd_rsv_offset;
  logic [2:0] rd_rsv_size;
  logic [BeatsWidth-1:0] rd_rsv_beats;
  logic rd_rsv_first;
  logic rd_rsv_last;
  logic rd_rsv_local;
  logic [1:0] rd_rsv_resp;
  logic [SlotWidth-1:0] rd_rsv_slot;
  logic wr_rsv_valid;
  logic wr_rsv_ready;
  logic [TileIdWidth-1:0] wr_rsv_id;
  logic wr_rsv_first;
  logic wr_rsv_last;
  logic wr_rsv_local;
  logic [1:0] wr_rsv_resp;
  logic [EntryWidth-1:0] wr_rsv_entry;
  logic wr_cut;
  cld_flit_t rsp_flit;
  logic r_valid;
  logic r_ready;
  cld_rpack_t r_data;
  logic b_valid;
  logic b_ready;
  cld_tile_b_t b_data;
  logic flush;
  logic [Slots-1:0] rd_waiting;
  logic [Entries-1:0] wr_pending;
  logic empty;
  logic lat_rd_valid;
  logic [LatencyWidth-1:0] lat_rd;
  logic lat_wr_valid;
  logic [LatencyWidth-1:0] lat_wr;

  cld_ni_rob #(
      .CFG(CFG)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_rsv_valid_i(rd_rsv_valid),
      .rd_rsv_ready_o(rd_rsv_ready),
      .rd_rsv_id_i(rd_rsv_id),
      .rd_rsv_offset_i(rd_rsv_offset),
      .rd_rsv_size_i(rd_rsv_size),
      .rd_rsv_beats_i(rd_rsv_beats),
      .rd_rsv_first_i(rd_rsv_first),
      .rd_rsv_last_i(rd_rsv_last),
      .rd_rsv_local_i(rd_rsv_local),
      .rd_rsv_resp_i(rd_rsv_resp),
      .rd_rsv_slot_o(rd_rsv_slot),
      .wr_rsv_valid_i(wr_rsv_valid),
      .wr_rsv_ready_o(wr_rsv_ready),
      .wr_rsv_id_i(wr_rsv_id),
      .wr_rsv_first_i(wr_rsv_first),
      .wr_rsv_last_i(wr_rsv_last),
      .wr_rsv_local_i(wr_rsv_local),
      .wr_rsv_resp_i(wr_rsv_resp),
      .wr_rsv_entry_o(wr_rsv_entry),
      .wr_cut_i(wr_cut),
      .rsp_flit_i(rsp_flit),
      .r_valid_o(r_valid),
      .r_ready_i(r_ready),
      .r_o(r_data),
      .b_valid_o(b_valid),
      .b_ready_i(b_ready),
      .b_o(b_data),
      .flush_i(flush),
      .rd_waiting_o(rd_waiting),
      .wr_pending_o(wr_pending),
      .empty_o(empty),
      .lat_rd_valid_o(lat_rd_valid),
      .lat_rd_o(lat_rd),
      .lat_wr_valid_o(lat_wr_valid),
      .lat_wr_o(lat_wr)
  );

  // Test state
  string test_name;
  string case_file;
  longint unsigned rng_state;
  rob_model model;
  longint cycles;
  longint last_progress;
  int errors;

  read_chunk_t read_stream[$];
  write_chunk_t write_stream[$];
  string read_names[$];
  string write_names[$];
  owed_t owed[$];
  owed_t forced[$];
  cld_flit_t vc_flits[RspVcs][$];

  // Stimulus settings
  int r_ready_percent;
  int b_ready_percent;
  int answer_percent;
  int error_percent;
  int local_percent;
  int id_count;
  int order_mode;
  bit fixed_ready;
  bit fixed_r_ready;
  bit fixed_b_ready;
  bit random_answers;

  // Names of reserved chunks in directed cases
  int name_slot[string];
  int name_entry[string];
  int name_id[string];
  owed_t name_owed[string];
  string leaving_name;
  bit leaving_seen;
  longint name_cycle[string];
  longint slot_left[int];
  longint entry_left[int];

  bit flush_start;
  bit flush_on;

  event tick;

  // Seeded generator
  function automatic int unsigned rand_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand_next() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rand_next() % 100) < percent;
  endfunction

  function automatic word_t rand_word();
    word_t w;
    for (int i = 0; i < WordBytes * 8 / 32; i++) w[i*32+:32] = rand_next();
    return w;
  endfunction

  function automatic logic [1:0] rand_resp();
    int pick;
    if (!chance(error_percent)) return chance(10) ? RespExOkay : RespOkay;
    pick = rand_range(0, 1);
    return pick == 0 ? RespSlvErr : RespDecErr;
  endfunction

  // Build the flits of one answer
  function automatic void build_packet(owed_t o, int vc);
    cld_header_t header;
    cld_flit_t flit;
    word_t data[WordsPerBlock];
    logic [1:0] rresp[WordsPerBlock];
    header = '0;
    header.word_first = o.word_first[1:0];
    header.word_last = o.word_last[1:0];
    if (o.write) begin
      header.pkt_type = PktWriteRsp;
      header.tag = {2'b10, o.tag[TagWidth-3:0]};
      header.bresp = rand_resp();
    end else begin
      header.pkt_type = PktReadRsp;
      header.tag = {1'b0, o.tag[TagWidth-2:0]};
      for (int w = 0; w < WordsPerBlock; w++) begin
        data[w] = rand_word();
        rresp[w] = rand_resp();
        header.rresp[w] = rresp[w];
      end
    end
    flit = '0;
    flit.valid = 1;
    flit.vc = VcRspEscape + cld_vc_t'(vc);
    flit.head = 1;
    flit.tail = o.write;
    flit.payload[HeaderWidth-1:0] = header;
    vc_flits[vc].push_back(flit);
    if (!o.write) begin
      for (int w = o.word_first; w <= o.word_last; w++) begin
        flit = '0;
        flit.valid = 1;
        flit.vc = VcRspEscape + cld_vc_t'(vc);
        flit.tail = (w == o.word_last);
        flit.payload[WordBytes*8-1:0] = data[w];
        vc_flits[vc].push_back(flit);
      end
      model.answer_read(o.tag, data, rresp);
    end else begin
      if ($test$plusargs("trace"))
        $display("[%0d] answer entry %0d bresp %0d", cycles, o.tag, header.bresp);
      model.answer_write(o.tag, header.bresp);
    end
  endfunction

  // Pick the next owed answer by the order policy
  function automatic int pick_owed();
    int best;
    if (owed.size() == 0) return -1;
    case (order_mode)
      1: return owed.size() - 1;
      2: return 0;
      3: begin
        best = rand_range(0, owed.size() - 1);
        foreach (owed[i]) if (owed[i].id != owed[owed.size()-1].id) return i;
        return best;
      end
      default: return rand_range(0, owed.size() - 1);
    endcase
  endfunction

  // Hold the last entry of a named chunk at the output
  function automatic bit holding_last();
    if (leaving_name == "" || !name_slot.exists(leaving_name)) return 0;
    if (!model.slot_owner.exists(name_slot[leaving_name])) return 0;
    return model.slot_owner[name_slot[leaving_name]].sent + 1 ==
        model.slot_owner[name_slot[leaving_name]].expected.size();
  endfunction

  // Drive the DUT inputs for the coming edge
  task automatic drive();
    read_chunk_t rc;
    write_chunk_t wc;
    int index;
    int vc;
    int start;

    // Start owed answers on idle VCs
    for (int v = 0; v < RspVcs; v++) begin
      if (vc_flits[v].size() == 0 && forced.size() != 0) begin
        build_packet(forced.pop_front(), v);
      end else if (vc_flits[v].size() == 0 && random_answers && chance(answer_percent)) begin
        index = pick_owed();
        if (index >= 0) begin
          build_packet(owed[index], v);
          owed.delete(index);
        end
      end
    end

    // Send one flit from a busy VC
    rsp_flit <= '0;
    start = rand_range(0, RspVcs - 1);
    for (int k = 0; k < RspVcs; k++) begin
      vc = (start + k) % RspVcs;
      if (vc_flits[vc].size() != 0) begin
        rsp_flit <= vc_flits[vc].pop_front();
        break;
      end
    end

    // Raise a flush with its cut before anything else is offered
    wr_cut <= 0;
    if (flush_start) begin
      flush_start = 0;
      flush_on = 1;
      flush  <= 1;
      wr_cut <= 1;
      read_stream.delete();
      read_names.delete();
      write_stream.delete();
      write_names.delete();
      model.flush();
    end

    // Offer reservations
    rd_rsv_valid <= 0;
    if (!flush_on && rst_n && read_stream.size() != 0) begin
      rc = read_stream[0];
      rd_rsv_valid <= 1;
      rd_rsv_id <= rc.id[TileIdWidth-1:0];
      rd_rsv_offset <= rc.offset[OffsetWidth-1:0];
      rd_rsv_size <= rc.size[2:0];
      rd_rsv_beats <= rc.beats[BeatsWidth-1:0];
      rd_rsv_first <= rc.first;
      rd_rsv_last <= rc.last;
      rd_rsv_local <= rc.local_answer;
      rd_rsv_resp <= rc.local_resp;
    end
    wr_rsv_valid <= 0;
    if (!flush_on && rst_n && write_stream.size() != 0) begin
      wc = write_stream[0];
      wr_rsv_valid <= 1;
      wr_rsv_id <= wc.id[TileIdWidth-1:0];
      wr_rsv_first <= wc.first;
      wr_rsv_last <= wc.last;
      wr_rsv_local <= wc.local_answer;
      wr_rsv_resp <= wc.local_resp;
    end

    // Stall the outputs
    r_ready <= fixed_ready ? fixed_r_ready && !holding_last() : chance(r_ready_percent);
    b_ready <= fixed_ready ? fixed_b_ready && !name_entry.exists(
        leaving_name
    ) : chance(
        b_ready_percent
    );
  endtask

  // Record the handshakes of the coming edge
  task automatic sample ();
    read_chunk_t rc;
    write_chunk_t wc;
    owed_t o;
    string name;
    read_record leaving;

    if (!rst_n) return;
    if (flush && (r_valid || b_valid)) begin
      errors++;
      $display("ERROR %s: output valid during flush (R %0b, B %0b)", test_name, r_valid, b_valid);
    end

    // Reservations first, because a slot or entry that frees at this edge must not be taken
    // at it
    if (rd_rsv_valid && rd_rsv_ready) begin
      rc   = read_stream.pop_front();
      name = read_names.pop_front();
      if ($test$plusargs("trace"))
        $display(
            "[%0d] rd rsv id %0d off %0d size %0d beats %0d first %0b last %0b local %0b slot %0d",
            cycles,
            rc.id,
            rc.offset,
            rc.size,
            rc.beats,
            rc.first,
            rc.last,
            rc.local_answer,
            rd_rsv_slot
        );
      model.reserve_read(rc, int'(rd_rsv_slot));
      if (name != "") begin
        name_slot[name]  = int'(rd_rsv_slot);
        name_id[name]    = rc.id;
        name_cycle[name] = cycles;
      end
      if (!rc.local_answer) begin
        o.write = 0;
        o.tag = int'(rd_rsv_slot);
        o.word_first = first_word(rc);
        o.word_last = last_word(rc);
        o.serial = model.serial;
        o.id = rc.id;
        if (random_answers) owed.push_back(o);
        else if (name != "") name_owed[name] = o;
      end
      last_progress = cycles;
    end

    if (wr_rsv_valid && wr_rsv_ready) begin
      wc   = write_stream.pop_front();
      name = write_names.pop_front();
      if ($test$plusargs("trace"))
        $display(
            "[%0d] wr rsv id %0d first %0b last %0b local %0b entry %0d",
            cycles,
            wc.id,
            wc.first,
            wc.last,
            wc.local_answer,
            wr_rsv_entry
        );
      model.reserve_write(wc, int'(wr_rsv_entry));
      if (name != "") begin
        name_entry[name] = int'(wr_rsv_entry);
        name_id[name] = wc.id;
        name_cycle[name] = cycles;
      end
      if (!wc.local_answer) begin
        o.write = 1;
        o.tag = int'(wr_rsv_entry);
        o.word_first = 0;
        o.word_last = 0;
        o.serial = model.serial;
        o.id = wc.id;
        if (random_answers) owed.push_back(o);
        else if (name != "") name_owed[name] = o;
      end
      last_progress = cycles;
    end

    // Spot the last entry of a named chunk waiting at the output
    if (leaving_name != "" && r_valid && name_slot.exists(
            leaving_name
        ) && model.slot_owner.exists(
            name_slot[leaving_name]
        ) && model.slot_owner[name_slot[leaving_name]].sent + 1 ==
            model.slot_owner[name_slot[leaving_name]].expected.size())
      leaving_seen = 1;
    if (leaving_name != "" && b_valid && name_entry.exists(
            leaving_name
        ) && int'(b_data.id) == name_id[leaving_name])
      leaving_seen = 1;

    if (r_valid && r_ready && !flush) begin
      if ($test$plusargs("trace"))
        $display(
            "[%0d] R id %0d second %0b half %b resp %h last %b",
            cycles,
            r_data.id,
            r_data.second,
            r_data.half,
            r_data.resp,
            r_data.last
        );
      leaving = null;
      if (model.read_queue[r_data.id].size() != 0) leaving = model.read_queue[r_data.id][0];
      model.check_r(r_data);
      if (leaving != null && leaving.answered && leaving.sent == leaving.expected.size())
        slot_left[leaving.slot] = cycles;
      last_progress = cycles;
    end

    if (b_valid && b_ready && !flush) begin
      if ($test$plusargs("trace"))
        $display("[%0d] B id %0d resp %0d", cycles, b_data.id, b_data.resp);
      if (model.write_queue[b_data.id].size() != 0)
        entry_left[model.write_queue[b_data.id][0].entry] = cycles;
      model.check_b(b_data);
      last_progress = cycles;
    end

  endtask

  // Cycle loop
  initial begin
    rd_rsv_valid = 0;
    wr_rsv_valid = 0;
    wr_cut = 0;
    flush = 0;
    rsp_flit = '0;
    r_ready = 0;
    b_ready = 0;
    cycles = 0;
    last_progress = 0;
    forever begin
      @(negedge clk);
      cycles++;
      drive();
      #1;
      sample ();
      #1;
      ->tick;
      if (cycles > CycleLimit) begin
        $display("FAIL %s: cycle limit of %0d reached", test_name, CycleLimit);
        $fatal(1, "cycle limit");
      end
      if (cycles - last_progress > longint'(StallLimit)) begin
        $display("FAIL %s: no progress for %0d cycles (%0d slots, %0d entries live, empty_o %0b)",
                 test_name, StallLimit, model.live_slots(), model.live_entries(), empty);
        $fatal(1, "stall");
      end
    end
  end

  // Burst generation
  task automatic add_read_burst(int id, int chunks);
    read_chunk_t c;
    int step;
    int base;
    int most;
    for (int k = 0; k < chunks; k++) begin
      c.id = id;
      c.size = rand_range(0, 4);
      step = 1 << c.size;
      c.offset = chance(20) ? rand_range(0, BlockBytes - 1) :
          rand_range(0, BlockBytes / step - 1) * step;
      base = (c.offset / step) * step;
      most = (BlockBytes - base) / step;
      if (most > 32) most = 32;
      c.beats = chance(20) ? 1 : rand_range(1, most);
      c.first = (k == 0);
      c.last = (k == chunks - 1);
      c.local_answer = chance(local_percent);
      c.local_resp = chance(50) ? RespSlvErr : RespDecErr;
      read_stream.push_back(c);
      read_names.push_back("");
    end
  endtask

  task automatic add_write_burst(int id, int chunks);
    write_chunk_t c;
    for (int k = 0; k < chunks; k++) begin
      c.id = id;
      c.first = (k == 0);
      c.last = (k == chunks - 1);
      c.local_answer = chance(local_percent);
      c.local_resp = chance(50) ? RespSlvErr : RespDecErr;
      write_stream.push_back(c);
      write_names.push_back("");
    end
  endtask

  function automatic int burst_chunks();
    return chance(10) ? rand_range(5, 12) : rand_range(1, 4);
  endfunction

  // Wait until everything issued has left
  task automatic wait_drained();
    while (read_stream.size() != 0 || write_stream.size() != 0 || owed.size() != 0 ||
           forced.size() != 0 || !model.empty() || vc_flits[0].size() != 0 ||
           vc_flits[1].size() != 0 || vc_flits[2].size() != 0)
      @(tick);
    repeat (4) @(tick);
  endtask

  // Random traffic for a number of bursts
  task automatic random_traffic(int bursts);
    int issued;
    issued = 0;
    while (issued < bursts) begin
      @(tick);
      if (read_stream.size() < 8 && chance(50)) begin
        add_read_burst(rand_range(0, id_count - 1), burst_chunks());
        issued++;
      end
      if (write_stream.size() < 8 && chance(40)) begin
        add_write_burst(rand_range(0, id_count - 1), burst_chunks());
        issued++;
      end
      if (issued % 200 == 0 && issued != 0)
        $display(
            "[%0d] %s: %0d bursts issued, %0d R and %0d B checked",
            cycles,
            test_name,
            issued,
            model.r_checked,
            model.b_checked
        );
    end
  endtask

  // Tile reset: flush with a cut, then drain the owed answers
  task automatic flush_now();
    flush_start = 1;
    @(tick);
    while (owed.size() != 0 || vc_flits[0].size() != 0 || vc_flits[1].size() != 0 ||
           vc_flits[2].size() != 0 || !empty)
      @(tick);
    flush <= 0;
    flush_on = 0;
    model.retired_slot.delete();
    model.retired_entry.delete();
  endtask

  // Network reset in mid-traffic
  task automatic reset_now();
    rst_n <= 0;
    read_stream.delete();
    read_names.delete();
    write_stream.delete();
    write_names.delete();
    owed.delete();
    forced.delete();
    foreach (vc_flits[v]) vc_flits[v].delete();
    model.clear();
    repeat (3) @(tick);
    rst_n <= 1;
  endtask

  // Check that a named chunk took the slot or entry of an older one in the first cycle the
  // reuse rule allows
  function automatic void check_reuse(string name, string old_name);
    int index;
    int got;
    longint left;
    bit write;
    string kind;
    if (!name_cycle.exists(name) || !name_cycle.exists(old_name)) begin
      errors++;
      $display("ERROR %s: reuse of unknown chunk %s or %s", test_name, name, old_name);
      return;
    end
    write = name_entry.exists(old_name);
    kind  = write ? "entry" : "slot";
    index = write ? name_entry[old_name] : name_slot[old_name];
    got   = write ? name_entry[name] : name_slot[name];
    if (got != index) begin
      errors++;
      $display("ERROR %s: %s got %s %0d, not the %0d of %s", test_name, name, kind, got, index,
               old_name);
      return;
    end
    if (write ? !entry_left.exists(index) : !slot_left.exists(index)) begin
      errors++;
      $display("ERROR %s: the %s of %s was never freed by an output", test_name, kind, old_name);
      return;
    end
    left = write ? entry_left[index] : slot_left[index];
    if (name_cycle[name] != left + 1) begin
      errors++;
      $display("ERROR %s: %s reserved %s %0d in cycle %0d, %s left in cycle %0d", test_name, name,
               kind, index, name_cycle[name], old_name, left);
    end else begin
      $display("[%0d] %s: %s took %s %0d one cycle after %s left", cycles, test_name, name, kind,
               index, old_name);
    end
  endfunction

  // Directed case runner
  task automatic run_case(string path);
    int fd;
    string line;
    string command;
    string name;
    string old_name;
    string resp_text;
    int id;
    int first;
    int last;
    int count;
    int value;
    int fields;
    read_chunk_t rc;
    write_chunk_t wc;
    logic [1:0] resp;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s", test_name, path);
      $fatal(1, "missing case");
    end
    fixed_ready = 1;
    fixed_r_ready = 0;
    fixed_b_ready = 0;
    random_answers = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      command = "";
      fields  = $sscanf(line, "%s", command);
      $display("[%0d] %s: %s", cycles, test_name, line.substr(0, line.len() - 2));
      case (command)
        "rd", "wr": begin
          resp_text = "";
          fields =
              $sscanf(line, "%s %s %d %d %d local %s", command, name, id, first, last, resp_text);
          resp = resp_text == "SLVERR" ? RespSlvErr : RespDecErr;
          if (command == "rd") begin
            rc.id = id;
            rc.offset = 0;
            rc.size = 4;
            rc.beats = 8;
            rc.first = first[0];
            rc.last = last[0];
            rc.local_answer = fields == 6;
            rc.local_resp = resp;
            read_stream.push_back(rc);
            read_names.push_back(name);
            while (read_stream.size() != 0) @(tick);
          end else begin
            wc.id = id;
            wc.first = first[0];
            wc.last = last[0];
            wc.local_answer = fields == 6;
            wc.local_resp = resp;
            write_stream.push_back(wc);
            write_names.push_back(name);
            while (write_stream.size() != 0) @(tick);
          end
        end
        "fill": begin
          fields = $sscanf(line, "%s %d %d", command, count, id);
          for (int k = 0; k < count; k++) begin
            rc.id = id;
            rc.offset = 0;
            rc.size = 4;
            rc.beats = 8;
            rc.first = 1;
            rc.last = 1;
            rc.local_answer = 0;
            read_stream.push_back(rc);
            read_names.push_back($sformatf("fill%0d", k));
          end
          while (read_stream.size() != 0) @(tick);
        end
        "fill_wr": begin
          fields = $sscanf(line, "%s %d %d", command, count, id);
          for (int k = 0; k < count; k++) begin
            wc.id = id;
            wc.first = 1;
            wc.last = 1;
            wc.local_answer = 0;
            write_stream.push_back(wc);
            write_names.push_back($sformatf("fill_wr%0d", k));
          end
          while (write_stream.size() != 0) @(tick);
        end
        "reuse": begin
          fields = $sscanf(line, "%s %s %s", command, name, old_name);
          check_reuse(name, old_name);
        end
        "ans": begin
          fields = $sscanf(line, "%s %s %s", command, name, resp_text);
          if (!name_owed.exists(name)) begin
            errors++;
            $display("ERROR %s: no owed answer named %s", test_name, name);
          end else begin
            error_percent = resp_text == "OKAY" ? 0 : 100;
            forced.push_back(name_owed[name]);
            name_owed.delete(name);
            while (forced.size() != 0) @(tick);
          end
        end
        "ans_all": begin
          error_percent = 0;
          foreach (name_owed[n]) forced.push_back(name_owed[n]);
          name_owed.delete();
          while (forced.size() != 0) @(tick);
        end
        "rready": begin
          fields = $sscanf(line, "%s %d", command, value);
          fixed_r_ready = value[0];
        end
        "bready": begin
          fields = $sscanf(line, "%s %d", command, value);
          fixed_b_ready = value[0];
        end
        "wait": begin
          fields = $sscanf(line, "%s %d", command, value);
          repeat (value) @(tick);
        end
        "at_leave": begin
          fields = $sscanf(line, "%s %s", command, name);
          // Hold the output until the entry waits there, then let it go in the
          // cycle of the next command
          fixed_r_ready = 1;
          fixed_b_ready = 1;
          leaving_name = name;
          leaving_seen = 0;
          while (!leaving_seen) @(tick);
          leaving_name  = "";
          fixed_r_ready = 1;
          fixed_b_ready = 1;
        end
        "flush": begin
          fields = $sscanf(line, "%s %d", command, value);
          if (value != 0) begin
            flush_start = 1;
            @(tick);
          end else begin
            while (!empty) @(tick);
            flush <= 0;
            flush_on = 0;
            model.retired_slot.delete();
            model.retired_entry.delete();
            @(tick);
          end
        end
        "drain": begin
          fixed_r_ready = 1;
          fixed_b_ready = 1;
          foreach (name_owed[n]) forced.push_back(name_owed[n]);
          name_owed.delete();
          if (flush) begin
            while (forced.size() != 0 || !empty) @(tick);
          end else begin
            wait_drained();
          end
        end
        default: begin
          errors++;
          $display("ERROR %s: unknown command %s", test_name, command);
        end
      endcase
    end
    $fclose(fd);
  endtask

  // Test selection
  initial begin
    int seed;
    #1 rst_n = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    model = new(Slots, Entries, test_name);
    errors = 0;
    r_ready_percent = 90;
    b_ready_percent = 90;
    answer_percent = 60;
    error_percent = 5;
    local_percent = 5;
    id_count = 4;
    order_mode = 0;
    fixed_ready = 0;
    random_answers = 1;
    leaving_name = "";
    flush_start = 0;
    flush_on = 0;

    repeat (5) @(negedge clk);
    rst_n = 1;
    $display("[%0d] %s: seed %0d, out of reset", cycles, test_name, seed);

    case (test_name)
      "random": random_traffic(1500);
      "reverse": begin
        order_mode = 1;
        random_traffic(1500);
      end
      "interleave": begin
        order_mode = 3;
        id_count   = 2;
        random_traffic(1500);
      end
      "backpressure": begin
        r_ready_percent = 25;
        b_ready_percent = 25;
        random_traffic(1000);
      end
      "errors": begin
        error_percent = 40;
        local_percent = 25;
        random_traffic(1000);
      end
      "full": begin
        answer_percent  = 3;
        r_ready_percent = 50;
        random_traffic(1000);
      end
      "flush": begin
        for (int round = 0; round < 6; round++) begin
          random_traffic(rand_range(20, 120));
          $display("[%0d] %s: flush %0d starts", cycles, test_name, round);
          flush_now();
          $display("[%0d] %s: flush %0d ends", cycles, test_name, round);
          add_read_burst(0, 1);
          add_write_burst(0, 1);
        end
        random_traffic(100);
      end
      "reset": begin
        for (int round = 0; round < 4; round++) begin
          random_traffic(rand_range(20, 120));
          $display("[%0d] %s: reset %0d", cycles, test_name, round);
          reset_now();
          add_read_burst(1, 2);
          add_write_burst(1, 2);
        end
        random_traffic(100);
      end
      "case": begin
        if (!$value$plusargs("case=%s", case_file)) begin
          $display("FAIL %s: no +case given", test_name);
          $fatal(1, "missing case");
        end
        test_name  = case_file;
        model.name = case_file;
        run_case(case_file);
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1, "unknown test");
      end
    endcase

    fixed_ready = 0;
    r_ready_percent = 100;
    b_ready_percent = 100;
    wait_drained();
    if (!empty) begin
      errors++;
      $display("ERROR %s: empty_o low after every answer left", test_name);
    end

    errors += model.errors;
    if (errors == 0) begin
      $display("PASS %s after %0d cycles, %0d R entries and %0d B checked", test_name, cycles,
               model.r_checked, model.b_checked);
      $finish;
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
