// Flit level and open packet per VC of a set of links

module cld_vc_level
  import cld_pkg::*;
#(
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned LevelWidth = CreditWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Flits sent one way and credits returned the other
    input logic    [NumPorts-1:0] present_i,
    input flit_t   [NumPorts-1:0] flit_i,
    input credit_t [NumPorts-1:0] credit_i,

    // Flits sent and not yet credited, and whether a packet is open
    output logic [NumPorts-1:0][NumVcs-1:0][LevelWidth-1:0] level_o,
    output logic [NumPorts-1:0][NumVcs-1:0]                 open_o
);

  // Count flits in and credits back
  // A credit with nothing to return leaves the level at zero, so the checks that
  // look for it see the level it came from.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_o <= '0;
      open_o  <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          logic arrive;
          logic leave;
          arrive = present_i[p] && flit_i[p].valid && flit_i[p].vc == cld_vc_t'(v);
          leave  = credit_i[p].valid && credit_i[p].vc == cld_vc_t'(v);
          if (arrive && !leave) begin
            level_o[p][v] <= level_o[p][v] + 1'b1;
          end else if (leave && !arrive && level_o[p][v] != '0) begin
            level_o[p][v] <= level_o[p][v] - 1'b1;
          end
          if (arrive) begin
            open_o[p][v] <= !flit_i[p].tail;
          end
        end
      end
    end
  end

endmodule
