// Top-level smoke test
module tb_ak_pdc_smoke;

  // Figures of the interface reference
  localparam logic [31:0] ID_VALUE = 32'h414B_5044;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_WINDOW = 16'h001C;
  localparam int STATUS_READY = 0;
  localparam int STATUS_BUSY = 3;
  localparam int ZONES = 8;
  localparam int LINKS = 16;
  localparam int SWEEP_CYCLES = 4096;
  localparam int FLAG_INCOMPLETE = 5;
  localparam int PERIOD = 12;
  localparam int WINDOW = 8;
  localparam int LATENCY_BOUND = (WINDOW + 1) * PERIOD + 64;
  localparam int CROSSINGS_AFTER_READY = 400;
  localparam int MAX_CROSSINGS = 4096;
  localparam longint WATCHDOG = 200_000;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b1;
  always #5 ak_clk = ~ak_clk;

  // Block inputs
  logic [LINKS*32-1:0] link_data = '0;
  logic [LINKS-1:0] link_valid = '0;
  logic bx_strobe = 1'b0;
  logic bx_mark = 1'b0;
  logic l1a_valid = 1'b0;
  logic [9:0] l1a_crossing = '0;
  logic [ZONES-1:0] zone_tready = '1;
  logic ro_tready = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;

  // Block outputs
  wire busy;
  wire [ZONES-1:0] zone_tvalid;
  wire [ZONES*64-1:0] zone_tdata;
  wire [ZONES-1:0] zone_tlast;
  wire ro_tvalid;
  wire [63:0] ro_tdata;
  wire ro_tlast;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  ak_pdc dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_link_data_i(link_data),
      .ak_link_valid_i(link_valid),
      .ak_bx_strobe_i(bx_strobe),
      .ak_bx_mark_i(bx_mark),
      .ak_l1a_valid_i(l1a_valid),
      .ak_l1a_crossing_i(l1a_crossing),
      .ak_busy_o(busy),
      .ak_zone_tvalid_o(zone_tvalid),
      .ak_zone_tready_i(zone_tready),
      .ak_zone_tdata_o(zone_tdata),
      .ak_zone_tlast_o(zone_tlast),
      .ak_ro_tvalid_o(ro_tvalid),
      .ak_ro_tready_i(ro_tready),
      .ak_ro_tdata_o(ro_tdata),
      .ak_ro_tlast_o(ro_tlast),
      .ak_psel_i(psel),
      .ak_penable_i(penable),
      .ak_pwrite_i(pwrite),
      .ak_paddr_i(paddr),
      .ak_pwdata_i(pwdata),
      .ak_pstrb_i(pstrb),
      .ak_pprot_i(pprot),
      .ak_prdata_o(prdata),
      .ak_pready_o(pready),
      .ak_pslverr_o(pslverr),
      .ak_irq_o(irq)
  );

  longint cycle = 0;
  always @(posedge ak_clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  // Stop a hung run
  always @(posedge ak_clk) begin
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Reset data values are checked to the end so the rest of the run still reports
  string data_error = "";

  task automatic defer(string reason);
    if (data_error == "") begin
      $display("[smoke] %s (cycle %0d), checked at the end", reason, cycle);
      data_error = reason;
    end
  endtask

  // Outputs that must hold their reset values
  task automatic check_reset_outputs(string phase);
    if (pready !== 1'b0) fail({"ak_pready_o not low ", phase});
    if (pslverr !== 1'b0) fail({"ak_pslverr_o not low ", phase});
    if (zone_tvalid !== '0) fail({"a zone tvalid not low ", phase});
    if (ro_tvalid !== 1'b0) fail({"ak_ro_tvalid_o not low ", phase});
    if (busy !== 1'b1) fail({"ak_busy_o not high ", phase});
    if (irq !== 1'b0) fail({"ak_irq_o not low ", phase});
    if (zone_tdata !== '0 || zone_tlast !== '0) defer({"zone data not zero ", phase});
    if (ro_tdata !== '0 || ro_tlast !== 1'b0) defer({"readout data not zero ", phase});
    if (prdata !== '0) defer({"ak_prdata_o not zero ", phase});
  endtask

  // One APB transfer, driven at falling edges
  task automatic apb_transfer(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit error, output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = wdata;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge ak_clk);
    penable = 1'b1;
    waits = 0;
    while (pready !== 1'b1) begin
      @(negedge ak_clk);
      waits++;
      if (waits > 10000) fail($sformatf("APB access to 0x%03x never completed", address));
    end
    rdata = prdata;
    error = pslverr;
    @(negedge ak_clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'h0;
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    bit error;
    int waits;
    apb_transfer(1'b0, address, 32'h0, data, error, waits);
    if (error) fail($sformatf("read of 0x%03x raised PSLVERR", address));
  endtask

  // Strobe times, the release edge standing for strobe 0
  longint strobe_cycle[MAX_CROSSINGS];
  int strobes = 0;
  bit ticking = 1'b0;
  bit strobe_in_reset = 1'b0;
  longint ready_cycle = -1;

  always @(negedge ak_clk) begin
    bx_strobe = strobe_in_reset;
    if (ticking && (cycle - strobe_cycle[strobes] >= PERIOD) && strobes + 1 < MAX_CROSSINGS) begin
      bx_strobe = 1'b1;
      strobes++;
      // The strobe is sampled at the next rising edge
      strobe_cycle[strobes] = cycle + 1;
    end
  end

  // Zone end markers, one per crossing and zone, in crossing order
  int next_cn[ZONES];
  int markers = 0;
  longint worst_latency = 0;
  bit monitor_on = 1'b0;

  // Crossings ticked during the sweep are timed from its end
  function automatic longint deadline(int cn);
    longint start = strobe_cycle[cn];
    if (ready_cycle < 0) return 64'h7FFF_FFFF_FFFF_FFFF;
    if (ready_cycle > start) start = ready_cycle;
    return start + LATENCY_BOUND;
  endfunction

  always @(posedge ak_clk) begin
    if (monitor_on) begin
      if (ro_tvalid !== 1'b0) fail("readout stream valid without an accept");
      for (int z = 0; z < ZONES; z++) begin
        if (zone_tvalid[z] === 1'b1) begin
          logic [63:0] beat;
          beat = zone_tdata[z*64+:64];
          if (zone_tlast[z] !== 1'b1 || beat[63:62] !== 2'b10)
            fail($sformatf("zone %0d sent a record beat %016x with no traffic", z, beat));
          if (beat[61:52] !== next_cn[z][9:0])
            fail($sformatf("zone %0d marker for crossing %0d, expected %0d", z, beat[61:52], next_cn[z]));
          if (beat[51:38] !== 14'd0)
            fail($sformatf("zone %0d crossing %0d count %0d, expected 0", z, next_cn[z], beat[51:38]));
          if (beat[37:22] !== 16'(1 << FLAG_INCOMPLETE))
            fail($sformatf("zone %0d crossing %0d flags %04x, expected only incomplete", z, next_cn[z],
                           beat[37:22]));
          if (beat[21:0] !== '0) fail($sformatf("zone %0d marker low bits not zero", z));
          if (next_cn[z] > strobes) fail($sformatf("zone %0d marker before strobe %0d", z, next_cn[z]));
          if (cycle > deadline(next_cn[z]))
            fail($sformatf("zone %0d crossing %0d marker %0d cycles after its strobe", z, next_cn[z],
                           cycle - strobe_cycle[next_cn[z]]));
          if (cycle - strobe_cycle[next_cn[z]] > worst_latency && strobe_cycle[next_cn[z]] > ready_cycle
              && ready_cycle >= 0)
            worst_latency = cycle - strobe_cycle[next_cn[z]];
          next_cn[z]++;
          markers++;
        end
        if (next_cn[z] + WINDOW + 1 <= strobes && cycle > deadline(next_cn[z]))
          fail($sformatf("zone %0d crossing %0d has no marker %0d cycles after its strobe", z,
                         next_cn[z], LATENCY_BOUND));
      end
    end
  end

  initial begin
    logic [31:0] data;
    bit error;
    int waits;

    // Assert reset asynchronously, then drive traffic that must be ignored
    $display("[smoke] reset");
    #1 ak_rst_n = 1'b0;
    repeat (3) @(negedge ak_clk);
    psel = 1'b1;
    paddr = REG_ID;
    strobe_in_reset = 1'b1;
    l1a_valid = 1'b1;
    link_valid = '1;
    link_data = {LINKS{32'h5A3C_96E1}};
    for (int i = 0; i < 8; i++) begin
      @(negedge ak_clk);
      penable = (i % 2 == 1);
      check_reset_outputs("in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    strobe_in_reset = 1'b0;
    l1a_valid = 1'b0;
    link_valid = '0;
    link_data = '0;

    // Release and check the two edges of the synchronizer
    ak_rst_n = 1'b1;
    @(negedge ak_clk);
    check_reset_outputs("one edge after release");
    @(negedge ak_clk);
    strobe_cycle[0] = cycle;
    ticking = 1'b1;

    // Read ID in the first cycle after the release edge, with no wait state
    apb_transfer(1'b0, REG_ID, 32'h0, data, error, waits);
    if (error) fail("first ID read raised PSLVERR");
    if (waits != 0) fail($sformatf("first ID read took %0d wait states", waits));
    if (data !== ID_VALUE) fail($sformatf("first ID read 0x%08x", data));
    $display("[smoke] ID read right after the release edge: 0x%08x", data);

    // Wait for the initialization sweep
    for (int z = 0; z < ZONES; z++) next_cn[z] = 0;
    monitor_on = 1'b1;
    do begin
      apb_read(REG_STATUS, data);
      if (!data[STATUS_READY] && !data[STATUS_BUSY]) fail("STATUS.BUSY clear before STATUS.READY");
      if (busy !== 1'b1 && cycle - strobe_cycle[0] < SWEEP_CYCLES) fail("ak_busy_o low during the sweep");
      if (cycle > 3 * SWEEP_CYCLES) fail("STATUS.READY not set");
    end while (!data[STATUS_READY]);
    ready_cycle = cycle;
    $display("[smoke] STATUS.READY after %0d cycles", cycle - strobe_cycle[0]);

    // Identify the block
    apb_read(REG_ID, data);
    if (data !== ID_VALUE) fail($sformatf("ID 0x%08x", data));
    apb_read(REG_VERSION, data);
    if (data !== VERSION_VALUE) fail($sformatf("VERSION 0x%08x", data));
    apb_read(REG_WINDOW, data);
    if (data !== WINDOW) fail($sformatf("WINDOW 0x%08x", data));
    $display("[smoke] ID and VERSION read");

    // Tick crossings with no traffic and let the monitor check the markers
    begin
      int target;
      target = strobes + CROSSINGS_AFTER_READY;
      while (strobes < target) begin
        @(negedge ak_clk);
        if (strobes % 100 == 0 && bx_strobe) $display("[smoke] strobe %0d, %0d markers", strobes, markers);
      end
    end
    ticking = 1'b0;
    repeat (LATENCY_BOUND + 2) @(negedge ak_clk);

    // Every crossing up to the one the last tick closed must have arrived
    for (int z = 0; z < ZONES; z++) begin
      if (next_cn[z] < strobes - WINDOW)
        fail($sformatf("zone %0d stopped at crossing %0d of %0d", z, next_cn[z], strobes));
    end
    $display("[smoke] %0d strobes, %0d end markers, worst latency %0d of %0d cycles", strobes, markers,
             worst_latency, LATENCY_BOUND);
    if (data_error != "") fail(data_error);
    $display("TEST PASSED");
    $finish;
  end

endmodule
