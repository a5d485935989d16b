// Ackee-PDC top-level testbench

`timescale 1ns / 1ps

module tb_ak_pdc;
  import ak_tb_pkg::*;

`include "ak_csr_regs.vh"

`ifdef AK_E2E_BACKDOOR
  import "DPI-C" function int ak_e2e_peek(input string path, input int index, output bit [95:0] data);
  import "DPI-C" function int ak_e2e_poke(input string path, input int index, input bit [95:0] data);
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Assert reset with an edge at time 0, so asynchronous resets act before the first clock
  initial rst_n = 1'b0;

  // Ports of the block
  logic [511:0] link_data;
  logic [15:0]  link_valid;
  logic         strobe, mark, l1a_valid;
  logic [9:0]   l1a_crossing;
  logic         busy, irq;
  logic [7:0]   zone_tvalid, zone_tready, zone_tlast;
  logic [511:0] zone_tdata;
  logic         ro_tvalid, ro_tready, ro_tlast;
  logic [63:0]  ro_tdata;
  logic         psel, penable, pwrite, pready, pslverr;
  logic [15:0]  paddr;
  logic [31:0]  pwdata, prdata;
  logic [3:0]   pstrb;
  logic [2:0]   pprot;

  ak_pdc dut (
    .ak_clk(clk), .ak_rst_n(rst_n),
    .ak_link_data_i(link_data), .ak_link_valid_i(link_valid),
    .ak_bx_strobe_i(strobe), .ak_bx_mark_i(mark),
    .ak_l1a_valid_i(l1a_valid), .ak_l1a_crossing_i(l1a_crossing),
    .ak_busy_o(busy),
    .ak_zone_tvalid_o(zone_tvalid), .ak_zone_tready_i(zone_tready), .ak_zone_tdata_o(zone_tdata),
    .ak_zone_tlast_o(zone_tlast),
    .ak_ro_tvalid_o(ro_tvalid), .ak_ro_tready_i(ro_tready), .ak_ro_tdata_o(ro_tdata), .ak_ro_tlast_o(ro_tlast),
    .ak_psel_i(psel), .ak_penable_i(penable), .ak_pwrite_i(pwrite), .ak_paddr_i(paddr), .ak_pwdata_i(pwdata),
    .ak_pstrb_i(pstrb), .ak_pprot_i(pprot), .ak_prdata_o(prdata), .ak_pready_o(pready), .ak_pslverr_o(pslverr),
    .ak_irq_o(irq)
  );

  // Settings of the run
  string test;
  string folder;
  int    seed = 1;
  int    crossings = 2000;
  int    period = 12;
  int    window = 8;
  int    latency = 1000;
  bit    translator = 1'b1;
  bit    quiet_tail = 1'b0;
  bit    latency_bound = 1'b0;
  bit    rst_checks = 1'b0;
  longint reset_cycles_checked = 0;
  int     reset_value_errors = 0;
  longint limit = 100000;
  longint release_cycle = 0;
  string check_args = "";
  bit    model_done = 1'b0;

  // Random sources of the test sequence, the APB data, and the memory upsets, and one for the upsets placed
  // from the falling-edge process
  ak_tb_random test_random;
  ak_tb_random apb_random;
  ak_tb_random upset_random;
  ak_tb_random plant_random;

  // Timing system, APB and logger
  ak_tb_timing timing (.clk, .rst_n, .strobe, .mark, .l1a_valid, .l1a_crossing);

  ak_tb_apb apb (.clk, .rst_n, .psel, .penable, .pwrite, .paddr, .pwdata, .pstrb, .pprot, .prdata, .pready,
                 .pslverr);

  ak_tb_logger logger (.clk, .rst_n, .link_data, .link_valid, .strobe, .mark, .l1a_valid, .l1a_crossing);

  // Link settings applied to the models on configure_links
  event configure_links;
  event collect_links;
  bit   link_drive[16];
  bit   link_context[16];
  bit   link_group[16];
  int   link_offset[16];
  real  link_mean[16];
  int   link_corrupt[16];
  int   link_delay[16];
  int   link_slip[16];
  int   link_words_corrupted[16];
  int   link_slips[16];
  int   link_frames[16];
  int   intent_fd = 0;
  bit   first_configure = 1'b1;

  for (genvar link = 0; link < 16; link++) begin : g_link
    logic [31:0] model_data;
    logic        model_valid;
    logic [32:0] line[1024];
    int          position = 0;

    ak_tb_link #(.LINK(link)) model (.clk, .rst_n, .strobe, .mark, .data(model_data), .valid(model_valid));

    // Delay line for a lagging link
    always @(posedge clk) begin
      line[position] <= {model_valid, model_data};
      position <= (position + 1) % 1024;
    end

    always_comb begin
      logic [32:0] word;
      word = link_delay[link] == 0 ? {model_valid, model_data} : line[(position - link_delay[link] + 1024) % 1024];
      link_valid[link] = link_drive[link] && word[32];
      link_data[32*link +: 32] = link_drive[link] ? word[31:0] : 32'h0;
    end

    initial forever begin
      @(configure_links);
      model.enable = link_drive[link];
      model.context_format = link_context[link];
      model.group_mode = link_group[link];
      if (first_configure) model.nbits = link_offset[link];
      model.mean = link_mean[link];
      model.corrupt_per_million = link_corrupt[link];
      model.intent_fd = intent_fd;
    end

    // Directed slips, one request at a time
    always @(posedge clk) begin
      if (link_slip[link] != 0) begin
        model.slip(link_slip[link]);
        link_slip[link] = 0;
      end
    end

    initial forever begin
      @(collect_links);
      link_words_corrupted[link] = model.words_corrupted;
      link_slips[link] = model.slips;
      link_frames[link] = model.frames_sent;
    end
  end

  // Zone and readout sinks
  event configure_sinks;
  int   sink_ready[9];

  for (genvar sink = 0; sink < 9; sink++) begin : g_sink
    if (sink < 8) begin : g_zone
      ak_tb_sink #(.ZONE(1'b1), .INDEX(sink)) port (
        .clk, .rst_n, .tvalid(zone_tvalid[sink]), .tready(zone_tready[sink]), .tdata(zone_tdata[64*sink +: 64]),
        .tlast(zone_tlast[sink]));
      initial forever begin
        @(configure_sinks);
        port.ready_per_million = sink_ready[sink];
      end
    end else begin : g_readout
      ak_tb_sink #(.ZONE(1'b0), .INDEX(0)) port (
        .clk, .rst_n, .tvalid(ro_tvalid), .tready(ro_tready), .tdata(ro_tdata), .tlast(ro_tlast));
      initial forever begin
        @(configure_sinks);
        port.ready_per_million = sink_ready[sink];
      end
    end
  end

  // Outputs at their reset values while reset is asserted
  always @(negedge clk) begin
    if (!rst_n && rst_checks && now() > 2) begin
      if (zone_tvalid !== 8'h00 || ro_tvalid !== 1'b0 || pready !== 1'b0 || pslverr !== 1'b0 || busy !== 1'b1 ||
          irq !== 1'b0 || zone_tdata !== '0 || zone_tlast !== 8'h00 || ro_tdata !== '0 || ro_tlast !== 1'b0 ||
          prdata !== '0)
        if (reset_value_errors++ == 0)
          problem($sformatf({"outputs not at their reset values in reset at cycle %0d: zone valid %b last %b data %0s, ",
                             "readout valid %b last %b data %0s, pready %b pslverr %b prdata %0s, busy %b irq %b"}, now(),
                            zone_tvalid, zone_tlast, zone_tdata == '0 ? "0" : "nonzero", ro_tvalid, ro_tlast,
                            ro_tdata == '0 ? "0" : "nonzero", pready, pslverr, prdata == '0 ? "0" : "nonzero", busy, irq));
      reset_cycles_checked++;
    end
  end

  // Watchdog
  always @(posedge clk) if (now() > limit) fail($sformatf("watchdog at cycle %0d", now()));

  // Checks of the run are collected so that the comparison still runs after one fails
  string problems[$];

  function automatic void problem(string text);
    $display("[tb] check failed: %s", text);
    problems.push_back(text);
  endfunction

  // Register access with a check of PSLVERR
  task automatic write_register(input logic [15:0] address, input logic [31:0] data);
    bit error;
    apb.write(address, data, error);
    if (error) fail($sformatf("write of 0x%08x to 0x%03x returned PSLVERR", data, address));
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] data);
    bit error;
    apb.read(address, data, error);
    if (error) fail($sformatf("read of 0x%03x returned PSLVERR", address));
  endtask

  // Register access in the cycle right after the previous transfer completed
  task automatic write_register_next(input logic [15:0] address, input logic [31:0] data);
    bit error;
    apb.write_next(address, data, error);
    if (error) fail($sformatf("write of 0x%08x to 0x%03x returned PSLVERR", data, address));
  endtask

  task automatic read_register_next(input logic [15:0] address, output logic [31:0] data);
    bit error;
    apb.read_next(address, data, error);
    if (error) fail($sformatf("read of 0x%03x returned PSLVERR", address));
  endtask

  function automatic logic [63:0] translator_entry(int index);
    logic [63:0] entry;
    int boundary, margin;
    entry = '0;
    entry[14:0] = 15'(apb_random.next());
    entry[29:15] = 15'(apb_random.next());
    entry[30] = 1'(apb_random.next());
    entry[31] = 1'(apb_random.next());
    entry[32] = 1'(apb_random.next());
    entry[35:33] = 3'(apb_random.next());
    if (apb_random.draw(4) == 0) begin
      boundary = 256;
      margin = 0;
    end else begin
      boundary = 16 + apb_random.draw(224);
      margin = apb_random.draw(16);
    end
    entry[44:36] = 9'(boundary);
    entry[48:45] = 4'(margin);
    return entry;
  endfunction

  // Translator for the devices of the driven links, then a swap from crossing 1
  logic [63:0] translator_written[int];

  task automatic program_translator();
    int entries = 0;
    logic [31:0] status;
    for (int link = 0; link < 16; link++) begin
      if (!link_drive[link]) continue;
      write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(link * 128)});
      for (int index = 0; index < 128; index++) begin
        logic [63:0] entry = translator_entry(link * 128 + index);
        translator_written[link * 128 + index] = entry;
        write_register(AK_REG_TBL_WDATA_LO, entry[31:0]);
        write_register(AK_REG_TBL_WDATA_HI, entry[63:32]);
        entries++;
      end
    end
    write_register(AK_REG_XLT_SWAP_CN, 32'd1);
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_SWAP);
    read_register(AK_REG_STATUS, status);
    if (!status[AK_STATUS_SWAP_PENDING]) fail("STATUS.SWAP_PENDING clear after CTRL.SWAP");
    $display("[tb] translator: %0d entries written, swap to the new copy from crossing 1", entries);
  endtask

  // Reset and the initialization sweep
  task automatic reset_and_sweep(int cycles);
    logic [31:0] value;
    int polls = 0;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    release_cycle = now();
    read_register(AK_REG_ID, value);
    if (value != AK_ID_VALUE) fail($sformatf("ID reads 0x%08x", value));
    read_register(AK_REG_VERSION, value);
    if (value != AK_VERSION_VALUE) fail($sformatf("VERSION reads 0x%08x", value));
    read_register(AK_REG_STATUS, value);
    if (value[AK_STATUS_READY]) fail("STATUS.READY set at the start of the sweep");
    if (!busy) fail("ak_busy_o low during the sweep");
    do begin
      repeat (64) @(posedge clk);
      read_register(AK_REG_STATUS, value);
      polls++;
    end while (!value[AK_STATUS_READY] && polls < 200);
    if (!value[AK_STATUS_READY]) fail("STATUS.READY never set after the sweep");
    if (now() - release_cycle < AK_SWEEP_CYCLES_TB)
      fail($sformatf("STATUS.READY set %0d cycles after the release edge", now() - release_cycle));
    $display("[tb] sweep done %0d cycles after the release edge", now() - release_cycle);
  endtask

  localparam int AK_SWEEP_CYCLES_TB = 4096;

  task automatic configure_block();
    logic [15:0] enable = 0, format = 0, mode = 0;
    for (int link = 0; link < 16; link++) begin
      enable[link] = link_drive[link];
      format[link] = link_context[link];
      mode[link] = link_group[link];
    end
    write_register(AK_REG_LINK_ENABLE, 32'(enable));
    write_register(AK_REG_LINK_FORMAT, 32'(format));
    write_register(AK_REG_HIT_MODE, 32'(mode));
    if (latency < 1000) begin
      write_register(AK_REG_WINDOW, 32'(window));
      write_register(AK_REG_LATENCY, 32'(latency));
    end else begin
      write_register(AK_REG_LATENCY, 32'(latency));
      write_register(AK_REG_WINDOW, 32'(window));
    end
    $display("[tb] enable 0x%04x, context format 0x%04x, group mode 0x%04x, W %0d, L %0d", enable, format, mode,
             window, latency);
  endtask

  // Target load: fifteen links at 9/16 and one at three times that, mixed formats and offsets
  task automatic target_load(real scale);
    for (int link = 0; link < 16; link++) begin
      link_drive[link] = 1'b1;
      link_context[link] = link[0];
      link_group[link] = link[1];
      link_offset[link] = test_random.draw(32);
      link_mean[link] = scale * (link == 15 ? 27.0 / 16.0 : 9.0 / 16.0);
    end
  endtask

  task automatic crossing_wait(int count);
    repeat (count * period) @(posedge clk);
  endtask

  // Accept of a given age, sent in the next cycle
  task automatic accept_age(int age);
    timing.accept((timing.crossing - age) & 12'hFFF);
  endtask

  task automatic wait_strobe();
    do @(posedge clk); while (!strobe);
  endtask

  // Test phases
  int directed_accepts = 0;
  int stall_cid = -1;
  int upsets_single = 0, upsets_double = 0;
  longint reset_assert_cycle = -1;
  logic [31:0] store_used_start;
  int accepts_base = 0;

  task automatic accepts_phase();
    // Before the window closes: ages 0 to W
    for (int round = 0; round < 8; round++) begin
      crossing_wait(3);
      for (int age = 0; age <= window; age++) begin
        accept_age(age);
        directed_accepts++;
      end
    end
    crossing_wait(latency + 20);

    // At the expiry boundary, one cycle of the strobe period after another
    for (int offset = 0; offset < period; offset++) begin
      wait_strobe();
      repeat (offset) @(posedge clk);
      accept_age(latency);
      accept_age(latency + 1);
      directed_accepts += 2;
      crossing_wait(4);
    end

    // Well after expiry
    for (int age = latency + 2; age < 1024; age += 97) begin
      accept_age(age);
      directed_accepts++;
      @(posedge clk);
    end
    crossing_wait(20);

    // Two accepts for one crossing with the readout stalled past descriptor reuse
    read_register(AK_REG_STORE_USED, store_used_start);
    sink_ready[8] = 0;
    ->configure_sinks;
    stall_cid = g_link[0].model.crossing & 10'h3FF;
    for (int cluster = 0; cluster < 6; cluster++) begin
      int device, column;
      device = test_random.draw(4);
      column = test_random.draw(32);
      g_link[0].model.add_cluster(g_link[0].model.crossing, device, column, 8 * cluster, 16'h0123, 0);
    end
    crossing_wait(12);
    timing.accept(stall_cid);
    timing.accept(stall_cid);
    directed_accepts += 2;
    $display("[tb] two accepts for crossing id %0d, readout stalled for 1,100 crossings", stall_cid);
    crossing_wait(1100);
    sink_ready[8] = 1000000;
    ->configure_sinks;
    $display("[tb] readout released, STORE_USED was %0d before the stall", store_used_start);
  endtask

  // Wait for an event beat in flight, for at most a number of cycles
  task automatic wait_event_beat(int cycles);
    int waited = 0;
    while (!(ro_tvalid && !ro_tlast) && waited < cycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= cycles) problem($sformatf("no event in progress within %0d cycles", cycles));
  endtask

  task automatic reset_phase();
    logic [31:0] value, low, high;
    logic [63:0] written;
    bit error;
    int held;
    longint started;

    // Reset in the middle of traffic, released mid-frame
    wait_event_beat(20000);
    repeat (3) @(posedge clk);
    reset_assert_cycle = now();
    $display("[tb] reset asserted at cycle %0d during an event", reset_assert_cycle);
    timing.running = 1'b0;
    rst_n <= 1'b0;
    repeat (7) @(posedge clk);
    accepts_base = timing.accepts;
    rst_n <= 1'b1;

    // Register access from the first cycle after the release edge
    @(posedge clk);
    release_cycle = now() + 1;
    started = now();
    apb.read(AK_REG_ID, value, error);
    if (error || value != AK_ID_VALUE) fail($sformatf("ID read after the release edge: 0x%08x, PSLVERR %0d", value, error));
    if (now() - started != 3) fail($sformatf("ID read after the release edge took %0d cycles", now() - started));

    // Strobes resume after the release edge, since a strobe on that edge is ambiguous
    timing.running = 1'b1;

    // Table write held until the sweep ends
    written = apb_random.next64() & 64'h0001_FFFF_FFFF_FFFF;
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'd2047});
    write_register(AK_REG_TBL_WDATA_LO, written[31:0]);
    held = apb.waits;
    started = now();
    write_register(AK_REG_TBL_WDATA_HI, written[63:32]);
    held = apb.waits - held;
    $display("[tb] table write held %0d cycles, completed %0d cycles after the release edge", held,
             now() - release_cycle);
    if (now() - release_cycle < AK_SWEEP_CYCLES_TB)
      fail($sformatf("table write completed %0d cycles after the release edge, inside the sweep",
                     now() - release_cycle));
    read_register(AK_REG_STATUS, value);
    if (!value[AK_STATUS_READY]) fail("STATUS.READY clear after a held table write completed");
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'd2047});
    read_register(AK_REG_TBL_RDATA_LO, low);
    read_register(AK_REG_TBL_RDATA_HI, high);
    if ({high, low} != written) fail($sformatf("table entry reads 0x%08x%08x, written 0x%016x", high, low, written));
    $display("[tb] table entry 0x%016x written in the sweep reads back", written);
  endtask

  task automatic resync_phase();
    logic [31:0] value;
    longint written_at;
    wait_event_beat(20000);
    repeat (2) @(posedge clk);
    written_at = now();
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_RESYNC);
    $display("[tb] resync written at cycle %0d during an event", written_at);
    read_register(AK_REG_STATUS, value);
    if (!value[AK_STATUS_RESYNC_BUSY]) problem("STATUS.RESYNC_BUSY clear after the resync write");
    for (int link = 0; link < 16; link++) begin
      case (link)
        0: g_link[0].model.arm_restart();   1: g_link[1].model.arm_restart();
        2: g_link[2].model.arm_restart();   3: g_link[3].model.arm_restart();
        4: g_link[4].model.arm_restart();   5: g_link[5].model.arm_restart();
        6: g_link[6].model.arm_restart();   7: g_link[7].model.arm_restart();
        8: g_link[8].model.arm_restart();   9: g_link[9].model.arm_restart();
        10: g_link[10].model.arm_restart(); 11: g_link[11].model.arm_restart();
        12: g_link[12].model.arm_restart(); 13: g_link[13].model.arm_restart();
        14: g_link[14].model.arm_restart(); default: g_link[15].model.arm_restart();
      endcase
    end
    timing.arm_restart();

    // Mark a strobe once the resync has had its full budget
    repeat (45000) @(posedge clk);
    read_register(AK_REG_STATUS, value);
    if (!value[AK_STATUS_RESYNC_WAIT_MARK]) problem("STATUS.RESYNC_WAIT_MARK clear 45,000 cycles after the resync");
    timing.mark_every = 1;
    wait_strobe();
    timing.mark_every = 0;
    repeat (40) @(posedge clk);
    read_register(AK_REG_STATUS, value);
    if (value[AK_STATUS_RESYNC_BUSY]) problem("STATUS.RESYNC_BUSY set after the marked strobe");
    read_register(AK_REG_IRQ_STATUS, value);
    if (!value[AK_IRQ_RESYNC_DONE]) problem("IRQ_STATUS.RESYNC_DONE clear after the restart");
    read_register(AK_REG_CROSSING, value);
    if (value > 5) problem($sformatf("CROSSING reads %0d right after the restart", value));
    $display("[tb] restart at the marked strobe, crossing %0d", value);
  endtask

`ifdef AK_E2E_BACKDOOR
  string upset_path = "dut.u_sto.u_bank[B].u_ram.mem";

  function automatic string bank_path(int bank);
    int at;
    string path = upset_path;
    for (at = 0; at + 2 < path.len(); at++)
      if (path.substr(at, at + 2) == "[B]") break;
    if (at + 2 >= path.len()) return "";
    return $sformatf("%s.%s%0d%s", "tb_ak_pdc", path.substr(0, at), bank, path.substr(at + 2, path.len() - 1));
  endfunction

  // Flip bits of a live record word
  task automatic upset_store(int flips);
    bit [95:0] word;
    bit [71:0] mask;
    int bank, address, tries = 0;
    if (bank_path(0) == "") fail($sformatf("upset path %s has no [B] for the bank", upset_path));
    do begin
      bank = upset_random.draw(4);
      address = upset_random.draw(4096);
      if (ak_e2e_peek(bank_path(bank), address, word) == 0)
        fail($sformatf("store RAM %s not found, give its path with +upset_path=", bank_path(bank)));
      tries++;
    end while (word[62:47] == 0 && tries < 500);
    if (word[62:47] == 0) return;
    mask = '0;
    mask[upset_random.draw(64)] = 1'b1;
    if (flips == 2) begin
      int second;
      do second = upset_random.draw(64); while (mask[second]);
      mask[second] = 1'b1;
    end
    logger.upset("store", bank * 4096 + address, mask, word[63:0]);
    word[71:0] = word[71:0] ^ mask;
    void'(ak_e2e_poke(bank_path(bank), address, word));
    begin
      bit [95:0] check;
      void'(ak_e2e_peek(bank_path(bank), address, check));
      if (check[71:0] != word[71:0]) fail($sformatf("backdoor write of %s word %0d had no effect", bank_path(bank), address));
    end
    $display("[tb] upset of %0d bits in store bank %0d word %0d at cycle %0d", flips, bank, address, now());
    if (flips == 1) upsets_single++;
    else upsets_double++;
  endtask
`endif

`include "ak_e2e_front_cases.svh"
`include "dv/e2e/ak_e2e_trig_cases.svh"
`include "dv/e2e/ak_e2e_mixed_cases.svh"
`include "dv/e2e/ak_e2e_ecc_cases.svh"
`include "dv/e2e/ak_e2e_bus_cases.svh"
`include "dv/e2e/ak_e2e_limit_cases.svh"
`include "dv/e2e/ak_e2e_window_cases.svh"
`include "dv/e2e/ak_e2e_resync_cases.svh"
`include "dv/e2e/ak_e2e_checker_cases.svh"
`include "dv/e2e/ak_e2e_flood_cases.svh"

  // Counters read at the end of every run
  logic [31:0] late_hits, full_drops, store_peak, store_used, events, accepts, closed, ecc_corrected,
               ecc_uncorrectable, retired;

  task automatic read_counters();
    read_register(AK_REG_LATE_HITS, late_hits);
    read_register(AK_REG_FULL_DROPS, full_drops);
    read_register(AK_REG_STORE_PEAK, store_peak);
    read_register(AK_REG_STORE_USED, store_used);
    read_register(AK_REG_EVENTS, events);
    read_register(AK_REG_ACCEPTS, accepts);
    read_register(AK_REG_CLOSED, closed);
    read_register(AK_REG_ECC_CORRECTED, ecc_corrected);
    read_register(AK_REG_ECC_UNCORRECTABLE, ecc_uncorrectable);
    read_register(AK_REG_RETIRED, retired);
    $display("[tb] counters: LATE_HITS %0d, FULL_DROPS %0d, STORE_PEAK %0d, STORE_USED %0d, ACCEPTS %0d, EVENTS %0d,",
             late_hits, full_drops, store_peak, store_used, accepts, events);
    $display("[tb] counters: CLOSED %0d, ECC_CORRECTED %0d, ECC_UNCORRECTABLE %0d, RETIRED %0d", closed,
             ecc_corrected, ecc_uncorrectable, retired);

    // Per-link counters of the driven links
    for (int link = 0; link < 16; link++) begin
      logic [31:0] value[8];
      if (!link_drive[link]) continue;
      for (int offset = 0; offset < 8; offset++)
        read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * link + 4 * offset, value[offset]);
      $display("[tb] link %0d: %0d words, %0d frames, %0d CRC, %0d losses, %0d overflows, %0d too long, %0d malformed, %0d time stamp",
               link, value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7]);
    end

    // Oldest error-log entries
    for (int entry = 0; entry < 32; entry++) begin
      logic [31:0] first, detail;
      read_register(AK_REG_ERRLOG0, first);
      if (!first[31]) break;
      read_register(AK_REG_ERRLOG1, detail);
      if (entry < 12)
        $display("[tb] error log %0d: cause %0d, source %0d, crossing %0d, detail 0x%04x", entry, first[30:26],
                 first[25:21], first[11:0], detail[15:0]);
    end
  endtask

  task automatic run_python(string what, string command, string log, string pattern);
    int status;
    $display("[tb] %s: %s", what, command);
    status = $system(command);
    void'($system($sformatf("grep -E '%s' %s | head -n 60", pattern, log)));
    if (status != 0) problem($sformatf("%s failed, see %s", what, log));
    else $display("[tb] %s passed", what);
  endtask

  initial begin
    string command;

    // Plusargs
    if (!$value$plusargs("test=%s", test)) test = "e2e_one_link";
    if (!$value$plusargs("dir=%s", folder)) folder = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_random = new("test");
    apb_random = new("apb");
    upset_random = new("upsets");
    plant_random = new("upsets.late");
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 2000;
    if (!$value$plusargs("period=%d", period)) period = 12;
    if (!$value$plusargs("window=%d", window)) window = 8;
    if (!$value$plusargs("latency=%d", latency)) latency = 1000;
    if ($test$plusargs("no_translator")) translator = 1'b0;
`ifdef AK_E2E_BACKDOOR
    void'($value$plusargs("upset_path=%s", upset_path));
`endif

    // Defaults: one link per test unless set below
    for (int link = 0; link < 16; link++) begin
      link_drive[link] = 1'b0;
      link_context[link] = 1'b0;
      link_group[link] = 1'b0;
      link_offset[link] = 0;
      link_mean[link] = 0.5625;
      link_corrupt[link] = 0;
      link_delay[link] = 0;
      link_slip[link] = 0;
    end
    for (int sink = 0; sink < 9; sink++) sink_ready[sink] = 1000000;
    timing.period = period;
    timing.accept_per_million = 25000;
    timing.accept_age_min = 10;
    timing.accept_age_max = latency < 900 ? latency - 2 : 900;

    case (test)
      "e2e_one_link": begin
        link_drive[0] = 1'b1;
        link_context[0] = 1'b1;
        link_offset[0] = 17;
        quiet_tail = 1'b1;
        check_args = "--one-link";
      end
      "e2e_load", "e2e_p8", "e2e_p64", "e2e_w30": begin
        target_load(test == "e2e_p8" ? 8.0 / 12.0 : 1.0);
        for (int sink = 0; sink < 9; sink++) sink_ready[sink] = 900000;
        latency_bound = 1'b1;
        check_args = "--healthy";
        if (test == "e2e_w30") link_delay[5] = 20 * period;
      end
      "e2e_w1": begin
        target_load(1.0);
        timing.accept_per_million = 250000;
        timing.accept_age_min = 0;
        timing.accept_age_max = latency + 2;
        check_args = "--window-one";
      end
      "e2e_recovery": begin
        target_load(1.0);
        for (int link = 0; link < 16; link++) link_corrupt[link] = 100;
        for (int sink = 0; sink < 9; sink++) sink_ready[sink] = 900000;
        check_args = "--recovery";
      end
      "e2e_reset": begin
        target_load(0.5);
        for (int link = 0; link < 16; link++) begin
          link_context[link] = 1'b0;
          link_group[link] = 1'b0;
        end
        sink_ready[8] = 300000;
        timing.accept_per_million = 100000;
        translator = 1'b0;
        rst_checks = 1'b1;
        check_args = "--reset";
      end
      "e2e_wrap": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_group[link] = link[1];
          link_offset[link] = 5 + 7 * link;
        end
        timing.accept_per_million = 100000;
        timing.accept_age_min = 0;
        check_args = "--healthy";
      end
      "e2e_accepts": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[1];
          link_offset[link] = 3 * link;
        end
        timing.accept_per_million = 0;
        quiet_tail = 1'b1;
        check_args = "--accepts";
      end
      "e2e_upsets": begin
        target_load(0.5);
        timing.accept_per_million = 100000;
        check_args = "--upsets";
      end
      "e2e_resync": begin
        target_load(0.5);
        sink_ready[8] = 200000;
        timing.accept_per_million = 100000;
        check_args = "--resync";
      end
      default: begin
        if (trig_case(test)) begin
          trig_setup();
        end else if (mixed_case(test)) begin
          mixed_setup();
        end else if (ecc_case(test)) begin
          ecc_setup();
        end else if (bus_case(test)) begin
          bus_setup();
        end else if (limit_case(test)) begin
          limit_setup();
        end else if (resync_case(test)) begin
          resync_setup();
        end else if (flood_case(test)) begin
          flood_setup();
        end else begin
          front_configure();
          if (!front_cases) fail($sformatf("unknown test %s", test));
        end
      end
    endcase

    $display("[tb] %s: seed %0d, %0d crossings at period %0d, W %0d, L %0d", test, seed, crossings, period, window,
             latency);
    limit = 200000 + longint'(crossings + (quiet_tail ? latency + 40 : 0)) * period + 50000
            + (translator ? 20000 : 0) + (test == "e2e_resync" ? 50000 : 0) + (test == "e2e_accepts" ? (latency + 1300) * period : 0);
    limit += trig_cycles + ecc_cycles + bus_cycles + limit_cycles + flood_cycles;

    // Logs
    logger.open_log({folder, "/stim.log"});
    stream_fd = $fopen({folder, "/streams.log"}, "w");
    intent_fd = $fopen({folder, "/intent.log"}, "w");
    if (stream_fd == 0 || intent_fd == 0) fail($sformatf("cannot write logs in %s", folder));
    @(posedge clk);
    ->configure_links;
    ->configure_sinks;
    @(posedge clk);
    first_configure = 1'b0;

    // Reset, sweep and configuration
    @(posedge clk);
    reset_and_sweep(10);
    configure_block();
    if (translator) program_translator();

    // Traffic
    timing.running = 1'b1;
    for (int crossing = 0; crossing < crossings; crossing++) begin
      wait_strobe();
      if (crossing % 1000 == 0) $display("[tb] crossing %0d at cycle %0d", crossing, now());
      if (test == "e2e_recovery" && crossing % 2000 == 1000) begin
        link_slip[(crossing / 2000) % 16] = 1 + test_random.draw(31);
        $display("[tb] forced misalignment of link %0d at crossing %0d", (crossing / 2000) % 16, crossing);
      end
      if (test == "e2e_wrap" && (timing.crossing % 4096 > 4085 || timing.crossing % 4096 < 6)) begin
        accept_age(test_random.draw(window + 3));
        accept_age(window + 10 + test_random.draw(20));
        directed_accepts += 2;
      end
      if (test == "e2e_accepts" && crossing == 50) accepts_phase();
      if (test == "e2e_reset" && crossing == crossings / 2) reset_phase();
      if (test == "e2e_resync" && crossing == crossings / 2) resync_phase();
      front_crossing(crossing);
      if (trig_case(test)) trig_crossing(crossing);
      if (mixed_case(test)) mixed_crossing(crossing);
      if (ecc_case(test)) ecc_crossing(crossing);
      if (bus_case(test)) bus_crossing(crossing);
      if (limit_case(test)) limit_crossing(crossing);
      if (resync_case(test)) resync_crossing(crossing);
      if (flood_case(test)) flood_crossing(crossing);
`ifdef AK_E2E_BACKDOOR
      if (test == "e2e_upsets" && crossing >= 100 && crossing % 25 == 0) upset_store(1 + (crossing / 25) % 2);
`else
      if (test == "e2e_upsets" && crossing == 0) fail("e2e_upsets needs the backdoor build (+define+AK_E2E_BACKDOOR)");
`endif
    end

    // Quiet tail: every chain expires and every page returns
    if (quiet_tail) begin
      for (int link = 0; link < 16; link++) link_mean[link] = 0.0;
      ->configure_links;
      timing.accept_per_million = 0;
      $display("[tb] quiet tail of %0d crossings", latency + 30);
      crossing_wait(latency + 30);
    end
    timing.running = 1'b0;

    // Drain the outputs
    for (int sink = 0; sink < 9; sink++) sink_ready[sink] = 1000000;
    ->configure_sinks;
    repeat (3000) @(posedge clk);
    dut.u_stall.report();
    read_counters();
    front_checks();
    if (trig_case(test)) trig_finish();
    if (mixed_case(test)) mixed_finish();
    if (ecc_case(test)) ecc_finish();
    if (bus_case(test)) bus_finish();
    if (limit_case(test)) limit_finish();
    if (resync_case(test)) resync_finish();
    if (flood_case(test)) flood_finish();
    logger.close_log();
    $fclose(stream_fd);
    $fclose(intent_fd);
    ->collect_links;
    @(posedge clk);

    // Checks of the run itself
    if (rst_checks && reset_cycles_checked == 0) problem("no reset cycle checked");
    if (quiet_tail && store_used != 0)
      problem($sformatf("STORE_USED %0d after every chain expired, expected 0", store_used));
    if (check_args == "--healthy" || test == "e2e_one_link") begin
      if (late_hits != 0) problem($sformatf("LATE_HITS %0d on healthy links", late_hits));
      if (full_drops != 0) problem($sformatf("FULL_DROPS %0d", full_drops));
    end
    if (accepts != timing.accepts - accepts_base)
      problem($sformatf("ACCEPTS %0d, %0d accepts sent since the last reset", accepts, timing.accepts - accepts_base));
    if (test == "e2e_recovery") begin
      int corrupted = 0, slips = 0;
      for (int link = 0; link < 16; link++) begin
        corrupted += link_words_corrupted[link];
        slips += link_slips[link];
      end
      $display("[tb] recovery: %0d corrupted words, %0d forced misalignments", corrupted, slips);
      if (corrupted == 0 || slips == 0) problem("no fault injected");
    end
    if (test == "e2e_upsets") begin
      $display("[tb] upsets: %0d single, %0d double", upsets_single, upsets_double);
      if (upsets_single == 0 || upsets_double == 0) problem("no upset injected");
      if (ecc_corrected == 0) problem("ECC_CORRECTED 0 after single upsets");
      if (ecc_uncorrectable == 0) problem("ECC_UNCORRECTABLE 0 after double upsets");
      if (retired > 4096) problem($sformatf("RETIRED %0d, more pages than the store holds", retired));
    end

    // Model, comparison and the checks of the test
    if (!model_done)
      run_python("model", $sformatf("python3 dv/refmodel/ak_model.py %s/stim.log -o %s/expected.json > %s/model.log 2>&1",
                                    folder, folder, folder), {folder, "/model.log"},
                 "^\\[model\\] (read|timeline|close|writer|trigger|store|events|variant|APB)");
    command = $sformatf("python3 dv/e2e/ak_e2e_check.py %s %s --window %0d --period %0d --latency %0d", folder,
                        check_args, window, period, latency);
    if (latency_bound) command = {command, " --latency-bound"};
    command = {command, $sformatf(" --store-peak %0d --late-hits %0d --full-drops %0d --retired %0d --store-used %0d",
                                  store_peak, late_hits, full_drops, retired, store_used)};
    command = {command, $sformatf(" --reset-at %0d --stall-cid %0d > %s/check.log 2>&1", reset_assert_cycle, stall_cid,
                                  folder)};
    run_python("comparison and checks", command, {folder, "/check.log"}, "^\\[(compare|check)\\]");
    if (trig_case(test)) trig_check();
    if (mixed_case(test)) mixed_check();
    if (ecc_case(test)) ecc_check();
    if (bus_case(test)) bus_check();
    if (limit_case(test)) limit_check();
    if (resync_case(test)) resync_check();
    if (flood_case(test)) flood_check();
    if (problems.size() != 0) fail($sformatf("%0d checks failed, first: %s", problems.size(), problems[0]));
    $display("TEST PASSED");
    $finish;
  end

endmodule
