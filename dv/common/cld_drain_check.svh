// Drain check of the configuration tests

  // Set DRAIN with flits in the mesh, then check DRAINED against the mesh edge counts
  task automatic drain_in_flight(int round);
    logic [RegWidth-1:0] data;
    int polls_busy;
    bit drained;
    longint entered;

    // Set DRAIN at a different point of the traffic in each round
    repeat (10 + 23 * round) @(posedge clk_noc);
    @(negedge clk_noc);
    step($sformatf("round %0d: DRAIN with %0d flits in the mesh", round,
                   mesh_flits_in - mesh_flits_out));
    reg_write(RegCtrl, 32'h1);
    drained = 1'b0;
    polls_busy = 0;
    for (int i = 0; i < 2000 && !drained; i++) begin
      mesh_busy = 1'b0;
      reg_read(RegStatus, data);
      if (data[0]) begin
        drained = 1'b1;
        if (mesh_busy)
          report_error("test", "STATUS.DRAINED read 1 while a flit was in the mesh");
      end else if (mesh_busy) begin
        polls_busy++;
      end
    end
    if (!drained) report_error("test", "STATUS.DRAINED never read 1");
    step($sformatf("DRAINED after %0d reads that saw flits in the mesh", polls_busy));

    // Nothing may move while the network stays drained
    entered = mesh_flits_in;
    repeat (100) @(posedge clk_noc);
    if (mesh_flits_in != entered || mesh_flits_in != mesh_flits_out)
      report_error("test", "a flit entered the mesh while it was drained");
  endtask
