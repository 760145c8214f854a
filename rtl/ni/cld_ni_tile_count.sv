// Initiator burst count per ID

module cld_ni_tile_count
  import cld_pkg::*;
#(
    parameter int unsigned BURSTS = 64,
    parameter int unsigned ID_COUNT_WIDTH = $clog2(BURSTS + 1),
    localparam int unsigned NumIds = 1 << TileIdWidth,
    localparam int unsigned TotalWidth = $clog2(BURSTS + 1)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Bursts accepted and retired at the tile port
    input logic open_i,
    input logic close_i,

    // Bursts counted against their ID
    input logic                   add_i,
    input logic [TileIdWidth-1:0] add_id_i,
    input logic                   remove_i,
    input logic [TileIdWidth-1:0] remove_id_i,

    output logic [     NumIds-1:0][ID_COUNT_WIDTH-1:0] counts_o,
    output logic                                       waiting_o,
    output logic [TileIdWidth-1:0]                     first_id_o,
    output logic [ TotalWidth-1:0]                     total_o,
    output logic                                       room_o,
    output logic                                       empty_o
);

  typedef logic [TileIdWidth-1:0] id_t;
  typedef logic [ID_COUNT_WIDTH-1:0] id_count_t;
  typedef logic [TotalWidth-1:0] total_t;

  id_count_t [NumIds-1:0] counts_q;
  total_t                 total_q;
  logic      [NumIds-1:0] waiting;

  // Count bursts at the port and per ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q  <= '0;
      counts_q <= '0;
    end else begin
      total_q <= total_q + total_t'(open_i) - total_t'(close_i);
      for (int id = 0; id < NumIds; id++) begin
        counts_q[id] <= counts_q[id] + id_count_t'(add_i && add_id_i == id_t'(id))
            - id_count_t'(remove_i && remove_id_i == id_t'(id));
      end
    end
  end

  // Pick the lowest ID with a burst counted
  always_comb begin
    first_id_o = '0;
    for (int id = NumIds - 1; id >= 0; id--) begin
      waiting[id] = counts_q[id] != '0;
      if (waiting[id]) begin
        first_id_o = id_t'(id);
      end
    end
  end

  assign counts_o = counts_q;
  assign waiting_o = waiting != '0;
  assign total_o = total_q;
  assign room_o = total_q < total_t'(BURSTS);
  assign empty_o = total_q == '0;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_i |-> room_o)
  else $error("cld_ni_tile_count: burst accepted beyond the limit");

  assert property (@(posedge clk_i) disable iff (!rst_ni) total_q <= total_t'(BURSTS))
  else $error("cld_ni_tile_count: count above its bound");

  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i |-> total_q != '0)
  else $error("cld_ni_tile_count: burst retired with none accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) remove_i |-> counts_q[remove_id_i] != '0)
  else $error("cld_ni_tile_count: burst removed from an ID with none counted");
`endif

endmodule
