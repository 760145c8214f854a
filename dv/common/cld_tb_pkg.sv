// Caldera-NoC bus-functional models

package cld_tb_pkg;
  import cld_pkg::*;

  `include "cld_mem_dpi.svh"

  import "DPI-C" function void cld_coverage_save();

  localparam int unsigned TileBusBytes = TileDataWidth / 8;
  localparam int unsigned RegionBusBytes = RegionDataWidth / 8;
  localparam int unsigned NumIds = 1 << TileIdWidth;
  localparam int unsigned ErrorPrintLimit = 20;

  int total_errors;
  bit trace;

  // Mesh edge counts of the flit monitor, and a flag it sets while a flit is in the mesh
  longint mesh_flits_in;
  longint mesh_flits_out;
  bit mesh_busy;

  function automatic void report_error(string who, string message);
    total_errors++;
    if (total_errors <= ErrorPrintLimit) $display("[%0t] ERROR %s: %s", $time, who, message);
  endfunction

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      RespOkay: return "OKAY";
      RespExOkay: return "EXOKAY";
      RespSlvErr: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  // Seeded xorshift generator
  class cld_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5679 : seed * 32'h9e37_79b9 + 1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : next() % bound;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [127:0] wide();
      return {next(), next(), next(), next()};
    endfunction
  endclass

  // One tile burst with its prediction and what came back
  class cld_burst;
    static int serial_count;

    int serial;
    bit write;
    logic [TileIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    bit lock;
    logic [3:0] qos;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [127:0] data[];
    logic [15:0] strb[];

    logic [127:0] expect_data[];
    logic [15:0] expect_known[];
    logic [1:0] expect_resp[];
    logic [1:0] expect_bresp;
    logic [127:0] got_data[];
    logic [1:0] got_resp[];
    logic [1:0] got_bresp;
    int beats_got;

    bit check_data;
    bit accepted;
    bit done;
    bit abandoned;
    bit reset_hit;
    bit error_seen;
    longint accept_cycle;
    longint done_cycle;

    function new(bit write, logic [TileIdWidth-1:0] id, logic [AddrWidth-1:0] addr, int len,
                 int size, logic [1:0] burst);
      this.serial = serial_count++;
      this.write = write;
      this.id = id;
      this.addr = addr;
      this.len = len;
      this.size = size;
      this.burst = burst;
      this.lock = 1'b0;
      this.qos = '0;
      this.cache = 4'b0011;
      this.prot = '0;
      this.check_data = 1'b1;
      data = new[len + 1];
      strb = new[len + 1];
      got_data = new[len + 1];
      got_resp = new[len + 1];
      expect_data = new[len + 1];
      expect_known = new[len + 1];
      expect_resp = new[len + 1];
    endfunction

    function int unsigned beat_addr(int beat);
      return cld_mem_beat_addr(addr, len, size, int'(burst), beat);
    endfunction

    function logic [15:0] lanes(int beat);
      return 16'(cld_mem_beat_lanes(addr, len, size, int'(burst), beat, TileBusBytes));
    endfunction

    // Fill write data with random bytes on the beat's lanes
    function void fill(cld_random rng, bit full_strobes);
      for (int beat = 0; beat <= len; beat++) begin
        data[beat] = rng.wide();
        strb[beat] = lanes(beat);
        if (!full_strobes && rng.chance(30)) strb[beat] &= 16'(rng.next());
      end
    endfunction

    // Lowest and highest byte a burst can touch, in whole bus rows
    function void span(output longint unsigned low, output longint unsigned high);
      int unsigned beat_address;
      low  = 64'hffff_ffff;
      high = 0;
      for (int beat = 0; beat <= len; beat++) begin
        beat_address = beat_addr(beat);
        if (beat_address < low) low = beat_address;
        if (beat_address > high) high = beat_address;
      end
      low  = low & ~64'(TileBusBytes - 1);
      high = high | 64'(TileBusBytes - 1);
      if (size > 4) high = high + 64'((1 << size) - 1);
    endfunction

    function bit overlaps(cld_burst other);
      longint unsigned low_a, high_a, low_b, high_b;
      span(low_a, high_a);
      other.span(low_b, high_b);
      return low_a <= high_b && low_b <= high_a;
    endfunction

    function string describe();
      return $sformatf(
          "%s#%0d id %0d addr %08h len %0d size %0d burst %0d",
          write ? "W" : "R",
          serial,
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  // Tile-side AXI4 master
  class cld_tile_master;
    virtual cld_tile_if vif;
    string name;
    int tile;
    int node;
    cld_random rng;

    int aw_gap_pct;
    int w_gap_pct;
    int ar_gap_pct;
    int b_stall_pct;
    int r_stall_pct;
    bit w_with_aw;

    cld_burst aw_queue[$];
    cld_burst ar_queue[$];
    cld_burst w_queue[$];
    cld_burst read_wait[NumIds][$];
    cld_burst write_wait[NumIds][$];
    cld_burst live[$];
    cld_burst planned[$];

    cld_burst aw_current;
    cld_burst ar_current;
    bit aw_on;
    bit ar_on;
    bit w_on;
    int w_beat;
    bit b_ready;
    bit r_ready;
    bit in_reset;
    bit stop;

    longint cycle;
    int reads_done;
    int writes_done;
    longint read_bytes;

    function new(virtual cld_tile_if vif, int tile, int node, int unsigned seed);
      this.vif = vif;
      this.tile = tile;
      this.node = node;
      this.name = $sformatf("tile%0d", tile);
      rng = new(seed * 977 + tile);
      w_with_aw = 1'b1;
      set_delays(0, 0);
    endfunction

    function void set_delays(int gap_pct, int stall_pct);
      aw_gap_pct  = gap_pct;
      w_gap_pct   = gap_pct;
      ar_gap_pct  = gap_pct;
      b_stall_pct = stall_pct;
      r_stall_pct = stall_pct;
    endfunction

    function int outstanding();
      return live.size();
    endfunction

    // True when b may not start while the live bursts are out
    function bit conflicts(cld_burst b);
      foreach (live[i]) begin
        if ((b.write || live[i].write) && b.overlaps(live[i])) return 1'b1;
      end
      return 1'b0;
    endfunction

    task automatic issue(cld_burst b);
      live.push_back(b);
      if (b.write) aw_queue.push_back(b);
      else ar_queue.push_back(b);
    endtask

    task automatic wait_done(cld_burst b);
      while (!b.done) @(posedge vif.clk);
    endtask

    task automatic wait_idle();
      while (live.size() != 0) @(posedge vif.clk);
    endtask

    task automatic read(logic [TileIdWidth-1:0] id, logic [AddrWidth-1:0] addr, int len, int size,
                        logic [1:0] burst, output cld_burst b);
      b = new(1'b0, id, addr, len, size, burst);
      issue(b);
      wait_done(b);
    endtask

    task automatic write(logic [TileIdWidth-1:0] id, logic [AddrWidth-1:0] addr, int len, int size,
                         logic [1:0] burst, output cld_burst b);
      b = new(1'b1, id, addr, len, size, burst);
      b.fill(rng, 1'b1);
      issue(b);
      wait_done(b);
    endtask

    function void retire(cld_burst b);
      b.done = 1'b1;
      b.done_cycle = cycle;
      foreach (live[i]) begin
        if (live[i] == b) begin
          live.delete(i);
          break;
        end
      end
    endfunction

    // A tile reset drops every burst of this master
    function void abandon_all();
      foreach (live[i]) begin
        live[i].abandoned = 1'b1;
        live[i].done = 1'b1;
        if (live[i].write)
          cld_mem_forget_write(live[i].addr, live[i].len, live[i].size, int'(live[i].burst));
      end
      live.delete();
      aw_queue.delete();
      ar_queue.delete();
      w_queue.delete();
      for (int i = 0; i < NumIds; i++) begin
        read_wait[i].delete();
        write_wait[i].delete();
      end
      aw_on  = 1'b0;
      ar_on  = 1'b0;
      w_on   = 1'b0;
      w_beat = 0;
    endfunction

    // Mark what a network reset may end with SLVERR
    function void note_network_reset();
      for (int i = 0; i < NumIds; i++) begin
        foreach (read_wait[i][j]) read_wait[i][j].reset_hit = 1'b1;
        foreach (write_wait[i][j]) write_wait[i][j].reset_hit = 1'b1;
      end
    endfunction

    function void predict_read(cld_burst b);
      bit [127:0] data;
      bit [ 15:0] known;
      for (int beat = 0; beat <= b.len; beat++) begin
        b.expect_resp[beat] =
            2'(cld_mem_predict_read(node, b.addr, b.len, b.size, int'(b.burst), beat, data, known));
        b.expect_data[beat] = data;
        b.expect_known[beat] = known;
      end
    endfunction

    function void take_b(cld_tile_b_t rsp);
      cld_burst b;
      if (write_wait[rsp.id].size() == 0) begin
        report_error(name, $sformatf("B id %0d with no write outstanding", rsp.id));
        return;
      end
      b = write_wait[rsp.id].pop_front();
      b.got_bresp = rsp.resp;
      if (b.reset_hit) begin
        if (rsp.resp != b.expect_bresp && rsp.resp != RespSlvErr) begin
          report_error(name, $sformatf(
                       "%s after network reset: BRESP %s", b.describe(), resp_name(rsp.resp)));
        end
        cld_mem_forget_write(b.addr, b.len, b.size, int'(b.burst));
      end else begin
        if (rsp.resp != b.expect_bresp) begin
          b.error_seen = 1'b1;
          report_error(name, $sformatf(
                       "%s: BRESP %s, expected %s",
                       b.describe(),
                       resp_name(
                           rsp.resp
                       ),
                       resp_name(
                           b.expect_bresp
                       )
                       ));
        end
        for (int beat = 0; beat <= b.len; beat++) begin
          cld_mem_commit_write(node, b.addr, b.len, b.size, int'(b.burst), beat, b.data[beat],
                               b.strb[beat]);
        end
      end
      writes_done++;
      retire(b);
    endfunction

    function void take_r(cld_tile_r_t rsp);
      cld_burst b;
      int beat;
      bit last_expected;
      if (read_wait[rsp.id].size() == 0) begin
        report_error(name, $sformatf("R id %0d with no read outstanding", rsp.id));
        return;
      end
      b = read_wait[rsp.id][0];
      beat = b.beats_got;
      b.got_data[beat] = rsp.data;
      b.got_resp[beat] = rsp.resp;
      b.beats_got++;
      read_bytes += longint'(1) << ((b.size > 4) ? 4 : b.size);
      last_expected = (beat == b.len);
      if (rsp.last != last_expected) begin
        b.error_seen = 1'b1;
        report_error(name, $sformatf("%s beat %0d: RLAST %0b", b.describe(), beat, rsp.last));
      end
      if (b.reset_hit && rsp.resp == RespSlvErr) begin
        b.check_data = 1'b0;
      end else if (b.reset_hit && beat > 0 && b.got_resp[beat-1] == RespSlvErr &&
                   b.expect_resp[beat-1] != RespSlvErr) begin
        report_error(
            name, $sformatf(
            "%s beat %0d: %s after a reset SLVERR beat", b.describe(), beat, resp_name(rsp.resp)));
      end else if (rsp.resp != b.expect_resp[beat]) begin
        b.error_seen = 1'b1;
        report_error(name, $sformatf(
                     "%s beat %0d: RRESP %s, expected %s",
                     b.describe(),
                     beat,
                     resp_name(
                         rsp.resp
                     ),
                     resp_name(
                         b.expect_resp[beat]
                     )
                     ));
      end else if (b.check_data && rsp.resp == RespOkay) begin
        for (int lane = 0; lane < TileBusBytes; lane++) begin
          if (b.expect_known[beat][lane] && rsp.data[lane*8+:8] != b.expect_data[beat][lane*8+:8]) begin
            b.error_seen = 1'b1;
            report_error(name, $sformatf(
                         "%s beat %0d lane %0d: data %02h, expected %02h",
                         b.describe(),
                         beat,
                         lane,
                         rsp.data[lane*8+:8],
                         b.expect_data[beat][lane*8+:8]
                         ));
            break;
          end
        end
      end
      if (rsp.last || last_expected) begin
        void'(read_wait[rsp.id].pop_front());
        reads_done++;
        retire(b);
      end
    endfunction

    function cld_tile_ax_t make_ax(cld_burst b);
      cld_tile_ax_t ax;
      ax.id = b.id;
      ax.addr = b.addr;
      ax.len = 8'(b.len);
      ax.size = 3'(b.size);
      ax.burst = b.burst;
      ax.lock = b.lock;
      ax.cache = b.cache;
      ax.prot = b.prot;
      ax.qos = b.qos;
      ax.region = '0;
      return ax;
    endfunction

    function void drive_idle();
      vif.req <= '0;
    endfunction

    task automatic run();
      bit aw_fire;
      bit w_fire;
      bit ar_fire;
      bit b_fire;
      bit r_fire;
      cld_tile_b_t b_payload;
      cld_tile_r_t r_payload;
      cld_tile_req_t req;
      cld_burst w_burst;

      vif.req = '0;
      forever begin
        // Sample handshakes mid-cycle
        @(negedge vif.clk);
        aw_fire = aw_on && vif.rsp.aw_ready;
        w_fire = w_on && vif.rsp.w_ready;
        ar_fire = ar_on && vif.rsp.ar_ready;
        b_fire = b_ready && vif.rsp.b_valid;
        r_fire = r_ready && vif.rsp.r_valid;
        b_payload = vif.rsp.b;
        r_payload = vif.rsp.r;

        @(posedge vif.clk);
        #1;
        cycle++;
        if (!vif.rst_n) begin
          if (!in_reset) abandon_all();
          in_reset = 1'b1;
          b_ready  = 1'b0;
          r_ready  = 1'b0;
          vif.req  = '0;
          continue;
        end
        in_reset = 1'b0;

        // Complete handshakes
        if (aw_fire) begin
          aw_current.accepted = 1'b1;
          aw_current.accept_cycle = cycle;
          aw_current.expect_bresp =
              2'(cld_mem_predict_bresp(node, aw_current.addr, aw_current.len, aw_current.size,
                                       int'(aw_current.burst)));
          write_wait[aw_current.id].push_back(aw_current);
          if (!w_with_aw) w_queue.push_back(aw_current);
          aw_on = 1'b0;
        end
        if (ar_fire) begin
          ar_current.accepted = 1'b1;
          ar_current.accept_cycle = cycle;
          predict_read(ar_current);
          read_wait[ar_current.id].push_back(ar_current);
          ar_on = 1'b0;
        end
        if (w_fire) begin
          w_beat++;
          if (w_beat > w_queue[0].len) begin
            void'(w_queue.pop_front());
            w_beat = 0;
          end
          w_on = 1'b0;
        end
        if (trace) begin
          if (aw_fire) $display("[%0t] %s AW %s", $time, name, aw_current.describe());
          if (ar_fire) $display("[%0t] %s AR %s", $time, name, ar_current.describe());
          if (w_fire) $display("[%0t] %s W beat %0d", $time, name, w_beat);
          if (b_fire)
            $display("[%0t] %s B id %0d %s", $time, name, b_payload.id, resp_name(b_payload.resp));
          if (r_fire)
            $display(
                "[%0t] %s R id %0d %s last %0b",
                $time,
                name,
                r_payload.id,
                resp_name(
                    r_payload.resp
                ),
                r_payload.last
            );
        end
        if (b_fire) take_b(b_payload);
        if (r_fire) take_r(r_payload);

        // Choose what to drive next
        if (!aw_on && aw_queue.size() != 0 && !rng.chance(aw_gap_pct)) begin
          aw_current = aw_queue.pop_front();
          if (w_with_aw) w_queue.push_back(aw_current);
          aw_on = 1'b1;
        end
        if (!ar_on && ar_queue.size() != 0 && !rng.chance(ar_gap_pct)) begin
          ar_current = ar_queue.pop_front();
          ar_on = 1'b1;
        end
        if (!w_on && w_queue.size() != 0 && !rng.chance(w_gap_pct)) w_on = 1'b1;
        b_ready = !rng.chance(b_stall_pct);
        r_ready = !rng.chance(r_stall_pct);

        req = '0;
        if (aw_on) begin
          req.aw = make_ax(aw_current);
          req.aw_valid = 1'b1;
        end
        if (ar_on) begin
          req.ar = make_ax(ar_current);
          req.ar_valid = 1'b1;
        end
        if (w_on) begin
          w_burst = w_queue[0];
          req.w.data = w_burst.data[w_beat];
          req.w.strb = w_burst.strb[w_beat];
          req.w.last = (w_beat == w_burst.len);
          req.w_valid = 1'b1;
        end
        req.b_ready = b_ready;
        req.r_ready = r_ready;
        vif.req = req;
      end
    endtask

    // Draw one random burst inside [base, base + span)
    function cld_burst random_burst(logic [AddrWidth-1:0] base, int unsigned span, int error_pct);
      cld_burst b;
      bit write;
      int size;
      int len;
      int kind;
      logic [1:0] burst;
      logic [AddrWidth-1:0] addr;
      int unsigned page_end;
      int unsigned last_byte;

      write = rng.chance(50);
      size  = rng.chance(50) ? 4 : int'(rng.below(5));
      kind  = int'(rng.below(100));
      burst = (kind < 15) ? BurstFixed : (kind < 40) ? BurstWrap : BurstIncr;
      addr  = base + rng.below(span);
      case (burst)
        BurstFixed: len = int'(rng.below(8));
        BurstWrap: begin
          len  = (2 << rng.below(4)) - 1;
          addr = addr & ~((1 << size) - 1);
        end
        default: begin
          len = rng.chance(80) ? int'(rng.below(16)) : int'(rng.below(80));
          page_end = (addr | 32'hfff);
          last_byte = (addr & ~((1 << size) - 1)) + ((len + 1) << size) - 1;
          if (last_byte > page_end) len = ((page_end - (addr & ~((1 << size) - 1))) >> size);
          if (len > 255) len = 255;
        end
      endcase

      // Occasional bursts the interface must refuse or answer locally
      if (rng.chance(error_pct)) begin
        case (rng.below(
            4
        ))
          0: addr = 32'h2000_0000 | (addr & 32'h0000_ffff);
          1: begin
            burst = BurstWrap;
            len   = 2;
          end
          2: begin
            burst = BurstWrap;
            len   = 3;
            size  = 4;
            addr  = (addr & ~32'hf) | 32'h4;
          end
          default: begin
            size  = 5;
            burst = BurstIncr;
            len   = int'(rng.below(4));
            addr  = addr & ~32'h7f;
          end
        endcase
      end

      b = new(write, TileIdWidth'(rng.below(NumIds)), addr, len, size, burst);
      b.lock = rng.chance(5);
      b.qos = 4'(rng.next());
      b.cache = 4'(rng.next());
      b.prot = 3'(rng.next());
      if (write) b.fill(rng, 1'b0);
      return b;
    endfunction

    // Issue the planned bursts in order, each only when it cannot race a live burst
    task automatic issue_planned(int max_live);
      cld_burst b;
      while (planned.size() != 0 && !stop) begin
        b = planned.pop_front();
        while (!stop && (live.size() >= max_live || conflicts(b) || !vif.rst_n)) @(posedge vif.clk);
        if (stop) break;
        issue(b);
      end
    endtask

    // Random bursts, each started only when it cannot race a live burst
    task automatic random_traffic(int count, logic [AddrWidth-1:0] base, int unsigned span,
                                  int max_live, int error_pct);
      cld_burst b;
      for (int i = 0; i < count && !stop; i++) begin
        b = random_burst(base, span, error_pct);
        while (!stop && (live.size() >= max_live || conflicts(b) || !vif.rst_n)) @(posedge vif.clk);
        if (stop) break;
        issue(b);
      end
    endtask
  endclass

  // Region-side AXI4 slave over the model's region memory
  typedef struct {
    logic [RegionIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    logic [1:0] resp;
    longint ready_at;
  } cld_region_op_t;

  class cld_region_slave;
    virtual cld_region_if vif;
    string name;
    int port;
    int region;
    logic [AddrWidth-1:0] base;
    logic [AddrWidth-1:0] mask;
    cld_random rng;

    int latency;
    int jitter;
    int aw_stall_pct;
    int w_stall_pct;
    int ar_stall_pct;
    int r_gap_pct;
    int b_gap_pct;
    bit shuffle;

    cld_region_op_t reads[$];
    cld_region_op_t writes[$];
    cld_region_op_t bresps[$];
    cld_region_op_t r_current;
    cld_region_op_t b_current;
    int w_beat;
    bit w_error;
    int r_beat;
    bit r_busy;
    bit r_on;
    bit b_on;
    bit aw_ready;
    bit w_ready;
    bit ar_ready;
    bit in_reset;

    longint cycle;
    int reads_seen;
    int writes_seen;
    logic [AddrWidth-1:0] completed_reads[$];

    function new(virtual cld_region_if vif, int port, int region, logic [AddrWidth-1:0] base,
                 logic [AddrWidth-1:0] mask, int unsigned seed);
      this.vif = vif;
      this.port = port;
      this.region = region;
      this.base = base;
      this.mask = mask;
      this.name = $sformatf("region_port%0d", port);
      rng = new(seed * 131 + 1000 + port);
      latency = 2;
      jitter = 0;
      set_stalls(0);
    endfunction

    function void set_stalls(int percent);
      aw_stall_pct = percent;
      w_stall_pct = percent;
      ar_stall_pct = percent;
      r_gap_pct = percent;
      b_gap_pct = percent;
    endfunction

    // Requests accepted and not yet fully answered
    function int owed();
      return reads.size() + writes.size() + bresps.size() + (r_busy ? 1 : 0) + (b_on ? 1 : 0);
    endfunction

    function void clear();
      reads.delete();
      writes.delete();
      bresps.delete();
      r_busy = 1'b0;
      r_on = 1'b0;
      b_on = 1'b0;
      w_beat = 0;
      w_error = 1'b0;
    endfunction

    // Every region request is one chunk: INCR of 32-byte beats inside one block
    function void check_request(cld_region_ax_t ax, bit write);
      int unsigned first_block;
      int unsigned last_block;
      first_block = ax.addr / BlockBytes;
      last_block = ((ax.addr & ~(RegionBusBytes - 1)) + (int'(ax.len) + 1) * RegionBusBytes - 1) / BlockBytes;
      if ((ax.addr & ~mask) != base)
        report_error(name, $sformatf("address %08h outside region %0d", ax.addr, region));
      if (ax.size != 3'd5 || ax.burst != BurstIncr || ax.len > 8'd3 || ax.lock) begin
        report_error(name, $sformatf(
                     "%s %08h: len %0d size %0d burst %0d lock %0b is no chunk",
                     write ? "AW" : "AR",
                     ax.addr,
                     ax.len,
                     ax.size,
                     ax.burst,
                     ax.lock
                     ));
      end else if (first_block != last_block) begin
        report_error(name, $sformatf(
                     "%s %08h len %0d leaves its block", write ? "AW" : "AR", ax.addr, ax.len));
      end
      if (write) writes_seen++;
      else reads_seen++;
    endfunction

    // Pick the next op whose latency has run out, oldest of its ID
    function int pick(ref cld_region_op_t ops[$]);
      int candidates[$];
      bit older_same_id;
      foreach (ops[i]) begin
        if (ops[i].ready_at > cycle) begin
          if (!shuffle) break;
          continue;
        end
        older_same_id = 1'b0;
        for (int j = 0; j < i; j++) if (ops[j].id == ops[i].id) older_same_id = 1'b1;
        if (!older_same_id) candidates.push_back(i);
        if (!shuffle) break;
      end
      if (candidates.size() == 0) return -1;
      return candidates[rng.below(candidates.size())];
    endfunction

    function longint due();
      return cycle + latency + ((jitter > 0) ? rng.below(jitter + 1) : 0);
    endfunction

    task automatic run();
      bit aw_fire;
      bit w_fire;
      bit ar_fire;
      bit r_fire;
      bit b_fire;
      cld_region_ax_t aw_payload;
      cld_region_ax_t ar_payload;
      cld_region_w_t w_payload;
      cld_region_rsp_t rsp;
      cld_region_op_t op;
      int index;
      int unsigned beat_address;
      bit [255:0] word;

      vif.rsp = '0;
      forever begin
        // Sample handshakes mid-cycle
        @(negedge vif.clk);
        aw_fire = aw_ready && vif.req.aw_valid;
        w_fire = w_ready && vif.req.w_valid;
        ar_fire = ar_ready && vif.req.ar_valid;
        r_fire = r_on && vif.req.r_ready;
        b_fire = b_on && vif.req.b_ready;
        aw_payload = vif.req.aw;
        ar_payload = vif.req.ar;
        w_payload = vif.req.w;

        @(posedge vif.clk);
        #1;
        cycle++;
        if (!vif.rst_n) begin
          clear();
          aw_ready = 1'b0;
          w_ready  = 1'b0;
          ar_ready = 1'b0;
          vif.rsp  = '0;
          continue;
        end

        if (trace) begin
          if (aw_fire)
            $display(
                "[%0t] %s AW id %0d addr %08h len %0d",
                $time,
                name,
                aw_payload.id,
                aw_payload.addr,
                aw_payload.len
            );
          if (ar_fire)
            $display(
                "[%0t] %s AR id %0d addr %08h len %0d",
                $time,
                name,
                ar_payload.id,
                ar_payload.addr,
                ar_payload.len
            );
          if (w_fire) $display("[%0t] %s W last %0b", $time, name, w_payload.last);
          if (r_fire) $display("[%0t] %s R id %0d beat %0d", $time, name, r_current.id, r_beat);
          if (b_fire) $display("[%0t] %s B id %0d", $time, name, b_current.id);
        end

        // Accept requests
        if (aw_fire) begin
          check_request(aw_payload, 1'b1);
          op.id = aw_payload.id;
          op.addr = aw_payload.addr;
          op.len = int'(aw_payload.len);
          op.size = int'(aw_payload.size);
          op.burst = aw_payload.burst;
          op.resp = RespOkay;
          op.ready_at = 0;
          writes.push_back(op);
        end
        if (w_fire) begin
          if (writes.size() == 0) begin
            report_error(name, "W beat ahead of its AW");
          end else begin
            beat_address = cld_mem_beat_addr(writes[0].addr, writes[0].len, writes[0].size,
                                             int'(writes[0].burst), w_beat);
            if (cld_mem_region_slverr(beat_address) != 0) writes[0].resp = RespSlvErr;
            cld_mem_region_write(beat_address, w_payload.data, w_payload.strb);
            if (w_payload.last != (w_beat == writes[0].len)) begin
              report_error(name, $sformatf(
                           "WLAST %0b on beat %0d of %0d", w_payload.last, w_beat, writes[0].len + 1
                           ));
            end
            w_beat++;
            if (w_beat > writes[0].len) begin
              op = writes.pop_front();
              op.ready_at = due();
              bresps.push_back(op);
              w_beat = 0;
            end
          end
        end
        if (ar_fire) begin
          check_request(ar_payload, 1'b0);
          op.id = ar_payload.id;
          op.addr = ar_payload.addr;
          op.len = int'(ar_payload.len);
          op.size = int'(ar_payload.size);
          op.burst = ar_payload.burst;
          op.resp = RespOkay;
          op.ready_at = due();
          reads.push_back(op);
        end

        // Retire response beats
        if (r_fire) begin
          r_on = 1'b0;
          r_beat++;
          if (r_beat > r_current.len) begin
            r_busy = 1'b0;
            completed_reads.push_back(r_current.addr);
          end
        end
        if (b_fire) b_on = 1'b0;

        // Start the next read burst, its beats stay together
        if (!r_busy) begin
          index = pick(reads);
          if (index >= 0) begin
            r_current = reads[index];
            reads.delete(index);
            r_busy = 1'b1;
            r_beat = 0;
          end
        end
        if (r_busy && !r_on && !rng.chance(r_gap_pct)) r_on = 1'b1;
        if (!b_on) begin
          index = pick(bresps);
          if (index >= 0 && !rng.chance(b_gap_pct)) begin
            b_current = bresps[index];
            bresps.delete(index);
            b_on = 1'b1;
          end
        end
        aw_ready = !rng.chance(aw_stall_pct);
        w_ready = (writes.size() != 0) && !rng.chance(w_stall_pct);
        ar_ready = !rng.chance(ar_stall_pct);

        rsp = '0;
        rsp.aw_ready = aw_ready;
        rsp.w_ready = w_ready;
        rsp.ar_ready = ar_ready;
        if (r_on) begin
          beat_address = cld_mem_beat_addr(r_current.addr, r_current.len, r_current.size,
                                           int'(r_current.burst), r_beat);
          cld_mem_region_read(beat_address, word);
          rsp.r.id = r_current.id;
          rsp.r.data = word;
          rsp.r.resp = (cld_mem_region_slverr(beat_address) != 0) ? RespSlvErr : RespOkay;
          rsp.r.last = (r_beat == r_current.len);
          rsp.r_valid = 1'b1;
        end
        if (b_on) begin
          rsp.b.id = b_current.id;
          rsp.b.resp = b_current.resp;
          rsp.b_valid = 1'b1;
        end
        vif.rsp = rsp;
      end
    endtask
  endclass

  // APB4 master
  class cld_apb_master;
    virtual cld_apb_if vif;
    int timeout;
    realtime ended;

    function new(virtual cld_apb_if vif);
      this.vif = vif;
      this.timeout = 200;
      this.ended = -1.0;
    endfunction

    task automatic access (bit write, logic [ApbAddrWidth-1:0] addr, logic [RegWidth-1:0] wdata,
                           output logic [RegWidth-1:0] rdata, output bit err);
      cld_apb_req_t req;
      int waited;
      rdata = '0;
      err   = 1'b1;

      // Go straight to the setup phase when the previous transfer ended at this
      // edge. APB allows it, and it saves a cycle on every table entry.
      if ($realtime != ended) begin
        @(posedge vif.clk);
        #1;
      end
      req = '0;
      req.paddr = addr;
      req.pwrite = write;
      req.pwdata = wdata;
      req.pstrb = write ? '1 : '0;
      req.psel = 1'b1;
      vif.req = req;

      // Access phase, held until PREADY
      @(posedge vif.clk);
      #1;
      req.penable = 1'b1;
      vif.req = req;
      waited = 0;
      forever begin
        @(negedge vif.clk);
        if (vif.rsp.pready === 1'b1) begin
          rdata = vif.rsp.prdata;
          err   = vif.rsp.pslverr;
          break;
        end
        if (++waited > timeout) begin
          report_error("apb", $sformatf("no PREADY for %06h after %0d cycles", addr, timeout));
          break;
        end
      end
      @(posedge vif.clk);
      #1;
      vif.req = '0;
      ended = $realtime;
    endtask

    task automatic write(logic [ApbAddrWidth-1:0] addr, logic [RegWidth-1:0] wdata, output bit err);
      logic [RegWidth-1:0] unused;
      access (1'b1, addr, wdata, unused, err);
    endtask

    task automatic read(logic [ApbAddrWidth-1:0] addr, output logic [RegWidth-1:0] rdata,
                        output bit err);
      access (1'b0, addr, '0, rdata, err);
    endtask
  endclass

endpackage
