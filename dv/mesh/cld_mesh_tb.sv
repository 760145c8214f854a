// Mesh testbench

module cld_mesh_tb;

  // The +cfg plusarg selects the harness that runs. A build that defines
  // CLD_MESH_SMALL or CLD_MESH_DEFAULT contains only that harness, because
  // the 8x8 mesh alone needs about 10 GB in Verilator.
`ifndef CLD_MESH_SMALL
  cld_mesh_harness #(
      .CFG (cld_pkg::CldDefaultCfg),
      .NAME("default")
  ) u_default ();
`endif

`ifndef CLD_MESH_DEFAULT
  cld_mesh_harness #(
      .CFG (cld_pkg::CldSmallCfg),
      .NAME("small")
  ) u_small ();
`endif

`ifdef CLD_MESH_SMALL
  // Probe the reset of every router
  bind cld_router cld_router_reset_probe u_reset_probe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(node_id_i)
  );
`endif

  // Refuse a configuration this build does not contain
  initial begin
    string selected;
    bit present;
    if (!$value$plusargs("cfg=%s", selected)) selected = "default";
    present = 1'b0;
`ifndef CLD_MESH_SMALL
    if (selected == "default") present = 1'b1;
`endif
`ifndef CLD_MESH_DEFAULT
    if (selected == "small") present = 1'b1;
`endif
    if (!present) begin
      $display("FAIL configuration %s is not in this build", selected);
      $fatal(1, "configuration missing");
    end
  end

endmodule
