// Stream port bundle

// Both port widths use the 256-bit fields; a tile port uses the low half.
interface cld_axis_if (
    input logic clk,
    input logic rst_n
);
  logic tx_valid;
  logic [255:0] tx_data;
  logic [31:0] tx_keep;
  logic tx_last;
  logic [8:0] tx_dest;
  logic [8:0] tx_id;
  logic tx_user;
  logic tx_ready;

  logic rx_valid;
  logic [255:0] rx_data;
  logic [31:0] rx_keep;
  logic rx_last;
  logic [8:0] rx_dest;
  logic [8:0] rx_id;
  logic rx_user;
  logic rx_ready;
endinterface
