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

    // Front flit of every VC, taken from the buffer or bypassed from the input register
    output logic  [NumVcs-1:0] front_valid_o,
    output flit_t [NumVcs-1:0] front_flit_o,

    // Per-VC state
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

    // Flit on VC 6 or 7, dropped at the input register
    output logic          bad_vc_o,
    output cld_endpoint_t bad_vc_dst_o,

    output logic idle_o
);

  localparam int unsigned LevelWidth = $clog2(VcDepth + 1);

  typedef enum logic [1:0] {
    VcIdle,
    VcActive,
    VcSink
  } vc_state_e;

  flit_t                                     in_q;
  flit_t                                     in_data_q;
  logic                                      in_valid_q;
  cld_vc_t                                   in_vc_q;
  logic                                      in_head_q;
  logic                                      in_tail_q;
  vc_state_e [NumVcs-1:0]                    state_q;
  vc_state_e [NumVcs-1:0]                    state_d;
  cld_port_t [NumVcs-1:0]                    out_port_q;
  cld_vc_t   [NumVcs-1:0]                    out_vc_q;
  logic      [NumVcs-1:0][PatienceWidth-1:0] wait_count_q;
  credit_t                                   credit_q;
  credit_t                                   credit_d;

  flit_t     [NumVcs-1:0][      VcDepth-1:0] storage_q;
  logic      [NumVcs-1:0][      VcDepth-1:0] write_slot_q;
  logic      [NumVcs-1:0][      VcDepth-1:0] read_slot_q;
  logic      [NumVcs-1:0][   LevelWidth-1:0] level_q;
  logic      [NumVcs-1:0][   LevelWidth-1:0] level_d;
  logic      [NumVcs-1:0]                    empty_d;
  logic      [NumVcs-1:0][      VcDepth-1:0] read_slot_d;
  logic      [NumVcs-1:0][        VcDepth:0] front_select_q;
  logic      [NumVcs-1:0][        VcDepth:0] front_select_d;
  flit_t     [NumVcs-1:0]                    front_control;
  logic      [NumVcs-1:0]                    buffer_valid;
  flit_t     [NumVcs-1:0]                    buffer_flit;
  logic      [NumVcs-1:0]                    in_here;

  // Capture the link
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_vc_q    <= '0;
      in_head_q  <= 1'b0;
      in_tail_q  <= 1'b0;
    end else begin
      in_valid_q <= flit_i.valid;
      in_vc_q    <= flit_i.vc;
      in_head_q  <= flit_i.head;
      in_tail_q  <= flit_i.tail;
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

  // Drop a flit on a VC above the last
  // It is written to no buffer and gets no credit, because the sender keeps no credit count
  // for such a VC. The router reports it as a route error.
  assign bad_vc_o = in_q.valid && (in_q.vc >= cld_vc_t'(NumVcs));
  assign bad_vc_dst_o = cld_endpoint_t'(in_q.payload[EndpointWidth-1:0]);

  // Buffer each VC
  // Every arriving flit is written, even one that is bypassed and leaves at once, so the
  // storage and write slot depend only on the input register. A bypassed flit moves the
  // read slot past its own entry in the same cycle, which leaves the level at zero.
  for (genvar v = 0; v < NumVcs; v++) begin : gen_vc
    assign in_here[v] = in_q.valid && (in_q.vc == cld_vc_t'(v));
    assign buffer_valid[v] = (level_q[v] != '0);

    always_ff @(posedge clk_i) begin
      for (int slot = 0; slot < VcDepth; slot++) begin
        if (in_here[v] && write_slot_q[v][slot]) begin
          storage_q[v][slot] <= in_q;
        end
      end
    end

    // Step the slots and the level
    always_comb begin
      read_slot_d[v] = read_slot_q[v];
      level_d[v] = level_q[v];
      if (pop_i[v]) begin
        read_slot_d[v] = {read_slot_q[v][VcDepth-2:0], read_slot_q[v][VcDepth-1]};
      end
      if (in_here[v] && !pop_i[v]) begin
        level_d[v] = level_q[v] + 1'b1;
      end else if (pop_i[v] && !in_here[v]) begin
        level_d[v] = level_q[v] - 1'b1;
      end

      // Decide emptiness from the old level, which keeps the level adder off the grant path
      empty_d[v] = ((level_q[v] == '0) && (pop_i[v] || !in_here[v])) ||
          ((level_q[v] == LevelWidth'(1)) && pop_i[v] && !in_here[v]);
      front_select_d[v] = {empty_d[v], read_slot_d[v] & {VcDepth{!empty_d[v]}}};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_slot_q[v]   <= VcDepth'(1);
        read_slot_q[v]    <= VcDepth'(1);
        level_q[v]        <= '0;
        front_select_q[v] <= {1'b1, VcDepth'(0)};
      end else begin
        if (in_here[v]) begin
          write_slot_q[v] <= {write_slot_q[v][VcDepth-2:0], write_slot_q[v][VcDepth-1]};
        end
        read_slot_q[v]    <= read_slot_d[v];
        level_q[v]        <= level_d[v];
        front_select_q[v] <= front_select_d[v];
      end
    end

    // Read the front entry
    // The head, tail and route feed allocation and come through their own one-hot select,
    // which keeps them off the high-fanout select of the payload.
    always_comb begin
      buffer_flit[v]   = '0;
      front_control[v] = in_q & {$bits(flit_t) {front_select_q[v][VcDepth]}};
      for (int slot = 0; slot < VcDepth; slot++) begin
        buffer_flit[v] |= storage_q[v][slot] & {$bits(flit_t) {read_slot_q[v][slot]}};
        front_control[v] |= storage_q[v][slot] & {$bits(flit_t) {front_select_q[v][slot]}};
      end
    end

    always_comb begin
      front_flit_o[v]       = buffer_valid[v] ? buffer_flit[v] : in_q;
      front_flit_o[v].head  = front_control[v].head;
      front_flit_o[v].tail  = front_control[v].tail;
      front_flit_o[v].route = front_control[v].route;
    end

    assign front_valid_o[v] = !front_select_q[v][VcDepth] || in_here[v];
  end

  // Advance VC state
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      state_d[v] = state_q[v];
      unique case (state_q[v])
        VcIdle: begin
          if (alloc_i[v] && !(pop_i[v] && front_flit_o[v].tail)) begin
            state_d[v] = VcActive;
          end else if (pop_i[v] && front_flit_o[v].route.unroutable && !front_flit_o[v].tail) begin
            state_d[v] = VcSink;
          end
        end
        VcActive, VcSink: begin
          if (pop_i[v] && front_flit_o[v].tail) begin
            state_d[v] = VcIdle;
          end
        end
        default: state_d[v] = VcIdle;
      endcase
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

  // Return a credit for the flit that leaves
  always_comb begin
    credit_d = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (pop_i[v]) begin
        credit_d.valid = 1'b1;
        credit_d.vc = cld_vc_t'(v);
      end
    end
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
  assign idle_o       = (in_here == '0) && (buffer_valid == '0);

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

  // Collect violations per VC
  logic [NumVcs-1:0] pop_empty;
  logic [NumVcs-1:0] overflow;
  logic [NumVcs-1:0] level_high;
  logic [NumVcs-1:0] slot_split;
  logic [NumVcs-1:0] body_idle;
  logic [NumVcs-1:0] head_open;
  logic [NumVcs-1:0] body_closed;
  logic [NumVcs-1:0] alloc_busy;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      pop_empty[v] = pop_i[v] && !front_valid_o[v];
      overflow[v] = in_here[v] && level_q[v] >= LevelWidth'(VcDepth);
      level_high[v] = level_q[v] > LevelWidth'(VcDepth);
      slot_split[v] = !$onehot(write_slot_q[v]) || !$onehot(read_slot_q[v]) ||
          (front_select_q[v] != {!buffer_valid[v], read_slot_q[v] & {VcDepth{buffer_valid[v]}}}) ||
          ((level_q[v] == '0) && (write_slot_q[v] != read_slot_q[v]));
      body_idle[v] = front_valid_o[v] && state_q[v] == VcIdle && !front_flit_o[v].head;
      head_open[v] = in_here[v] && in_q.head && arrival_open_q[v];
      body_closed[v] = in_here[v] && !in_q.head && !arrival_open_q[v];
      alloc_busy[v] = alloc_i[v] && !(state_q[v] == VcIdle && front_valid_o[v]);
    end
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_i))
  else $error("cld_input_unit: more than one flit leaves in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_empty == '0)
  else $error("cld_input_unit: credit returned for an empty VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow == '0)
  else $error("cld_input_unit: buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) level_high == '0)
  else $error("cld_input_unit: buffer level above depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_split == '0)
  else $error("cld_input_unit: buffer slots out of step with the level");

  assert property (@(posedge clk_i) disable iff (!rst_ni) body_idle == '0)
  else $error("cld_input_unit: body flit without a packet open on its VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_open == '0)
  else $error("cld_input_unit: head flit interleaved into an open packet");

  assert property (@(posedge clk_i) disable iff (!rst_ni) body_closed == '0)
  else $error("cld_input_unit: body flit arrived with no packet open on its VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_busy == '0)
  else $error("cld_input_unit: output VC granted to a VC without a waiting head");
`endif

endmodule
