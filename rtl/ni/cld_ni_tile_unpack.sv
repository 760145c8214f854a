// Initiator read unpacker

module cld_ni_tile_unpack
  import cld_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic       pack_valid_i,
    output logic       pack_ready_o,
    input  cld_rpack_t pack_i,

    output logic        beat_valid_o,
    input  logic        beat_ready_i,
    output cld_tile_r_t beat_o
);

  localparam int unsigned HalfWidth = WordBytes * 4;

  logic beat_index_q;
  logic final_beat;
  logic beat_fire;

  // Pick the beat
  assign final_beat = beat_index_q || !pack_i.second;
  assign beat_valid_o = pack_valid_i;
  assign beat_fire = beat_valid_o && beat_ready_i;
  assign pack_ready_o = beat_ready_i && final_beat;

  assign beat_o.id = pack_i.id;
  assign beat_o.data = pack_i.half[beat_index_q] ? pack_i.data[HalfWidth+:HalfWidth]
      : pack_i.data[0+:HalfWidth];
  assign beat_o.resp = pack_i.resp[beat_index_q];
  assign beat_o.last = pack_i.last[beat_index_q];

  // Step to the second beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= 1'b0;
    end else if (beat_fire) begin
      beat_index_q <= !final_beat;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_index_q |-> pack_valid_i && pack_i.second)
  else $error("cld_ni_tile_unpack: second beat without its entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pack_valid_i && pack_i.second |-> !pack_i.last[0])
  else $error("cld_ni_tile_unpack: beat after the last beat of a burst");
`endif

endmodule
