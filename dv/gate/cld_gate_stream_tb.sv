// Gate-level stream build testbench

`timescale 1ps / 1ps

module cld_gate_stream_tb;

  localparam int NocHalf = 1042;
  localparam int TileHalf = 834;
  localparam int CycleLimit = 20000;
  localparam int WaitLimit = 2000;
  localparam logic [23:0] RegCtrl = 24'h00_0008;
  localparam logic [23:0] RegStatus = 24'h00_000c;
  localparam logic [23:0] RegPatience = 24'h00_0010;
  localparam logic [23:0] RegTable0 = 24'h10_0000;
  localparam logic [31:0] TableLocal = 32'h0000_0099;

  // Endpoints of node 0: the tile on the local port, the access point toward the east region
  localparam logic [8:0] TileEndpoint = 9'h100;
  localparam logic [8:0] ApEndpoint = 9'h040;
  localparam logic [23:0] TileBlock = 24'h10_0c00;
  localparam logic [23:0] ApBlock = 24'h10_0900;
  localparam logic [11:0] OffsetTxFlow = 12'h040;
  localparam logic [11:0] OffsetRxFlow = 12'h080;
  localparam logic [11:0] OffsetRxWindow = 12'h084;
  localparam logic [31:0] Window = 32'd16;

  localparam logic [127:0] TileBeat0 = 128'h0011_2233_4455_6677_8899_aabb_ccdd_eeff;
  localparam logic [127:0] TileBeat1 = 128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210;
  localparam logic [255:0] ApBeat = {
    128'hcafe_f00d_0bad_beef_1357_9bdf_2468_ace0, 128'h5a5a_a5a5_3c3c_c3c3_0f0f_f0f0_6969_9696
  };

  logic clk_noc;
  logic clk_tile;
  logic rst_noc_n;
  logic rst_tile_n;

  logic tile_tx_tvalid;
  logic [127:0] tile_tx_tdata;
  logic [15:0] tile_tx_tkeep;
  logic tile_tx_tlast;
  logic [8:0] tile_tx_tdest;
  logic tile_tx_tready;
  logic tile_rx_tvalid;
  logic [127:0] tile_rx_tdata;
  logic [15:0] tile_rx_tkeep;
  logic tile_rx_tlast;
  logic [8:0] tile_rx_tdest;
  logic [8:0] tile_rx_tid;
  logic tile_rx_tuser;
  logic tile_rx_tready;

  logic ap_tx_tvalid;
  logic [255:0] ap_tx_tdata;
  logic [31:0] ap_tx_tkeep;
  logic ap_tx_tlast;
  logic [8:0] ap_tx_tdest;
  logic ap_tx_tready;
  logic ap_rx_tvalid;
  logic [255:0] ap_rx_tdata;
  logic [31:0] ap_rx_tkeep;
  logic ap_rx_tlast;
  logic [8:0] ap_rx_tdest;
  logic [8:0] ap_rx_tid;
  logic ap_rx_tuser;
  logic ap_rx_tready;

  logic [23:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  integer errors;
  integer noc_cycle;
  logic control_check;

  cld_gate_stream dut (.*);

  // Clocks at 480 MHz and 600 MHz
  initial begin
    clk_noc = 1'b0;
    forever #NocHalf clk_noc = ~clk_noc;
  end

  initial begin
    clk_tile = 1'b0;
    #377;
    forever #TileHalf clk_tile = ~clk_tile;
  end

  // Stop a stalled run
  always @(posedge clk_noc) begin
    noc_cycle <= noc_cycle + 1;
    if (noc_cycle > CycleLimit) begin
      $display("FAIL watchdog: cycle limit %0d reached", CycleLimit);
      $finish;
    end
  end

  // Check the control outputs in every network cycle once reset has ended
  localparam int NumControls = 7;
  integer unknown_cycles[NumControls];
  string control_names[NumControls] = '{
      "tile_tx_tready",
      "tile_rx_tvalid",
      "ap_tx_tready",
      "ap_rx_tvalid",
      "apb_pready",
      "apb_pslverr",
      "irq"
  };
  logic [NumControls-1:0] controls;

  assign controls = {
    irq, apb_pslverr, apb_pready, ap_rx_tvalid, ap_tx_tready, tile_rx_tvalid, tile_tx_tready
  };

  always @(negedge clk_noc) begin
    if (control_check) begin
      for (int index = 0; index < NumControls; index++) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
          if (unknown_cycles[index] == 0) begin
            $display("[%0t] ERROR %s is unknown after reset", $time, control_names[index]);
          end
          unknown_cycles[index] = unknown_cycles[index] + 1;
        end
      end
    end
  end

  // APB transfers
  task automatic apb_access(input logic write, input logic [23:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic slverr);
    integer waited;
    @(posedge clk_noc);
    apb_paddr <= addr;
    apb_pwrite <= write;
    apb_pwdata <= data;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    @(posedge clk_noc);
    apb_penable <= 1'b1;
    waited = 0;
    @(posedge clk_noc);
    while (apb_pready !== 1'b1 && waited < 100) begin
      waited = waited + 1;
      @(posedge clk_noc);
    end
    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    if (waited >= 100) begin
      $display("[%0t] ERROR APB access to %06h never completed", $time, addr);
      errors = errors + 1;
    end
  endtask

  task automatic reg_write(input logic [23:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    apb_access(1'b1, addr, data, rdata, slverr);
    if (slverr !== 1'b0) begin
      $display("[%0t] ERROR APB write %06h = %08h: PSLVERR %b", $time, addr, data, slverr);
      errors = errors + 1;
    end
  endtask

  task automatic reg_read(input logic [23:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, 32'h0, data, slverr);
    if (slverr !== 1'b0) begin
      $display("[%0t] ERROR APB read %06h: PSLVERR %b", $time, addr, slverr);
      errors = errors + 1;
    end
  endtask

  // Program one flow: transmit context 0 at the source, receive context 0 at the destination
  task automatic connect(input logic [23:0] source_block, input logic [8:0] destination,
                         input logic [23:0] destination_block, input logic [8:0] source);
    reg_write(source_block + OffsetTxFlow, {16'(Window), 7'd0, destination});
    reg_write(destination_block + OffsetRxWindow, Window << 16);
    reg_write(destination_block + OffsetRxFlow, {16'd0, 1'b1, 6'd0, source});
  endtask

  // Send a two-beat frame from the tile and take it at the access point
  task automatic tile_to_ap();
    integer waited;
    @(posedge clk_tile);
    tile_tx_tvalid <= 1'b1;
    tile_tx_tdata <= TileBeat0;
    tile_tx_tkeep <= '1;
    tile_tx_tlast <= 1'b0;
    tile_tx_tdest <= ApEndpoint;
    waited = 0;
    @(posedge clk_tile);
    while (tile_tx_tready !== 1'b1 && waited < WaitLimit) begin
      waited = waited + 1;
      @(posedge clk_tile);
    end
    tile_tx_tdata <= TileBeat1;
    tile_tx_tlast <= 1'b1;
    @(posedge clk_tile);
    while (tile_tx_tready !== 1'b1 && waited < WaitLimit) begin
      waited = waited + 1;
      @(posedge clk_tile);
    end
    tile_tx_tvalid <= 1'b0;
    tile_tx_tlast <= 1'b0;
    if (waited >= WaitLimit) begin
      $display("[%0t] ERROR tile transmit port never took the frame", $time);
      errors = errors + 1;
      return;
    end

    // Take the single 256-bit beat
    waited = 0;
    @(posedge clk_noc);
    ap_rx_tready <= 1'b1;
    @(posedge clk_noc);
    while (ap_rx_tvalid !== 1'b1 && waited < WaitLimit) begin
      waited = waited + 1;
      @(posedge clk_noc);
    end
    ap_rx_tready <= 1'b0;
    if (waited >= WaitLimit) begin
      $display("[%0t] ERROR no frame at the access point", $time);
      errors = errors + 1;
    end else if (ap_rx_tdata !== {TileBeat1, TileBeat0} || ap_rx_tkeep !== '1 ||
                 ap_rx_tlast !== 1'b1 || ap_rx_tid !== TileEndpoint ||
                 ap_rx_tdest !== ApEndpoint || ap_rx_tuser !== 1'b0) begin
      $display("[%0t] ERROR access point received data %h keep %h last %b tid %h tdest %h user %b",
               $time, ap_rx_tdata, ap_rx_tkeep, ap_rx_tlast, ap_rx_tid, ap_rx_tdest, ap_rx_tuser);
      errors = errors + 1;
    end
  endtask

  // Send a one-beat frame from the access point and take it at the tile as two beats
  task automatic ap_to_tile();
    integer waited;
    logic [127:0] expected;
    @(posedge clk_noc);
    ap_tx_tvalid <= 1'b1;
    ap_tx_tdata <= ApBeat;
    ap_tx_tkeep <= '1;
    ap_tx_tlast <= 1'b1;
    ap_tx_tdest <= TileEndpoint;
    waited = 0;
    @(posedge clk_noc);
    while (ap_tx_tready !== 1'b1 && waited < WaitLimit) begin
      waited = waited + 1;
      @(posedge clk_noc);
    end
    ap_tx_tvalid <= 1'b0;
    ap_tx_tlast <= 1'b0;
    if (waited >= WaitLimit) begin
      $display("[%0t] ERROR access-point transmit port never took the frame", $time);
      errors = errors + 1;
      return;
    end

    // Take the two 128-bit beats, low half first
    @(posedge clk_tile);
    tile_rx_tready <= 1'b1;
    for (int beat = 0; beat < 2; beat++) begin
      expected = ApBeat[beat*128+:128];
      waited = 0;
      @(posedge clk_tile);
      while (tile_rx_tvalid !== 1'b1 && waited < WaitLimit) begin
        waited = waited + 1;
        @(posedge clk_tile);
      end
      if (waited >= WaitLimit) begin
        $display("[%0t] ERROR no beat %0d at the tile", $time, beat);
        errors = errors + 1;
        break;
      end else if (tile_rx_tdata !== expected || tile_rx_tkeep !== '1 ||
                   tile_rx_tlast !== (beat == 1) || tile_rx_tid !== ApEndpoint ||
                   tile_rx_tdest !== TileEndpoint || tile_rx_tuser !== 1'b0) begin
        $display("[%0t] ERROR tile beat %0d: data %h keep %h last %b tid %h tdest %h user %b",
                 $time, beat, tile_rx_tdata, tile_rx_tkeep, tile_rx_tlast, tile_rx_tid,
                 tile_rx_tdest, tile_rx_tuser);
        errors = errors + 1;
      end
    end
    tile_rx_tready <= 1'b0;
  endtask

  logic [31:0] value;
  integer polls;

  initial begin
    errors = 0;
    noc_cycle = 0;
    for (int index = 0; index < NumControls; index++) unknown_cycles[index] = 0;
    control_check = 1'b0;
    rst_noc_n = 1'b1;
    rst_tile_n = 1'b1;
    #1;
    rst_noc_n = 1'b0;
    rst_tile_n = 1'b0;
    {tile_tx_tvalid, tile_tx_tdata, tile_tx_tkeep, tile_tx_tlast, tile_tx_tdest} = '0;
    {ap_tx_tvalid, ap_tx_tdata, ap_tx_tkeep, ap_tx_tlast, ap_tx_tdest} = '0;
    tile_rx_tready = 1'b0;
    ap_rx_tready = 1'b0;
    {apb_paddr, apb_psel, apb_penable, apb_pwrite, apb_pwdata} = '0;
    apb_pstrb = 4'hf;

    // Leave reset from unknown state
    $display("[%0t] reset from unknown state", $time);
    repeat (10) @(posedge clk_noc);
    rst_noc_n <= 1'b1;
    rst_tile_n <= 1'b1;
    repeat (2) @(posedge clk_noc);
    control_check = 1'b1;
    repeat (20) @(posedge clk_noc);
    $display("[%0t] control outputs checked for 20 cycles after reset", $time);

    // Write and read back a register
    $display("[%0t] APB write and read-back of PATIENCE", $time);
    reg_write(RegPatience, 32'h0000_0009);
    reg_read(RegPatience, value);
    if (value !== 32'h0000_0009) begin
      $display("[%0t] ERROR PATIENCE reads %08h, expected 00000009", $time, value);
      errors = errors + 1;
    end

    // Load the route and both flows while drained, then clear DRAIN
    $display("[%0t] loading the routing table and the two flows", $time);
    value = 32'h0;
    polls = 0;
    while (value[0] !== 1'b1 && polls < 50) begin
      reg_read(RegStatus, value);
      polls = polls + 1;
    end
    if (value[0] !== 1'b1) begin
      $display("[%0t] ERROR STATUS.DRAINED never read 1", $time);
      errors = errors + 1;
    end
    reg_write(RegTable0, TableLocal);
    connect(TileBlock, ApEndpoint, ApBlock, TileEndpoint);
    connect(ApBlock, TileEndpoint, TileBlock, ApEndpoint);
    reg_write(RegCtrl, 32'h0);

    // Send one frame each way
    $display("[%0t] frame from the tile to the access point", $time);
    tile_to_ap();
    $display("[%0t] frame from the access point to the tile", $time);
    ap_to_tile();

    // Report the unknown control outputs of the whole run
    for (int index = 0; index < NumControls; index++) begin
      if (unknown_cycles[index] != 0) begin
        $display("ERROR %s was unknown in %0d of %0d network cycles after reset",
                 control_names[index], unknown_cycles[index], noc_cycle - 12);
        errors = errors + 1;
      end
    end

    if (errors == 0) begin
      $display("PASS gate stream (%0d network cycles)", noc_cycle);
    end else begin
      $display("FAIL gate stream: %0d errors", errors);
    end
    $finish;
  end

endmodule
