// Router input unit

module cld_input_unit
  import cld_pkg::*;
#(
    parameter type flit_t   = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Link
    input  flit_t   flit_i,
    output credit_t credit_o,

    // Straps: this port faces a router, and the output ports that face a region
    input logic                report_enable_i,
    input logic [NumPorts-1:0] region_port_i,

    // Front control of every VC for stage 1, past a flit granted in the previous cycle
    output logic       [NumVcs-1:0] front_valid_o,
    output cld_front_t [NumVcs-1:0] front_o,

    // Per-VC state as stage 1 sees it
    output logic      [NumVcs-1:0]                    active_o,
    output logic      [NumVcs-1:0]                    sink_o,
    output cld_port_t [NumVcs-1:0]                    out_port_o,
    output cld_vc_t   [NumVcs-1:0]                    out_vc_o,
    output logic      [NumVcs-1:0][PatienceWidth-1:0] wait_count_o,

    // Stage 1 results
    input logic      [NumVcs-1:0] pop_i,
    input logic      [NumVcs-1:0] alloc_i,
    input cld_port_t [NumVcs-1:0] alloc_port_i,
    input cld_vc_t   [NumVcs-1:0] alloc_vc_i,
    input logic      [NumVcs-1:0] wait_i,

    // Flit granted in the previous cycle, read from its buffer in stage 2
    output flit_t read_flit_o,

    // Flit on VC 6 or 7, dropped at the input register
    output logic          bad_vc_o,
    output cld_endpoint_t bad_vc_dst_o,

    output logic idle_o
);

  localparam int unsigned LevelWidth = $clog2(VcDepth + 1);
  localparam int unsigned PortCodes = 2 ** PortWidth;

  typedef enum logic [1:0] {
    VcIdle,
    VcActive,
    VcSink
  } vc_state_e;

  flit_t                                      in_q;
  flit_t                                      in_data_q;
  logic                                       in_valid_q;
  cld_vc_t                                    in_vc_q;
  logic                                       in_head_q;
  logic                                       in_tail_q;
  cld_front_t                                 in_front;
  vc_state_e  [NumVcs-1:0]                    state_q;
  vc_state_e  [NumVcs-1:0]                    state_d;
  cld_port_t  [NumVcs-1:0]                    out_port_q;
  cld_vc_t    [NumVcs-1:0]                    out_vc_q;
  logic       [NumVcs-1:0][PatienceWidth-1:0] wait_count_q;
  credit_t                                    credit_q;
  credit_t                                    credit_d;

  flit_t      [NumVcs-1:0][      VcDepth-1:0] storage_q;
  logic       [NumVcs-1:0][      VcDepth-1:0] write_slot_q;
  logic       [NumVcs-1:0][      VcDepth-1:0] read_slot_q;
  logic       [NumVcs-1:0][   LevelWidth-1:0] level_q;
  logic       [NumVcs-1:0][   LevelWidth-1:0] level_d;
  logic       [NumVcs-1:0]                    pending;
  logic       [NumVcs-1:0]                    in_here;
  logic       [NumVcs-1:0]                    in_here_q;
  cld_front_t [NumVcs-1:0]                    first_d;
  cld_front_t [NumVcs-1:0]                    second_d;
  cld_front_t [NumVcs-1:0]                    front_d;
  logic       [NumVcs-1:0][              1:0] front_mark_q;
  cld_route_t [NumVcs-1:0]                    front_route_q;
  cld_front_t [NumVcs-1:0]                    front_q;
  logic       [NumVcs-1:0]                    buffered_d;
  logic       [NumVcs-1:0]                    buffered_q;

  // Capture the link
  // The VC is also registered decoded, because every stage-1 request starts from it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_vc_q    <= '0;
      in_here_q  <= '0;
      in_head_q  <= 1'b0;
      in_tail_q  <= 1'b0;
    end else begin
      in_valid_q <= flit_i.valid;
      in_vc_q    <= flit_i.vc;
      in_head_q  <= flit_i.head;
      in_tail_q  <= flit_i.tail;
      for (int v = 0; v < NumVcs; v++) begin
        in_here_q[v] <= flit_i.valid && (flit_i.vc == cld_vc_t'(v));
      end
    end
  end

  // Keep the route and payload out of reset
  always_ff @(posedge clk_i) begin
    if (flit_i.valid) begin
      in_data_q <= flit_i;
    end
  end

  always_comb begin
    in_q       = in_data_q;
    in_q.valid = in_valid_q;
    in_q.vc    = in_vc_q;
    in_q.head  = in_head_q;
    in_q.tail  = in_tail_q;
  end

  assign in_front = '{head: in_q.head, tail: in_q.tail, route: in_q.route};

  // Drop a flit on a VC above the last
  // It is written to no buffer and gets no credit, because the sender keeps no credit count
  // for such a VC. The router reports it as a route error.
  assign bad_vc_o = in_q.valid && (in_q.vc >= cld_vc_t'(NumVcs));
  assign bad_vc_dst_o = cld_endpoint_t'(in_q.payload[EndpointWidth-1:0]);

  // Buffer each VC
  // Every arriving flit is written, even one that is granted at once, so the storage and
  // write slot depend only on the input register. A flit granted in stage 1 is read from
  // its slot in the next cycle, which the credit register marks.
  for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
    logic       [VcDepth-1:0] slot_1;
    logic       [VcDepth-1:0] slot_2;
    cld_front_t [        2:0] entry;

    assign in_here[v] = in_here_q[v];
    assign pending[v] = credit_q.valid && (credit_q.vc == cld_vc_t'(v));

    always_ff @(posedge clk_i) begin
      for (int slot = 0; slot < VcDepth; slot++) begin
        if (in_here[v] && write_slot_q[v][slot]) begin
          storage_q[v][slot] <= in_q;
        end
      end
    end

    // Step the slots and the level on the stage 2 read
    always_comb begin
      level_d[v] = level_q[v];
      if (in_here[v] && !pending[v]) begin
        level_d[v] = level_q[v] + 1'b1;
      end else if (pending[v] && !in_here[v]) begin
        level_d[v] = level_q[v] - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_slot_q[v] <= VcDepth'(1);
        read_slot_q[v]  <= VcDepth'(1);
        level_q[v]      <= '0;
      end else begin
        if (in_here[v]) begin
          write_slot_q[v] <= {write_slot_q[v][VcDepth-2:0], write_slot_q[v][VcDepth-1]};
        end
        if (pending[v]) begin
          read_slot_q[v] <= {read_slot_q[v][VcDepth-2:0], read_slot_q[v][VcDepth-1]};
        end
        level_q[v] <= level_d[v];
      end
    end

    // Read the control of the first three entries
    assign slot_1 = {read_slot_q[v][VcDepth-2:0], read_slot_q[v][VcDepth-1]};
    assign slot_2 = {slot_1[VcDepth-2:0], slot_1[VcDepth-1]};

    always_comb begin
      entry = '0;
      for (int slot = 0; slot < VcDepth; slot++) begin
        entry[0] |= cld_front_t'({storage_q[v][slot].head, storage_q[v][slot].tail,
                                  storage_q[v][slot].route}) & {$bits(
            cld_front_t
        ) {read_slot_q[v][slot]}};
        entry[1] |= cld_front_t'({storage_q[v][slot].head, storage_q[v][slot].tail,
                                  storage_q[v][slot].route}) & {$bits(
            cld_front_t
        ) {slot_1[slot]}};
        entry[2] |= cld_front_t'({storage_q[v][slot].head, storage_q[v][slot].tail,
                                  storage_q[v][slot].route}) & {$bits(
            cld_front_t
        ) {slot_2[slot]}};
      end
    end

    // Load the control of buffer entries 0 and 1 as they stand after this cycle
    // A pending flit leaves at the end of this cycle, so the entries move up by one.
    always_comb begin
      first_d[v]  = in_front;
      second_d[v] = in_front;
      if (pending[v]) begin
        if (level_q[v] >= LevelWidth'(2)) begin
          first_d[v] = entry[1];
        end
        if (level_q[v] >= LevelWidth'(3)) begin
          second_d[v] = entry[2];
        end
      end else begin
        if (level_q[v] >= LevelWidth'(1)) begin
          first_d[v] = entry[0];
        end
        if (level_q[v] >= LevelWidth'(2)) begin
          second_d[v] = entry[1];
        end
      end
    end

    // Register the front that stage 1 sees in the next cycle
    // A flit granted now is pending then and skipped, so its grant selects entry 1. The pop is
    // the last input to arrive, which is why it only selects between precomputed values.
    assign front_d[v] = pop_i[v] ? second_d[v] : first_d[v];
    assign buffered_d[v] = pop_i[v] ? (level_d[v] >= LevelWidth'(2)) : (level_d[v] != '0);

    // Only the head and tail marks are reset, because the route is read only with them
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        front_mark_q[v] <= '0;
        buffered_q[v]   <= 1'b0;
      end else begin
        front_mark_q[v] <= {front_d[v].head, front_d[v].tail};
        buffered_q[v]   <= buffered_d[v];
      end
    end

    always_ff @(posedge clk_i) begin
      front_route_q[v] <= front_d[v].route;
    end

    assign front_q[v] = '{
            head: front_mark_q[v][1],
            tail: front_mark_q[v][0],
            route: front_route_q[v]
        };

    // Present the front, or the flit in the input register when nothing is buffered
    // The front is left unmasked while the VC is empty, because stage 1 reads it only with
    // its valid bit.
    assign front_valid_o[v] = buffered_q[v] || in_here[v];
    assign front_o[v] = buffered_q[v] ? front_q[v] : in_front;
  end

  // Read the pending flit for stage 2
  always_comb begin
    read_flit_o = '0;
    for (int v = 0; v < NumVcs; v++) begin
      for (int slot = 0; slot < VcDepth; slot++) begin
        read_flit_o |= storage_q[v][slot] & {$bits(flit_t) {pending[v] && read_slot_q[v][slot]}};
      end
    end
  end

  // Advance VC state
  // The state register holds the state as stage 1 sees it, after the pending flit has left.
  // A granted tail closes the VC in the next cycle even if it was allocated in this one, and
  // a granted unroutable head opens the sink.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      vc_state_e kept;
      vc_state_e left;

      kept = alloc_i[v] ? VcActive : state_q[v];
      left = kept;
      if (first_d[v].tail) begin
        left = VcIdle;
      end else if (kept == VcIdle && first_d[v].head && first_d[v].route.unroutable) begin
        left = VcSink;
      end

      state_d[v] = pop_i[v] ? left : kept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {NumVcs{VcIdle}};
      out_port_q   <= '0;
      out_vc_q     <= '0;
      wait_count_q <= '0;
    end else begin
      state_q <= state_d;
      for (int v = 0; v < NumVcs; v++) begin
        if (alloc_i[v]) begin
          out_port_q[v] <= alloc_port_i[v];
          out_vc_q[v]   <= alloc_vc_i[v];
        end
        if (!wait_i[v]) begin
          wait_count_q[v] <= '0;
        end else if (wait_count_q[v] != '1) begin
          wait_count_q[v] <= wait_count_q[v] + 1'b1;
        end
      end
    end
  end

  logic [NumClasses-1:0] report_d;
  logic [ PortCodes-1:0] region_code;

  // Report each allocation of an adaptive head to the upstream router
  // An allocation to an access point is reported with the switch grant of the tail instead,
  // because a region can hold its port for long and a transit head granted behind such a
  // packet could neither move nor fall back to escape.
  assign region_code = PortCodes'(region_port_i);

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      int unsigned a;
      logic        to_region;
      logic        allocated;
      logic        sunk;

      a = c * ClassVcs + 1;
      allocated = alloc_i[a] && !region_code[alloc_port_i[a]];
      to_region = (state_q[a] == VcActive) ? region_code[out_port_q[a]] :
          (alloc_i[a] && region_code[alloc_port_i[a]]);
      sunk = pop_i[a] && state_q[a] == VcIdle && !alloc_i[a] && front_o[a].head &&
          front_o[a].route.unroutable;
      report_d[c] = report_enable_i &&
          (allocated || (pop_i[a] && front_o[a].tail && to_region) || sunk);
    end
  end

  // Return a credit for the granted flit, with the reports of this cycle
  always_comb begin
    credit_d = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (pop_i[v]) begin
        credit_d.valid = 1'b1;
        credit_d.vc = cld_vc_t'(v);
      end
    end
    credit_d.report = report_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  // Outputs
  for (genvar v = 0; v < NumVcs; v++) begin : gen_state_out
    assign active_o[v] = (state_q[v] == VcActive);
    assign sink_o[v]   = (state_q[v] == VcSink);
  end

  assign out_port_o   = out_port_q;
  assign out_vc_o     = out_vc_q;
  assign wait_count_o = wait_count_q;
  assign credit_o     = credit_q;
  assign idle_o       = (in_here == '0) && (level_q == '0);

`ifndef SYNTHESIS
  // Track packets open at the input register
  logic [NumVcs-1:0] arrival_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_open_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (in_here[v]) begin
          arrival_open_q[v] <= !in_q.tail;
        end
      end
    end
  end

  // Track allocation reports and lengths of adaptive packets
  logic [NumClasses-1:0] reported_q;
  logic [NumClasses-1:0] report_late;
  logic [NumClasses-1:0] report_twice;
  logic [NumClasses-1:0] packet_long;
  logic [NumClasses-1:0][2:0] arrival_flits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q      <= '0;
      arrival_flits_q <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned a;
        a = c * ClassVcs + 1;
        if (pop_i[a] && front_o[a].tail) begin
          reported_q[c] <= 1'b0;
        end else if (report_d[c]) begin
          reported_q[c] <= 1'b1;
        end
        if (in_here[a]) begin
          if (in_q.head) begin
            arrival_flits_q[c] <= 3'd1;
          end else if (arrival_flits_q[c] != '1) begin
            arrival_flits_q[c] <= arrival_flits_q[c] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      int unsigned a;
      int unsigned flits;
      a = c * ClassVcs + 1;
      flits = in_q.head ? 1 : 32'(arrival_flits_q[c]) + 1;
      report_late[c] = report_enable_i && pop_i[a] && front_o[a].tail && !reported_q[c] &&
          !report_d[c];
      report_twice[c] = report_d[c] && reported_q[c];
      packet_long[c] = in_here[a] && flits > MaxPacketFlits;
    end
  end

  // Collect violations per VC
  logic [NumVcs-1:0] pop_empty;
  logic [NumVcs-1:0] read_empty;
  logic [NumVcs-1:0] overflow;
  logic [NumVcs-1:0] level_high;
  logic [NumVcs-1:0] slot_split;
  logic [NumVcs-1:0] front_wrong;
  logic [NumVcs-1:0] body_idle;
  logic [NumVcs-1:0] head_open;
  logic [NumVcs-1:0] body_closed;
  logic [NumVcs-1:0] alloc_busy;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [VcDepth-1:0] front_slot;

      pop_empty[v] = pop_i[v] && !front_valid_o[v];
      read_empty[v] = pending[v] && level_q[v] == '0;
      overflow[v] = in_here[v] && level_q[v] >= LevelWidth'(VcDepth);
      level_high[v] = level_q[v] > LevelWidth'(VcDepth);
      slot_split[v] = !$onehot(write_slot_q[v]) || !$onehot(read_slot_q[v]) ||
          ((level_q[v] == '0) && (write_slot_q[v] != read_slot_q[v]));
      front_slot = pending[v] ?
          {read_slot_q[v][VcDepth-2:0], read_slot_q[v][VcDepth-1]} : read_slot_q[v];
      front_wrong[v] = buffered_q[v] != (level_q[v] > LevelWidth'(pending[v]));
      for (int slot = 0; slot < VcDepth; slot++) begin
        if (buffered_q[v] && front_slot[slot] &&
            (storage_q[v][slot].head != front_q[v].head ||
             storage_q[v][slot].tail != front_q[v].tail ||
             storage_q[v][slot].route != front_q[v].route)) begin
          front_wrong[v] = 1'b1;
        end
      end
      body_idle[v]   = front_valid_o[v] && state_q[v] == VcIdle && !front_o[v].head;
      head_open[v]   = in_here[v] && in_q.head && arrival_open_q[v];
      body_closed[v] = in_here[v] && !in_q.head && !arrival_open_q[v];
      alloc_busy[v]  = alloc_i[v] && !(state_q[v] == VcIdle && front_valid_o[v]);
    end
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_i))
  else $error("cld_input_unit: more than one flit leaves in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_empty == '0)
  else $error("cld_input_unit: flit granted on an empty VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_empty == '0)
  else $error("cld_input_unit: granted flit missing from its buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow == '0)
  else $error("cld_input_unit: buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) level_high == '0)
  else $error("cld_input_unit: buffer level above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_split == '0)
  else $error("cld_input_unit: buffer slots out of step with the level");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_here_q == (in_valid_q ? NumVcs'(1) << in_vc_q : '0))
  else $error("cld_input_unit: decoded input VC differs from the input register");

  assert property (@(posedge clk_i) disable iff (!rst_ni) front_wrong == '0)
  else $error("cld_input_unit: front control differs from the buffer entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) body_idle == '0)
  else $error("cld_input_unit: body flit without a packet open on its VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_open == '0)
  else $error("cld_input_unit: head flit interleaved into an open packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) body_closed == '0)
  else $error("cld_input_unit: body flit arrived with no packet open on its VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_busy == '0)
  else $error("cld_input_unit: output VC granted to a VC without a waiting head");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_late == '0)
  else $error("cld_input_unit: adaptive tail left before its packet was reported");

  assert property (@(posedge clk_i) disable iff (!rst_ni) report_twice == '0)
  else $error("cld_input_unit: adaptive packet reported twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni) packet_long == '0)
  else $error("cld_input_unit: adaptive packet longer than the buffer depth plus one");
`endif

endmodule
