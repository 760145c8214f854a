// Common modules testbench

module cld_common_tb;

  localparam int unsigned AsyncDepth = 8;
  localparam int unsigned CycleLimit = 400000;

  typedef struct packed {
    logic [7:0]  tag;
    logic [31:0] sequence_number;
  } word_t;

  string              test_name;
  logic        [31:0] seed;
  int                 errors;
  logic               clk;
  logic               rst_n;
  int unsigned        cycles;
  logic        [31:0] state;

  function automatic logic [31:0] next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  // Wait, then step off the clock edges, which fall on whole picoseconds
  task automatic hold(input int unsigned amount);
    #(amount);
    if ($realtime == $floor($realtime)) #0.5;
  endtask

  // Generate the main clock
  initial begin
    clk = 1'b0;
    forever #1042 clk = ~clk;
  end

  // Stop a stalled run
  always @(posedge clk) begin
    cycles++;
    if (cycles > CycleLimit) begin
      $display("FAIL %s: watchdog expired after %0d cycles", test_name, cycles);
      $fatal(1, "watchdog");
    end
  end

  // Synchronous FIFOs, arbiters and RAMs

  logic fifo_on;
  logic arb_on;
  logic ram_on;
  int   fifo_errors[4];
  int   fifo_pops  [4];
  int   arb_errors [3];
  int   arb_grants [3];
  int   ram_errors [2];
  int   ram_reads  [2];
  int   ram_gaps   [2];

  cld_fifo_harness #(
      .DEPTH(1)
  ) u_fifo_1 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(fifo_on),
      .seed  (seed),
      .errors(fifo_errors[0]),
      .pops  (fifo_pops[0])
  );

  cld_fifo_harness #(
      .DEPTH(2)
  ) u_fifo_2 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(fifo_on),
      .seed  (seed),
      .errors(fifo_errors[1]),
      .pops  (fifo_pops[1])
  );

  cld_fifo_harness #(
      .DEPTH(3)
  ) u_fifo_3 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(fifo_on),
      .seed  (seed),
      .errors(fifo_errors[2]),
      .pops  (fifo_pops[2])
  );

  cld_fifo_harness #(
      .DEPTH(8)
  ) u_fifo_8 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(fifo_on),
      .seed  (seed),
      .errors(fifo_errors[3]),
      .pops  (fifo_pops[3])
  );

  cld_arb_harness #(
      .N     (4),
      .LEVELS(2)
  ) u_arb_4x2 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(arb_on),
      .seed  (seed),
      .errors(arb_errors[0]),
      .grants(arb_grants[0])
  );

  cld_arb_harness #(
      .N     (5),
      .LEVELS(3)
  ) u_arb_5x3 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(arb_on),
      .seed  (seed),
      .errors(arb_errors[1]),
      .grants(arb_grants[1])
  );

  cld_arb_harness #(
      .N     (6),
      .LEVELS(4)
  ) u_arb_6x4 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(arb_on),
      .seed  (seed),
      .errors(arb_errors[2]),
      .grants(arb_grants[2])
  );

  cld_ram_harness #(
      .WORDS(48),
      .WIDTH(40)
  ) u_ram_48x40 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(ram_on),
      .seed  (seed),
      .errors(ram_errors[0]),
      .reads (ram_reads[0]),
      .gaps  (ram_gaps[0])
  );

  cld_ram_harness #(
      .WORDS(64),
      .WIDTH(256)
  ) u_ram_64x256 (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(ram_on),
      .seed  (seed),
      .errors(ram_errors[1]),
      .reads (ram_reads[1]),
      .gaps  (ram_gaps[1])
  );

  task automatic run_units(input string unit, input int unsigned count);
    $display("[%0t] %s: running %0d cycles", $time, unit, count);
    for (int unsigned i = 1; i <= count; i++) begin
      @(posedge clk);
      if (i % 5000 == 0) $display("[%0t] %s: cycle %0d", $time, unit, i);
    end
  endtask

  // Synchronizers

  logic       sync_rst_n;
  logic [3:0] sync_d;
  logic [3:0] sync_q;
  logic [3:0] sync_history   [3];
  logic       rst_sync_in_n;
  logic       rst_sync_out_n;

  cld_sync #(
      .WIDTH      (4),
      .STAGES     (3),
      .RESET_VALUE(4'ha)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_n),
      .d_i   (sync_d),
      .q_o   (sync_q)
  );

  cld_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_sync_in_n),
      .rst_no(rst_sync_out_n)
  );

  task automatic run_sync();
    for (int round = 0; round < 20; round++) begin
      // Reset the chain between edges
      hold(next_random() % 1000);
      sync_rst_n = 1'b0;
      rst_sync_in_n = 1'b0;
      #0.1;
      if (sync_q !== 4'ha || rst_sync_out_n !== 1'b0) begin
        $error("sync: reset not applied at once (q %h, reset out %b)", sync_q, rst_sync_out_n);
        errors++;
      end
      for (int i = 0; i < 3; i++) sync_history[i] = 4'ha;
      hold(next_random() % 5000);
      sync_rst_n = 1'b1;
      rst_sync_in_n = 1'b1;

      // Follow the chain for a while
      for (int edge_count = 1; edge_count <= 30; edge_count++) begin
        @(posedge clk);
        sync_history[2] = sync_history[1];
        sync_history[1] = sync_history[0];
        sync_history[0] = sync_d;
        sync_d <= 4'(next_random());
        #1;
        if (sync_q !== sync_history[2]) begin
          $error("sync: q %h, expected %h", sync_q, sync_history[2]);
          errors++;
        end
        if (rst_sync_out_n !== (edge_count >= 2)) begin
          $error("sync: reset output %b at edge %0d after release", rst_sync_out_n, edge_count);
          errors++;
        end
      end
      $display("[%0t] sync: round %0d done", $time, round);
    end
  endtask

  // Clock gate

  logic gate_en;
  logic gate_test_en;
  logic gated_clk;
  int   gate_expected;
  int   gate_seen;
  logic gate_on;

  cld_clock_gate u_clock_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(gate_test_en),
      .clk_o    (gated_clk)
  );

  // A glitch in the high phase shows as a falling output edge while the input is high
  always @(gated_clk) begin
    if (gate_on && gated_clk !== clk) begin
      $error("clock gate: output %b while input %b", gated_clk, clk);
      errors++;
    end
  end

  always @(posedge clk) if (gate_on && (gate_en || gate_test_en)) gate_expected++;
  always @(posedge gated_clk) if (gate_on) gate_seen++;

  task automatic run_clock_gate();
    gate_on = 1'b1;
    for (int step = 0; step < 4000; step++) begin
      hold(next_random() % 3000);
      gate_en = next_random() % 2 == 0;
      gate_test_en = next_random() % 8 == 0;
      if (step % 1000 == 999) $display("[%0t] clock gate: step %0d", $time, step + 1);
    end
    @(negedge clk);
    gate_on = 1'b0;
    if (gate_seen != gate_expected || gate_seen == 0) begin
      $error("clock gate: %0d gated edges, expected %0d", gate_seen, gate_expected);
      errors++;
    end
  endtask

  // Asynchronous FIFO

  // A side must close within this many of its own clock edges after the other side's reset
  localparam int unsigned CloseEdges = 3;

  typedef struct {
    word_t data;
    int    discard_epoch;
  } async_entry_t;

  logic                 wr_clk;
  logic                 rd_clk;
  logic                 wr_rst_n;
  logic                 rd_rst_n;
  logic                 wr_valid;
  logic                 wr_ready;
  word_t                wr_data;
  logic                 wr_active;
  logic                 rd_valid;
  logic                 rd_ready;
  word_t                rd_data;
  logic                 rd_active;
  logic                 async_on;
  logic                 async_armed;
  async_entry_t         async_model      [$];
  int unsigned          wr_period;
  int unsigned          rd_period;
  int unsigned          wr_rate;
  int unsigned          rd_rate;
  logic          [31:0] wr_state;
  logic          [31:0] rd_state;
  logic          [31:0] next_sequence;
  logic                 wr_was_active;
  logic                 rd_was_active;
  logic                 rd_first_pending;
  int                   async_writes;
  int                   async_reads;
  int                   async_discards;
  int                   first_writes;
  int                   first_reads;
  int                   async_resets;
  int                   reset_epoch;
  int                   rd_closed_epoch;
  logic                 wr_close_pending;
  logic                 rd_close_pending;
  int unsigned          wr_close_edges;
  int unsigned          rd_close_edges;
  int unsigned          rd_idle_cycles;
  int unsigned          wr_edges_since_reset;
  int unsigned          rd_edges_since_reset;
  realtime              reset_time;
  int unsigned          wr_edges_out;
  int unsigned          rd_edges_out;

  // Count edges of each clock since its own reset was released
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) wr_edges_out = 0;
    else wr_edges_out++;
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) rd_edges_out = 0;
    else rd_edges_out++;
  end

  function automatic logic [31:0] step_random(inout logic [31:0] value);
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  cld_async_fifo #(
      .T    (word_t),
      .DEPTH(AsyncDepth)
  ) u_async_fifo (
      .wr_clk_i   (wr_clk),
      .wr_rst_ni  (wr_rst_n),
      .wr_valid_i (wr_valid),
      .wr_ready_o (wr_ready),
      .wr_data_i  (wr_data),
      .wr_active_o(wr_active),
      .rd_clk_i   (rd_clk),
      .rd_rst_ni  (rd_rst_n),
      .rd_valid_o (rd_valid),
      .rd_ready_i (rd_ready),
      .rd_data_o  (rd_data),
      .rd_active_o(rd_active)
  );

  // Generate the two unrelated clocks
  initial begin
    wr_clk = 1'b0;
    #1;
    wait (async_on);
    #(wr_period / 3);
    forever #(wr_period / 2) wr_clk = ~wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    #1;
    wait (async_on);
    #(rd_period / 5);
    forever #(rd_period / 2) rd_clk = ~rd_clk;
  end

  // Mark the entries a reset may discard
  // Every entry held at a reset, and every entry the write side accepts before it has
  // closed, may be lost. Such an entry may still be read until the read side has closed.
  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    if (async_armed) begin
      reset_epoch++;
      foreach (async_model[i]) begin
        if (async_model[i].discard_epoch == 0) async_model[i].discard_epoch = reset_epoch;
      end
      wr_close_pending = 1'b1;
      rd_close_pending = 1'b1;
      wr_close_edges   = 0;
      rd_close_edges   = 0;
      wr_edges_since_reset = 0;
      rd_edges_since_reset = 0;
    end
  end

  // Check that each side's outputs move only on its own clock or its own reset
  realtime wr_edge_time;
  realtime rd_edge_time;

  always @(posedge wr_clk) wr_edge_time = $realtime;
  always @(posedge rd_clk) rd_edge_time = $realtime;

  always @(wr_ready or wr_active) begin
    if (async_armed && wr_rst_n && $realtime != wr_edge_time) begin
      $error("async fifo: write side outputs moved between write clock edges");
      errors++;
    end
  end

  always @(rd_valid or rd_active) begin
    if (async_armed && rd_rst_n && $realtime != rd_edge_time) begin
      $error("async fifo: read side outputs moved between read clock edges");
      errors++;
    end
  end

  // Write side master, never reset
  always @(posedge wr_clk) begin
    if (async_armed) begin
      // A reset asserted in the same time step as this edge came after it
      if (wr_active && !wr_rst_n && $realtime > reset_time) begin
        $error("async fifo: write side active during its own reset");
        errors++;
      end
      if (wr_ready && !wr_active) begin
        $error("async fifo: write ready while inactive");
        errors++;
      end
      if (wr_close_pending && $realtime > reset_time) begin
        if (!wr_active) wr_close_pending = 1'b0;
        else if (++wr_close_edges > CloseEdges) begin
          $error("async fifo: write side still open %0d edges after a reset", wr_close_edges);
          errors++;
        end
      end
      if ($realtime > reset_time) wr_edges_since_reset++;
      if (wr_active && !wr_was_active) begin
        // The read side leaves reset on its second edge, so the write side must wait for it.
        // A side may still open in the edges before it sees a new reset, and must then close.
        if (wr_edges_since_reset <= CloseEdges) begin
          wr_close_pending = 1'b1;
          wr_close_edges   = wr_edges_since_reset;
        end else if (rd_edges_out < 2) begin
          $error("async fifo: write side active after %0d read clock edges", rd_edges_out);
          errors++;
        end
        if (wr_valid) first_writes++;
      end
      wr_was_active = wr_active;

      if (wr_valid && wr_ready) begin
        async_model.push_back('{data: wr_data, discard_epoch: wr_close_pending ? reset_epoch : 0});
        async_writes++;
      end

      if (!wr_valid || wr_ready) begin
        wr_valid <= (step_random(wr_state) % 100) < wr_rate;
        wr_data <= {8'(step_random(wr_state)), next_sequence};
        next_sequence <= next_sequence + 1;
      end
    end
  end

  // Find a read entry, skipping only entries that a reset may have discarded
  task automatic check_read(input word_t data);
    int found = -1;
    foreach (async_model[i]) begin
      if (async_model[i].data == data) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      $error("async fifo: read %h, which is not waiting to be read", data);
      errors++;
      return;
    end
    for (int i = 0; i < found; i++) begin
      if (async_model[i].discard_epoch == 0) begin
        $error("async fifo: read %h, but %h was lost", data, async_model[i].data);
        errors++;
      end
      async_discards++;
    end
    if (async_model[found].discard_epoch != 0 &&
        async_model[found].discard_epoch <= rd_closed_epoch) begin
      $error("async fifo: read %h after the read side had closed for its reset", data);
      errors++;
    end
    for (int i = 0; i <= found; i++) void'(async_model.pop_front());
  endtask

  function automatic int live_entries();
    int count = 0;
    foreach (async_model[i]) if (async_model[i].discard_epoch == 0) count++;
    return count;
  endfunction

  // Read side master, never reset
  always @(posedge rd_clk) begin
    if (async_armed) begin
      if (rd_active && !rd_rst_n && $realtime > reset_time) begin
        $error("async fifo: read side active during its own reset");
        errors++;
      end
      if (rd_valid && !rd_active) begin
        $error("async fifo: read valid while inactive");
        errors++;
      end
      if (rd_close_pending && $realtime > reset_time) begin
        if (!rd_active) rd_close_pending = 1'b0;
        else if (++rd_close_edges > CloseEdges) begin
          $error("async fifo: read side still open %0d edges after a reset", rd_close_edges);
          errors++;
        end
      end
      if (!rd_active) rd_closed_epoch = reset_epoch;
      if ($realtime > reset_time) rd_edges_since_reset++;
      if (rd_active && !rd_was_active) begin
        if (rd_edges_since_reset <= CloseEdges) begin
          rd_close_pending = 1'b1;
          rd_close_edges   = rd_edges_since_reset;
        end else if (wr_edges_out < 2) begin
          $error("async fifo: read side active after %0d write clock edges", wr_edges_out);
          errors++;
        end
        rd_first_pending = 1'b1;
      end
      rd_was_active = rd_active;

      if (rd_valid && rd_ready) begin
        if (rd_first_pending) first_reads++;
        check_read(rd_data);
        async_reads++;
      end
      if (rd_valid) rd_first_pending = 1'b0;

      // Watch for a stall
      if (rd_active && live_entries() != 0 && !(rd_valid && rd_ready)) rd_idle_cycles++;
      else rd_idle_cycles = 0;
      if (rd_idle_cycles > 400) begin
        $display("FAIL %s: async fifo read side stalled", test_name);
        $fatal(1, "stall");
      end

      rd_ready <= (step_random(rd_state) % 100) < rd_rate;
    end
  end

  task automatic wait_active();
    int unsigned waited = 0;
    while (!(wr_active && rd_active)) begin
      #100;
      waited += 100;
      if (waited > 40 * (wr_period + rd_period)) begin
        $error("async fifo: sides not active %0d ps after reset release", waited);
        errors++;
        return;
      end
    end
  endtask

  // Note the time of each reset, so a check at an edge in the same time step skips it
  function automatic void enter_wr_reset();
    reset_time = $realtime;
    wr_rst_n   = 1'b0;
  endfunction

  function automatic void enter_rd_reset();
    reset_time = $realtime;
    rd_rst_n   = 1'b0;
  endfunction

  // Assert one side's reset at a phase step after an edge of either clock
  task automatic assert_reset(input int side, input int round);
    int unsigned period;
    int unsigned offset;
    period = (round % 2 == 0) ? wr_period : rd_period;
    if (round % 2 == 0) @(posedge wr_clk);
    else @(posedge rd_clk);
    offset = ((round / 2) * 5 % 33) * period / 32;
    if (offset != 0) #(offset);
    if (side != 1) enter_wr_reset();
    if (side != 0) enter_rd_reset();
    async_resets++;
  endtask

  // Hold a reset from one picosecond to many cycles
  task automatic reset_length();
    case (next_random() % 5)
      0: #1;
      1: #((wr_period + rd_period) / 5);
      2: #(1 + next_random() % (3 * (wr_period + rd_period)));
      default: #(next_random() % (20 * (wr_period + rd_period)));
    endcase
  endtask

  task automatic run_async(input string mode, input int rounds);
    int side;
    int second;

    // Start both sides
    enter_wr_reset();
    enter_rd_reset();
    // Run both clocks in reset before checking
    // Flops reset through a synchronizer output see no reset edge in simulation when that
    // output starts low, so they keep their random value until their first clock edge.
    async_on = 1'b1;
    repeat (3) @(posedge wr_clk);
    repeat (3) @(posedge rd_clk);
    $asserton;
    async_armed = 1'b1;
    hold(20000 + next_random() % 5000);
    wr_rst_n = 1'b1;
    hold(next_random() % 5000);
    rd_rst_n = 1'b1;
    wait_active();

    for (int round = 0; round < rounds; round++) begin
      // Run traffic at a new mix
      wr_rate = 10 + next_random() % 91;
      rd_rate = 10 + next_random() % 91;
      hold((50 + next_random() % 200) * ((wr_period > rd_period) ? wr_period : rd_period));

      // Reset one side or both in mid-traffic
      case (mode)
        "wr": side = 0;
        "rd": side = 1;
        "both": side = 2;
        default: side = next_random() % 3;
      endcase
      if (side == 2) begin
        // Stagger the two resets, sometimes past the end of the first one
        assert_reset(next_random() % 2, round);
        if (next_random() % 2 == 0) begin
          #(next_random() % (2 * (wr_period + rd_period)));
          if (wr_rst_n) enter_wr_reset();
          else enter_rd_reset();
          reset_length();
          if (next_random() % 2 == 0) wr_rst_n = 1'b1;
          else rd_rst_n = 1'b1;
        end else begin
          reset_length();
          if (!wr_rst_n) wr_rst_n = 1'b1;
          else rd_rst_n = 1'b1;
          #(next_random() % (4 * (wr_period + rd_period)));
          if (wr_rst_n) enter_wr_reset();
          else enter_rd_reset();
        end
        reset_length();
        wr_rst_n = 1'b1;
        rd_rst_n = 1'b1;
      end else begin
        assert_reset(side, round);
        reset_length();
        wr_rst_n = 1'b1;
        rd_rst_n = 1'b1;
      end

      // Sometimes reset again while the two sides are still agreeing on the clear
      if (next_random() % 3 == 0) begin
        #(next_random() % (8 * (wr_period + rd_period)));
        second = (mode == "wr") ? 0 : (mode == "rd") ? 1 : int'(next_random() % 3);
        if (second != 1) enter_wr_reset();
        if (second != 0) enter_rd_reset();
        async_resets++;
        reset_length();
        wr_rst_n = 1'b1;
        rd_rst_n = 1'b1;
      end

      wait_active();
      $display("[%0t] async fifo: round %0d reset side %0d, %0d written, %0d read, %0d discarded",
               $time, round, side, async_writes, async_reads, async_discards);
    end

    // Drain and look for lost entries
    wr_rate = 0;
    rd_rate = 100;
    hold(40 * (wr_period + rd_period));
    if (live_entries() != 0) begin
      $error("async fifo: %0d entries never read", live_entries());
      errors++;
    end
  endtask

  // Sequence the selected test

  initial begin
    fifo_on = 1'b0;
    arb_on = 1'b0;
    ram_on = 1'b0;
    async_on = 1'b0;
    async_armed = 1'b0;
    gate_on = 1'b0;
    gate_en = 1'b0;
    gate_test_en = 1'b0;
    sync_d = '0;
    wr_valid = 1'b0;
    rd_ready = 1'b0;
    wr_data = '0;
    next_sequence = '0;
    wr_was_active = 1'b0;
    rd_was_active = 1'b0;
    rd_first_pending = 1'b0;
    reset_epoch = 0;
    reset_time = 0;
    wr_edges_since_reset = 0;
    rd_edges_since_reset = 0;
    rd_closed_epoch = 0;
    wr_close_pending = 1'b0;
    rd_close_pending = 1'b0;
    wr_rate = 50;
    rd_rate = 50;
    $assertoff;

    // Assert every reset with an edge, so no flop keeps its random start value
    rst_n = 1'b1;
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    sync_rst_n = 1'b1;
    rst_sync_in_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    sync_rst_n = 1'b0;
    rst_sync_in_n = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) begin
      $display("FAIL: no +test= given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("wr_period=%d", wr_period)) wr_period = 1666;
    if (!$value$plusargs("rd_period=%d", rd_period)) rd_period = 2084;
    state = seed * 32'h2545_f491 + 1;
    wr_state = seed * 32'h9e37_79b9 + 3;
    rd_state = seed * 32'h6c07_8965 + 5;
    $display("[%0t] %s: seed %0d", $time, test_name, seed);

    repeat (4) @(posedge clk);
    if (test_name.substr(0, 4) != "async") $asserton;
    #1 rst_n = 1'b1;

    case (test_name)
      "fifo": begin
        fifo_on = 1'b1;
        run_units("fifo", 40000);
        for (int i = 0; i < 4; i++) begin
          errors += fifo_errors[i];
          if (fifo_pops[i] < 1000) begin
            $error("fifo %0d: only %0d pops", i, fifo_pops[i]);
            errors++;
          end
        end
      end
      "arb": begin
        arb_on = 1'b1;
        run_units("arbiter", 40000);
        for (int i = 0; i < 3; i++) begin
          errors += arb_errors[i];
          if (arb_grants[i] < 1000) begin
            $error("arbiter %0d: only %0d grants", i, arb_grants[i]);
            errors++;
          end
        end
      end
      "ram": begin
        ram_on = 1'b1;
        run_units("ram", 20000);
        for (int i = 0; i < 2; i++) begin
          errors += ram_errors[i];
          $display("[%0t] ram %0d: %0d reads checked, %0d other cycles checked for held data",
                   $time, i, ram_reads[i], ram_gaps[i]);
          if (ram_reads[i] < 1000 || ram_gaps[i] < 1000) begin
            $error("ram %0d: only %0d reads and %0d other cycles", i, ram_reads[i], ram_gaps[i]);
            errors++;
          end
        end
      end
      "sync": run_sync();
      "clock_gate": run_clock_gate();
      "async_wr_reset": run_async("wr", 99);
      "async_rd_reset": run_async("rd", 99);
      "async_both_reset": run_async("both", 99);
      "async_mixed_reset": run_async("mixed", 132);
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase

    // Require traffic through every reset
    if (test_name.substr(0, 4) == "async") begin
      $display(
          "[%0t] async fifo: %0d resets, %0d writes, %0d reads, %0d discarded, %0d first-cycle writes, %0d first-cycle reads",
          $time, async_resets, async_writes, async_reads, async_discards, first_writes, first_reads);
      if (async_reads < 20 * async_resets || first_writes < async_resets / 2 || first_reads == 0) begin
        $error("async fifo: too little traffic around resets");
        errors++;
      end
    end

    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
