// Lowest set bit finder

module cld_targ_find_first #(
    parameter int unsigned WIDTH = 32,
    localparam int unsigned IndexWidth = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic [WIDTH-1:0] bits_i,
    output logic [IndexWidth-1:0] index_o,
    output logic found_o
);

  logic [WIDTH-1:0] prefix;
  logic [WIDTH-1:0] onehot;

  // Check parameters
  if (WIDTH > 64) begin : gen_width_check
    $error("cld_targ_find_first encodes at most 64 bits");
  end

  // Build the prefix OR in log2(WIDTH) steps
  // A loop that keeps the last set bit would synthesize as a chain of WIDTH muxes.
  always_comb begin
    prefix = bits_i;
    for (int unsigned step = 1; step < WIDTH; step = step * 2) begin
      prefix = prefix | (prefix << step);
    end
  end

  // Keep the lowest set bit and encode it
  assign onehot  = bits_i & ~(prefix << 1);
  assign index_o = IndexWidth'(cld_pkg::onehot_index(64'(onehot)));

  assign found_o = prefix[WIDTH-1];

`ifndef SYNTHESIS
  // Assertions
  always_comb begin
    assert final (found_o == (bits_i != '0))
    else $error("cld_targ_find_first: found flag wrong");
    assert final (!found_o || (bits_i[index_o] && ((bits_i & ((1 << index_o) - 1)) == '0)))
    else $error("cld_targ_find_first: index is not the lowest set bit");
  end
`endif

endmodule
