// Stream receive buffer and read engine

module cld_ni_stream_rx_read
  import cld_pkg::*;
#(
    parameter int unsigned FLOWS = StreamFlows,
    parameter int unsigned SLOTS = StreamSlots,
    localparam int unsigned FlowIndexWidth = $clog2(FLOWS),
    localparam int unsigned SlotWidth = $clog2(SLOTS),
    localparam int unsigned WordIndexWidth = $clog2(WordsPerBlock),
    localparam int unsigned DataWidth = WordBytes * 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic side_reset_i,

    // Packet handed over by the flow picker
    input  logic                               load_i,
    input  logic          [FlowIndexWidth-1:0] load_flow_i,
    input  logic          [     SlotWidth-1:0] load_slot_i,
    input  logic          [WordIndexWidth-1:0] load_word_last_i,
    input  logic                               load_last_single_i,
    input  logic                               load_frame_last_i,
    input  logic                               load_abort_i,
    input  logic                               load_drop_i,
    input  cld_endpoint_t                      load_peer_i,
    output logic                               load_allowed_o,

    // Keep fields of the slot being read
    output logic [    SlotWidth-1:0]                read_slot_o,
    input  logic [WordsPerBlock-1:0][WordBytes-1:0] read_keep_i,

    // Words written by ejection
    input logic                      write_valid_i,
    input logic [     SlotWidth-1:0] write_slot_i,
    input logic [WordIndexWidth-1:0] write_word_i,
    input logic [     DataWidth-1:0] write_data_i,

    // Packet done, its credit is owed
    output logic                      finish_o,
    output logic [FlowIndexWidth-1:0] finish_flow_o,

    // Receive words
    output cld_stream_word_t word_o,
    output logic             valid_o,
    input  logic             ready_i
);

  localparam int unsigned OutDepth = 3;

  typedef logic [WordIndexWidth-1:0] word_t;

  typedef struct packed {
    logic [WordBytes-1:0] keep;
    logic last;
    logic single;
    logic error;
    cld_endpoint_t peer;
  } out_meta_t;

  logic cur_valid_q;
  logic [FlowIndexWidth-1:0] cur_flow_q;
  logic [SlotWidth-1:0] cur_slot_q;
  word_t cur_word_q;
  word_t cur_word_last_q;
  logic [WordsPerBlock-1:0][WordBytes-1:0] cur_keep_q;
  logic cur_fresh_q;
  logic [WordBytes-1:0] cur_keep;
  logic cur_last_single_q;
  logic cur_frame_last_q;
  logic cur_abort_q;
  logic cur_drop_q;
  cld_endpoint_t cur_peer_q;
  logic drop_now;
  logic bank_conflict;
  logic out_space;
  logic issue;
  logic step_last;
  logic finish;
  logic [WordsPerBlock-1:0] bank_write;
  logic [WordsPerBlock-1:0] bank_read;
  logic [WordsPerBlock-1:0][DataWidth-1:0] bank_rdata;
  logic form_valid_q;
  logic form_abort_q;
  word_t form_word_q;
  out_meta_t form_meta_q;
  cld_stream_word_t form_word;
  logic [$clog2(OutDepth+1)-1:0] out_level;
  logic out_valid;
  logic out_push_ready;

  // Step through the current packet
  // A dropped packet or one cut by endpoint reset finishes in one step without reading the banks.
  assign drop_now = cur_drop_q || side_reset_i;
  assign bank_conflict = write_valid_i && (write_word_i == cur_word_q);
  assign out_space = (32'(out_level) + 32'(form_valid_q)) < OutDepth;
  assign issue = cur_valid_q && (drop_now || (out_space && (cur_abort_q || !bank_conflict)));
  assign step_last = drop_now || cur_abort_q || (cur_word_q == cur_word_last_q);
  assign finish = issue && step_last;
  assign load_allowed_o = !cur_valid_q || finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_flow_q <= '0;
      cur_slot_q <= '0;
      cur_word_q <= '0;
      cur_word_last_q <= '0;
      cur_last_single_q <= 1'b0;
      cur_frame_last_q <= 1'b0;
      cur_abort_q <= 1'b0;
      cur_drop_q <= 1'b0;
      cur_peer_q <= '0;
    end else if (load_i) begin
      cur_valid_q <= 1'b1;
      cur_flow_q <= load_flow_i;
      cur_slot_q <= load_slot_i;
      cur_word_q <= '0;
      cur_word_last_q <= load_word_last_i;
      cur_last_single_q <= load_last_single_i;
      cur_frame_last_q <= load_frame_last_i;
      cur_abort_q <= load_abort_i;
      cur_drop_q <= load_drop_i;
      cur_peer_q <= load_peer_i;
    end else if (issue) begin
      cur_valid_q <= !step_last;
      cur_word_q  <= cur_word_q + 1'b1;
    end
  end

  // Copy the keep fields after the load
  // The keep fields are read from the slot in the cycle after the load rather than with it,
  // which takes the wide slot select out of the load path. The slot cannot be rewritten before
  // then, because a packet only lands on a slot that is not valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_fresh_q <= 1'b0;
      cur_keep_q  <= '0;
    end else begin
      cur_fresh_q <= load_i;
      if (cur_fresh_q) begin
        cur_keep_q <= read_keep_i;
      end
    end
  end

  assign read_slot_o = cur_slot_q;
  assign cur_keep = cur_fresh_q ? read_keep_i[0] : cur_keep_q[cur_word_q];

  // Give ejection writes the bank
  for (genvar w = 0; w < WordsPerBlock; w++) begin : gen_bank
    assign bank_write[w] = write_valid_i && (write_word_i == word_t'(w));
    assign bank_read[w]  = issue && !drop_now && !cur_abort_q && (cur_word_q == word_t'(w));

    cld_ram_1p #(
        .WORDS(SLOTS),
        .WIDTH(DataWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_write[w] | bank_read[w]),
        .we_i   (bank_write[w]),
        .addr_i (bank_write[w] ? write_slot_i : cur_slot_q),
        .wdata_i(write_data_i),
        .rdata_o(bank_rdata[w])
    );
  end

  // Hold the word's fields while the bank reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_valid_q <= 1'b0;
      form_abort_q <= 1'b0;
      form_word_q  <= '0;
      form_meta_q  <= '0;
    end else begin
      form_valid_q <= issue && !drop_now;
      if (issue) begin
        form_abort_q <= cur_abort_q;
        form_word_q <= cur_word_q;
        form_meta_q <= '{
            keep: cur_abort_q ? '0 : cur_keep,
            last: step_last && cur_frame_last_q,
            single: step_last && cur_last_single_q,
            error: cur_abort_q,
            peer: cur_peer_q
        };
      end
    end
  end

  // Attach the data
  always_comb begin
    form_word = '0;
    form_word.data = form_abort_q ? '0 : bank_rdata[form_word_q];
    form_word.keep = form_meta_q.keep;
    form_word.last = form_meta_q.last;
    form_word.single = form_meta_q.single;
    form_word.error = form_meta_q.error;
    form_word.peer = form_meta_q.peer;
  end

  // Queue words for the receive port
  // Words still queued when the endpoint side enters reset belong to it and are flushed.
  cld_fifo #(
      .T(cld_stream_word_t),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(side_reset_i),
      .push_valid_i(form_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i(form_word),
      .pop_valid_o(out_valid),
      .pop_ready_i(ready_i),
      .pop_data_o(word_o),
      .level_o(out_level)
  );

  assign valid_o = out_valid && !side_reset_i;
  assign finish_o = finish;
  assign finish_flow_o = cur_flow_q;

`ifndef SYNTHESIS
  // Assertions
  logic [SLOTS-1:0][WordsPerBlock-1:0] words_seen_q;
  logic [WordsPerBlock-1:0] bank_read_q;

  // Note the banks read in the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_read_q <= '0;
    end else begin
      bank_read_q <= bank_read;
    end
  end

  // Track arrived words for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_seen_q <= '0;
    end else begin
      if (write_valid_i) begin
        words_seen_q[write_slot_i][write_word_i] <= 1'b1;
      end
      if (finish) begin
        words_seen_q[cur_slot_q] <= '0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |bank_read |-> words_seen_q[cur_slot_q][cur_word_q])
  else $error("cld_ni_stream_rx_read: slot read before its word arrived");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   form_valid_q && !form_abort_q |-> bank_read_q[form_word_q])
  else $error("cld_ni_stream_rx_read: read data taken outside the cycle after its bank read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_valid_i && cur_valid_q |-> write_slot_i != cur_slot_q)
  else $error("cld_ni_stream_rx_read: word written into the slot being read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> load_allowed_o)
  else $error("cld_ni_stream_rx_read: packet loaded over the current one");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cur_fresh_q |-> cur_valid_q && cur_word_q == '0)
  else $error("cld_ni_stream_rx_read: keep fields copied after the first word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) form_valid_q |-> out_push_ready)
  else $error("cld_ni_stream_rx_read: receive queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && !ready_i |=> side_reset_i || (valid_o && $stable(
      word_o
  )))
  else $error("cld_ni_stream_rx_read: receive word changed while stalled");
`endif

endmodule
