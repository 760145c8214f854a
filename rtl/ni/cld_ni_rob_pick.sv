// Lowest free index

module cld_ni_rob_pick #(
    parameter int unsigned N = 64,
    parameter int unsigned GROUP = 8,
    localparam int unsigned IndexWidth = $clog2(N)
) (
    input  logic [         N-1:0] free_i,
    output logic                  found_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Groups = N / GROUP;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned BitWidth = $clog2(GROUP);

  logic [    Groups-1:0] group_any;
  logic [GroupWidth-1:0] group;
  logic [     GROUP-1:0] group_bits;
  logic [  BitWidth-1:0] bit_index;

  // Check parameters
  if (N % GROUP != 0 || GROUP < 2) begin : gen_size_check
    $error("cld_ni_rob_pick needs N to be a multiple of GROUP");
  end

  // Find the first group with a free bit
  // Two short priority chains replace one chain across all N bits, which would not fit
  // in a network cycle.
  for (genvar g = 0; g < Groups; g++) begin : gen_group
    assign group_any[g] = |free_i[g*GROUP+:GROUP];
  end

  always_comb begin
    group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = GroupWidth'(g);
      end
    end
  end

  // Find the first free bit inside it
  assign group_bits = free_i[group*GROUP+:GROUP];

  always_comb begin
    bit_index = '0;
    for (int b = GROUP - 1; b >= 0; b--) begin
      if (group_bits[b]) begin
        bit_index = BitWidth'(b);
      end
    end
  end

  assign found_o = |group_any;
  assign index_o = IndexWidth'({group, bit_index});

endmodule
