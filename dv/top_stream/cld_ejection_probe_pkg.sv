// Ejection link probe results

package cld_ejection_probe_pkg;
  import cld_pkg::*;

  // Per node: link credits held by the tile on each request VC, the most seen
  // at once, and the cycles in which every buffer of a VC was held
  int held[MaxNodes][NumVcs];
  int held_most[MaxNodes][NumVcs];
  longint full_cycles[MaxNodes][NumVcs];
  longint both_full_cycles[MaxNodes];
  longint longest_full[MaxNodes];
  longint full_run[MaxNodes];

  function automatic void clear();
    for (int n = 0; n < MaxNodes; n++) begin
      both_full_cycles[n] = 0;
      longest_full[n] = 0;
      full_run[n] = 0;
      for (int vc = 0; vc < NumVcs; vc++) begin
        held_most[n][vc]   = held[n][vc];
        full_cycles[n][vc] = 0;
      end
    end
  endfunction

endpackage
