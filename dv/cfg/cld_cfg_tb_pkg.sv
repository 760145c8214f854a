// Configuration block testbench helpers

package cld_cfg_tb_pkg;

  // Register header constants
  import "DPI-C" function int cld_regs_lookup(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned cld_regs_node_reg(
    input int unsigned node,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned cld_regs_table(input int unsigned dest);
  import "DPI-C" function int unsigned cld_regs_ap_table(
    input int unsigned region,
    input int unsigned entry
  );

  // Seeded xorshift generator
  class cfg_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5679 : seed * 32'h9e37_79b9 + 1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : next() % bound;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

endpackage
