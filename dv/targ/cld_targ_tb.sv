// Target interface and region wrapper testbench

module cld_targ_tb;
  import cld_pkg::*;

  localparam cld_cfg_t CFG = CldDefaultCfg;
  localparam int unsigned WrapRegion = 1;
  localparam int unsigned NumLinks = num_aps(CFG, WrapRegion);
  localparam int unsigned NumPorts = CFG.regions[WrapRegion].num_ports;
  localparam int unsigned NumEntries = CFG.targ_entries;
  localparam int unsigned ExpressEntries = CFG.targ_express_entries;
  localparam int unsigned CycleLimit = 400000;
  localparam int unsigned StallLimit = 5000;
  localparam logic [AddrWidth-1:0] AddrBase = 32'h4000_0000;
  localparam int unsigned AddrBlocks = 4096;
  localparam cld_endpoint_t TargEndpoint = '{port: PortWest, node: 6'd10};

  typedef logic [RegionDataWidth-1:0] word_t;

  // Request as the initiator sent it, with what must come back
  typedef struct {
    int link;
    cld_vc_t vc;
    bit write;
    cld_header_t header;
    word_t data[WordsPerBlock];
    logic [AddrWidth-1:0] start;
    int len;
    longint sent_at;
  } request_t;

  typedef struct {
    logic [RegionIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    int len;
    longint ready_at;
  } job_t;

  typedef struct {
    word_t data[$];
    logic [WordBytes-1:0] strb[$];
  } wburst_t;

  // ---------------------------------------------------------------------------
  // Clock, reset, seed and watchdog

  logic clk;
  logic rst_n;
  string test_name;
  logic [31:0] seed;
  logic [31:0] state;
  int errors;
  longint cycles;
  longint last_progress;
  bit wrap_mode;

  initial begin
    clk = 1'b0;
    forever #1042 clk = ~clk;
  end

  function automatic logic [31:0] next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic int unsigned below(int unsigned bound);
    return (bound == 0) ? 0 : next_random() % bound;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // Stop a stalled run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("FAIL %s: watchdog expired after %0d cycles", test_name, cycles);
      $fatal(1, "watchdog");
    end
    if (cycles - last_progress > StallLimit) begin
      $display("FAIL %s: no progress for %0d cycles", test_name, StallLimit);
      $fatal(1, "stall");
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %s at cycle %0d: %s", test_name, cycles, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Region data and responses, a pure function of the address

  bit error_mode;

  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value ^ 32'h9e37_79b9;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic word_t word_data(input logic [AddrWidth-1:0] addr);
    word_t value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = mix(addr ^ (32'(i) << 28));
    return value;
  endfunction

  function automatic logic [1:0] read_resp(input logic [AddrWidth-1:0] addr);
    logic [2:0] pick;
    pick = mix(addr ^ 32'h5a5a_0001) % 8;
    if (!error_mode) return RespOkay;
    return (pick == 0) ? RespSlvErr : (pick == 1) ? RespDecErr : RespOkay;
  endfunction

  function automatic logic [1:0] write_resp(input logic [AddrWidth-1:0] addr);
    logic [2:0] pick;
    pick = mix(addr ^ 32'h3c3c_0002) % 8;
    if (!error_mode) return RespOkay;
    return (pick == 0) ? RespSlvErr : (pick == 1) ? RespDecErr : RespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // Devices under test

  cld_flit_t [NumLinks-1:0] req_flit;
  cld_credit_t [NumLinks-1:0] req_credit;
  cld_flit_t [NumLinks-1:0] rsp_flit;
  cld_credit_t [NumLinks-1:0] rsp_credit;
  cld_region_req_t [NumPorts-1:0] region_req;
  cld_region_rsp_t [NumPorts-1:0] region_rsp;

  cld_credit_t targ_credit;
  cld_flit_t targ_flit;
  cld_region_req_t targ_req;
  logic targ_idle;
  cld_credit_t [NumLinks-1:0] wrap_credit;
  cld_flit_t [NumLinks-1:0] wrap_flit;
  cld_region_req_t [NumPorts-1:0] wrap_req;
  logic [NumLinks-1:0] wrap_idle;
  logic dut_idle;

  cld_ni_axi_targ #(
      .CFG(CFG)
  ) u_targ (
      .clk_i(clk),
      .rst_ni(rst_n),
      .endpoint_i(TargEndpoint),
      .ej_flit_i(wrap_mode ? '0 : req_flit[0]),
      .ej_credit_o(targ_credit),
      .inj_flit_o(targ_flit),
      .inj_credit_i(wrap_mode ? '0 : rsp_credit[0]),
      .axi_req_o(targ_req),
      .axi_rsp_i(wrap_mode ? '0 : region_rsp[0]),
      .idle_o(targ_idle)
  );

  cld_region_wrap #(
      .CFG(CFG),
      .REGION(WrapRegion)
  ) u_wrap (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ap_flit_i(wrap_mode ? req_flit : '0),
      .ap_credit_o(wrap_credit),
      .ap_flit_o(wrap_flit),
      .ap_credit_i(wrap_mode ? rsp_credit : '0),
      .axi_req_o(wrap_req),
      .axi_rsp_i(wrap_mode ? region_rsp : '0),
      .idle_o(wrap_idle)
  );

  always_comb begin
    if (wrap_mode) begin
      req_credit = wrap_credit;
      rsp_flit   = wrap_flit;
      region_req = wrap_req;
      dut_idle   = &wrap_idle;
    end else begin
      req_credit = '0;
      rsp_flit = '0;
      region_req = '0;
      req_credit[0] = targ_credit;
      rsp_flit[0] = targ_flit;
      region_req[0] = targ_req;
      dut_idle = targ_idle;
    end
  end

  function automatic int active_links();
    return wrap_mode ? NumLinks : 1;
  endfunction

  function automatic int active_ports();
    return wrap_mode ? NumPorts : 1;
  endfunction

  // Endpoint and AXI port of a link, from the access-point numbering
  function automatic cld_endpoint_t link_endpoint(input int link);
    cld_endpoint_t endpoint;
    if (!wrap_mode) return TargEndpoint;
    endpoint.node = cld_node_t'(ap_node(CFG, WrapRegion, link));
    endpoint.port = cld_port_t'(ap_dir(CFG, WrapRegion, link));
    return endpoint;
  endfunction

  function automatic int link_port(input int link);
    return wrap_mode ? (link * NumPorts) / NumLinks : 0;
  endfunction

  function automatic int port_first_link(input int port);
    for (int link = 0; link < active_links(); link++) begin
      if (link_port(link) == port) return link;
    end
    return -1;
  endfunction

  function automatic int port_link_count(input int port);
    int count;
    count = 0;
    for (int link = 0; link < active_links(); link++) begin
      if (link_port(link) == port) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard

  request_t outstanding[int];
  request_t ar_expect[logic [AddrWidth-1:0]];
  request_t aw_expect[logic [AddrWidth-1:0]];
  bit block_busy[logic [AddrWidth-1:0]];
  int sent_count;
  int checked_count;
  int ar_count;
  int ar_express_count;
  int aw_count;
  longint r_beat_count;
  logic [3:0] ar_qos_log[NumPorts][$];
  int ar_link_log[NumPorts][$];

  function automatic int scoreboard_key(input int link, input cld_endpoint_t src,
                                        input logic [TagWidth-1:0] tag);
    return (link << 16) | (int'(src) << TagWidth) | int'(tag);
  endfunction

  // ---------------------------------------------------------------------------
  // Initiator side of each link: requests out, credits back

  cld_flit_t flit_queue[NumLinks][3][$];
  bit reset_release;
  int req_credits[NumLinks][3];
  int link_idle_percent;

  always @(posedge clk) begin
    for (int link = 0; link < NumLinks; link++) begin
      int candidates[$];
      int vc;
      cld_flit_t flit;
      candidates.delete();
      if (!rst_n && !reset_release) begin
        req_flit[link] <= '0;
        for (int v = 0; v < 3; v++) req_credits[link][v] = VcDepth;
      end else begin
        if (req_credit[link].valid) begin
          vc = int'(req_credit[link].vc);
          if (vc > 2) fail($sformatf("link %0d credit on VC %0d", link, vc));
          else req_credits[link][vc]++;
          if (vc <= 2 && req_credits[link][vc] > VcDepth) begin
            fail($sformatf("link %0d VC %0d credits above depth", link, vc));
          end
        end
        for (int v = 0; v < 3; v++) begin
          if (flit_queue[link][v].size() > 0 && req_credits[link][v] > 0) candidates.push_back(v);
        end
        if (candidates.size() > 0 && !chance(link_idle_percent)) begin
          vc   = candidates[below(candidates.size())];
          flit = flit_queue[link][vc].pop_front();
          req_credits[link][vc]--;
          req_flit[link] <= flit;
          if (flit.vc > 2) $display("DBG link %0d vc %0d cand %p", link, flit.vc, candidates);
        end else begin
          req_flit[link] <= '0;
        end
      end
    end
  end

  // Queue one request packet on its link
  task automatic send_request(input request_t request);
    cld_flit_t flit;
    request.sent_at = cycles;
    outstanding[scoreboard_key(request.link, request.header.src, request.header.tag)] = request;
    if (request.write) aw_expect[request.start] = request;
    else ar_expect[request.start] = request;
    block_busy[request.start] = 1'b1;
    flit = '0;
    flit.valid = 1'b1;
    flit.vc = request.vc;
    flit.head = 1'b1;
    flit.tail = !request.write;
    flit.payload = FlitWidth'(request.header);
    flit_queue[request.link][request.vc].push_back(flit);
    if (request.write) begin
      for (int beat = 0; beat <= request.len; beat++) begin
        flit = '0;
        flit.valid = 1'b1;
        flit.vc = request.vc;
        flit.tail = (beat == request.len);
        flit.payload = request.data[beat];
        flit_queue[request.link][request.vc].push_back(flit);
      end
    end
    sent_count++;
  endtask

  // Draw a request with a free source tag and block
  function automatic request_t make_request(input int link, input bit write, input bit express,
                                            input int first, input int last, input logic [3:0] qos);
    request_t request;
    logic [AddrWidth-1:0] block;
    cld_endpoint_t src;
    logic [TagWidth-1:0] tag;
    do begin
      block = AddrBase + 32'(below(AddrBlocks)) * BlockBytes;
    end while (block_busy.exists(
        block + 32'(first * WordBytes)
    ));
    do begin
      src.node = cld_node_t'(below(8) * 8);
      src.port = PortLocal;
      tag = TagWidth'(below(1 << TagWidth));
    end while (outstanding.exists(
        scoreboard_key(link, src, tag)
    ));
    request.link = link;
    request.write = write;
    request.vc = express ? VcReqExpress : (chance(50) ? VcReqEscape : VcReqAdaptive);
    request.header = '0;
    request.header.dst = link_endpoint(link);
    request.header.src = src;
    request.header.pkt_type = write ? PktWriteReq : PktReadReq;
    request.header.tag = tag;
    request.header.express = express;
    request.header.qos = qos;
    request.header.cache = 4'(below(16));
    request.header.prot = 3'(below(8));
    request.header.word_first = 2'(first);
    request.header.word_last = 2'(last);
    request.header.addr = block + 32'(first * WordBytes);
    request.start = request.header.addr;
    request.len = last - first;
    if (write) begin
      for (int i = 0; i < BlockBytes / 32; i++) request.header.strb[i*32+:32] = next_random();
      for (int beat = 0; beat <= request.len; beat++) begin
        for (int i = 0; i < 8; i++) request.data[beat][i*32+:32] = next_random();
      end
    end
    return request;
  endfunction

  function automatic request_t random_request(input int link, input int express_percent);
    int first;
    int last;
    first = chance(60) ? 0 : below(WordsPerBlock);
    last  = chance(60) ? WordsPerBlock - 1 : first + below(WordsPerBlock - first);
    return make_request(link, chance(40), chance(express_percent), first, last, 4'(below(16)));
  endfunction

  // ---------------------------------------------------------------------------
  // Router side of each link: response buffers, credits and packet checks

  int rsp_occupancy[NumLinks][2];
  longint credit_due[NumLinks][$];
  cld_vc_t credit_vc[NumLinks][$];
  cld_flit_t packet[NumLinks][2][$];
  int credit_delay_min;
  int credit_delay_max;
  longint inj_flit_count;

  task automatic check_response(input int link, input cld_vc_t vc, input cld_flit_t flits[$]);
    cld_header_t header;
    request_t request;
    int key;
    logic [1:0] want_resp;
    // Responses to interleaved bursts are corrupt by design, so they are not checked.
    if (interleave_mode) return;
    header = cld_header_t'(flits[0].payload[HeaderWidth-1:0]);
    key = scoreboard_key(link, header.dst, header.tag);
    if (!outstanding.exists(key)) begin
      fail($sformatf(
           "link %0d response for unknown source %0h tag %0d", link, header.dst, header.tag));
      return;
    end
    request = outstanding[key];
    outstanding.delete(key);
    block_busy.delete(request.start);
    if (vc != ((request.vc == VcReqExpress) ? VcRspExpress : VcRspAdaptive)) begin
      fail($sformatf("tag %0d answered on VC %0d after request VC %0d", header.tag, vc, request.vc
           ));
    end
    if (header.src != link_endpoint(link)) begin
      fail($sformatf(
           "tag %0d response source %0h, expected %0h", header.tag, header.src, link_endpoint(link)
           ));
    end
    if (request.write) begin
      want_resp = write_resp(request.start);
      if (header.pkt_type != PktWriteRsp || flits.size() != 1) begin
        fail($sformatf(
             "tag %0d write response type %0d with %0d flits",
             header.tag,
             header.pkt_type,
             flits.size()
             ));
      end else if (header.bresp != want_resp) begin
        fail($sformatf("tag %0d bresp %0d, expected %0d", header.tag, header.bresp, want_resp));
      end
    end else begin
      if (header.pkt_type != PktReadRsp || flits.size() != request.len + 2) begin
        fail($sformatf(
             "tag %0d read response type %0d with %0d flits",
             header.tag,
             header.pkt_type,
             flits.size()
             ));
        return;
      end
      if (header.word_first != request.header.word_first ||
          header.word_last != request.header.word_last) begin
        fail($sformatf(
             "tag %0d words %0d..%0d, expected %0d..%0d",
             header.tag,
             header.word_first,
             header.word_last,
             request.header.word_first,
             request.header.word_last
             ));
      end
      for (int w = 0; w < WordsPerBlock; w++) begin
        want_resp = (w >= int'(request.header.word_first) && w <= int'(request.header.word_last)) ?
            read_resp(request.start + 32'((w - int'(request.header.word_first)) * WordBytes)) :
            RespOkay;
        if (header.rresp[w] != want_resp) begin
          fail($sformatf(
               "tag %0d rresp of word %0d is %0d, expected %0d",
               header.tag,
               w,
               header.rresp[w],
               want_resp
               ));
        end
      end
      for (int beat = 0; beat <= request.len; beat++) begin
        if (flits[beat+1].payload != word_data(request.start + 32'(beat * WordBytes))) begin
          fail($sformatf("tag %0d data of beat %0d differs", header.tag, beat));
        end
      end
    end
    checked_count++;
    last_progress = cycles;
    if (checked_count % 500 == 0) begin
      $display("%s: %0d responses checked at cycle %0d", test_name, checked_count, cycles);
    end
  endtask

  always @(posedge clk) begin
    for (int link = 0; link < NumLinks; link++) begin
      int lane;
      cld_flit_t flit;
      if (!rst_n) begin
        rsp_credit[link] <= '0;
        credit_due[link].delete();
        credit_vc[link].delete();
        rsp_occupancy[link] = '{0, 0};
        packet[link][0].delete();
        packet[link][1].delete();
        if (rsp_flit[link].valid) fail($sformatf("link %0d flit sent in reset", link));
        if (req_credit[link].valid) fail($sformatf("link %0d credit returned in reset", link));
      end else begin
        flit = rsp_flit[link];
        if (flit.valid) begin
          inj_flit_count++;
          if (flit.vc != VcRspAdaptive && flit.vc != VcRspExpress) begin
            fail($sformatf("link %0d response flit on VC %0d", link, flit.vc));
          end else begin
            lane = (flit.vc == VcRspExpress) ? 1 : 0;
            if (rsp_occupancy[link][lane] >= VcDepth)
              fail($sformatf("link %0d buffer overrun", link));
            rsp_occupancy[link][lane]++;
            credit_due[link].push_back(cycles + credit_delay_min + below(
                                       credit_delay_max - credit_delay_min + 1));
            credit_vc[link].push_back(flit.vc);
            if (flit.head != (packet[link][lane].size() == 0)) begin
              fail($sformatf("link %0d head mark out of place", link));
            end
            packet[link][lane].push_back(flit);
            if (flit.tail) begin
              check_response(link, flit.vc, packet[link][lane]);
              packet[link][lane].delete();
            end
          end
        end

        // Return one credit per cycle once its buffer has drained
        if (credit_due[link].size() > 0 && credit_due[link][0] <= cycles) begin
          void'(credit_due[link].pop_front());
          rsp_credit[link].valid <= 1'b1;
          rsp_credit[link].vc <= credit_vc[link][0];
          lane = (credit_vc[link][0] == VcRspExpress) ? 1 : 0;
          rsp_occupancy[link][lane]--;
          void'(credit_vc[link].pop_front());
        end else begin
          rsp_credit[link] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region slaves

  job_t read_jobs[NumPorts][$];
  job_t write_jobs[NumPorts][$];
  job_t aw_order[NumPorts][$];
  wburst_t w_done[NumPorts][$];
  wburst_t w_open[NumPorts];
  job_t r_current[NumPorts][2];
  int r_beat[NumPorts][2];
  int r_active[NumPorts];
  int r_turn[NumPorts];
  bit hold_responses;
  bit interleave_mode;
  bit idle_noise;
  int idle_known_ids;
  bit ar_block;
  int ar_stall;
  int aw_stall;
  int w_stall;
  int r_gap;
  int b_gap;
  int latency_min;
  int latency_max;

  // Check a request at the region against what the initiator sent
  function automatic bit check_ax(input string name, input cld_region_ax_t ax,
                                  input request_t request, input int port);
    int prefix;
    if (ax.len != 8'(request.len) || ax.size != 3'd5 || ax.burst != BurstIncr ||
        ax.cache != request.header.cache || ax.prot != request.header.prot ||
        ax.qos != request.header.qos || ax.lock != 1'b0) begin
      fail($sformatf(
           "%s at %h has len %0d size %0d burst %0d cache %0h prot %0h qos %0h",
           name,
           ax.addr,
           ax.len,
           ax.size,
           ax.burst,
           ax.cache,
           ax.prot,
           ax.qos
           ));
      return 1'b0;
    end
    prefix = int'(ax.id[RegionIdWidth-1:TargIdWidth]);
    if (port_first_link(port) + prefix != request.link) begin
      fail($sformatf(
           "%s at %h carries prefix %0d, sent on link %0d", name, ax.addr, prefix, request.link));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      cld_region_req_t req;
      job_t job;
      request_t request;
      wburst_t burst;
      int pick;
      req = region_req[port];
      if (!rst_n) begin
        region_rsp[port] <= '0;
        read_jobs[port].delete();
        write_jobs[port].delete();
        aw_order[port].delete();
        w_done[port].delete();
        w_open[port].data.delete();
        w_open[port].strb.delete();
        r_active[port] = 0;
        if (req.ar_valid || req.aw_valid || req.w_valid || req.r_ready || req.b_ready) begin
          fail($sformatf("port %0d handshake signal asserted in reset", port));
        end
      end else begin
        // Check that the mux holds RREADY and BREADY low while no response is shown
        if (wrap_mode && !region_rsp[port].r_valid && req.r_ready) begin
          fail($sformatf("port %0d RREADY high with RVALID low, RID %h", port, region_rsp[port].r.id
               ));
        end
        if (wrap_mode && !region_rsp[port].b_valid && req.b_ready) begin
          fail($sformatf("port %0d BREADY high with BVALID low, BID %h", port, region_rsp[port].b.id
               ));
        end
        if (!region_rsp[port].r_valid &&
            int'(region_rsp[port].r.id[RegionIdWidth-1:TargIdWidth]) < port_link_count(
                port
            )) begin
          idle_known_ids++;
        end
        if (!region_rsp[port].b_valid &&
            int'(region_rsp[port].b.id[RegionIdWidth-1:TargIdWidth]) < port_link_count(
                port
            )) begin
          idle_known_ids++;
        end

        // Show random response fields while no response is valid
        // Later assignments in this cycle replace them when a response is shown.
        if (idle_noise && !(region_rsp[port].r_valid && !req.r_ready)) begin
          region_rsp[port].r.id   <= RegionIdWidth'(next_random());
          region_rsp[port].r.data <= {8{next_random()}};
          region_rsp[port].r.resp <= 2'(next_random());
          region_rsp[port].r.last <= 1'(next_random());
        end
        if (idle_noise && !(region_rsp[port].b_valid && !req.b_ready)) begin
          region_rsp[port].b.id   <= RegionIdWidth'(next_random());
          region_rsp[port].b.resp <= 2'(next_random());
        end

        // Address channels
        if (req.ar_valid && region_rsp[port].ar_ready) begin
          if (!ar_expect.exists(req.ar.addr)) begin
            fail($sformatf("port %0d AR at %h not requested", port, req.ar.addr));
          end else begin
            request = ar_expect[req.ar.addr];
            ar_expect.delete(req.ar.addr);
            void'(check_ax("AR", req.ar, request, port));
            ar_count++;
            if (request.vc == VcReqExpress) ar_express_count++;
            ar_qos_log[port].push_back(req.ar.qos);
            ar_link_log[port].push_back(request.link);
            job.id = req.ar.id;
            job.addr = req.ar.addr;
            job.len = int'(req.ar.len);
            job.ready_at = cycles + latency_min + below(latency_max - latency_min + 1);
            read_jobs[port].push_back(job);
            last_progress = cycles;
          end
        end
        if (req.aw_valid && region_rsp[port].aw_ready) begin
          if (!aw_expect.exists(req.aw.addr)) begin
            fail($sformatf("port %0d AW at %h not requested", port, req.aw.addr));
          end else begin
            void'(check_ax("AW", req.aw, aw_expect[req.aw.addr], port));
            job.id   = req.aw.id;
            job.addr = req.aw.addr;
            job.len  = int'(req.aw.len);
            aw_order[port].push_back(job);
            aw_count++;
          end
        end
        region_rsp[port].ar_ready <= !ar_block && !chance(ar_stall);
        region_rsp[port].aw_ready <= !chance(aw_stall);

        // Write data, paired with addresses in order
        if (req.w_valid && region_rsp[port].w_ready) begin
          w_open[port].data.push_back(req.w.data);
          w_open[port].strb.push_back(req.w.strb);
          if (req.w.last) begin
            w_done[port].push_back(w_open[port]);
            w_open[port].data.delete();
            w_open[port].strb.delete();
          end
        end
        region_rsp[port].w_ready <= !chance(w_stall);
        while (aw_order[port].size() > 0 && w_done[port].size() > 0) begin
          job = aw_order[port].pop_front();
          burst = w_done[port].pop_front();
          request = aw_expect[job.addr];
          aw_expect.delete(job.addr);
          if (burst.data.size() != job.len + 1) begin
            fail($sformatf(
                 "port %0d W burst of %0d beats for AW len %0d", port, burst.data.size(), job.len));
          end else begin
            for (int beat = 0; beat <= job.len; beat++) begin
              int word;
              word = int'(request.header.word_first) + beat;
              if (burst.data[beat] != request.data[beat] ||
                  burst.strb[beat] != request.header.strb[word*32+:32]) begin
                fail($sformatf("port %0d W beat %0d at %h differs", port, beat, job.addr));
              end
            end
          end
          job.ready_at = cycles + latency_min + below(latency_max - latency_min + 1);
          write_jobs[port].push_back(job);
        end

        // Write responses, any ready one
        if (region_rsp[port].b_valid && req.b_ready) begin
          region_rsp[port].b_valid <= 1'b0;
        end
        if (!(region_rsp[port].b_valid && !req.b_ready) && !hold_responses && !chance(b_gap)) begin
          int ready[$];
          ready.delete();
          foreach (write_jobs[port][i])
          if (write_jobs[port][i].ready_at <= cycles) ready.push_back(i);
          if (ready.size() > 0) begin
            pick = ready[below(ready.size())];
            job  = write_jobs[port][pick];
            write_jobs[port].delete(pick);
            region_rsp[port].b_valid <= 1'b1;
            region_rsp[port].b.id <= job.id;
            region_rsp[port].b.resp <= write_resp(job.addr);
          end
        end

        // Read data, bursts together unless interleaving is forced
        if (region_rsp[port].r_valid && req.r_ready) begin
          region_rsp[port].r_valid <= 1'b0;
          r_beat_count++;
        end
        if (!(region_rsp[port].r_valid && !req.r_ready) && !hold_responses) begin
          int limit;
          limit = interleave_mode ? 2 : 1;
          while (r_active[port] < limit) begin
            int ready[$];
            ready.delete();
            foreach (read_jobs[port][i])
            if (read_jobs[port][i].ready_at <= cycles) ready.push_back(i);
            if (ready.size() == 0) break;
            pick = ready[below(ready.size())];
            r_current[port][r_active[port]] = read_jobs[port][pick];
            r_beat[port][r_active[port]] = 0;
            read_jobs[port].delete(pick);
            r_active[port]++;
          end
          if (r_active[port] > 0 && !chance(r_gap)) begin
            int slot;
            logic [AddrWidth-1:0] addr;
            slot = (r_turn[port] < r_active[port]) ? r_turn[port] : 0;
            r_turn[port] = interleave_mode ? 1 - slot : 0;
            job = r_current[port][slot];
            addr = job.addr + 32'(r_beat[port][slot] * WordBytes);
            region_rsp[port].r_valid <= 1'b1;
            region_rsp[port].r.id <= job.id;
            region_rsp[port].r.data <= word_data(addr);
            region_rsp[port].r.resp <= read_resp(addr);
            region_rsp[port].r.last <= (r_beat[port][slot] == job.len);
            if (r_beat[port][slot] == job.len) begin
              if (slot == 0 && r_active[port] == 2) r_current[port][0] = r_current[port][1];
              if (slot == 0 && r_active[port] == 2) r_beat[port][0] = r_beat[port][1];
              r_active[port]--;
            end else begin
              r_beat[port][slot]++;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequences

  task automatic settle(input int amount);
    repeat (amount) @(posedge clk);
  endtask

  task automatic set_region(input int ar, input int aw, input int w, input int r, input int b,
                            input int lat_min, input int lat_max);
    ar_stall = ar;
    aw_stall = aw;
    w_stall = w;
    r_gap = r;
    b_gap = b;
    latency_min = lat_min;
    latency_max = lat_max;
  endtask

  // Wait until every request has been answered and the interface is idle
  task automatic drain(input string phase);
    while (outstanding.size() > 0) @(posedge clk);
    settle(4);
    if (!dut_idle) fail($sformatf("%s: not idle after the last response", phase));
    $display("%s: %s done, %0d responses checked at cycle %0d", test_name, phase, checked_count,
             cycles);
  endtask

  task automatic random_traffic(input int count, input int express_percent, input int gap_percent);
    request_t request;
    for (int i = 0; i < count; i++) begin
      int link;
      link = below(active_links());
      while (flit_queue[link][0].size() + flit_queue[link][1].size() +
             flit_queue[link][2].size() > 24) begin
        @(posedge clk);
      end
      request = random_request(link, express_percent);
      send_request(request);
      if (chance(gap_percent)) settle(1 + below(4));
    end
  endtask

  // Forget every transaction lost with a reset
  task automatic forget_all();
    outstanding.delete();
    ar_expect.delete();
    aw_expect.delete();
    block_busy.delete();
    for (int link = 0; link < NumLinks; link++) begin
      for (int v = 0; v < 3; v++) flit_queue[link][v].delete();
    end
  endtask

  task automatic test_basic();
    request_t request;
    set_region(0, 0, 0, 0, 0, 2, 2);
    for (int first = 0; first < WordsPerBlock; first++) begin
      for (int last = first; last < WordsPerBlock; last++) begin
        request = make_request(0, 1'b0, 1'b0, first, last, 4'd3);
        send_request(request);
        drain($sformatf("read %0d..%0d", first, last));
        request = make_request(0, 1'b1, 1'b1, first, last, 4'd12);
        send_request(request);
        drain($sformatf("write %0d..%0d", first, last));
      end
    end
  endtask

  task automatic test_random(input int count);
    set_region(20, 20, 20, 20, 20, 1, 30);
    credit_delay_min  = 1;
    credit_delay_max  = 6;
    link_idle_percent = 10;
    random_traffic(count, 15, 10);
    drain("random traffic");
  endtask

  task automatic test_backpressure();
    set_region(75, 75, 75, 75, 75, 1, 60);
    credit_delay_min  = 2;
    credit_delay_max  = 30;
    link_idle_percent = 40;
    random_traffic(600, 20, 0);
    drain("stalls on every channel");
    set_region(0, 90, 0, 0, 90, 1, 4);
    random_traffic(200, 20, 0);
    drain("AW and B stalls");
    set_region(90, 0, 90, 90, 0, 1, 4);
    random_traffic(200, 20, 0);
    drain("AR, W and R stalls");
  endtask

  task automatic test_errors();
    error_mode = 1'b1;
    set_region(30, 30, 30, 30, 30, 1, 20);
    random_traffic(800, 20, 5);
    drain("errors mid-burst");
  endtask

  // Count requests at the region while responses are held back
  task automatic test_tracking_full();
    request_t request;
    set_region(0, 0, 0, 0, 0, 1, 4);
    hold_responses = 1'b1;
    for (int i = 0; i < NumEntries + 8; i++) begin
      request = make_request(0, 1'b0, 1'b0, 0, 3, 4'd1);
      send_request(request);
    end
    settle(300);
    last_progress = cycles;
    $display("%s: %0d best-effort reads reached the region", test_name, ar_count);
    if (ar_count != NumEntries - ExpressEntries) begin
      fail($sformatf(
           "best effort holds %0d entries, expected %0d", ar_count, NumEntries - ExpressEntries));
    end
    for (int i = 0; i < ExpressEntries + 2; i++) begin
      request = make_request(0, 1'b0, 1'b1, 0, 3, 4'd15);
      send_request(request);
    end
    settle(300);
    last_progress = cycles;
    $display("%s: %0d reads reached the region with express", test_name, ar_count);
    if (ar_count != NumEntries || ar_express_count != ExpressEntries) begin
      fail($sformatf(
           "%0d requests and %0d express at the region, expected %0d and %0d",
           ar_count,
           ar_express_count,
           NumEntries,
           ExpressEntries
           ));
    end
    hold_responses = 1'b0;
    drain("tracking table full");
  endtask

  task automatic test_express_reservation();
    request_t request;
    set_region(0, 0, 0, 0, 0, 1, 4);
    hold_responses = 1'b1;
    for (int i = 0; i < NumEntries + 4; i++) begin
      request = make_request(0, i % 3 == 0, 1'b1, 0, 3, 4'd14);
      send_request(request);
    end
    settle(400);
    last_progress = cycles;
    $display("%s: %0d express requests reached the region", test_name, ar_count + aw_count);
    if (ar_count + aw_count != NumEntries) begin
      fail($sformatf("express holds %0d entries, expected all %0d", ar_count + aw_count, NumEntries
           ));
    end
    hold_responses = 1'b0;
    drain("express alone");

    // Best-effort writes stop at the limit, express reads take the rest
    ar_count = 0;
    ar_express_count = 0;
    aw_count = 0;
    hold_responses = 1'b1;
    for (int i = 0; i < NumEntries + 4; i++) begin
      request = make_request(0, 1'b1, 1'b0, 0, 3, 4'd5);
      send_request(request);
    end
    settle(400);
    last_progress = cycles;
    for (int i = 0; i < ExpressEntries + 2; i++) begin
      request = make_request(0, 1'b0, 1'b1, 0, 3, 4'd5);
      send_request(request);
    end
    settle(300);
    last_progress = cycles;
    $display("%s: %0d best-effort writes and %0d express reads reached the region", test_name,
             aw_count, ar_express_count);
    if (aw_count != NumEntries - ExpressEntries || ar_express_count != ExpressEntries) begin
      fail($sformatf(
           "%0d writes and %0d express reads at the region, expected %0d and %0d",
           aw_count,
           ar_express_count,
           NumEntries - ExpressEntries,
           ExpressEntries
           ));
    end
    hold_responses = 1'b0;
    drain("best-effort writes");

    // Both classes offered at once
    ar_count = 0;
    ar_express_count = 0;
    aw_count = 0;
    hold_responses = 1'b1;
    for (int i = 0; i < NumEntries + 6; i++) begin
      request = make_request(0, 1'b0, i % 4 == 0, 0, 3, 4'd5);
      send_request(request);
    end
    settle(400);
    last_progress = cycles;
    $display("%s: %0d reads with %0d express reached the region", test_name, ar_count,
             ar_express_count);
    if (ar_count != NumEntries || ar_count - ar_express_count > NumEntries - ExpressEntries ||
        ar_express_count < ExpressEntries) begin
      fail($sformatf("%0d reads and %0d express at the region", ar_count, ar_express_count));
    end
    hold_responses = 1'b0;
    drain("mixed classes");
  endtask

  task automatic test_interleave();
    request_t request;
    set_region(0, 0, 0, 0, 0, 4, 4);

    // Turn the assertions off so the run goes on, then look for the condition they check
    $assertoff;
    interleave_mode = 1'b1;
    for (int i = 0; i < 2; i++) begin
      request = make_request(0, 1'b0, 1'b0, 0, 3, 4'd0);
      send_request(request);
    end
    settle(60);
    if (!seen_interleave) fail("interleaved read bursts were not flagged");
    else $display("%s: interleaved bursts flagged", test_name);
    forget_all();
  endtask

  // Stream 128-byte reads with a region that never stalls
  task automatic test_stream();
    request_t request;
    longint start_cycle;
    longint start_beats;
    longint start_flits;
    real beat_rate;
    real flit_rate;
    set_region(0, 0, 0, 0, 0, 6, 6);
    credit_delay_min  = 1;
    credit_delay_max  = 1;
    link_idle_percent = 0;
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          while (flit_queue[0][1].size() > 8) @(posedge clk);
          request = make_request(0, 1'b0, 1'b0, 0, 3, 4'd0);
          request.vc = VcReqAdaptive;
          send_request(request);
        end
      end
      begin
        while (checked_count < 50) @(posedge clk);
        start_cycle = cycles;
        start_beats = r_beat_count;
        start_flits = inj_flit_count;
        while (checked_count < 250) @(posedge clk);
        beat_rate = real'(r_beat_count - start_beats) / real'(cycles - start_cycle);
        flit_rate = real'(inj_flit_count - start_flits) / real'(cycles - start_cycle);
        $display("%s: %0.3f region beats and %0.3f link flits per cycle", test_name, beat_rate,
                 flit_rate);
        if (beat_rate < 0.76) fail($sformatf("read stream at %0.3f beats per cycle", beat_rate));
      end
    join
    drain("read stream");
  endtask

  task automatic test_reset();
    request_t request;
    set_region(20, 20, 20, 20, 20, 1, 20);
    credit_delay_min  = 1;
    credit_delay_max  = 6;
    link_idle_percent = 10;
    for (int round = 0; round < 3; round++) begin
      fork
        random_traffic(100000, 20, 0);
      join_none
      settle(200 + below(300));
      disable fork;
      $display("%s: reset %0d with %0d requests in flight", test_name, round, outstanding.size());
      rst_n <= 1'b0;
      @(posedge clk);
      forget_all();
      settle(3 + below(5));

      // Present an access at the first edge out of reset
      for (int link = 0; link < active_links(); link++) begin
        request = make_request(link, round == 1, round == 2, 0, 3, 4'd7);
        send_request(request);
      end
      link_idle_percent = 0;
      @(negedge clk);
      reset_release = 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      reset_release = 1'b0;
      link_idle_percent = 10;
      if (!req_flit[0].valid) fail("no request at the first edge out of reset");
      drain($sformatf("first access after reset %0d", round));
    end
    random_traffic(300, 20, 5);
    drain("traffic after the resets");
  endtask

  // Park reads at every target of port 0, then let the region take them
  task automatic park_reads(input logic [3:0] qos_of_link[3], input int per_link);
    request_t request;
    set_region(0, 0, 0, 0, 0, 1, 4);
    ar_block = 1'b1;
    for (int i = 0; i < per_link; i++) begin
      for (int link = 0; link < 3; link++) begin
        request = make_request(link, 1'b0, 1'b0, 0, 3, qos_of_link[link]);
        request.vc = VcReqAdaptive;
        send_request(request);
      end
    end
    settle(200);
    last_progress = cycles;
    ar_block = 1'b0;
    drain("parked reads");
  endtask

  task automatic test_wrap_qos();
    int previous;
    park_reads('{4'd1, 4'd5, 4'd9}, 6);
    previous = 15;
    foreach (ar_qos_log[0][i]) begin
      if (int'(ar_qos_log[0][i]) > previous) begin
        fail($sformatf("AR %0d has QoS %0d after QoS %0d", i, ar_qos_log[0][i], previous));
      end
      previous = int'(ar_qos_log[0][i]);
    end
    $display("%s: %0d reads left port 0 in QoS order", test_name, ar_qos_log[0].size());
  endtask

  task automatic test_wrap_round_robin();
    park_reads('{4'd4, 4'd4, 4'd4}, 6);
    for (int i = 0; i + 2 < 15; i++) begin
      if (ar_link_log[0][i] == ar_link_log[0][i+1] || ar_link_log[0][i] == ar_link_log[0][i+2] ||
          ar_link_log[0][i+1] == ar_link_log[0][i+2]) begin
        fail($sformatf(
             "ARs %0d to %0d came from links %0d %0d %0d",
             i,
             i + 2,
             ar_link_log[0][i],
             ar_link_log[0][i+1],
             ar_link_log[0][i+2]
             ));
      end
    end
    $display("%s: equal-QoS reads alternated across the targets of port 0", test_name);
  endtask

  // ---------------------------------------------------------------------------
  // Interleave detection

  bit seen_interleave;

  always @(posedge clk) begin
    if (rst_n && !wrap_mode && u_targ.u_inject.read_interleave) seen_interleave <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    errors = 0;
    cycles = 0;
    last_progress = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    state = seed ^ 32'h2545_f491;
    if (state == 0) state = 1;
    wrap_mode = (test_name.substr(0, 4) == "wrap_");
    link_idle_percent = 0;
    credit_delay_min = 1;
    credit_delay_max = 4;
    set_region(0, 0, 0, 0, 0, 1, 4);
    $display("%s: seed %0d, %s", test_name, seed, wrap_mode ? "region wrapper" : "one target");

    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    settle(5);
    rst_n <= 1'b1;
    settle(2);

    case (test_name)
      "basic": test_basic();
      "random": test_random(3000);
      "backpressure": test_backpressure();
      "errors": test_errors();
      "tracking_full": test_tracking_full();
      "express_reservation": test_express_reservation();
      "read_interleave": test_interleave();
      "read_stream": test_stream();
      "reset": test_reset();
      "wrap_random": test_random(4000);
      "wrap_idle_noise": begin
        idle_noise = 1'b1;
        test_random(4000);
        $display("%s: %0d idle R and B cycles with an ID naming a target", test_name,
                 idle_known_ids);
        if (idle_known_ids < 1000) fail("too few idle cycles with an RID or BID naming a target");
      end
      "wrap_errors": test_errors();
      "wrap_qos": test_wrap_qos();
      "wrap_round_robin": test_wrap_round_robin();
      "wrap_reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    settle(10);
    if (errors == 0) begin
      $display("PASS %s after %0d cycles, %0d responses checked", test_name, cycles, checked_count);
      $finish;
    end else begin
      $display("FAIL %s with %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
