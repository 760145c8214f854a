// Initiator outstanding-burst record

module cld_ni_tile_record
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic closed_i,

    input logic                   ar_push_i,
    input logic [TileIdWidth-1:0] ar_id_i,
    input logic [            7:0] ar_len_i,

    input  logic                   r_push_i,
    input  logic [TileIdWidth-1:0] r_id_i,
    input  logic                   r_last_i,
    input  logic                   r_idle_i,
    output logic                   r_end_valid_o,
    output logic [TileIdWidth-1:0] r_end_id_o,
    output logic                   r_end_last_o,
    input  logic                   r_done_i,

    input logic                   aw_push_i,
    input logic                   wlast_i,
    input logic [TileIdWidth-1:0] wlast_id_i,

    input  logic                   b_push_i,
    input  logic [TileIdWidth-1:0] b_id_i,
    output logic                   b_end_valid_o,
    output logic [TileIdWidth-1:0] b_end_id_o,
    input  logic                   b_done_i,

    output logic read_room_o,
    output logic write_room_o,
    output logic empty_o
);

  localparam int unsigned NumIds = 1 << TileIdWidth;
  localparam int unsigned ReadBursts = CFG.rob_read_slots;
  localparam int unsigned SlotWidth = clog2_min1(ReadBursts);
  localparam int unsigned ReadCountWidth = $clog2(ReadBursts + 1);
  localparam int unsigned WriteBursts = CFG.rob_write_entries;
  localparam int unsigned WriteCountWidth = $clog2(WriteBursts + 1);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [TileIdWidth-1:0] id_t;
  typedef logic [ReadCountWidth-1:0] read_count_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;

  // Read burst lists
  logic         [ReadBursts-1:0] free_q;
  slot_t                         slot_next_q         [ReadBursts];
  logic         [           7:0] slot_next_len_q     [ReadBursts];
  slot_t                         head_q              [    NumIds];
  slot_t                         tail_q              [    NumIds];
  logic         [           7:0] remaining_q         [    NumIds];
  slot_t                         alloc_slot;
  logic                          update_q;
  id_t                           update_id_q;
  logic                          update_last_q;
  slot_t                         update_head;
  logic                          update_count_last;
  logic                          r_done;
  logic                          push_onto_empty;

  // Read endings
  logic                          open_q;
  id_t                           open_id_q;
  logic                          r_sel_valid_q;
  id_t                           r_sel_id_q;
  logic         [           7:0] r_sel_remaining_q;
  id_t                           r_sel_next_id;
  logic                          r_sel_start;

  // Counts
  read_count_t  [    NumIds-1:0] bursts;
  read_count_t                   read_total;
  logic                          read_waiting;
  id_t                           read_first_id;
  logic                          read_empty;
  logic                          write_waiting;
  logic                          write_empty;
  write_count_t [    NumIds-1:0] unused_write_counts;
  write_count_t                  unused_write_total;

  // Find a free slot
  always_comb begin
    alloc_slot = '0;
    for (int slot = ReadBursts - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        alloc_slot = slot_t'(slot);
      end
    end
  end

  // Register R beats before counting them
  // The lists are updated one cycle after the beat, which keeps the slot lookups off the
  // R output path. Each ID keeps the beats left in its oldest burst, and each slot the length
  // of the burst linked after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
    end else begin
      update_q <= r_push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    update_id_q   <= r_id_i;
    update_last_q <= r_last_i;
  end

  assign update_head = head_q[update_id_q];
  assign update_count_last = remaining_q[update_id_q] == '0;
  assign r_done = update_q && update_count_last;

  // A push and a pop on a one-burst list in the same cycle leave only the new slot.
  assign push_onto_empty = bursts[ar_id_i] == '0
      || (r_done && update_id_q == ar_id_i && bursts[ar_id_i] == read_count_t'(1));

  // Link and unlink read bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      for (int id = 0; id < NumIds; id++) begin
        head_q[id]      <= '0;
        tail_q[id]      <= '0;
        remaining_q[id] <= '0;
      end
    end else begin
      if (update_q) begin
        if (update_count_last) begin
          free_q[update_head]      <= 1'b1;
          head_q[update_id_q]      <= slot_next_q[update_head];
          remaining_q[update_id_q] <= slot_next_len_q[update_head];
        end else begin
          remaining_q[update_id_q] <= remaining_q[update_id_q] - 1'b1;
        end
      end
      if (ar_push_i) begin
        free_q[alloc_slot] <= 1'b0;
        tail_q[ar_id_i]    <= alloc_slot;
        if (push_onto_empty) begin
          head_q[ar_id_i]      <= alloc_slot;
          remaining_q[ar_id_i] <= ar_len_i;
        end
      end
    end
  end

  // Link behind the old tail even when that burst leaves in the same cycle. The write then lands
  // in a slot being freed, which keeps the slot write enables off the RLAST path.
  always_ff @(posedge clk_i) begin
    if (ar_push_i && bursts[ar_id_i] != '0) begin
      slot_next_q[tail_q[ar_id_i]]     <= alloc_slot;
      slot_next_len_q[tail_q[ar_id_i]] <= ar_len_i;
    end
  end

  // Count read bursts
  // The total runs until RLAST leaves the tile port, so bursts in the R register still count.
  cld_ni_tile_count #(
      .BURSTS        (ReadBursts),
      .ID_COUNT_WIDTH(ReadCountWidth)
  ) u_read_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (ar_push_i),
      .close_i    (r_done_i),
      .add_i      (ar_push_i),
      .add_id_i   (ar_id_i),
      .remove_i   (r_done),
      .remove_id_i(update_id_q),
      .counts_o   (bursts),
      .waiting_o  (read_waiting),
      .first_id_o (read_first_id),
      .total_o    (read_total),
      .room_o     (read_room_o),
      .empty_o    (read_empty)
  );

  // Choose the next read to end
  // A burst cut off mid-way on the R port is finished first, so bursts never interleave. The
  // choice waits for the lists to settle, then the ending counts its own beats.
  assign r_sel_next_id = open_q ? open_id_q : read_first_id;
  assign r_sel_start   = !r_sel_valid_q && closed_i && r_idle_i && !update_q && read_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q            <= 1'b0;
      r_sel_valid_q     <= 1'b0;
      r_sel_remaining_q <= '0;
    end else begin
      if (r_push_i) begin
        open_q <= !r_last_i;
      end
      if (r_sel_valid_q) begin
        if (r_push_i && r_idle_i) begin
          r_sel_valid_q     <= r_sel_remaining_q != '0;
          r_sel_remaining_q <= r_sel_remaining_q - 1'b1;
        end
      end else if (r_sel_start) begin
        r_sel_valid_q     <= 1'b1;
        r_sel_remaining_q <= remaining_q[r_sel_next_id];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_push_i) begin
      open_id_q <= r_id_i;
    end
    if (r_sel_start) begin
      r_sel_id_q <= r_sel_next_id;
    end
  end

  assign r_end_valid_o = r_sel_valid_q;
  assign r_end_id_o = r_sel_id_q;
  assign r_end_last_o = r_sel_remaining_q == '0;

  // Count write bursts
  // An ID counts a burst from its last W beat until its B is taken, and the total until
  // the B leaves the tile port.
  cld_ni_tile_count #(
      .BURSTS        (WriteBursts),
      .ID_COUNT_WIDTH(WriteCountWidth)
  ) u_write_count (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (aw_push_i),
      .close_i    (b_done_i),
      .add_i      (wlast_i),
      .add_id_i   (wlast_id_i),
      .remove_i   (b_push_i),
      .remove_id_i(b_id_i),
      .counts_o   (unused_write_counts),
      .waiting_o  (write_waiting),
      .first_id_o (b_end_id_o),
      .total_o    (unused_write_total),
      .room_o     (write_room_o),
      .empty_o    (write_empty)
  );

  assign b_end_valid_o = closed_i && write_waiting;
  assign empty_o = read_empty && write_empty;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(~free_q) <= int'(read_total))
  else $error("cld_ni_tile_record: free slots disagree with the read count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) update_q |-> bursts[update_id_q] != '0)
  else $error("cld_ni_tile_record: R beat for an ID with no read outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_q |-> update_last_q == update_count_last)
  else $error("cld_ni_tile_record: RLAST does not match the burst length");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_push_i && open_q |-> r_id_i == open_id_q)
  else $error("cld_ni_tile_record: R beats of two bursts interleaved");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_sel_valid_q |-> bursts[r_sel_id_q] != '0)
  else $error("cld_ni_tile_record: ending chosen for an ID with no read outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !closed_i |-> !r_sel_valid_q)
  else $error("cld_ni_tile_record: read ending while the ports are open");
`endif

endmodule
