// Configuration block testbench

module cld_cfg_tb;

  // The +cfg plusarg selects which harness runs; the other keeps its clock stopped
  cld_cfg_harness #(
      .CFG (cld_pkg::CldSmallCfg),
      .NAME("small")
  ) u_small ();

  cld_cfg_harness #(
      .CFG (cld_pkg::CldDefaultCfg),
      .NAME("default")
  ) u_default ();

endmodule
