// Gate-level memory build testbench

`timescale 1ps / 1ps

module cld_gate_tb;

  localparam int NocHalf = 1042;
  localparam int TileHalf = 834;
  localparam int CycleLimit = 20000;
  localparam logic [23:0] RegCtrl = 24'h00_0008;
  localparam logic [23:0] RegStatus = 24'h00_000c;
  localparam logic [23:0] RegPatience = 24'h00_0010;
  localparam logic [23:0] RegTable0 = 24'h10_0000;
  localparam logic [31:0] TableLocal = 32'h0000_0099;
  localparam logic [31:0] RegionAddress = 32'h8000_0040;

  logic clk_noc;
  logic clk_tile;
  logic rst_noc_n;
  logic rst_tile_n;

  logic [3:0] tile_aw_id;
  logic [31:0] tile_aw_addr;
  logic [7:0] tile_aw_len;
  logic [2:0] tile_aw_size;
  logic [1:0] tile_aw_burst;
  logic [3:0] tile_aw_qos;
  logic tile_aw_valid;
  logic tile_aw_ready;
  logic [127:0] tile_w_data;
  logic [15:0] tile_w_strb;
  logic tile_w_last;
  logic tile_w_valid;
  logic tile_w_ready;
  logic [3:0] tile_b_id;
  logic [1:0] tile_b_resp;
  logic tile_b_valid;
  logic tile_b_ready;
  logic [3:0] tile_ar_id;
  logic [31:0] tile_ar_addr;
  logic [7:0] tile_ar_len;
  logic [2:0] tile_ar_size;
  logic [1:0] tile_ar_burst;
  logic [3:0] tile_ar_qos;
  logic tile_ar_valid;
  logic tile_ar_ready;
  logic [3:0] tile_r_id;
  logic [127:0] tile_r_data;
  logic [1:0] tile_r_resp;
  logic tile_r_last;
  logic tile_r_valid;
  logic tile_r_ready;

  logic [7:0] region_aw_id;
  logic [31:0] region_aw_addr;
  logic [7:0] region_aw_len;
  logic [2:0] region_aw_size;
  logic [1:0] region_aw_burst;
  logic region_aw_valid;
  logic region_aw_ready;
  logic [255:0] region_w_data;
  logic [31:0] region_w_strb;
  logic region_w_last;
  logic region_w_valid;
  logic region_w_ready;
  logic [7:0] region_b_id;
  logic [1:0] region_b_resp;
  logic region_b_valid;
  logic region_b_ready;
  logic [7:0] region_ar_id;
  logic [31:0] region_ar_addr;
  logic [7:0] region_ar_len;
  logic [2:0] region_ar_size;
  logic [1:0] region_ar_burst;
  logic region_ar_valid;
  logic region_ar_ready;
  logic [7:0] region_r_id;
  logic [255:0] region_r_data;
  logic [1:0] region_r_resp;
  logic region_r_last;
  logic region_r_valid;
  logic region_r_ready;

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

  cld_gate_mem dut (.*);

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
  // The region IDs stay unknown while their valid bits are low, so RREADY and BREADY must
  // not depend on them.
  localparam int NumControls = 13;
  integer unknown_cycles[NumControls];
  string control_names[NumControls] = '{
      "tile_aw_ready",
      "tile_w_ready",
      "tile_b_valid",
      "tile_ar_ready",
      "tile_r_valid",
      "region_aw_valid",
      "region_w_valid",
      "region_b_ready",
      "region_ar_valid",
      "region_r_ready",
      "apb_pready",
      "apb_pslverr",
      "irq"
  };
  logic [NumControls-1:0] controls;

  assign controls = {
    irq,
    apb_pslverr,
    apb_pready,
    region_r_ready,
    region_ar_valid,
    region_b_ready,
    region_w_valid,
    region_aw_valid,
    tile_r_valid,
    tile_ar_ready,
    tile_b_valid,
    tile_w_ready,
    tile_aw_ready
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

  // Region memory of 32-byte words
  logic [255:0] region_memory[0:255];
  logic [7:0] write_id;
  logic [31:0] write_addr;
  logic write_addressed;
  logic [7:0] read_id;
  logic [31:0] read_addr;
  logic [7:0] read_left;
  integer word;
  integer lane;

  // Answer the region port
  // The slave takes one write and one read at a time, so every handshake is plain.
  always @(posedge clk_noc) begin
    if (!rst_noc_n) begin
      write_addressed <= 1'b0;
      read_left <= 8'd0;
      region_b_valid <= 1'b0;
      region_r_valid <= 1'b0;
      region_b_id <= 'x;
      region_r_id <= 'x;
      region_r_data <= 'x;
      region_r_last <= 1'b0;
    end else begin
      if (region_aw_valid && region_aw_ready) begin
        write_id <= region_aw_id;
        write_addr <= region_aw_addr;
        write_addressed <= 1'b1;
      end
      if (region_w_valid && region_w_ready) begin
        word = write_addr[12:5];
        for (lane = 0; lane < 32; lane = lane + 1) begin
          if (region_w_strb[lane]) region_memory[word][lane*8+:8] = region_w_data[lane*8+:8];
        end
        write_addr <= write_addr + 32'd32;
        if (region_w_last) begin
          write_addressed <= 1'b0;
          region_b_valid <= 1'b1;
          region_b_id <= write_id;
          region_b_resp <= 2'b00;
        end
      end
      if (region_b_valid && region_b_ready) begin
        region_b_valid <= 1'b0;
        region_b_id <= 'x;
      end
      if (region_ar_valid && region_ar_ready) begin
        read_id <= region_ar_id;
        read_addr <= region_ar_addr;
        read_left <= region_ar_len + 8'd1;
      end
      if (read_left != 0 && (!region_r_valid || region_r_ready)) begin
        region_r_valid <= 1'b1;
        region_r_id <= read_id;
        region_r_data <= region_memory[read_addr[12:5]];
        region_r_resp <= 2'b00;
        region_r_last <= (read_left == 8'd1);
        read_addr <= read_addr + 32'd32;
        read_left <= read_left - 8'd1;
      end else if (region_r_valid && region_r_ready) begin
        region_r_valid <= 1'b0;
        region_r_id <= 'x;
        region_r_data <= 'x;
      end
    end
  end

  assign region_aw_ready = rst_noc_n && !write_addressed;
  assign region_w_ready = rst_noc_n && write_addressed && !region_b_valid;
  assign region_ar_ready = rst_noc_n && read_left == 0 && !region_r_valid;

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

  // Tile transfers of one 16-byte beat
  task automatic tile_write(input logic [31:0] addr, input logic [127:0] data);
    integer waited;
    @(posedge clk_tile);
    tile_aw_id <= 4'd1;
    tile_aw_addr <= addr;
    tile_aw_len <= 8'd0;
    tile_aw_size <= 3'd4;
    tile_aw_burst <= 2'b01;
    tile_aw_valid <= 1'b1;
    tile_w_data <= data;
    tile_w_strb <= '1;
    tile_w_last <= 1'b1;
    tile_w_valid <= 1'b1;
    waited = 0;
    while ((tile_aw_valid || tile_w_valid) && waited < 2000) begin
      @(posedge clk_tile);
      if (tile_aw_ready) tile_aw_valid <= 1'b0;
      if (tile_w_ready) tile_w_valid <= 1'b0;
      waited = waited + 1;
    end
    tile_b_ready <= 1'b1;
    while (tile_b_valid !== 1'b1 && waited < 2000) begin
      @(posedge clk_tile);
      waited = waited + 1;
    end
    if (waited >= 2000) begin
      $display("[%0t] ERROR tile write to %08h got no response", $time, addr);
      errors = errors + 1;
    end else if (tile_b_id !== 4'd1 || tile_b_resp !== 2'b00) begin
      $display("[%0t] ERROR tile write response id %h resp %b", $time, tile_b_id, tile_b_resp);
      errors = errors + 1;
    end
    @(posedge clk_tile);
    tile_b_ready <= 1'b0;
  endtask

  task automatic tile_read(input logic [31:0] addr, input logic [127:0] expected);
    integer waited;
    @(posedge clk_tile);
    tile_ar_id <= 4'd2;
    tile_ar_addr <= addr;
    tile_ar_len <= 8'd0;
    tile_ar_size <= 3'd4;
    tile_ar_burst <= 2'b01;
    tile_ar_valid <= 1'b1;
    tile_r_ready <= 1'b1;
    waited = 0;
    while (tile_ar_valid && waited < 2000) begin
      @(posedge clk_tile);
      if (tile_ar_ready) tile_ar_valid <= 1'b0;
      waited = waited + 1;
    end
    while (tile_r_valid !== 1'b1 && waited < 2000) begin
      @(posedge clk_tile);
      waited = waited + 1;
    end
    if (waited >= 2000) begin
      $display("[%0t] ERROR tile read of %08h got no data", $time, addr);
      errors = errors + 1;
    end else if (tile_r_data !== expected || tile_r_id !== 4'd2 || tile_r_resp !== 2'b00 ||
                 tile_r_last !== 1'b1) begin
      $display("[%0t] ERROR tile read of %08h: data %h id %h resp %b last %b, expected %h", $time,
               addr, tile_r_data, tile_r_id, tile_r_resp, tile_r_last, expected);
      errors = errors + 1;
    end
    @(posedge clk_tile);
    tile_r_ready <= 1'b0;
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
    {tile_aw_valid, tile_w_valid, tile_b_ready, tile_ar_valid, tile_r_ready} = '0;
    {tile_aw_id, tile_aw_addr, tile_aw_len, tile_aw_size, tile_aw_burst, tile_aw_qos} = '0;
    {tile_w_data, tile_w_strb, tile_w_last} = '0;
    {tile_ar_id, tile_ar_addr, tile_ar_len, tile_ar_size, tile_ar_burst, tile_ar_qos} = '0;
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

    // Load the route to this node and clear DRAIN
    $display("[%0t] loading the routing table", $time);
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
    reg_write(RegCtrl, 32'h0);

    // Write and read back through the tile and region ports
    $display("[%0t] tile write to %08h", $time, RegionAddress);
    tile_write(RegionAddress, 128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210);
    $display("[%0t] tile read of %08h", $time, RegionAddress);
    tile_read(RegionAddress, 128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210);

    // Report the unknown control outputs of the whole run
    for (int index = 0; index < NumControls; index++) begin
      if (unknown_cycles[index] != 0) begin
        $display("ERROR %s was unknown in %0d of %0d network cycles after reset",
                 control_names[index], unknown_cycles[index], noc_cycle - 12);
        errors = errors + 1;
      end
    end

    if (errors == 0) begin
      $display("PASS gate (%0d network cycles)", noc_cycle);
    end else begin
      $display("FAIL gate: %0d errors", errors);
    end
    $finish;
  end

endmodule
