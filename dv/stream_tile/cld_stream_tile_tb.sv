// Stream tile side testbench

module cld_stream_tile_tb;
  import cld_pkg::*;

  localparam cld_cfg_t CFG = CldSmallCfg;
  localparam int unsigned TileHalfPeriod = 833;
  localparam int unsigned NocHalfPeriod = 1042;
  localparam cld_endpoint_t LocalEndpoint = '{port: PortLocal, node: 6'd5};
  localparam int unsigned LoopDepth = 8;
  localparam longint QuietCycles = 600;
  localparam longint CycleLimit = 2000000;
  localparam int unsigned ResetSeenCycles = 5;

  typedef logic [TileDataWidth-1:0] data_t;
  typedef logic [TileDataWidth/8-1:0] keep_t;

  // One frame as the master sends it, with the beats the receiver must see
  class frame_c;
    int serial;
    cld_endpoint_t dest;
    data_t data[$];
    keep_t keep[$];
    int expected_beats;
    bit must_arrive;
  endclass

  // Clocks, resets and seed
  logic clk_tile;
  logic clk_noc;
  logic rst_tile_n;
  logic rst_noc_n;
  logic rst_noc_sync_n;
  string test_name;
  int unsigned seed;
  int unsigned rng_state;
  int errors;
  longint tile_cycle;
  longint noc_cycle;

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
  int tx_gap_pct;
  int rx_ready_pct;
  int loop_ready_pct;
  int loop_valid_pct;
  int max_beats;
  bit losses_allowed;
  bit wide_source;

  // Device under test
  cld_tile_axis_t tx;
  cld_axis_ready_t tx_ready;
  cld_tile_axis_t rx;
  cld_axis_ready_t rx_ready;
  cld_stream_word_t noc_tx_word;
  logic noc_tx_valid;
  logic noc_tx_ready;
  cld_stream_word_t noc_rx_word;
  logic noc_rx_valid;
  logic noc_rx_ready;
  logic side_reset;

  cld_rst_sync u_noc_rst_sync (
      .clk_i (clk_noc),
      .rst_ni(rst_noc_n),
      .rst_no(rst_noc_sync_n)
  );

  cld_ni_stream_tile #(
      .CFG(CFG)
  ) u_dut (
      .clk_tile_i  (clk_tile),
      .rst_tile_ni (rst_tile_n),
      .tx_i        (tx),
      .tx_ready_o  (tx_ready),
      .rx_o        (rx),
      .rx_ready_i  (rx_ready),
      .clk_noc_i   (clk_noc),
      .rst_noc_ni  (rst_noc_sync_n),
      .endpoint_i  (LocalEndpoint),
      .tx_word_o   (noc_tx_word),
      .tx_valid_o  (noc_tx_valid),
      .tx_ready_i  (noc_tx_ready),
      .rx_word_i   (noc_rx_word),
      .rx_valid_i  (noc_rx_valid),
      .rx_ready_o  (noc_rx_ready),
      .side_reset_o(side_reset)
  );

  // Count cycles
  always @(posedge clk_tile) tile_cycle <= tile_cycle + 1;
  always @(posedge clk_noc) noc_cycle <= noc_cycle + 1;

  // Build a frame and its expected beats
  int next_serial;

  function automatic frame_c new_frame(int beats);
    frame_c frame = new();
    frame.serial = next_serial++;
    frame.dest   = cld_endpoint_t'(urand(1 << EndpointWidth));
    for (int beat = 0; beat < beats; beat++) begin
      data_t data;
      keep_t keep;
      data = {rand32(), rand32(), 32'(beat), 32'(frame.serial)};
      case (urand(
          10
      ))
        0: keep = '0;
        1, 2: keep = keep_t'(rand32());
        default: keep = '1;
      endcase
      if (beat == beats - 1 && chance(20)) keep = '0;
      frame.data.push_back(data);
      frame.keep.push_back(keep);
    end
    frame.expected_beats = beats;
    return frame;
  endfunction

  // Tile master
  frame_c to_send[$];
  frame_c sent[$];
  frame_c current;
  int beat_index;
  bit offer_now;
  longint tx_beats;
  longint tx_first_cycle;
  longint tx_last_cycle;
  int noc_reset_age;

  always @(posedge clk_tile or negedge rst_tile_n) begin
    if (!rst_tile_n) begin
      tx <= '0;
      current = null;
    end else begin
      if (tx.tvalid && tx_ready.tready) begin
        if (tx_beats == 0) tx_first_cycle = tile_cycle;
        tx_beats++;
        tx_last_cycle = tile_cycle;
        if (beat_index == 0 && noc_reset_age > ResetSeenCycles) begin
          fail($sformatf(
               "first beat of frame %0d accepted while the network was in reset", current.serial));
        end
        beat_index++;
        if (beat_index == current.data.size()) current = null;
      end
      if (!(tx.tvalid && !tx_ready.tready)) begin
        if (current == null && to_send.size() > 0 && (offer_now || !chance(tx_gap_pct))) begin
          current = to_send.pop_front();
          current.must_arrive = 1'b1;
          sent.push_back(current);
          beat_index = 0;
        end
        if (current != null && (offer_now || !chance(tx_gap_pct))) begin
          tx.tvalid <= 1'b1;
          tx.tdata  <= current.data[beat_index];
          tx.tkeep  <= current.keep[beat_index];
          tx.tlast  <= beat_index == current.data.size() - 1;
          tx.tdest  <= current.dest;
          tx.tid    <= cld_endpoint_t'(rand32());
          tx.tuser  <= rand32() % 2;
        end else begin
          tx.tvalid <= 1'b0;
        end
        offer_now = 1'b0;
      end
    end
  end

  // Age of the network reset, in tile cycles
  always @(posedge clk_tile) begin
    noc_reset_age <= rst_noc_n ? 0 : noc_reset_age + 1;
  end

  // Model of the network side: words come back as they went out
  // The network side drops its ready while side_reset is high, as the real one does.
  cld_stream_word_t loop_words[$];
  longint side_resets;
  logic side_reset_q;
  logic loop_ready_q;

  assign noc_tx_ready = loop_ready_q && !side_reset;

  always @(posedge clk_noc or negedge rst_noc_sync_n) begin
    if (!rst_noc_sync_n) begin
      loop_words.delete();
      loop_ready_q <= 1'b0;
      noc_rx_valid <= 1'b0;
      noc_rx_word  <= '0;
      side_reset_q <= 1'b1;
    end else begin
      side_reset_q <= side_reset;
      if (side_reset && !side_reset_q) side_resets++;
      if (noc_tx_valid && noc_tx_ready) loop_words.push_back(noc_tx_word);
      if (noc_rx_valid && noc_rx_ready) void'(loop_words.pop_front());
      if (side_reset) begin
        loop_words.delete();
        loop_ready_q <= 1'b0;
        noc_rx_valid <= 1'b0;
      end else begin
        loop_ready_q <= loop_words.size() < LoopDepth && chance(loop_ready_pct);
        if (!(noc_rx_valid && !noc_rx_ready)) begin
          noc_rx_valid <= loop_words.size() > 0 && chance(loop_valid_pct);
          if (loop_words.size() > 0) noc_rx_word <= loop_words[0];
        end
      end
    end
  end

  // Tile receiver
  data_t rx_data[$];
  keep_t rx_keep[$];
  logic rx_user[$];
  logic rx_last[$];
  cld_endpoint_t rx_source[$];
  longint frames_whole;
  longint frames_cut;
  longint frames_lost;
  longint last_rx_cycle;

  function automatic void clear_rx();
    rx_data.delete();
    rx_keep.delete();
    rx_user.delete();
    rx_last.delete();
    rx_source.delete();
  endfunction

  // Match a received frame to the oldest frame it can be
  function automatic void check_frame(bit cut_by_tile);
    frame_c frame;
    int serial;
    int beats;
    bit ended;
    serial = int'(rx_data[0][31:0]);
    if (rx_data[0][63:32] != 0) begin
      fail($sformatf("received frame starts at beat %0d of frame %0d", rx_data[0][63:32], serial));
    end
    while (sent.size() > 0 && sent[0].serial != serial) begin
      frame = sent.pop_front();
      frames_lost++;
      if (frame.must_arrive) fail($sformatf("frame %0d lost", frame.serial));
    end
    if (sent.size() == 0) begin
      fail($sformatf("received frame %0d that was not sent", serial));
      return;
    end
    frame = sent.pop_front();
    ended = !cut_by_tile && rx_user[rx_user.size()-1];
    beats = rx_data.size() - (ended ? 1 : 0);
    if (ended || cut_by_tile) begin
      frames_cut++;
      if (frame.must_arrive && !cut_by_tile) fail($sformatf("frame %0d cut", frame.serial));
    end else begin
      frames_whole++;
    end
    if (!ended && !cut_by_tile && beats != frame.expected_beats) begin
      fail($sformatf("frame %0d has %0d beats, expected %0d", serial, beats, frame.expected_beats));
    end
    if (beats > frame.expected_beats || (ended && beats == frame.expected_beats)) begin
      fail($sformatf("frame %0d ended after %0d beats, expected fewer", serial, beats));
      beats = frame.expected_beats;
    end
    for (int beat = 0; beat < beats; beat++) begin
      if (rx_data[beat] != frame.data[beat] || rx_keep[beat] != frame.keep[beat]) begin
        fail($sformatf("frame %0d beat %0d: data or keep differs", serial, beat));
      end
      if (rx_user[beat]) fail($sformatf("frame %0d beat %0d: TUSER set", serial, beat));
      if (rx_last[beat] != (!ended && beat == frame.expected_beats - 1)) begin
        fail($sformatf("frame %0d beat %0d: TLAST %0b", serial, beat, rx_last[beat]));
      end
    end
    for (int beat = 0; beat < rx_source.size(); beat++) begin
      if (rx_source[beat] != frame.dest) begin
        fail($sformatf(
             "frame %0d beat %0d: TID %h, expected %h", serial, beat, rx_source[beat], frame.dest));
      end
    end
    if (ended && rx_keep[beats] != '0) fail($sformatf("frame %0d: end beat keeps bytes", serial));
  endfunction

  // Beats expected from words that the network model sends on its own
  typedef struct {
    data_t data;
    keep_t keep;
    bit last;
    bit user;
    cld_endpoint_t source;
  } beat_s;

  beat_s wide_expected[$];

  function automatic void check_wide_beat();
    beat_s beat;
    if (wide_expected.size() == 0) begin
      fail("beat received that was not sent");
      return;
    end
    beat = wide_expected.pop_front();
    if (rx.tdata != beat.data || rx.tkeep != beat.keep || rx.tlast != beat.last ||
        rx.tuser != beat.user || rx.tid != beat.source) begin
      fail($sformatf(
           "beat keep %h last %0b user %0b id %h, expected keep %h last %0b user %0b id %h",
           rx.tkeep,
           rx.tlast,
           rx.tuser,
           rx.tid,
           beat.keep,
           beat.last,
           beat.user,
           beat.source
           ));
    end
  endfunction

  always @(posedge clk_tile or negedge rst_tile_n) begin
    if (!rst_tile_n) begin
      rx_ready <= '0;
      if (rx_data.size() > 0) check_frame(1'b1);
      clear_rx();
    end else begin
      rx_ready.tready <= chance(rx_ready_pct);
      if (rx.tvalid && rx_ready.tready) begin
        last_rx_cycle = tile_cycle;
        if (rx.tdest != LocalEndpoint) fail($sformatf("TDEST %h", rx.tdest));
        rx_data.push_back(rx.tdata);
        rx_keep.push_back(rx.tkeep);
        rx_user.push_back(rx.tuser);
        rx_last.push_back(rx.tlast);
        rx_source.push_back(rx.tid);
        if (rx.tuser && !rx.tlast) fail("error beat without TLAST");
        if (wide_source) begin
          check_wide_beat();
          clear_rx();
        end else if (rx.tlast) begin
          check_frame(1'b0);
          clear_rx();
        end
      end
    end
  end

  // Ports stay closed in a tile reset
  always @(posedge clk_tile) begin
    if (!rst_tile_n && tile_cycle > 4 && (tx_ready.tready || rx.tvalid)) begin
      fail("port open during the tile reset");
    end
  end

  // Wait helpers
  task automatic wait_tile(int cycles);
    repeat (cycles) @(posedge clk_tile);
  endtask

  task automatic queue_frames(int count);
    repeat (count) to_send.push_back(new_frame(1 + urand(max_beats)));
  endtask

  task automatic wait_quiet();
    longint start;
    start = tile_cycle;
    while (to_send.size() > 0 || current != null || tile_cycle - last_rx_cycle < QuietCycles) begin
      @(posedge clk_tile);
      if (tile_cycle - start > CycleLimit) begin
        fail("no end of traffic within the cycle limit");
        break;
      end
    end
  endtask

  // Pending frames may be cut by the coming reset
  function automatic void expect_losses();
    foreach (sent[i]) sent[i].must_arrive = 1'b0;
    if (current != null) current.must_arrive = 1'b0;
  endfunction

  task automatic network_reset();
    expect_losses();
    @(posedge clk_noc);
    rst_noc_n <= 1'b0;

    // Allow for beats taken before the tile side has seen the reset
    repeat (ResetSeenCycles) @(negedge clk_tile);
    expect_losses();
    repeat (3 + urand(40)) @(posedge clk_noc);
    rst_noc_n <= 1'b1;
    $display("[%0t] network reset released", $time);
    if (to_send.size() == 0) queue_frames(1);
    @(posedge clk_tile);
    offer_now = 1'b1;
  endtask

  task automatic tile_reset();
    expect_losses();
    @(posedge clk_tile);
    rst_tile_n <= 1'b0;
    @(negedge clk_tile);
    expect_losses();
    repeat (3 + urand(40)) @(posedge clk_tile);
    rst_tile_n <= 1'b1;
    $display("[%0t] tile reset released", $time);
    if (to_send.size() == 0) queue_frames(1);
    @(posedge clk_tile);
    offer_now = 1'b1;
  endtask

  // Finish
  task automatic finish_test(longint resets);
    wait_quiet();
    foreach (sent[i]) begin
      if (sent[i].must_arrive) fail($sformatf("frame %0d never arrived", sent[i].serial));
    end
    if (!losses_allowed && (frames_cut != 0 || frames_lost != 0)) begin
      fail($sformatf("%0d frames cut and %0d lost without a reset", frames_cut, frames_lost));
    end
    if (side_resets < resets)
      fail($sformatf("%0d tile resets reported to the network side", side_resets));
    $display("[%0t] %0d frames whole, %0d cut, %0d lost, %0d tile beats sent", $time, frames_whole,
             frames_cut, frames_lost, tx_beats);
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  endtask

  // Tests
  // Send words as an access point's network side would deliver them
  // A last word whose high half keeps nothing carries the single mark, as the region wrapper
  // sets it, and an error word ends a frame with one empty beat.
  task automatic test_wide_words();
    wide_source = 1'b1;
    tx_gap_pct  = 100;
    wait (!side_reset);
    repeat (300) begin
      cld_endpoint_t source;
      int words;
      source = cld_endpoint_t'(urand(1 << EndpointWidth));
      words  = 1 + urand(6);
      for (int index = 0; index < words; index++) begin
        cld_stream_word_t word;
        beat_s beat;
        bit last;
        last = index == words - 1;
        word.data = {
          rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32()
        };
        case (urand(
            10
        ))
          0: word.keep = '0;
          1: word.keep = {16'h0000, 16'(rand32())};
          2, 3: word.keep = 32'(rand32());
          default: word.keep = '1;
        endcase
        word.last  = last;
        word.error = 1'b0;
        word.peer  = source;
        if (last && chance(10)) begin
          word.data  = '0;
          word.keep  = '0;
          word.error = 1'b1;
        end
        word.single = last && !word.error && word.keep[31:16] == '0;
        loop_words.push_back(word);
        beat.source = source;
        beat.user   = word.error;
        beat.data   = word.data[127:0];
        beat.keep   = word.keep[15:0];
        beat.last   = last && (word.single || word.error);
        wide_expected.push_back(beat);
        if (!beat.last) begin
          beat.data = word.data[255:128];
          beat.keep = word.keep[31:16];
          beat.last = last;
          wide_expected.push_back(beat);
        end
      end
    end
    $display("[%0t] %0d beats expected from %0d words", $time, wide_expected.size(),
             loop_words.size());
    wait_quiet();
    if (wide_expected.size() != 0) fail($sformatf("%0d beats never arrived", wide_expected.size()));
  endtask

  task automatic test_frames();
    queue_frames(400);
  endtask

  task automatic test_bandwidth();
    real rate;
    tx_gap_pct = 0;
    rx_ready_pct = 100;
    loop_ready_pct = 100;
    loop_valid_pct = 100;
    repeat (300) to_send.push_back(new_frame(8));
    wait_quiet();
    rate = real'(tx_beats) / real'(tx_last_cycle - tx_first_cycle + 1);
    $display("[%0t] transmit port took %0d beats at %0.3f beats per tile cycle", $time, tx_beats,
             rate);
    if (rate < 0.98) fail($sformatf("transmit rate %0.3f below 0.98", rate));
  endtask

  task automatic test_net_reset();
    losses_allowed = 1'b1;
    repeat (6) begin
      queue_frames(40);
      wait_tile(200 + urand(400));
      network_reset();
      wait_tile(1500);
    end
    queue_frames(40);
  endtask

  task automatic test_tile_reset();
    losses_allowed = 1'b1;
    repeat (6) begin
      queue_frames(40);
      wait_tile(200 + urand(400));
      tile_reset();
      wait_tile(1500);
    end
    queue_frames(40);
  endtask

  initial begin
    longint resets;
    errors = 0;
    tile_cycle = 0;
    noc_cycle = 0;
    next_serial = 1;
    tx_beats = 0;
    side_resets = 0;
    offer_now = 1'b0;
    tx_gap_pct = 20;
    rx_ready_pct = 70;
    loop_ready_pct = 70;
    loop_valid_pct = 80;
    max_beats = 20;
    losses_allowed = 1'b0;
    wide_source = 1'b0;
    resets = 0;
    last_rx_cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h1234_5678 ^ (seed * 32'h9e37_79b9);
    if (rng_state == 0) rng_state = 1;
    $display("[%0t] test %s, seed %0d", $time, test_name, seed);

    // Hold assertions off until the resets have passed every synchronizer
    $assertoff;
    rst_tile_n = 1'b1;
    rst_noc_n  = 1'b1;
    #1;
    rst_tile_n = 1'b0;
    rst_noc_n  = 1'b0;
    wait_tile(12);
    rst_tile_n = 1'b1;
    rst_noc_n  = 1'b1;
    $asserton;
    side_resets = 0;

    case (test_name)
      "frames": test_frames();
      "short_frames": begin
        max_beats = 3;
        queue_frames(600);
      end
      "bandwidth": test_bandwidth();
      "wide_words": test_wide_words();
      "net_reset": test_net_reset();
      "tile_reset": begin
        resets = 6;
        test_tile_reset();
      end
      default: begin
        $display("FAIL unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    finish_test(resets);
  end

endmodule
