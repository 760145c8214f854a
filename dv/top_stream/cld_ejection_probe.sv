// Ejection link credit probe

module cld_ejection_probe
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    localparam int unsigned Nodes = num_nodes(CFG)
) (
    input logic clk_i,
    input logic [Nodes-1:0] node_rst_ni,
    input cld_flit_t [Nodes-1:0] local_out_flit_o,
    input cld_credit_t [Nodes-1:0] local_out_credit_i
);
  import cld_ejection_probe_pkg::*;

  localparam int EscapeVc = int'(VcReqEscape);
  localparam int AdaptiveVc = int'(VcReqAdaptive);

  // Count the credits each tile owes its router, in the middle of each cycle
  always @(negedge clk_i) begin
    for (int n = 0; n < int'(Nodes); n++) begin
      if (node_rst_ni[n] !== 1'b1) begin
        for (int vc = 0; vc < NumVcs; vc++) held[n][vc] = 0;
        full_run[n] = 0;
        continue;
      end

      // Charge the flit and take the credit of this cycle
      if (local_out_flit_o[n].valid === 1'b1) held[n][int'(local_out_flit_o[n].vc)]++;
      if (local_out_credit_i[n].valid === 1'b1) held[n][int'(local_out_credit_i[n].vc)]--;

      // Record how full each request VC was
      for (int vc = 0; vc < NumVcs; vc++) begin
        if (held[n][vc] > held_most[n][vc]) held_most[n][vc] = held[n][vc];
        if (held[n][vc] >= int'(VcDepth)) full_cycles[n][vc]++;
      end
      if (held[n][EscapeVc] >= int'(VcDepth) && held[n][AdaptiveVc] >= int'(VcDepth)) begin
        both_full_cycles[n]++;
        full_run[n]++;
        if (full_run[n] > longest_full[n]) longest_full[n] = full_run[n];
      end else begin
        full_run[n] = 0;
      end
    end
  end

endmodule
