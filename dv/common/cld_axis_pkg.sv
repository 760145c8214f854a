// AXI4-Stream bus-functional models

package cld_axis_pkg;
  import cld_pkg::*;
  import cld_tb_pkg::*;

  // Stream model
  import "DPI-C" function int cld_stream_init();
  import "DPI-C" function void cld_stream_trace(input int on);
  import "DPI-C" function int cld_stream_endpoint_code(input int endpoint);
  import "DPI-C" function int cld_stream_endpoint_of_code(input int code);
  import "DPI-C" function int cld_stream_endpoint_bytes(input int endpoint);
  import "DPI-C" function int cld_stream_block_offset(input int endpoint);
  import "DPI-C" function void cld_stream_set_route(
    input int src_node,
    input int dst_node,
    input int valid
  );
  import "DPI-C" function int cld_stream_tx_flow_write(
    input int endpoint,
    input int index,
    input int value
  );
  import "DPI-C" function int cld_stream_rx_flow_write(
    input int endpoint,
    input int index,
    input int value
  );
  import "DPI-C" function int cld_stream_rx_window_write(
    input int endpoint,
    input int index,
    input int value
  );
  import "DPI-C" function int cld_stream_tx_flow_read(
    input int endpoint,
    input int index
  );
  import "DPI-C" function int cld_stream_rx_flow_read(
    input int endpoint,
    input int index
  );
  import "DPI-C" function int cld_stream_rx_window_read(
    input int endpoint,
    input int index
  );
  import "DPI-C" function void cld_stream_clear();
  import "DPI-C" function void cld_stream_hold(input int on);
  import "DPI-C" function void cld_stream_reset_edge(
    input int endpoint,
    input int cut_tx,
    input int drop_rx
  );
  import "DPI-C" function void cld_stream_doom_tx(input int endpoint);
  import "DPI-C" function int cld_stream_tx_beat(
    input int endpoint,
    input int tdest,
    input bit [255:0] data,
    input int keep,
    input int last
  );
  import "DPI-C" function int cld_stream_rx_beat(
    input int endpoint,
    input int tid,
    input int tdest,
    input bit [255:0] data,
    input int keep,
    input int last,
    input int user
  );
  import "DPI-C" function int cld_stream_unroute();
  import "DPI-C" function void cld_stream_unroute_clear();
  import "DPI-C" function int cld_stream_irq_unroute();
  import "DPI-C" function void cld_stream_irq_clear();
  import "DPI-C" function int cld_stream_sstatus(input int endpoint);
  import "DPI-C" function void cld_stream_sstatus_clear(
    input int endpoint,
    input int bits
  );
  import "DPI-C" function int cld_stream_outstanding();
  import "DPI-C" function int cld_stream_outstanding_to(input int endpoint);
  import "DPI-C" function int cld_stream_delivered();
  import "DPI-C" function int cld_stream_discarded();
  import "DPI-C" function int cld_stream_cut();
  import "DPI-C" function int cld_stream_lost();
  import "DPI-C" function int cld_stream_flow_packets(
    input int src,
    input int dst
  );
  import "DPI-C" function int cld_stream_errors();
  import "DPI-C" function int cld_stream_finish();

  localparam int MaxBeats = 64;

  function automatic int count_ones(logic [31:0] value);
    int count;
    count = 0;
    for (int i = 0; i < 32; i++) count += (value[i] === 1'b1) ? 1 : 0;
    return count;
  endfunction

  // One frame as a transmit port offers it
  class cld_frame;
    static int serial_count;

    int serial;
    int source;
    logic [8:0] tdest;
    int bytes;
    logic [255:0] data[$];
    logic [31:0] keep[$];
    int outcome;
    bit started;
    bit done;
    longint first_cycle;

    function new(int source, logic [8:0] tdest, int bytes);
      this.serial = serial_count++;
      this.source = source;
      this.tdest = tdest;
      this.bytes = bytes;
    endfunction

    function int beats();
      return data.size();
    endfunction

    function logic [31:0] full_keep();
      return (bytes == 32) ? 32'hffff_ffff : 32'h0000_ffff;
    endfunction

    function void add_beat(logic [255:0] beat_data, logic [31:0] beat_keep);
      data.push_back(beat_data);
      keep.push_back(beat_keep & full_keep());
    endfunction

    // Random beats, full TKEEP except for the holes asked for
    function void fill(cld_random rng, int beat_count, int hole_pct, int zero_pct,
                       bit empty_last = 1'b1);
      logic [31:0] beat_keep;
      for (int i = 0; i < beat_count; i++) begin
        beat_keep = full_keep();
        if (rng.chance(zero_pct)) beat_keep = '0;
        if (i == beat_count - 1 && rng.chance(hole_pct)) begin
          case (rng.below(3))
            0: beat_keep = full_keep() >> (1 + rng.below(bytes - 1));
            1: beat_keep = rng.next() & full_keep();
            default: beat_keep = (bytes == 32 && rng.chance(50)) ? 32'h0000_ffff : 32'h0000_0001;
          endcase
        end
        if (i == beat_count - 1 && !empty_last && beat_keep == 0) beat_keep = 32'h1;
        add_beat({rng.wide(), rng.wide()}, beat_keep);
      end
    endfunction

    // A frame of byte_count bytes, the last beat holding the remainder
    function void fill_bytes(cld_random rng, int byte_count);
      int beat_count;
      int rest;
      beat_count = (byte_count + bytes - 1) / bytes;
      for (int i = 0; i < beat_count; i++) begin
        rest = byte_count - i * bytes;
        add_beat({rng.wide(), rng.wide()}, (rest >= bytes) ? full_keep() : (32'h1 << rest) - 1);
      end
    endfunction

    function string describe();
      return $sformatf("frame %0d from endpoint %0d to %03h, %0d beats", serial, source, tdest,
                       beats());
    endfunction
  endclass

  // Transmit side: drives TVALID with random gaps
  class cld_axis_tx;
    virtual cld_axis_if vif;
    string name;
    int endpoint;
    int bytes;
    bit is_tile;
    cld_random rng;
    int gap_pct;
    bit sideband_toggle;

    cld_frame queue[$];
    cld_frame current;
    int beat;
    bit on;
    bit network_reset;
    int network_reset_cycles;

    longint cycle;
    int frames_done;
    longint beats_done;
    int outcomes[int];

    function new(virtual cld_axis_if vif, int endpoint, int unsigned seed);
      this.vif = vif;
      this.endpoint = endpoint;
      this.bytes = cld_stream_endpoint_bytes(endpoint);
      this.is_tile = (bytes == 16);
      this.name = $sformatf("%s%0d_tx", is_tile ? "tile" : "ap", endpoint);
      rng = new(seed * 7919 + endpoint);
      gap_pct = 0;
    endfunction

    function void send(cld_frame frame);
      queue.push_back(frame);
    endfunction

    function bit busy();
      return queue.size() != 0 || current != null;
    endfunction

    task automatic wait_idle();
      while (busy()) @(posedge vif.clk);
    endtask

    // Drop the frame in progress; the reset of this port cut it
    function void abandon();
      current = null;
      on = 1'b0;
      beat = 0;
    endfunction

    function void take_beat();
      int outcome;
      bit last;
      if (vif.rst_n !== 1'b1) begin
        report_error(name, "beat accepted while the port is in reset");
        return;
      end
      if (beat == 0 && is_tile && network_reset && network_reset_cycles > 3)
        report_error(name, "new frame accepted while the network is in reset");
      last = (beat == current.beats() - 1);
      if (beat == 0) begin
        current.started = 1'b1;
        current.first_cycle = cycle;
      end
      outcome = cld_stream_tx_beat(endpoint, int'(current.tdest), current.data[beat],
                                   int'(current.keep[beat]), int'(last));
      beats_done++;
      beat++;
      on = 1'b0;
      if (trace) $display("[%0t] %s beat %0d of %s", $time, name, beat - 1, current.describe());
      if (last) begin
        current.outcome = outcome;
        current.done = 1'b1;
        if (outcomes.exists(outcome)) outcomes[outcome]++;
        else outcomes[outcome] = 1;
        frames_done++;
        current = null;
        beat = 0;
      end
    endfunction

    function void drive();
      vif.tx_valid = on;
      if (sideband_toggle) begin
        vif.tx_id = 9'(rng.next());
        vif.tx_user = rng.chance(50);
      end
      if (on) begin
        vif.tx_data = current.data[beat];
        vif.tx_keep = current.keep[beat];
        vif.tx_last = (beat == current.beats() - 1);
        vif.tx_dest = current.tdest;
      end else begin
        vif.tx_id = 9'(rng.next());
        vif.tx_user = rng.chance(50);
        vif.tx_data = {rng.wide(), rng.wide()};
        vif.tx_keep = rng.next();
        vif.tx_last = rng.chance(50);
        vif.tx_dest = 9'(rng.next());
      end
    endfunction

    task automatic run();
      bit fire;
      on = 1'b0;
      drive();
      forever begin
        // Sample and report the handshake mid-cycle
        @(negedge vif.clk);
        fire = on && (vif.tx_ready === 1'b1);
        if (fire) take_beat();

        @(posedge vif.clk);
        #1;
        cycle++;
        if (network_reset) network_reset_cycles++;
        if (vif.rst_n !== 1'b1) begin
          abandon();
          drive();
          continue;
        end
        if (!on && (current != null || queue.size() != 0) && !rng.chance(gap_pct)) begin
          if (current == null) begin
            current = queue.pop_front();
            beat = 0;
          end
          on = 1'b1;
        end
        drive();
      end
    endtask
  endclass

  // Receive side: drives TREADY with random stalls and feeds the model
  class cld_axis_rx;
    virtual cld_axis_if vif;
    string name;
    int endpoint;
    int code;
    int bytes;
    cld_random rng;
    int stall_pct;
    bit hold;

    bit ready;
    bit pending;
    logic [255:0] pending_data;
    logic [31:0] pending_keep;
    logic pending_last;
    logic [8:0] pending_id;
    int reset_cycles;
    bit reset_reported;

    longint cycle;
    longint bytes_received;
    longint beats_received;
    int frames_received;
    int error_frames;
    bit in_frame;

    function new(virtual cld_axis_if vif, int endpoint, int unsigned seed);
      this.vif = vif;
      this.endpoint = endpoint;
      this.code = cld_stream_endpoint_code(endpoint);
      this.bytes = cld_stream_endpoint_bytes(endpoint);
      this.name = $sformatf("%s%0d_rx", (bytes == 16) ? "tile" : "ap", endpoint);
      rng = new(seed * 6271 + endpoint + 500);
      stall_pct = 0;
    endfunction

    function logic [31:0] lanes();
      return (bytes == 32) ? 32'hffff_ffff : 32'h0000_ffff;
    endfunction

    // A beat offered and not taken must stay as it was
    function void check_stable();
      if (!pending) return;
      if (vif.rx_valid !== 1'b1) begin
        report_error(name, "TVALID dropped before TREADY");
      end else if (vif.rx_data != pending_data || (vif.rx_keep & lanes()) != pending_keep ||
                   vif.rx_last != pending_last || vif.rx_id != pending_id) begin
        report_error(name, "beat changed while TVALID waited for TREADY");
      end
    endfunction

    function void take_beat();
      logic [31:0] keep;
      int errors;
      keep = vif.rx_keep & lanes();
      beats_received++;
      bytes_received += count_ones(keep);
      in_frame = (vif.rx_last !== 1'b1);
      if (vif.rx_last === 1'b1) begin
        frames_received++;
        if (vif.rx_user === 1'b1) error_frames++;
      end
      if (trace)
        $display(
            "[%0t] %s beat from %03h keep %08h last %0b user %0b",
            $time,
            name,
            vif.rx_id,
            keep,
            vif.rx_last,
            vif.rx_user
        );
      errors = cld_stream_rx_beat(endpoint, int'(vif.rx_id), int'(vif.rx_dest), vif.rx_data,
                                  int'(keep), int'(vif.rx_last === 1'b1),
                                  int'(vif.rx_user === 1'b1));
      if (errors != 0) report_error(name, "stream model reported a receive error");
    endfunction

    task automatic run();
      bit fire;
      ready = 1'b0;
      vif.rx_ready = 1'b0;
      forever begin
        // Sample and report the handshake mid-cycle
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (reset_cycles > 1 && vif.rx_valid === 1'b1 && !reset_reported) begin
            report_error(name, "TVALID high while the port is in reset");
            reset_reported = 1'b1;
          end
          pending  = 1'b0;
          in_frame = 1'b0;
        end else begin
          check_stable();
          fire = ready && (vif.rx_valid === 1'b1);
          if (fire) take_beat();
          pending = (vif.rx_valid === 1'b1) && !fire;
          pending_data = vif.rx_data;
          pending_keep = vif.rx_keep & lanes();
          pending_last = vif.rx_last;
          pending_id = vif.rx_id;
        end

        @(posedge vif.clk);
        #1;
        cycle++;
        if (vif.rst_n !== 1'b1) begin
          reset_cycles++;
          ready = 1'b0;
          vif.rx_ready = 1'b0;
          continue;
        end
        reset_cycles = 0;
        reset_reported = 1'b0;
        ready = !hold && !rng.chance(stall_pct);
        vif.rx_ready = ready;
      end
    endtask
  endclass

endpackage
