// Arbitration bound of escape and express heads

module cld_grant_wait
  import cld_pkg::*;
  import cld_router_check_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // VC allocation of the router
    input logic      [NumPorts-1:0][NumVcs-1:0] head_routable_i,
    input logic      [NumPorts-1:0][NumVcs-1:0] vc_req_i,
    input cld_port_t [NumPorts-1:0][NumVcs-1:0] vc_req_port_i,
    input cld_vc_t   [NumPorts-1:0][NumVcs-1:0] vc_req_vc_i,
    input logic      [NumPorts-1:0][NumVcs-1:0] out_ready_i,
    input logic      [NumPorts-1:0][NumVcs-1:0] vc_gnt_i,

    // Heads refused past the bound
    output logic [NumPorts-1:0][NumVcs-1:0] slow_grant_o
);

  localparam int unsigned WaitWidth = 4;

  logic [NumPorts-1:0][NumVcs-1:0][WaitWidth-1:0] wait_q;
  logic [NumPorts-1:0][NumVcs-1:0]                denied;

  // Find escape and express heads refused a ready output VC
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic      fixed;
        cld_port_t port;
        cld_vc_t   vc;
        fixed = (v != int'(VcReqAdaptive) && v != int'(VcRspAdaptive));
        port = vc_req_port_i[p][v];
        vc = vc_req_vc_i[p][v];
        denied[p][v] = fixed && head_routable_i[p][v] && vc_req_i[p][v] &&
            port < cld_port_t'(NumPorts) && vc < cld_vc_t'(NumVcs) && out_ready_i[port][vc] &&
            !vc_gnt_i[p][v];
      end
    end
  end

  // Count the refused cycles of each head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!head_routable_i[p][v] || vc_gnt_i[p][v]) begin
            wait_q[p][v] <= '0;
          end else if (denied[p][v] && wait_q[p][v] != '1) begin
            wait_q[p][v] <= wait_q[p][v] + 1'b1;
          end
        end
      end
    end
  end

  // Flag a head refused once more at the bound
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic express;
        express = (v == int'(VcReqExpress) || v == int'(VcRspExpress));
        slow_grant_o[p][v] = denied[p][v] &&
            wait_q[p][v] >= WaitWidth'((express ? ExpressBound : EscapeBound) - 1);
      end
    end
  end

endmodule
