// Initiator interface testbench

module cld_ni_init_tb;
  import cld_pkg::*;

  localparam cld_cfg_t CFG = CldDefaultCfg;
  localparam int unsigned NodeId = 30;
  localparam int unsigned TileHalfPeriod = 833;
  localparam int unsigned NocHalfPeriod = 1042;
  localparam longint StallLimit = 20000;
  localparam longint CycleLimit = 4000000;
  localparam int unsigned PoolBytes = 32768;
  localparam cld_endpoint_t LocalEndpoint = '{port: PortLocal, node: NodeId[NodeWidth-1:0]};

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [TileDataWidth-1:0] beat_t;
  typedef logic [TileDataWidth/8-1:0] beat_strb_t;

  typedef class burst_c;

  // One chunk as the model splits it
  class chunk_c;
    burst_c parent;
    addr_t block;
    addr_t first_addr;
    int word_first;
    int word_last;
    int low;
    int high;
    logic [BlockBytes-1:0] strb;
    logic [7:0] data[BlockBytes];
    int local_resp;
    cld_endpoint_t dst;
    bit unroutable;
    bit issued;
    bit answered;
    longint inject_cycle;
    longint answer_cycle;
  endclass

  class burst_c;
    bit write;
    logic [TileIdWidth-1:0] id;
    addr_t addr;
    int len;
    int size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    beat_t wdata[$];
    beat_strb_t wstrb[$];
    chunk_c chunks[$];
    int beat_chunk[$];
    bit forbidden;
    bit express;
    longint serial;
    int beats_done;
    int w_sent;
    bit net_cut;
    bit dead;
    bit slverr_seen;
    bit check_conflicts;
    bit built;
    bit queued;
    longint accept_cycle;
    addr_t blocks[$];
  endclass

  class response_c;
    cld_flit_t flits[$];
    chunk_c chunk;
    longint ready_at;
    cld_vc_t vc;
  endclass

  // Clocks, resets and seed
  logic clk_tile;
  logic clk_noc;
  logic rst_tile_n;
  logic rst_noc_n;
  string test_name;
  int unsigned seed;
  int unsigned rng_state;
  int errors;
  longint noc_cycle;
  longint tile_cycle;
  longint last_progress;

  initial begin
    clk_tile = 1'b0;
    forever #(TileHalfPeriod) clk_tile = ~clk_tile;
  end

  initial begin
    clk_noc = 1'b0;
    #(317);
    forever #(NocHalfPeriod) clk_noc = ~clk_noc;
  end

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned urand(int unsigned range);
    return (range == 0) ? 0 : rand32() % range;
  endfunction

  function automatic bit chance(int unsigned percent);
    return urand(100) < percent;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("[%0t] ERROR: %s", $time, text);
    if (errors >= 20) begin
      $display("FAIL %s: too many errors", test_name);
      $fatal(1, "error limit reached");
    end
  endfunction

  // Knobs set by each test
  int r_ready_pct;
  int b_ready_pct;
  int ar_gap_pct;
  int aw_gap_pct;
  int w_gap_pct;
  int credit_delay_max;
  int target_latency_max;
  bit target_reverse;
  bit target_errors;
  bit target_exokay;
  bit hold_responses;
  bit express_enable;
  logic [3:0] qos_threshold;
  logic [MaxNodes-1:0] dest_valid;
  logic [3:0] ap_table[MaxRegions][8];

  // DUT connections
  cld_tile_req_t axi_req;
  cld_tile_rsp_t axi_rsp;
  cld_flit_t inj_flit;
  cld_credit_t inj_credit;
  cld_flit_t ej_flit;
  cld_credit_t ej_credit;
  cld_cfgbus_req_t cfg_req;
  cld_cfgbus_rsp_t cfg_rsp;
  logic idle;
  cld_unroute_t unroute;
  logic irq;

  cld_ni_axi_init #(
      .CFG(CFG)
  ) dut (
      .clk_tile_i(clk_tile),
      .rst_tile_ni(rst_tile_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .clk_noc_i(clk_noc),
      .rst_noc_ni(rst_noc_n),
      .node_id_i(NodeId[NodeWidth-1:0]),
      .inj_flit_o(inj_flit),
      .inj_credit_i(inj_credit),
      .ej_flit_i(ej_flit),
      .ej_credit_o(ej_credit),
      .dest_valid_i(dest_valid),
      .cfg_req_i(cfg_req),
      .cfg_rsp_o(cfg_rsp),
      .idle_o(idle),
      .unroute_o(unroute),
      .irq_o(irq)
  );

  // ---------------------------------------------------------------------------
  // Memory model and target responses

  logic [7:0] memory[addr_t];

  function automatic logic [7:0] initial_byte(addr_t address);
    logic [31:0] h;
    h = address * 32'h9e37_79b1;
    h ^= h >> 15;
    h = h * 32'h85eb_ca6b;
    return h[7:0] ^ h[23:16];
  endfunction

  function automatic logic [7:0] mem_read(addr_t address);
    return memory.exists(address) ? memory[address] : initial_byte(address);
  endfunction

  // Response of a target for one 32-byte word, a fixed function of its address
  function automatic logic [1:0] target_resp(addr_t word_address);
    logic [31:0] h;
    if (!target_errors && !target_exokay) return RespOkay;
    h = (word_address >> 5) * 32'h2545_f491;
    h ^= h >> 13;
    if (target_errors && h[3:0] == 4'd0) return RespSlvErr;
    if (target_errors && h[3:0] == 4'd1) return RespDecErr;
    if (target_exokay && h[3:1] == 3'd3) return RespExOkay;
    return RespOkay;
  endfunction

  function automatic int severity(logic [1:0] resp);
    return (resp == RespDecErr) ? 2 : (resp == RespSlvErr) ? 1 : 0;
  endfunction

  function automatic logic [1:0] tile_resp(logic [1:0] resp);
    return (resp == RespExOkay) ? RespOkay : resp;
  endfunction

  // ---------------------------------------------------------------------------
  // Burst model

  longint burst_serial;

  function automatic int region_of(addr_t address);
    for (int r = 0; r < int'(CFG.num_regions); r++) begin
      if ((address & ~CFG.regions[r].addr_mask) == CFG.regions[r].addr_base) return r;
    end
    return -1;
  endfunction

  function automatic bit is_forbidden(int size, logic [1:0] burst, int len, addr_t address);
    if (size > 4 || burst == 2'b11) return 1'b1;
    if (burst == BurstWrap) begin
      if (!(len == 2 || len == 4 || len == 8 || len == 16)) return 1'b1;
      if ((address & ((1 << size) - 1)) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Beat address by the AXI4 burst rules
  function automatic addr_t beat_address(burst_c b, int k);
    int size;
    int bytes;
    addr_t aligned;
    addr_t total;
    addr_t lower;
    addr_t address;
    size = b.forbidden ? ((b.size > 4) ? 4 : b.size) : b.size;
    bytes = 1 << size;
    aligned = b.addr & ~addr_t'(bytes - 1);
    if (!b.forbidden && b.burst == BurstFixed) return b.addr;
    if (b.forbidden || b.burst == BurstIncr)
      return (k == 0) ? b.addr : aligned + addr_t'(k * bytes);
    total   = addr_t'(bytes * b.len);
    lower   = b.addr & ~(total - 1);
    address = aligned + addr_t'(k * bytes);
    if (address >= lower + total) address -= total;
    return address;
  endfunction

  function automatic int beat_size(burst_c b);
    return b.forbidden ? ((b.size > 4) ? 4 : b.size) : b.size;
  endfunction

  // Last byte address of beat k
  function automatic addr_t beat_high(burst_c b, int k);
    int bytes;
    bytes = 1 << beat_size(b);
    return (beat_address(b, k) & ~addr_t'(bytes - 1)) + addr_t'(bytes - 1);
  endfunction

  function automatic void build_chunks(burst_c b);
    chunk_c c;
    addr_t address;
    addr_t previous;
    addr_t block;
    int region;
    int ap;
    int node;
    int low;
    int high;
    b.forbidden = is_forbidden(b.size, b.burst, b.len, b.addr);
    b.express   = express_enable && b.qos >= qos_threshold;
    b.chunks.delete();
    b.beat_chunk.delete();
    b.blocks.delete();
    previous = '0;
    for (int k = 0; k < b.len; k++) begin
      address = beat_address(b, k);
      block   = address & ~addr_t'(BlockBytes - 1);
      if (k == 0 || (!b.forbidden && b.burst == BurstFixed) || block != c.block || address < previous) begin
        c = new();
        c.parent = b;
        c.block = block;
        c.first_addr = address;
        c.low = BlockBytes;
        c.high = -1;
        c.strb = '0;
        foreach (c.data[i]) c.data[i] = '0;
        b.chunks.push_back(c);
        if (!(block inside {b.blocks})) b.blocks.push_back(block);
      end
      b.beat_chunk.push_back(b.chunks.size() - 1);
      low  = int'(address - block);
      high = int'(beat_high(b, k) - block);
      if (low < c.low) c.low = low;
      if (high > c.high) c.high = high;
      if (b.write) begin
        for (int lane = 0; lane < TileDataWidth / 8; lane++) begin
          addr_t byte_address;
          byte_address = (address & ~addr_t'(15)) + addr_t'(lane);
          if (byte_address >= address && byte_address <= beat_high(b, k) && b.wstrb[k][lane]) begin
            c.strb[byte_address-block] = 1'b1;
            c.data[byte_address-block] = b.wdata[k][8*lane+:8];
          end
        end
      end
      previous = address;
    end

    // Decode each chunk
    foreach (b.chunks[i]) begin
      c = b.chunks[i];
      c.word_first = c.low / WordBytes;
      c.word_last = c.high / WordBytes;
      c.local_resp = -1;
      c.unroutable = 1'b0;
      region = region_of(c.block);
      if (b.forbidden) begin
        c.local_resp = RespSlvErr;
      end else if (region < 0) begin
        c.local_resp = RespDecErr;
      end else begin
        ap = ap_table[region][c.block[9:7]];
        node = ap_node(CFG, region, ap);
        c.dst.node = node[NodeWidth-1:0];
        c.dst.port = cld_port_t'(ap_dir(CFG, region, ap));
        if (!dest_valid[node]) begin
          c.local_resp = RespDecErr;
          c.unroutable = 1'b1;
        end
      end
    end
  endfunction

  // Expected RRESP of beat k
  function automatic logic [1:0] expected_rresp(burst_c b, int k);
    chunk_c c;
    c = b.chunks[b.beat_chunk[k]];
    if (c.local_resp >= 0) return c.local_resp[1:0];
    return tile_resp(target_resp(beat_address(b, k) & ~addr_t'(WordBytes - 1)));
  endfunction

  function automatic logic [1:0] expected_bresp(burst_c b);
    logic [1:0] worst;
    logic [1:0] resp;
    worst = RespOkay;
    foreach (b.chunks[i]) begin
      if (b.chunks[i].local_resp >= 0) begin
        resp = b.chunks[i].local_resp[1:0];
      end else begin
        resp = chunk_target_resp(b.chunks[i]);
      end
      resp = tile_resp(resp);
      if (severity(resp) > severity(worst)) worst = resp;
    end
    return worst;
  endfunction

  function automatic logic [1:0] chunk_target_resp(chunk_c c);
    logic [1:0] worst;
    logic [1:0] resp;
    worst = RespOkay;
    for (int w = c.word_first; w <= c.word_last; w++) begin
      resp = target_resp(c.block + addr_t'(w * WordBytes));
      if (severity(resp) > severity(worst) || (worst == RespOkay && resp == RespExOkay))
        worst = resp;
    end
    return worst;
  endfunction

  function automatic burst_c new_burst(bit write, logic [TileIdWidth-1:0] id, addr_t address,
                                       int len, int size, logic [1:0] burst);
    burst_c b;
    b = new();
    b.write = write;
    b.id = id;
    b.addr = address;
    b.len = len;
    b.size = size;
    b.burst = burst;
    b.lock = 1'b0;
    b.cache = 4'h3;
    b.prot = 3'h0;
    b.qos = 4'h0;
    return b;
  endfunction

  // Fill write data with lanes set only where the beat is valid, or random strobes
  function automatic void fill_write_data(burst_c b, bit random_strobes);
    beat_t data;
    beat_strb_t strobes;
    b.wdata.delete();
    b.wstrb.delete();
    for (int k = 0; k < b.len; k++) begin
      for (int i = 0; i < TileDataWidth / 32; i++) data[32*i+:32] = rand32();
      strobes = random_strobes ? beat_strb_t'(rand32()) : '1;
      b.wdata.push_back(data);
      b.wstrb.push_back(strobes);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Outstanding bookkeeping

  burst_c issue_queue[$];
  burst_c ar_current;
  burst_c aw_current;
  burst_c ar_queue[$];
  burst_c aw_queue[$];
  burst_c w_queue[$];
  burst_c read_outstanding[1<<TileIdWidth][$];
  burst_c write_outstanding[1<<TileIdWidth][$];
  chunk_c read_expected[$];
  chunk_c write_expected[$];
  chunk_c read_inflight[$];
  chunk_c write_inflight[$];
  int read_busy[addr_t];
  int write_busy[addr_t];
  int unroute_expected;
  int unroute_seen;
  int reads_done;
  int writes_done;
  bit net_reset_active;
  longint net_reset_tile_cycle;
  int cut_outstanding;
  int cut_completed;
  longint latency_low[2];
  longint latency_high[2];

  function automatic bit conflicts(burst_c b);
    foreach (b.blocks[i]) begin
      if (write_busy.exists(b.blocks[i])) return 1'b1;
      if (b.write && read_busy.exists(b.blocks[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void hold_blocks(burst_c b);
    foreach (b.blocks[i]) begin
      if (b.write)
        write_busy[b.blocks[i]] = write_busy.exists(b.blocks[i]) ? write_busy[b.blocks[i]] + 1 : 1;
      else read_busy[b.blocks[i]] = read_busy.exists(b.blocks[i]) ? read_busy[b.blocks[i]] + 1 : 1;
    end
  endfunction

  function automatic void release_blocks(burst_c b);
    foreach (b.blocks[i]) begin
      if (b.write) begin
        if (write_busy.exists(b.blocks[i])) begin
          write_busy[b.blocks[i]]--;
          if (write_busy[b.blocks[i]] == 0) write_busy.delete(b.blocks[i]);
        end
      end else if (read_busy.exists(b.blocks[i])) begin
        read_busy[b.blocks[i]]--;
        if (read_busy[b.blocks[i]] == 0) read_busy.delete(b.blocks[i]);
      end
    end
  endfunction

  function automatic int outstanding_count();
    int count;
    count = issue_queue.size() + ar_queue.size() + aw_queue.size() + w_queue.size();
    count += (ar_current != null) + (aw_current != null);
    for (int i = 0; i < (1 << TileIdWidth); i++) begin
      count += read_outstanding[i].size() + write_outstanding[i].size();
    end
    return count;
  endfunction

  // Queue a burst once its blocks are free of conflicting traffic
  task automatic issue(burst_c b, bit check_conflicts = 1'b1);
    b.check_conflicts = check_conflicts;
    b.queued = 1'b0;
    issue_queue.push_back(b);
    while (!b.queued) @(posedge clk_tile);
  endtask

  // Split each burst in one place, so the model is built once
  always @(posedge clk_tile) begin
    while (issue_queue.size() > 0) begin
      if (!issue_queue[0].built) begin
        build_chunks(issue_queue[0]);
        issue_queue[0].built = 1'b1;
      end
      if (issue_queue[0].check_conflicts && conflicts(issue_queue[0])) break;
      hold_blocks(issue_queue[0]);
      issue_queue[0].serial = burst_serial++;
      issue_queue[0].queued = 1'b1;
      if (issue_queue[0].write) aw_queue.push_back(issue_queue[0]);
      else ar_queue.push_back(issue_queue[0]);
      void'(issue_queue.pop_front());
    end
  end

  // ---------------------------------------------------------------------------
  // Tile master

  function automatic void accept_burst(burst_c b);
    b.accept_cycle = noc_cycle;
    if (net_reset_active) b.net_cut = 1'b1;
    if (b.net_cut) cut_outstanding++;
    foreach (b.chunks[i]) begin
      if (b.chunks[i].unroutable && !b.net_cut) unroute_expected++;
      if (b.chunks[i].local_resp < 0 && !b.net_cut) begin
        if (b.write) write_expected.push_back(b.chunks[i]);
        else read_expected.push_back(b.chunks[i]);
      end
    end
    if (b.write) begin
      write_outstanding[b.id].push_back(b);
      w_queue.push_back(b);
    end else begin
      read_outstanding[b.id].push_back(b);
    end
  endfunction

  // Bound the latency monitor from both sides
  function automatic void record_latency(burst_c b);
    longint first_inject;
    longint last_answer;
    first_inject = -1;
    last_answer  = -1;
    foreach (b.chunks[i]) begin
      if (!b.chunks[i].answered || b.chunks[i].local_resp >= 0) return;
      if (first_inject < 0 || b.chunks[i].inject_cycle < first_inject)
        first_inject = b.chunks[i].inject_cycle;
      if (b.chunks[i].answer_cycle > last_answer) last_answer = b.chunks[i].answer_cycle;
    end
    if (last_answer - first_inject > latency_low[b.write])
      latency_low[b.write] = last_answer - first_inject;
    if (noc_cycle - b.accept_cycle + 2 > latency_high[b.write])
      latency_high[b.write] = noc_cycle - b.accept_cycle + 2;
  endfunction

  function automatic void finish_burst(burst_c b);
    if (!b.net_cut) record_latency(b);
    release_blocks(b);
    if (b.net_cut) begin
      cut_outstanding--;
      cut_completed++;
    end
    if (b.write) writes_done++;
    else reads_done++;
  endfunction

  function automatic void check_read_beat(cld_tile_r_t r);
    burst_c b;
    int k;
    addr_t address;
    logic [1:0] resp;
    bit data_ok;
    if (read_outstanding[r.id].size() == 0) begin
      fail($sformatf("R beat of ID %0d with no read outstanding", r.id));
      return;
    end
    b = read_outstanding[r.id][0];
    k = b.beats_done;
    address = beat_address(b, k);
    resp = expected_rresp(b, k);
    data_ok = 1'b1;
    if (b.chunks[b.beat_chunk[k]].local_resp >= 0) begin
      data_ok = r.data == '0;
    end else if (resp == RespOkay) begin
      for (int lane = 0; lane < TileDataWidth / 8; lane++) begin
        addr_t byte_address;
        byte_address = (address & ~addr_t'(15)) + addr_t'(lane);
        if (byte_address >= address && byte_address <= beat_high(b, k)) begin
          if (r.data[8*lane+:8] !== mem_read(byte_address)) data_ok = 1'b0;
        end
      end
    end
    if (b.net_cut && (b.slverr_seen || r.resp != resp || !data_ok)) begin
      if (r.resp != RespSlvErr || r.data != '0) begin
        fail($sformatf(
             "ID %0d read at 0x%08x beat %0d cut by network reset: resp %0d, want SLVERR and zero data",
             r.id,
             b.addr,
             k,
             r.resp
             ));
      end
      b.slverr_seen = 1'b1;
    end else begin
      if (r.resp != resp) begin
        fail($sformatf(
             "ID %0d read at 0x%08x beat %0d (0x%08x): resp %0d, want %0d",
             r.id,
             b.addr,
             k,
             address,
             r.resp,
             resp
             ));
      end
      if (!data_ok) begin
        fail($sformatf(
             "ID %0d read at 0x%08x beat %0d (0x%08x): data 0x%032x wrong",
             r.id,
             b.addr,
             k,
             address,
             r.data
             ));
      end
    end
    if (r.last != (k == b.len - 1)) begin
      fail($sformatf(
           "ID %0d read at 0x%08x beat %0d of %0d: RLAST %0d", r.id, b.addr, k, b.len, r.last));
    end
    b.beats_done++;
    if (b.beats_done == b.len) begin
      void'(read_outstanding[r.id].pop_front());
      finish_burst(b);
    end
  endfunction

  function automatic void check_write_response(cld_tile_b_t resp);
    burst_c b;
    logic [1:0] want;
    if (write_outstanding[resp.id].size() == 0) begin
      fail($sformatf("B of ID %0d with no write outstanding", resp.id));
      return;
    end
    b = write_outstanding[resp.id][0];
    want = expected_bresp(b);
    if (b.w_sent < b.len) begin
      fail($sformatf(
           "B of ID %0d for write at 0x%08x before its WLAST (%0d of %0d beats)",
           resp.id,
           b.addr,
           b.w_sent,
           b.len
           ));
    end
    if (resp.resp != want && !(b.net_cut && resp.resp == RespSlvErr)) begin
      fail($sformatf(
           "B of ID %0d for write at 0x%08x: resp %0d, want %0d", resp.id, b.addr, resp.resp, want
           ));
    end
    void'(write_outstanding[resp.id].pop_front());
    finish_burst(b);
  endfunction

  function automatic cld_tile_ax_t ax_of(burst_c b);
    cld_tile_ax_t ax;
    ax.id = b.id;
    ax.addr = b.addr;
    ax.len = 8'(b.len - 1);
    ax.size = 3'(b.size);
    ax.burst = b.burst;
    ax.lock = b.lock;
    ax.cache = b.cache;
    ax.prot = b.prot;
    ax.qos = b.qos;
    ax.region = 4'h0;
    return ax;
  endfunction

  int tile_closed_cycles;

  always @(posedge clk_tile) begin
    tile_cycle <= tile_cycle + 1;
    if (!rst_tile_n) begin
      // Check the closed port
      if (axi_rsp.ar_ready || axi_rsp.aw_ready || axi_rsp.w_ready || axi_rsp.r_valid || axi_rsp.b_valid) begin
        if (tile_closed_cycles > 2) fail("tile port active during tile reset");
      end
      tile_closed_cycles <= tile_closed_cycles + 1;
      axi_req <= '0;
      ar_current = null;
      aw_current = null;
    end else begin
      tile_closed_cycles <= 0;

      // Check handshakes against the network reset window
      if (net_reset_active && tile_cycle - net_reset_tile_cycle > 10 &&
          ((axi_req.ar_valid && axi_rsp.ar_ready) || (axi_req.aw_valid && axi_rsp.aw_ready))) begin
        fail("address accepted during network reset");
      end
      if (!net_reset_active && cut_outstanding > 0 &&
          ((axi_req.ar_valid && axi_rsp.ar_ready) || (axi_req.aw_valid && axi_rsp.aw_ready))) begin
        fail("address accepted before every burst cut by the network reset has ended");
      end

      // Read address
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        accept_burst(ar_current);
        ar_current = null;
        last_progress = noc_cycle;
      end
      if (ar_current == null && ar_queue.size() > 0 && !chance(ar_gap_pct)) begin
        ar_current = ar_queue.pop_front();
      end
      axi_req.ar_valid <= ar_current != null;
      axi_req.ar <= (ar_current != null) ? ax_of(ar_current) : '0;

      // Write address
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        accept_burst(aw_current);
        aw_current = null;
        last_progress = noc_cycle;
      end
      if (aw_current == null && aw_queue.size() > 0 && !chance(aw_gap_pct)) begin
        aw_current = aw_queue.pop_front();
      end
      axi_req.aw_valid <= aw_current != null;
      axi_req.aw <= (aw_current != null) ? ax_of(aw_current) : '0;

      // Write data
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_queue[0].w_sent++;
        if (w_queue[0].w_sent == w_queue[0].len) void'(w_queue.pop_front());
        last_progress = noc_cycle;
      end
      if (w_queue.size() > 0 && (axi_req.w_valid && !axi_rsp.w_ready || !chance(w_gap_pct))) begin
        axi_req.w_valid <= 1'b1;
        axi_req.w.data  <= w_queue[0].wdata[w_queue[0].w_sent];
        axi_req.w.strb  <= w_queue[0].wstrb[w_queue[0].w_sent];
        axi_req.w.last  <= w_queue[0].w_sent == w_queue[0].len - 1;
      end else begin
        axi_req.w_valid <= 1'b0;
        axi_req.w <= '0;
      end

      // Read data and write responses
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        check_read_beat(axi_rsp.r);
        last_progress = noc_cycle;
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        check_write_response(axi_rsp.b);
        last_progress = noc_cycle;
      end
      axi_req.r_ready <= chance(r_ready_pct);
      axi_req.b_ready <= chance(b_ready_pct);
    end
  end

  // Drop the master state with the tile reset
  always @(negedge rst_tile_n) begin
    foreach (read_outstanding[i]) begin
      foreach (read_outstanding[i][j]) read_outstanding[i][j].dead = 1'b1;
      read_outstanding[i].delete();
    end
    foreach (write_outstanding[i]) begin
      foreach (write_outstanding[i][j]) write_outstanding[i][j].dead = 1'b1;
      write_outstanding[i].delete();
    end
    foreach (ar_queue[i]) ar_queue[i].dead = 1'b1;
    foreach (aw_queue[i]) aw_queue[i].dead = 1'b1;
    if (ar_current != null) ar_current.dead = 1'b1;
    if (aw_current != null) aw_current.dead = 1'b1;
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    read_busy.delete();
    write_busy.delete();
    cut_outstanding = 0;
  end

  // ---------------------------------------------------------------------------
  // Router local port and targets

  int inj_credits[NumVcs];
  bit inj_open[NumVcs];
  cld_header_t inj_header[NumVcs];
  logic [FlitWidth-1:0] inj_data[NumVcs][$];
  int ej_credits[NumVcs];
  int credit_due_vc[$];
  longint credit_due_at[$];
  response_c pending[$];
  response_c vc_queue[NumVcs][$];
  int unroute_node_errors;
  int express_flits;
  longint express_start;
  int bucket_rate;
  int bucket_depth;

  function automatic chunk_c match_chunk(ref chunk_c expected[$], input cld_header_t h,
                                         input bit write, input logic [FlitWidth-1:0] data[$]);
    chunk_c c;
    bit same;
    foreach (expected[i]) begin
      c = expected[i];
      same = c.dst == h.dst && c.word_first == h.word_first && c.word_last == h.word_last &&
          h.qos == c.parent.qos && h.cache == c.parent.cache && h.prot == c.parent.prot &&
          h.express == c.parent.express;
      if (write) begin
        same &= h.addr == c.block + addr_t'(WordBytes * c.word_first) && h.strb == c.strb;
        if (same && data.size() == c.word_last - c.word_first + 1) begin
          for (int b = 0; b < BlockBytes; b++) begin
            if (c.strb[b] && data[b/WordBytes-c.word_first][8*(b%WordBytes)+:8] != c.data[b])
              same = 1'b0;
          end
        end
      end else begin
        same &= h.addr == c.first_addr;
      end
      if (same) begin
        expected.delete(i);
        return c;
      end
    end
    return null;
  endfunction

  // Check the ordering holds against chunks still owed an answer
  function automatic void check_hazard(chunk_c c);
    chunk_c other;
    if (c.parent.write) begin
      foreach (write_inflight[i]) begin
        other = write_inflight[i];
        if (!other.answered && other.parent.id == c.parent.id && other.parent.serial < c.parent.serial &&
            other.block == c.block && !other.parent.dead && !c.parent.dead) begin
          fail($sformatf(
               "write chunk 0x%08x of ID %0d issued before the older write to its block answered",
               c.block,
               c.parent.id
               ));
        end
      end
    end else begin
      foreach (read_inflight[i]) begin
        other = read_inflight[i];
        if (!other.answered && other.parent.id == c.parent.id && other.block == c.block &&
            other.low <= c.high && c.low <= other.high && !other.parent.dead && !c.parent.dead) begin
          fail($sformatf(
               "read chunk 0x%08x of ID %0d issued while an older overlapping read is unanswered",
               c.first_addr,
               c.parent.id
               ));
        end
      end
    end
  endfunction

  function automatic void make_response(chunk_c c, cld_header_t request);
    response_c rsp;
    cld_header_t h;
    cld_flit_t flit;
    logic [FlitWidth-1:0] word;
    rsp = new();
    rsp.chunk = c;
    h = '0;
    h.dst = request.src;
    h.src = request.dst;
    h.pkt_type = c.parent.write ? PktWriteRsp : PktReadRsp;
    h.tag = request.tag;
    h.express = request.express;
    h.addr = request.addr;
    h.word_first = request.word_first;
    h.word_last = request.word_last;
    if (c.parent.write) begin
      h.bresp = chunk_target_resp(c);
    end else begin
      for (int w = c.word_first; w <= c.word_last; w++)
      h.rresp[w] = target_resp(c.block + addr_t'(w * WordBytes));
    end
    rsp.vc = request.express ? VcRspExpress : (chance(25) ? VcRspEscape : VcRspAdaptive);
    flit = '0;
    flit.valid = 1'b1;
    flit.vc = rsp.vc;
    flit.head = 1'b1;
    flit.tail = c.parent.write;
    flit.payload = FlitWidth'(h);
    rsp.flits.push_back(flit);
    if (!c.parent.write) begin
      for (int w = c.word_first; w <= c.word_last; w++) begin
        for (int b = 0; b < WordBytes; b++)
        word[8*b+:8] = mem_read(c.block + addr_t'(w * WordBytes + b));
        flit = '0;
        flit.valid = 1'b1;
        flit.vc = rsp.vc;
        flit.tail = w == c.word_last;
        flit.payload = word;
        rsp.flits.push_back(flit);
      end
    end
    rsp.ready_at = noc_cycle + urand(target_latency_max + 1);
    pending.push_back(rsp);
  endfunction

  // Take one finished request packet
  function automatic void take_packet(cld_vc_t vc);
    cld_header_t h;
    chunk_c c;
    bit write;
    h = inj_header[vc];
    write = h.pkt_type == PktWriteReq;
    if (h.src != LocalEndpoint) fail($sformatf("request source %0d.%0d", h.src.node, h.src.port));
    if (write && h.tag[TagWidth-1-:2] != 2'b10) fail($sformatf("write request tag 0x%02x", h.tag));
    if (!write && h.tag[TagWidth-1]) fail($sformatf("read request tag 0x%02x", h.tag));
    if (h.express != (vc == VcReqExpress))
      fail($sformatf("express bit %0d on VC %0d", h.express, vc));
    if (write) c = match_chunk(write_expected, h, 1'b1, inj_data[vc]);
    else c = match_chunk(read_expected, h, 1'b0, inj_data[vc]);
    if (c == null) begin
      fail($sformatf(
           "unexpected %s request to %0d.%0d addr 0x%08x words %0d..%0d qos %0d express %0d",
           write ? "write" : "read",
           h.dst.node,
           h.dst.port,
           h.addr,
           h.word_first,
           h.word_last,
           h.qos,
           h.express
           ));
      return;
    end
    check_hazard(c);
    c.issued = 1'b1;
    c.inject_cycle = noc_cycle;
    if (write) begin
      write_inflight.push_back(c);
      for (int b = 0; b < BlockBytes; b++) if (c.strb[b]) memory[c.block+addr_t'(b)] = c.data[b];
    end else begin
      read_inflight.push_back(c);
    end
    make_response(c, h);
  endfunction

  function automatic void monitor_injection();
    cld_flit_t flit;
    cld_header_t h;
    longint due;
    flit = inj_flit;
    if (!flit.valid) return;
    last_progress = noc_cycle;
    if (!(flit.vc inside {VcReqAdaptive, VcReqExpress}))
      fail($sformatf("injection on VC %0d", flit.vc));
    if (inj_credits[flit.vc] <= 0) fail($sformatf("flit on VC %0d without a credit", flit.vc));
    inj_credits[flit.vc]--;
    if (flit.route != '0) fail("route field set on an injected flit");
    if (flit.vc == VcReqExpress) express_flits++;

    // Pair the flit with its packet
    if (flit.head) begin
      if (inj_open[flit.vc]) fail($sformatf("head on VC %0d inside an open packet", flit.vc));
      h = cld_header_t'(flit.payload[HeaderWidth-1:0]);
      inj_header[flit.vc] = h;
      inj_data[flit.vc].delete();
      inj_open[flit.vc] = 1'b1;
      if (h.pkt_type == PktReadReq && !flit.tail) fail("read request longer than one flit");
      if (!(h.pkt_type inside {PktReadReq, PktWriteReq}))
        fail($sformatf("request of type %0d", h.pkt_type));
    end else begin
      if (!inj_open[flit.vc]) fail($sformatf("body flit on VC %0d outside a packet", flit.vc));
      inj_data[flit.vc].push_back(flit.payload);
    end
    if (flit.tail && inj_open[flit.vc]) begin
      inj_open[flit.vc] = 1'b0;
      if (inj_header[flit.vc].pkt_type == PktWriteReq &&
          inj_data[flit.vc].size() != inj_header[flit.vc].word_last - inj_header[flit.vc].word_first + 1) begin
        fail($sformatf(
             "write request with %0d data flits for words %0d..%0d",
             inj_data[flit.vc].size(),
             inj_header[flit.vc].word_first,
             inj_header[flit.vc].word_last
             ));
      end
      take_packet(flit.vc);
    end

    // Return its credit later
    due = noc_cycle + urand(credit_delay_max + 1);
    if (credit_due_at.size() > 0 && credit_due_at[$] > due) due = credit_due_at[$];
    credit_due_vc.push_back(flit.vc);
    credit_due_at.push_back(due);
  endfunction

  // Move responses whose latency has passed onto their VCs
  function automatic void schedule_responses();
    int pick;
    int ready[$];
    if (hold_responses) return;
    ready.delete();
    foreach (pending[i]) if (pending[i].ready_at <= noc_cycle) ready.push_back(i);
    if (ready.size() == 0) return;
    pick = target_reverse ? ready[$] : ready[urand(ready.size())];
    vc_queue[pending[pick].vc].push_back(pending[pick]);
    pending.delete(pick);
  endfunction

  function automatic cld_flit_t send_response_flit();
    int candidates[$];
    int vc;
    cld_flit_t flit;
    response_c rsp;
    for (int v = VcRspEscape; v <= VcRspExpress; v++) begin
      if (vc_queue[v].size() > 0 && ej_credits[v] > 0) candidates.push_back(v);
    end
    if (candidates.size() == 0) return '0;
    vc   = candidates[urand(candidates.size())];
    rsp  = vc_queue[vc][0];
    flit = rsp.flits.pop_front();
    ej_credits[vc]--;
    if (flit.tail) begin
      rsp.chunk.answered = 1'b1;
      rsp.chunk.answer_cycle = noc_cycle;
      void'(vc_queue[vc].pop_front());
    end
    last_progress = noc_cycle;
    return flit;
  endfunction

  always @(posedge clk_noc) begin
    noc_cycle <= noc_cycle + 1;
    if (noc_cycle > CycleLimit) begin
      $display("FAIL %s: cycle limit", test_name);
      $fatal(1, "cycle limit");
    end
    if (noc_cycle - last_progress > StallLimit && rst_noc_n && rst_tile_n) begin
      if (outstanding_count() > 0 || pending.size() > 0) begin
        $display("FAIL %s: no progress for %0d network cycles, %0d bursts outstanding", test_name,
                 StallLimit, outstanding_count());
        $fatal(1, "watchdog");
      end
    end
    if (!rst_noc_n) begin
      foreach (inj_credits[v]) begin
        inj_credits[v] = VcDepth;
        ej_credits[v] = VcDepth;
        inj_open[v] = 1'b0;
        vc_queue[v].delete();
      end
      credit_due_vc.delete();
      credit_due_at.delete();
      pending.delete();
      read_inflight.delete();
      write_inflight.delete();
      inj_credit <= '0;
      ej_flit <= '0;
      if (inj_flit.valid && noc_cycle > 10) fail("flit injected during network reset");
    end else begin
      monitor_injection();
      if (inj_credit.valid) inj_credits[inj_credit.vc]++;

      // Return injection credits
      if (credit_due_at.size() > 0 && credit_due_at[0] <= noc_cycle) begin
        inj_credit.valid <= 1'b1;
        inj_credit.vc <= cld_vc_t'(credit_due_vc.pop_front());
        void'(credit_due_at.pop_front());
      end else begin
        inj_credit <= '0;
      end

      // Send responses
      if (ej_credit.valid) begin
        ej_credits[ej_credit.vc]++;
        if (ej_credits[ej_credit.vc] > VcDepth)
          fail($sformatf("ejection credit overflow on VC %0d", ej_credit.vc));
      end
      schedule_responses();
      ej_flit <= send_response_flit();

      // Unroutable reports
      if (unroute.valid) begin
        unroute_seen++;
        if (unroute.node != NodeId[NodeWidth-1:0])
          fail($sformatf("unroute report from node %0d", unroute.node));
        if (dest_valid[unroute.dst.node])
          fail($sformatf("unroute report for routable node %0d", unroute.dst.node));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration bus

  longint cfg_ack_cycle;
  cld_cfgbus_rsp_t cfg_ack;

  always @(posedge clk_noc) begin
    if (cfg_rsp.ack) begin
      cfg_ack_cycle <= noc_cycle;
      cfg_ack <= cfg_rsp;
    end
  end

  task automatic cfg_access(bit write, logic [CfgOffsetWidth-1:0] offset,
                            logic [RegWidth-1:0] wdata, output logic [RegWidth-1:0] rdata,
                            output bit err);
    longint sent;
    @(posedge clk_noc);
    sent = noc_cycle;
    cfg_ack_cycle = -1;
    cfg_req.valid  <= 1'b1;
    cfg_req.write  <= write;
    cfg_req.node   <= NodeId[NodeWidth-1:0];
    cfg_req.offset <= offset;
    cfg_req.wdata  <= wdata;
    @(posedge clk_noc);
    cfg_req.valid <= 1'b0;
    cfg_req.write <= 1'b0;
    cfg_req.wdata <= '0;
    repeat (4) @(posedge clk_noc);
    if (cfg_ack_cycle != sent + 2) begin
      fail($sformatf(
           "configuration access to 0x%03x answered at cycle offset %0d, want 2",
           offset,
           cfg_ack_cycle - sent
           ));
    end
    rdata = cfg_ack.rdata;
    err   = cfg_ack.err;
  endtask

  task automatic cfg_write(logic [CfgOffsetWidth-1:0] offset, logic [RegWidth-1:0] wdata,
                           bit want_err = 1'b0);
    logic [RegWidth-1:0] rdata;
    bit err;
    cfg_access(1'b1, offset, wdata, rdata, err);
    if (err != want_err)
      fail($sformatf("write 0x%08x to 0x%03x: err %0d, want %0d", wdata, offset, err, want_err));
  endtask

  task automatic cfg_read(logic [CfgOffsetWidth-1:0] offset, output logic [RegWidth-1:0] rdata);
    bit err;
    cfg_access(1'b0, offset, '0, rdata, err);
    if (err) fail($sformatf("read of 0x%03x refused", offset));
  endtask

  function automatic logic [CfgOffsetWidth-1:0] ap_offset(int region, int entry);
    return OffsetApTable + CfgOffsetWidth'(32 * region + 4 * entry);
  endfunction

  function automatic void default_ap_tables();
    for (int r = 0; r < int'(CFG.num_regions); r++) begin
      for (int e = 0; e < 8; e++) ap_table[r][e] = 4'(e % num_aps(CFG, r));
    end
  endfunction

  // Check the reset values, then load a shuffled table
  task automatic load_ap_tables(bit shuffle);
    logic [RegWidth-1:0] rdata;
    for (int r = 0; r < int'(CFG.num_regions); r++) begin
      for (int e = 0; e < 8; e++) begin
        cfg_read(ap_offset(r, e), rdata);
        if (rdata[3:0] != ap_table[r][e]) begin
          fail($sformatf("AP_TABLE[%0d][%0d] reads %0d, want %0d", r, e, rdata[3:0], ap_table[r][e]
               ));
        end
        if (shuffle) begin
          ap_table[r][e] = 4'(urand(num_aps(CFG, r)));
          cfg_write(ap_offset(r, e), 32'(ap_table[r][e]));
        end
      end
    end
  endtask

  task automatic set_drain(bit drain);
    @(posedge clk_noc);
    cfg_req.drain <= drain;
  endtask

  // ---------------------------------------------------------------------------
  // Reset and bring-up

  task automatic wait_tile(int cycles);
    repeat (cycles) @(posedge clk_tile);
  endtask

  task automatic wait_noc(int cycles);
    repeat (cycles) @(posedge clk_noc);
  endtask

  task automatic bring_up(bit shuffle);
    wait_noc(8);
    @(negedge clk_tile);
    rst_tile_n = 1'b1;
    @(posedge clk_noc);
    rst_noc_n <= 1'b1;
    wait_noc(10);
    default_ap_tables();
    load_ap_tables(shuffle);
    cfg_write(OffsetNiCtrl, {24'h0, qos_threshold, 3'b000, express_enable});
    set_drain(1'b0);
    wait_noc(4);
  endtask

  task automatic wait_all_done(int limit);
    int count;
    count = 0;
    while (outstanding_count() > 0) begin
      @(posedge clk_noc);
      count++;
      if (count > limit) begin
        fail($sformatf("%0d bursts still outstanding after %0d cycles", outstanding_count(), limit
             ));
        break;
      end
    end
  endtask

  // End every test with a drain and the leftover checks
  task automatic finish_test();
    int count;
    wait_all_done(200000);
    wait_noc(50);
    foreach (read_expected[i]) begin
      if (!read_expected[i].parent.dead && !read_expected[i].parent.net_cut) begin
        fail($sformatf("read chunk 0x%08x never injected", read_expected[i].first_addr));
      end
    end
    foreach (write_expected[i]) begin
      if (!write_expected[i].parent.dead && !write_expected[i].parent.net_cut) begin
        fail($sformatf("write chunk 0x%08x never injected", write_expected[i].block));
      end
    end
    if (unroute_seen != unroute_expected) begin
      fail($sformatf("%0d unroutable reports, want %0d", unroute_seen, unroute_expected));
    end

    // Drain and wait for idle
    set_drain(1'b1);
    count = 0;
    while (!idle && count < 2000) begin
      @(posedge clk_noc);
      count++;
    end
    if (!idle) fail("idle_o low 2000 cycles after drain with nothing owed");
    $display("[%0t] %0d reads and %0d writes completed, %0d of them across a network reset", $time,
             reads_done, writes_done, cut_completed);
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("PASS %s", test_name);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus

  function automatic addr_t pool_address(int region);
    if (region < 0) return 32'h1000_0000 + addr_t'(urand(PoolBytes));
    return CFG.regions[region].addr_base + addr_t'(urand(PoolBytes));
  endfunction

  function automatic burst_c random_burst(bit write, int id_range, bit allow_errors);
    burst_c b;
    int region;
    int kind;
    int size;
    int len;
    logic [1:0] burst;
    addr_t address;
    int bytes;
    region = chance(55) ? 0 : 1;
    if (allow_errors && chance(8)) region = -1;
    kind = urand(100);
    size = urand(5);
    bytes = 1 << size;
    address = pool_address(region);
    if (kind < 55) begin
      burst = BurstIncr;
      len   = chance(15) ? 1 + urand(64) : 1 + urand(16);
      if (!chance(30)) address &= ~addr_t'(bytes - 1);
      // Keep INCR inside its 4 KiB page
      while (len > 1 && ((address & ~addr_t'(bytes - 1)) % 4096) + len * bytes > 4096) len--;
    end else if (kind < 85) begin
      burst = BurstWrap;
      len   = 2 << urand(4);
      address &= ~addr_t'(bytes - 1);
    end else begin
      burst = BurstFixed;
      len   = 1 + urand(6);
    end
    if (allow_errors && chance(6)) begin
      if (chance(50)) begin
        burst = BurstWrap;
        len   = 3 + urand(5);
      end else begin
        size  = 5 + urand(3);
        burst = BurstIncr;
        len   = 1 + urand(4);
        address &= ~addr_t'(4095);
      end
    end
    b = new_burst(write, TileIdWidth'(urand(id_range)), address, len, size, burst);
    b.qos = 4'(urand(16));
    b.cache = 4'(urand(16));
    b.prot = 3'(urand(8));
    b.lock = chance(6);
    if (write) fill_write_data(b, chance(40));
    return b;
  endfunction

  task automatic run_random(int count, int id_range, bit allow_errors);
    burst_c b;
    for (int i = 0; i < count; i++) begin
      b = random_burst(chance(50), id_range, allow_errors);
      issue(b);
      if (i % 200 == 199)
        $display(
            "[%0t] %0d bursts queued, %0d reads and %0d writes done",
            $time,
            i + 1,
            reads_done,
            writes_done
        );
      while (ar_queue.size() + aw_queue.size() > 8) @(posedge clk_tile);
    end
  endtask

  // Write a burst and read it back with the same shape
  task automatic write_read(addr_t address, int len, int size, logic [1:0] burst,
                            bit random_strobes, logic [TileIdWidth-1:0] id);
    burst_c b;
    b = new_burst(1'b1, id, address, len, size, burst);
    fill_write_data(b, random_strobes);
    issue(b);
    b = new_burst(1'b0, id, address, len, size, burst);
    issue(b);
  endtask

  task automatic test_bursts();
    logic [1:0] burst;
    addr_t base;
    base = CFG.regions[0].addr_base;

    // INCR of every size and length, aligned and not
    for (int size = 0; size <= 4; size++) begin
      for (int len = 1; len <= 16; len += 3) begin
        write_read(base + addr_t'(size * 1024 + len * 40), len, size, BurstIncr, 1'b0, 4'(len % 4));
        write_read(CFG.regions[1].addr_base + addr_t'(size * 1024 + len * 64), len, size, BurstIncr,
                   1'b1, 4'(size));
      end
    end
    $display("[%0t] INCR bursts queued", $time);

    // WRAP of every legal length and size
    for (int size = 0; size <= 4; size++) begin
      for (int l = 1; l <= 4; l++) begin
        write_read(base + 32'h2000 + addr_t'(size * 512 + l * 96) & ~addr_t'((1 << size) - 1),
                   1 << l, size, BurstWrap, 1'b1, 4'(l));
      end
    end
    $display("[%0t] WRAP bursts queued", $time);

    // FIXED and narrow unaligned
    for (int size = 0; size <= 4; size++) begin
      write_read(base + 32'h3000 + addr_t'(size * 64 + 3), 1 + size, size, BurstFixed, 1'b1, 4'(5));
    end
    write_read(base + 32'h3403, 3, 2, BurstIncr, 1'b0, 4'(6));
    write_read(base + 32'h3470, 4, 4, BurstIncr, 1'b0, 4'(6));

    // Full 4 KiB bursts
    write_read(base + 32'h5000, 256, 4, BurstIncr, 1'b1, 4'(7));
    write_read(CFG.regions[1].addr_base + 32'h7000, 256, 4, BurstIncr, 1'b0, 4'(8));
    $display("[%0t] FIXED, narrow and 4 KiB bursts queued", $time);
  endtask

  task automatic test_errors();
    burst_c b;
    logic [RegWidth-1:0] rdata;

    // Refused access-point entry
    cfg_write(ap_offset(1, 2), 32'(num_aps(CFG, 1)), 1'b1);
    cfg_read(ap_offset(1, 2), rdata);
    if (rdata[3:0] != ap_table[1][2]) fail("refused AP_TABLE write changed the entry");

    // Outside every window
    b = new_burst(1'b0, 4'd1, 32'h2000_0040, 4, 4, BurstIncr);
    issue(b);
    b = new_burst(1'b1, 4'd1, 32'h2000_0040, 4, 4, BurstIncr);
    fill_write_data(b, 1'b0);
    issue(b);

    // Forbidden bursts
    b = new_burst(1'b0, 4'd2, CFG.regions[0].addr_base + 32'h100, 3, 4, BurstWrap);
    issue(b);
    b = new_burst(1'b0, 4'd2, CFG.regions[0].addr_base + 32'h104, 4, 3, BurstWrap);
    issue(b);
    b = new_burst(1'b0, 4'd2, CFG.regions[0].addr_base + 32'h200, 2, 5, BurstIncr);
    issue(b);
    b = new_burst(1'b0, 4'd2, CFG.regions[0].addr_base + 32'h300, 2, 4, 2'b11);
    issue(b);
    b = new_burst(1'b1, 4'd3, CFG.regions[0].addr_base + 32'h400, 5, 2, BurstWrap);
    fill_write_data(b, 1'b0);
    issue(b);
    b = new_burst(1'b1, 4'd3, CFG.regions[0].addr_base + 32'h500, 2, 6, BurstIncr);
    fill_write_data(b, 1'b0);
    issue(b);

    // Exclusives are performed and answered OKAY
    b = new_burst(1'b0, 4'd4, CFG.regions[1].addr_base + 32'h600, 2, 4, BurstIncr);
    b.lock = 1'b1;
    issue(b);
    b = new_burst(1'b1, 4'd4, CFG.regions[1].addr_base + 32'h600, 2, 4, BurstIncr);
    b.lock = 1'b1;
    fill_write_data(b, 1'b0);
    issue(b);
    b = new_burst(1'b0, 4'd4, CFG.regions[1].addr_base + 32'h600, 2, 4, BurstIncr);
    b.lock = 1'b1;
    issue(b);
    wait_all_done(50000);
    $display("[%0t] local errors and exclusives done", $time);

    // Unroutable access-point nodes
    dest_valid[ap_node(CFG, 0, 1)] = 1'b0;
    dest_valid[ap_node(CFG, 1, 4)] = 1'b0;
    wait_noc(4);
    for (int i = 0; i < 16; i++) begin
      b = new_burst(1'b0, 4'(i % 3), CFG.regions[i/8].addr_base + addr_t'(i * 128), 16, 4,
                    BurstIncr);
      issue(b);
      b = new_burst(1'b1, 4'(i % 3), CFG.regions[i/8].addr_base + addr_t'(8192 + i * 128), 8, 4,
                    BurstIncr);
      fill_write_data(b, 1'b0);
      issue(b);
    end
    wait_all_done(50000);
    $display("[%0t] unroutable destinations done, %0d reports", $time, unroute_seen);

    // Target errors and EXOKAY mixed with random traffic
    target_errors = 1'b1;
    target_exokay = 1'b1;
    run_random(400, 4, 1'b1);
    wait_all_done(200000);
    target_errors = 1'b0;
    target_exokay = 1'b0;
    dest_valid = '1;
  endtask

  task automatic test_ordering();
    burst_c b;
    burst_c last_write;
    addr_t  base;
    base = CFG.regions[0].addr_base + 32'h4000;

    // Same-ID writes to one block
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 4; i++) begin
        b = new_burst(1'b1, 4'd1, base + addr_t'(round * 256 + i * 16), 4, 4, BurstIncr);
        fill_write_data(b, 1'b0);
        issue(b, 1'b0);
        last_write = b;
      end
      b = new_burst(1'b1, 4'd1, base + addr_t'(round * 256), 8, 4, BurstWrap);
      fill_write_data(b, 1'b0);
      issue(b, 1'b0);
    end
    wait_all_done(50000);
    for (int round = 0; round < 8; round++) begin
      b = new_burst(1'b0, 4'd2, base + addr_t'(round * 256), 8, 4, BurstIncr);
      issue(b);
    end
    wait_all_done(50000);
    $display("[%0t] same-ID writes to one block done", $time);

    // Same-ID overlapping reads and FIXED reads
    for (int i = 0; i < 32; i++) begin
      b = new_burst(
          1'b0,
          4'd3,
          base + addr_t'((i % 4) * 32),
          2 + i % 5,
          4,
          (i % 3 == 0) ? BurstFixed : BurstIncr
      );
      issue(b);
    end
    wait_all_done(50000);
    $display("[%0t] same-ID overlapping reads done", $time);
  endtask

  // Let the held response of one chunk go back to the interface
  function automatic void answer_chunk(chunk_c c);
    foreach (pending[i]) begin
      if (pending[i].chunk == c) begin
        vc_queue[pending[i].vc].push_back(pending[i]);
        pending.delete(i);
        return;
      end
    end
    fail($sformatf("no held response for the chunk at 0x%08x", c.block));
  endfunction

  task automatic wait_issued(chunk_c c, int limit);
    int count;
    count = 0;
    while (!c.issued && count < limit) begin
      @(posedge clk_noc);
      count++;
    end
    if (!c.issued)
      fail($sformatf("chunk at 0x%08x not injected within %0d cycles", c.block, limit));
  endtask

  // Check that a chunk stays held once its burst has all its data in
  task automatic check_held(burst_c b, chunk_c c, string reason);
    int count;
    count = 0;
    while (b.w_sent < b.len && count < 5000) begin
      @(posedge clk_tile);
      count++;
    end
    for (int i = 0; i < 400 && !c.issued; i++) @(posedge clk_noc);
    if (c.issued) begin
      fail($sformatf("write chunk at 0x%08x of ID %0d injected while %s", c.block, b.id, reason));
    end
  endtask

  task automatic test_write_burst_hold();
    burst_c first;
    burst_c later;
    burst_c wrap;
    addr_t  base;
    base = CFG.regions[0].addr_base + 32'h5400;
    hold_responses = 1'b1;

    // Two-block write, then a same-ID write to its first block
    first = new_burst(1'b1, 4'd6, base, 16, 4, BurstIncr);
    fill_write_data(first, 1'b0);
    issue(first, 1'b0);
    wait_issued(first.chunks[0], 5000);
    wait_issued(first.chunks[1], 5000);
    later = new_burst(1'b1, 4'd6, base + 32'h20, 2, 4, BurstIncr);
    fill_write_data(later, 1'b0);
    issue(later, 1'b0);
    check_held(later, later.chunks[0], "both blocks of the older burst are unanswered");
    $display("[%0t] same-ID write held behind a two-block burst", $time);

    // Answer the second block only, which leaves the first block owed
    answer_chunk(first.chunks[1]);
    check_held(later, later.chunks[0], "the older burst still owes its first block");
    $display("[%0t] same-ID write still held with the first block owed", $time);
    answer_chunk(first.chunks[0]);
    wait_issued(later.chunks[0], 2000);
    hold_responses = 1'b0;
    wait_all_done(20000);
    $display("[%0t] same-ID write issued once the older burst was answered", $time);

    // WRAP write whose last chunk returns to its first block
    hold_responses = 1'b1;
    wrap = new_burst(1'b1, 4'd6, base + 32'h2c0, 16, 4, BurstWrap);
    fill_write_data(wrap, 1'b0);
    issue(wrap, 1'b0);
    if (wrap.chunks.size() != 3 || wrap.chunks[0].block != wrap.chunks[2].block) begin
      fail($sformatf(
           "WRAP burst split into %0d chunks, want 3 with the last in the first block",
           wrap.chunks.size()
           ));
    end else begin
      wait_issued(wrap.chunks[0], 5000);
      wait_issued(wrap.chunks[1], 5000);
      check_held(wrap, wrap.chunks[2], "the first chunk of its own burst is unanswered");
      answer_chunk(wrap.chunks[0]);
      check_held(wrap, wrap.chunks[2], "its own burst still owes an answer");
      $display("[%0t] last WRAP chunk held while its burst owes an answer", $time);
      answer_chunk(wrap.chunks[1]);
      wait_issued(wrap.chunks[2], 2000);
    end
    hold_responses = 1'b0;
    wait_all_done(20000);
    $display("[%0t] last WRAP chunk issued once its burst was answered", $time);
  endtask

  task automatic test_tile_reset();
    burst_c b;
    for (int round = 0; round < 3; round++) begin
      run_random(60, 4, 1'b0);
      for (int i = 0; i < 6; i++) begin
        b = new_burst(
            i % 2,
            4'd9,
            CFG.regions[0].addr_base + addr_t'(16384 + round * 4096 + i * 512),
            32,
            4,
            BurstIncr
        );
        if (b.write) fill_write_data(b, 1'b0);
        issue(b);
      end
      wait_tile(40 + urand(200));
      $display("[%0t] tile reset with %0d bursts outstanding", $time, outstanding_count());
      @(negedge clk_tile);
      rst_tile_n = 1'b0;
      wait_tile(10);
      @(negedge clk_tile);
      rst_tile_n = 1'b1;

      // Present both addresses in the first cycle after the reset
      ar_gap_pct = 0;
      aw_gap_pct = 0;
      b = new_burst(1'b0, 4'd9, CFG.regions[1].addr_base + addr_t'(round * 4096), 8, 4, BurstIncr);
      issue(b);
      b = new_burst(1'b1, 4'd9, CFG.regions[1].addr_base + addr_t'(round * 4096 + 2048), 8, 4,
                    BurstIncr);
      fill_write_data(b, 1'b0);
      issue(b);
      wait_all_done(100000);
      ar_gap_pct = 20;
      aw_gap_pct = 20;
      $display("[%0t] accesses after tile reset done", $time);
    end
  endtask

  task automatic network_reset(int mode);
    burst_c b;
    bit seen;
    int count;

    // Load a long burst and wait for the right moment
    if (mode == 0) begin
      b = new_burst(1'b1, 4'd5, CFG.regions[0].addr_base + 32'h6000, 64, 4, BurstIncr);
      fill_write_data(b, 1'b0);
      w_gap_pct = 60;
      issue(b);
      count = 0;
      while (!(b.w_sent > 4 && b.w_sent < 40) && count < 10000) begin
        @(posedge clk_tile);
        count++;
      end
    end else begin
      b = new_burst(1'b0, 4'd5, CFG.regions[0].addr_base + 32'h6000, 64, 4, BurstIncr);
      r_ready_pct = 40;
      issue(b);
      count = 0;
      while (!(b.beats_done > 4 && b.beats_done < 40) && count < 10000) begin
        @(posedge clk_tile);
        count++;
      end
    end
    if (count >= 10000) fail("network reset point never reached");

    // Queue same-ID and other-ID bursts behind the long one
    for (int i = 0; i < 6; i++) begin
      b = new_burst(
          i % 2,
          4'(5 + i % 3),
          CFG.regions[1].addr_base + addr_t'(32'h12000 + i * 256),
          4 + i,
          4,
          BurstIncr
      );
      if (b.write) fill_write_data(b, 1'b1);
      issue(b, 1'b0);
    end
    wait_tile(3 + urand(20));
    $display("[%0t] network reset with %0d bursts outstanding", $time, outstanding_count());

    // Reset the network side alone
    @(posedge clk_noc);
    rst_noc_n <= 1'b0;
    cfg_req.drain <= 1'b1;
    @(posedge clk_tile);
    net_reset_tile_cycle = tile_cycle;
    net_reset_active = 1'b1;
    for (int i = 0; i < (1 << TileIdWidth); i++) begin
      foreach (read_outstanding[i][j])
      if (!read_outstanding[i][j].net_cut) begin
        read_outstanding[i][j].net_cut = 1'b1;
        cut_outstanding++;
      end
      foreach (write_outstanding[i][j])
      if (!write_outstanding[i][j].net_cut) begin
        write_outstanding[i][j].net_cut = 1'b1;
        cut_outstanding++;
      end
    end
    read_expected.delete();
    write_expected.delete();
    wait_noc(30);
    @(posedge clk_noc);
    rst_noc_n <= 1'b1;
    @(posedge clk_tile);
    net_reset_active = 1'b0;

    // Access in the first cycle after the reset, then bring the network back
    ar_gap_pct = 0;
    aw_gap_pct = 0;
    b = new_burst(1'b0, 4'd5, CFG.regions[1].addr_base + 32'h10100, 4, 4, BurstIncr);
    issue(b, 1'b0);
    b = new_burst(1'b1, 4'd5, CFG.regions[1].addr_base + 32'h10900, 4, 4, BurstIncr);
    fill_write_data(b, 1'b0);
    issue(b, 1'b0);
    wait_noc(200);
    default_ap_tables();
    load_ap_tables(1'b0);
    cfg_write(OffsetNiCtrl, {24'h0, qos_threshold, 3'b000, express_enable});
    set_drain(1'b0);
    w_gap_pct   = 10;
    r_ready_pct = 80;
    ar_gap_pct  = 20;
    aw_gap_pct  = 20;
    wait_all_done(100000);
    $display("[%0t] accesses after network reset done", $time);
  endtask

  task automatic test_drain();
    burst_c b;
    int count;

    // Hold a response in the target, then drain
    hold_responses = 1'b1;
    b = new_burst(1'b0, 4'd3, CFG.regions[0].addr_base + 32'h800, 8, 4, BurstIncr);
    issue(b);
    count = 0;
    while (pending.size() == 0 && count < 5000) begin
      @(posedge clk_noc);
      count++;
    end
    if (pending.size() == 0) fail("read request never reached the target");
    set_drain(1'b1);
    for (int i = 0; i < 1000; i++) begin
      @(posedge clk_noc);
      if (idle) begin
        fail("idle_o high with a read response owed");
        break;
      end
    end
    $display("[%0t] idle_o stayed low with a response owed", $time);

    // Requests made under drain must wait
    for (int i = 0; i < 4; i++) begin
      b = new_burst(i % 2, 4'(i), CFG.regions[1].addr_base + addr_t'(i * 256), 4, 4, BurstIncr);
      if (b.write) fill_write_data(b, 1'b0);
      issue(b);
    end
    hold_responses = 1'b0;
    count = 0;
    while (!idle && count < 2000) begin
      @(posedge clk_noc);
      count++;
    end
    if (!idle) fail("idle_o low after the owed response returned");
    for (int i = 0; i < 2000; i++) begin
      @(posedge clk_noc);
      if (inj_flit.valid) begin
        fail("request injected while drained");
        break;
      end
      if (!idle) begin
        fail("idle_o fell while drained");
        break;
      end
    end
    $display("[%0t] nothing injected while drained", $time);
    set_drain(1'b0);
    wait_all_done(50000);
  endtask

  task automatic test_bandwidth();
    burst_c b;
    longint start_cycle;
    real bytes_per_cycle;
    r_ready_pct = 100;
    ar_gap_pct = 0;
    credit_delay_max = 0;
    target_latency_max = 0;
    fork
      begin
        for (int i = 0; i < 600; i++) begin
          b = new_burst(1'b0, 4'(i % 16), CFG.regions[0].addr_base + addr_t'(128 * (i % 256)), 8, 4,
                        BurstIncr);
          issue(b, 1'b0);
          while (ar_queue.size() > 4) @(posedge clk_tile);
        end
      end
      begin
        // Measure 400 bursts after warm-up
        while (reads_done < 100) @(posedge clk_tile);
        start_cycle = tile_cycle;
        while (reads_done < 500) @(posedge clk_tile);
        bytes_per_cycle = 400.0 * BlockBytes / real'(tile_cycle - start_cycle);
      end
    join
    $display("[%0t] read bandwidth %0.2f bytes per tile cycle, %0.1f%% of the port", $time,
             bytes_per_cycle, 100.0 * bytes_per_cycle / 16.0);
    if (bytes_per_cycle < 0.9 * 16.0) fail("read bandwidth below 90% of the tile port");
  endtask

  task automatic check_latency(logic [CfgOffsetWidth-1:0] offset, int write);
    logic [RegWidth-1:0] rdata;
    string kind;
    kind = write ? "write" : "read";
    cfg_read(offset, rdata);
    $display("[%0t] %s latency maximum %0d, bounds %0d to %0d", $time, kind, rdata[15:0],
             latency_low[write], latency_high[write]);
    if (rdata[15:0] < latency_low[write] || rdata[15:0] > latency_high[write]) begin
      fail($sformatf(
           "%s latency maximum %0d outside %0d to %0d",
           kind,
           rdata[15:0],
           latency_low[write],
           latency_high[write]
           ));
    end
  endtask

  task automatic test_monitors();
    logic [RegWidth-1:0] rdata;
    burst_c b;

    // Maxima under random traffic, no threshold crossed
    cfg_write(OffsetNiLatReadMax, 32'h0);
    cfg_write(OffsetNiLatWriteMax, 32'h0);
    latency_low  = '{0, 0};
    latency_high = '{0, 0};
    run_random(300, 4, 1'b0);
    wait_all_done(200000);
    wait_noc(20);
    check_latency(OffsetNiLatReadMax, 0);
    check_latency(OffsetNiLatWriteMax, 1);
    cfg_read(OffsetNiLatStatus, rdata);
    if (rdata[1:0] != 2'b00 || irq)
      fail($sformatf("LAT_STATUS 0x%0x with the threshold at its reset value", rdata));

    // Any write clears a maximum
    cfg_write(OffsetNiLatReadMax, 32'h1234);
    cfg_read(OffsetNiLatReadMax, rdata);
    if (rdata[15:0] != 0)
      fail($sformatf("LAT_READ_MAX reads %0d after a clearing write", rdata[15:0]));

    // A low threshold raises the status and the interrupt
    cfg_write(OffsetNiLatThreshold, 32'd1);
    b = new_burst(1'b0, 4'd2, CFG.regions[0].addr_base + 32'h180, 4, 4, BurstIncr);
    issue(b);
    wait_all_done(20000);
    wait_noc(20);
    cfg_read(OffsetNiLatStatus, rdata);
    if (rdata[1:0] != 2'b01 || !irq)
      fail($sformatf("LAT_STATUS 0x%0x, irq %0d after a slow read", rdata, irq));
    b = new_burst(1'b1, 4'd2, CFG.regions[0].addr_base + 32'h280, 4, 4, BurstIncr);
    fill_write_data(b, 1'b0);
    issue(b);
    wait_all_done(20000);
    wait_noc(20);
    cfg_read(OffsetNiLatStatus, rdata);
    if (rdata[1:0] != 2'b11) fail($sformatf("LAT_STATUS 0x%0x after a slow write", rdata));
    cfg_write(OffsetNiLatStatus, 32'h1);
    cfg_read(OffsetNiLatStatus, rdata);
    if (rdata[1:0] != 2'b10 || !irq)
      fail($sformatf("LAT_STATUS 0x%0x after clearing bit 0", rdata));
    cfg_write(OffsetNiLatStatus, 32'h2);
    wait_noc(2);
    cfg_read(OffsetNiLatStatus, rdata);
    if (rdata[1:0] != 2'b00 || irq)
      fail($sformatf("LAT_STATUS 0x%0x, irq %0d after clearing both", rdata, irq));
    cfg_write(OffsetNiLatThreshold, 32'hffff);
  endtask

  task automatic test_express();
    logic [RegWidth-1:0] rdata;
    longint start;
    real allowed;
    cfg_write(OffsetNiBucketRate, 32'd40);
    cfg_write(OffsetNiBucketDepth, 32'd3);
    express_enable = 1'b1;
    qos_threshold  = 4'd8;
    cfg_write(OffsetNiCtrl, {24'h0, qos_threshold, 3'b000, 1'b1});
    cfg_read(OffsetNiCtrl, rdata);
    if (rdata[7:0] != {qos_threshold, 3'b000, 1'b1})
      fail($sformatf("NI_CTRL reads 0x%02x", rdata[7:0]));
    start = noc_cycle;
    express_flits = 0;
    run_random(500, 8, 1'b0);
    wait_all_done(200000);
    allowed = 3.0 + 40.0 * real'(noc_cycle - start) / 256.0;
    $display("[%0t] %0d express flits in %0d cycles, bucket allows %0.1f", $time, express_flits,
             noc_cycle - start, allowed);
    if (real'(express_flits) > allowed + 1.0) fail("express flits exceed the token bucket");
  endtask

  initial begin
    errors = 0;
    noc_cycle = 0;
    tile_cycle = 0;
    last_progress = 0;
    burst_serial = 0;
    unroute_expected = 0;
    unroute_seen = 0;
    reads_done = 0;
    writes_done = 0;
    net_reset_active = 1'b0;
    cut_outstanding = 0;
    cut_completed = 0;
    latency_low = '{0, 0};
    latency_high = '{0, 0};
    tile_closed_cycles = 0;
    express_flits = 0;
    ar_current = null;
    aw_current = null;
    rst_tile_n = 1'b1;
    rst_noc_n = 1'b1;
    axi_req = '0;
    inj_credit = '0;
    ej_flit = '0;
    cfg_req = '0;
    cfg_req.drain = 1'b1;
    cfg_req.patience = 8'd4;
    dest_valid = '1;
    r_ready_pct = 80;
    b_ready_pct = 80;
    ar_gap_pct = 20;
    aw_gap_pct = 20;
    w_gap_pct = 10;
    credit_delay_max = 6;
    target_latency_max = 40;
    target_errors = 1'b0;
    target_exokay = 1'b0;
    hold_responses = 1'b0;
    express_enable = 1'b0;
    qos_threshold = 4'hf;
    default_ap_tables();
    if (!$value$plusargs("test=%s", test_name)) test_name = "bursts";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    target_reverse = $test$plusargs("reverse");
    rng_state = 32'h1234_5678 ^ (seed * 32'h9e37_79b9);
    if (rng_state == 0) rng_state = 1;
    $display("[%0t] test %s, seed %0d", $time, test_name, seed);

    // Hold assertions off until the reset has passed through every synchronizer
    // Random initial state leaves synchronized resets high for the first few edges.
    $assertoff;
    #1;
    rst_tile_n = 1'b0;
    rst_noc_n  = 1'b0;
    wait_noc(12);
    $asserton;

    bring_up(
        !(test_name inside {"errors", "drain", "bandwidth", "net_reset_write", "net_reset_read"}));
    case (test_name)
      "bursts": begin
        target_reverse = 1'b1;
        test_bursts();
      end
      "random": begin
        run_random(1500, 4, 1'b0);
      end
      "errors": begin
        test_errors();
      end
      "ordering": begin
        target_reverse = 1'b1;
        test_ordering();
      end
      "write_burst_hold": begin
        test_write_burst_hold();
      end
      "tile_reset": begin
        test_tile_reset();
      end
      "net_reset_write": begin
        run_random(100, 4, 1'b0);
        network_reset(0);
        run_random(100, 4, 1'b0);
      end
      "net_reset_read": begin
        run_random(100, 4, 1'b0);
        network_reset(1);
        run_random(100, 4, 1'b0);
      end
      "drain": begin
        test_drain();
      end
      "bandwidth": begin
        test_bandwidth();
      end
      "monitors": begin
        test_monitors();
      end
      "express": begin
        test_express();
      end
      default: begin
        $display("FAIL unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    finish_test();
  end

endmodule
