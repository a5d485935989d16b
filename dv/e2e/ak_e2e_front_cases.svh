// Front-end, counter, table and reset cases of tb_ak_pdc

  // Link-model settings of these cases
  bit  front_cases = 1'b0;
  bit  hit_map_running = 1'b0;
  int  front_malformed[16];
  bit  front_malformed_mixed[16];
  int  front_ts_slip[16];
  int  front_ts_slip_from[16];
  int  front_corrupt_frame[16];
  int  front_long_frame[16];
  int  front_extra_cycles = 0;
  int  front_fd = 0;
  int  front_splits = 0;

  // Directed cluster requests, one per link and cycle
  bit          front_add[16];
  int          front_add_crossing[16];
  int          front_add_device[16];
  int          front_add_column[16];
  int          front_add_row[16];
  logic [15:0] front_add_pulses[16];
  int          front_add_hold[16];

  for (genvar link = 0; link < 16; link++) begin : g_front
    always @(posedge clk) begin
      if (front_cases) begin
        g_link[link].model.malformed_per_million = front_malformed[link];
        g_link[link].model.malformed_mixed = front_malformed_mixed[link];
        g_link[link].model.ts_slip = front_ts_slip[link];
        g_link[link].model.ts_slip_from = front_ts_slip_from[link];
        g_link[link].model.corrupt_frame = front_corrupt_frame[link];
        g_link[link].model.long_frame = front_long_frame[link];
      end
      if (front_add[link]) begin
        g_link[link].model.add_cluster(front_add_crossing[link], front_add_device[link], front_add_column[link],
                                       front_add_row[link], front_add_pulses[link], front_add_hold[link]);
        front_add[link] = 1'b0;
      end
    end
  end

  function automatic int link_crossing(int link);
    case (link)
      0: return g_link[0].model.crossing;    1: return g_link[1].model.crossing;
      2: return g_link[2].model.crossing;    3: return g_link[3].model.crossing;
      4: return g_link[4].model.crossing;    5: return g_link[5].model.crossing;
      6: return g_link[6].model.crossing;    7: return g_link[7].model.crossing;
      8: return g_link[8].model.crossing;    9: return g_link[9].model.crossing;
      10: return g_link[10].model.crossing;  11: return g_link[11].model.crossing;
      12: return g_link[12].model.crossing;  13: return g_link[13].model.crossing;
      14: return g_link[14].model.crossing;  default: return g_link[15].model.crossing;
    endcase
  endfunction

  // Queue a cluster on a link, taken at the next clock edge
  task automatic front_cluster(int link, int at, int device, int column, int row, logic [15:0] pulses, int hold);
    front_add_crossing[link] = at;
    front_add_device[link] = device;
    front_add_column[link] = column;
    front_add_row[link] = row;
    front_add_pulses[link] = pulses;
    front_add_hold[link] = hold;
    front_add[link] = 1'b1;
    do @(posedge clk); while (front_add[link]);
  endtask

  // Settings of each case, called for a test name the main case does not know
  task automatic front_configure();
    for (int link = 0; link < 16; link++) begin
      front_malformed[link] = 0;
      front_malformed_mixed[link] = 1'b0;
      front_ts_slip[link] = 0;
      front_ts_slip_from[link] = -1;
      front_corrupt_frame[link] = -1;
      front_long_frame[link] = -1;
      front_add[link] = 1'b0;
    end
    case (test)
      "top_counters": begin
        for (int link = 0; link < 16; link++) begin
          link_drive[link] = 1'b1;
          link_group[link] = 1'b1;
          link_offset[link] = 5;
          link_mean[link] = 0.0;
        end
        timing.accept_per_million = 50000;
        timing.accept_age_min = 12;
        timing.accept_age_max = 200;
        latency = 300;
        translator = 1'b0;
      end
      "top_masked_links": begin
        for (int link = 0; link < 16; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = 1'b0;
          link_group[link] = 1'b0;
          link_offset[link] = 9;
          link_mean[link] = 0.0;
        end
        timing.accept_per_million = 100000;
        timing.accept_age_min = 12;
        timing.accept_age_max = 200;
        translator = 1'b0;
      end
      "top_malformed": begin
        target_load(0.5);
        for (int link = 0; link < 16; link++) begin
          front_malformed[link] = 150000;
          front_malformed_mixed[link] = 1'b1;
        end
      end
      "top_ts_slip": begin
        target_load(0.3);
        front_ts_slip[3] = 2;
        front_ts_slip_from[3] = 300;
        sink_ready[8] = 500000;
        timing.accept_per_million = 100000;
        timing.accept_age_max = 400;
        front_extra_cycles = 60000;
      end
      "top_cut_frame_end", "top_cut_crc": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_offset[link] = 3 + 9 * link;
          link_mean[link] = 0.3;
        end
      end
      "top_table_swap": begin
        target_load(1.0);
        for (int link = 0; link < 16; link++) link_delay[link] = (1 + link % 6) * period;

        // Cover a link late by six crossings, its frame and the transport time
        window = 16;
        for (int sink = 0; sink < 9; sink++) sink_ready[sink] = 900000;
        check_args = "--healthy";
        front_extra_cycles = 40000;
      end
      "top_table_first": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[1];
          link_group[link] = link[0];
          link_offset[link] = 7 * link;
        end
        translator = 1'b0;
        rst_checks = 1'b1;
        check_args = "--reset";
        front_extra_cycles = 20000;
      end
      "top_reset_traffic": begin
        target_load(1.0);
        for (int sink = 0; sink < 9; sink++) sink_ready[sink] = 900000;
        translator = 1'b0;
        rst_checks = 1'b1;
        check_args = "--reset";
        front_extra_cycles = 20000;
      end
      default: return;
    endcase
    front_cases = 1'b1;
  endtask

  // Facts for the checker, one record a line
  function automatic void front_note(string text);
    if (front_fd == 0) front_fd = $fopen({folder, "/front.log"}, "w");
    $fwrite(front_fd, "%s\n", text);
  endfunction

  // Masked pixels of one group word on every link in the same cycle
  task automatic mask_storm();
    @(posedge clk);
    for (int link = 0; link < 16; link++)
      front_add_crossing[link] = link_crossing(link);
    for (int link = 0; link < 16; link++) begin
      front_add_device[link] = 4 * link;
      front_add_column[link] = 0;
      front_add_row[link] = test_random.draw(16);
      front_add_pulses[link] = 16'hFFFF;
      front_add_hold[link] = 0;
    end
    for (int link = 0; link < 16; link++) front_add[link] = 1'b1;
    wait_requests();
    for (int link = 0; link < 16; link++) begin
      front_add_column[link] = 1 + test_random.draw(31);
      front_add_row[link] = test_random.draw(64);
      front_add_pulses[link] = 16'(test_random.next()) | 16'h0001;
    end
    for (int link = 0; link < 16; link++) front_add[link] = 1'b1;
    wait_requests();
  endtask

  // Device of link l whose column 0 is masked, in mask bank l mod 4
  function automatic int masked_device(int link);
    return 4 * link + link % 4;
  endfunction

  task automatic masked_links_setup();
    for (int link = 0; link < 16; link++) begin
      write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_MASK), 4'h0, 24'(masked_device(link) << 7)});
      write_register(AK_REG_TBL_WDATA_LO, 32'hFFFF_FFFF);
      write_register(AK_REG_TBL_WDATA_HI, 32'hFFFF_FFFF);
    end
    $display("[tb] mask: rows 0 to 63 of column 0 of device 4l + l mod 4 masked on every link l");
  endtask

  // The same frame on every link: ten masked four-row clusters, then two clusters that are stored
  task automatic masked_run();
    @(posedge clk);
    for (int link = 0; link < 16; link++) front_add_crossing[link] = link_crossing(link);
    for (int cluster = 0; cluster < 12; cluster++) begin
      for (int link = 0; link < 16; link++) begin
        front_add_device[link] = masked_device(link);
        front_add_column[link] = cluster < 10 ? 0 : 1 + cluster;
        front_add_row[link] = cluster < 10 ? 4 * cluster : 100;
        front_add_pulses[link] = cluster < 10 ? 16'hFFFF : 16'h0035;
        front_add_hold[link] = 0;
      end
      for (int link = 0; link < 16; link++) front_add[link] = 1'b1;
      wait_requests();
    end
  endtask

  task automatic wait_requests();
    bit busy_requests;
    do begin
      @(posedge clk);
      busy_requests = 1'b0;
      for (int link = 0; link < 16; link++) busy_requests |= front_add[link];
    end while (busy_requests);
  endtask

  task automatic counters_setup();
    // Mask rows 0 to 63 of column 0 of every link's first device
    for (int link = 0; link < 16; link++) begin
      write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_MASK), 4'h0, 24'((4 * link) << 7)});
      write_register(AK_REG_TBL_WDATA_LO, 32'hFFFF_FFFF);
      write_register(AK_REG_TBL_WDATA_HI, 32'hFFFF_FFFF);
    end
    $display("[tb] mask: rows 0 to 63 of column 0 of device 4l masked on every link l");
  endtask

  // One frame past the body limit on each of two links
  task automatic long_frames();
    for (int link = 6; link <= 11; link += 5) begin
      front_long_frame[link] = link_crossing(link) + 2;
      $display("[tb] link %0d: frame of crossing %0d sent too long", link, front_long_frame[link]);
    end
  endtask

  // Pop every error-log entry, noting each for the checker
  task automatic drain_error_log();
    logic [31:0] first, detail, status;
    int entries = 0;
    forever begin
      read_register(AK_REG_ERRLOG0, first);
      if (!first[31]) break;
      read_register(AK_REG_ERRLOG1, detail);
      front_note($sformatf("E %0d %0d %0d %0d %0d", now(), first[30:26], first[25:21], first[11:0], detail[15:0]));
      entries++;
    end
    read_register(AK_REG_ERRLOG_STATUS, status);
    front_note($sformatf("LOST %0d", status[31:16]));
    $display("[tb] error log: %0d entries popped, %0d lost", entries, status[31:16]);
  endtask

  // Split a four-row run of one crossing over two frames of a link
  task automatic split_cluster(int link, bit corrupt);
    int at, device, column, row;
    @(posedge clk);
    at = link_crossing(link);
    device = 4 * link + test_random.draw(4);
    column = test_random.draw(32);
    row = test_random.draw(250);
    front_cluster(link, at, device, column, row, 16'h00A5, 0);
    front_cluster(link, at, device, column, row + 2, 16'h003C, 1);
    if (corrupt) front_corrupt_frame[link] = at + 1;
    front_note($sformatf("SPLIT %0d %0d %0d %0d %0d %0d", link, at, device, column, row, corrupt));
    front_splits++;
  endtask

  // Translator swap under traffic, with a refused shadow write and a refused second request
  task automatic table_swap();
    logic [31:0] value;
    logic [63:0] entry;
    bit error;
    int first, held;
    for (int link = 0; link < 16; link++) begin
      write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(link * 128)});
      for (int index = 0; index < 32; index++) begin
        entry = translator_entry(link * 128 + index);
        write_register(AK_REG_TBL_WDATA_LO, entry[31:0]);
        write_register(AK_REG_TBL_WDATA_HI, entry[63:32]);
      end
    end
    read_register(AK_REG_CROSSING, value);
    first = (value + 3) % 4096;
    write_register(AK_REG_XLT_SWAP_CN, 32'(first));
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_SWAP);
    front_note($sformatf("SWAP %0d %0d", first, now()));
    $display("[tb] translator swap from crossing %0d requested at cycle %0d", first, now());
    read_register(AK_REG_STATUS, value);
    if (!value[AK_STATUS_SWAP_PENDING]) problem("STATUS.SWAP_PENDING clear after CTRL.SWAP");
    apb.write(AK_REG_CTRL, 32'h1 << AK_CTRL_SWAP, error);
    if (!error) problem("a second swap request while one is pending was not refused");

    // Shadow write while the swap is pending, refused with no wait state
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'd2047});
    entry = translator_entry(2047);
    write_register(AK_REG_TBL_WDATA_LO, entry[31:0]);
    held = apb.waits;
    apb.write(AK_REG_TBL_WDATA_HI, entry[63:32], error);
    held = apb.waits - held;
    $display("[tb] shadow write during the swap: PSLVERR %0d after %0d wait cycles", error, held);
    if (!error) problem("shadow write during a pending swap not refused");
    if (held != 0) problem("refused shadow write took wait states");
    read_register(AK_REG_TBL_ADDR, value);
    if (value[23:0] != 24'd2047) problem("TBL_ADDR advanced on a refused shadow write");

    // Write it again once the swap is done
    do read_register(AK_REG_STATUS, value); while (value[AK_STATUS_SWAP_PENDING]);
    write_register(AK_REG_TBL_WDATA_HI, entry[63:32]);
    $display("[tb] shadow write made at cycle %0d, after the swap", now());
  endtask

  // Table write in the first cycle after the release edge, held until the sweep ends
  task automatic first_cycle_table_write(string what);
    logic [31:0] value, low, high;
    logic [63:0] written;
    bit error;
    int held;
    written = {apb_random.next(), 32'h0} & 64'h0001_FFFF_0000_0000;
    release_cycle = now() + 1;
    held = apb.waits;
    apb.write(AK_REG_TBL_WDATA_HI, written[63:32], error);
    held = apb.waits - held;
    $display("[tb] %s: table write from the first cycle after the release edge held %0d cycles, done %0d cycles after it",
             what, held, now() - release_cycle);
    if (error) problem($sformatf("%s: table write after the release edge returned PSLVERR", what));
    if (now() - release_cycle < AK_SWEEP_CYCLES_TB)
      problem($sformatf("%s: table write completed %0d cycles after the release edge, inside the sweep", what,
                        now() - release_cycle));
    read_register(AK_REG_STATUS, value);
    if (!value[AK_STATUS_READY]) problem($sformatf("%s: STATUS.READY clear after the held table write", what));
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'd0});
    read_register(AK_REG_TBL_RDATA_LO, low);
    read_register(AK_REG_TBL_RDATA_HI, high);
    if ({high, low} != written)
      problem($sformatf("%s: translator shadow entry 0 reads 0x%08x%08x, written 0x%016x", what, high, low, written));
    else $display("[tb] %s: entry 0x%016x written in the sweep reads back", what, written);
  endtask

  // Register access in the first cycle after the release edge
  task automatic first_cycle_register(string what);
    logic [31:0] value;
    bit error;
    longint started;
    release_cycle = now() + 1;
    started = now();
    apb.write(AK_REG_STORE_PEAK, 32'h0, error);
    if (error) problem($sformatf("%s: STORE_PEAK write after the release edge returned PSLVERR", what));
    if (now() - started != 3)
      problem($sformatf("%s: register write after the release edge took %0d cycles", what, now() - started));
    apb.read(AK_REG_VERSION, value, error);
    if (error || value != AK_VERSION_VALUE)
      problem($sformatf("%s: VERSION after the release edge reads 0x%08x, PSLVERR %0d", what, value, error));
    apb.read(AK_REG_STATUS, value, error);
    if (value[AK_STATUS_READY]) problem($sformatf("%s: STATUS.READY set right after the release edge", what));
  endtask

  task automatic wait_ready();
    logic [31:0] value;
    int polls = 0;
    do begin
      repeat (64) @(posedge clk);
      read_register(AK_REG_STATUS, value);
    end while (!value[AK_STATUS_READY] && ++polls < 200);
    if (!value[AK_STATUS_READY]) fail("STATUS.READY never set after the sweep");
  endtask

  // Reset with the block idle: no strobes, links quiet, outputs drained
  task automatic idle_reset();
    timing.running = 1'b0;
    for (int link = 0; link < 16; link++) link_mean[link] = 0.0;
    ->configure_links;
    repeat (20000) @(posedge clk);
    reset_assert_cycle = now();
    $display("[tb] idle reset at cycle %0d", reset_assert_cycle);
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    accepts_base = timing.accepts;
    rst_n <= 1'b1;
    @(posedge clk);
    first_cycle_table_write("idle reset");
    configure_block();
    for (int link = 0; link < 16; link++) link_mean[link] = link_drive[link] ? 0.5625 : 0.0;
    ->configure_links;
    timing.running = 1'b1;
  endtask

  // Reset during frames, an event and zone walks at the target load
  task automatic traffic_reset();
    int waited = 0;
    while (!(ro_tvalid && !ro_tlast && zone_tvalid != 0 && link_valid == 16'hFFFF && link_data != '0) &&
           waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 40000) problem("no cycle with an event, a zone walk and link frames in flight");
    reset_assert_cycle = now();
    $display("[tb] reset at cycle %0d during an event, zone walks and frames", reset_assert_cycle);
    timing.running = 1'b0;
    rst_n <= 1'b0;
    repeat (9) @(posedge clk);
    accepts_base = timing.accepts;
    rst_n <= 1'b1;
    @(posedge clk);
    first_cycle_register("traffic reset");
    timing.running = 1'b1;
    sweep_end_table_write("traffic reset");
    wait_ready();
    configure_block();
  endtask

  // Table write with its setup phase in the first cycle after the sweep end, then read back
  task automatic sweep_end_table_write(string what);
    logic [63:0] written;
    logic [31:0] low, high, status;
    bit error;
    longint release_edge = release_cycle;
    written = apb_random.next64() & 64'h0001_FFFF_FFFF_FFFF;
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'd1500});
    write_register(AK_REG_TBL_WDATA_LO, written[31:0]);
    while (now() < release_edge + AK_SWEEP_CYCLES_TB - 1) @(posedge clk);
    apb.write(AK_REG_TBL_WDATA_HI, written[63:32], error);
    $display("[tb] %s: table write from the first cycle after the sweep end, done %0d cycles after the release edge",
             what, now() - release_edge);
    if (error) problem($sformatf("%s: table write after the sweep end returned PSLVERR", what));
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'd1500});
    read_register(AK_REG_TBL_RDATA_LO, low);
    read_register(AK_REG_TBL_RDATA_HI, high);
    read_register(AK_REG_TBL_STATUS, status);
    if ({high, low} != written || status[1:0] != 0)
      problem($sformatf("%s: shadow entry 1500 reads 0x%08x%08x status %0d, written 0x%016x", what, high, low,
                        status[1:0], written));
  endtask

  // Hit map: find two swaps by polling, stop swapping, then read the idle buffer
  task automatic hit_map_window(output longint last_old, output longint first_new, input int swaps);
    logic [31:0] value;
    longint started = now();
    last_old = now();
    do begin
      read_register(AK_REG_HMAP_STATUS, value);
      if (value[31:16] == 16'(swaps)) last_old = now();
    end while (value[31:16] == 16'(swaps) && now() - started < 3 * 1024 * period);
    first_new = now();
    if (value[31:16] == 16'(swaps)) problem("no hit-map swap within three periods of 1,024 crossings");
  endtask

  task automatic hit_map_phase();
    logic [31:0] value, low, high;
    longint first_before, first_after, second_before, second_after;
    int swaps, words = 0;
    hit_map_running = 1'b1;
    read_register(AK_REG_HMAP_STATUS, value);
    swaps = value[31:16];
    hit_map_window(first_before, first_after, swaps);
    hit_map_window(second_before, second_after, swaps + 1);
    write_register(AK_REG_MON_PERIOD, 32'd0);
    read_register(AK_REG_HMAP_STATUS, value);
    swaps = value[31:16];
    front_note($sformatf("HSWAP %0d %0d", first_before, first_after));
    front_note($sformatf("HSWAP %0d %0d", second_before, second_after));
    $display("[tb] hit map: swaps at cycles %0d to %0d and %0d to %0d, reading the idle buffer %0d", first_before,
             first_after, second_before, second_after, value[0]);
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_HMAP), 4'h0, 24'd0});
    for (int index = 0; index < 8192; index++) begin
      read_register(AK_REG_TBL_RDATA_LO, low);
      read_register(AK_REG_TBL_RDATA_HI, high);
      if ({high, low} != 0) begin
        front_note($sformatf("HWORD %0d %08x%08x", index, high, low));
        words++;
      end
    end
    read_register(AK_REG_HMAP_STATUS, value);
    if (value[31:16] != 16'(swaps)) problem("hit map swapped while its idle buffer was read with MON_PERIOD 0");
    front_note("HDONE");
    $display("[tb] hit map: %0d nonzero words in the idle buffer", words);
    hit_map_running = 1'b0;
  endtask

  // Actions at each crossing of the traffic loop
  task automatic front_crossing(int crossing);
    real scale;

    // Scale the cluster rate of every link, for a run below the target load
    if (crossing == 0 && $value$plusargs("load_scale=%f", scale)) begin
      for (int link = 0; link < 16; link++) link_mean[link] = link_mean[link] * scale;
      ->configure_links;
      $display("[tb] cluster rate of every link scaled by %0.2f", scale);
    end
    if (crossing == 0) limit += front_extra_cycles;
    if (test == "e2e_load" && crossing == 2000) fork hit_map_phase(); join_none

    // The APB driver takes one access at a time, so the counters wait for the hit-map read
    if (crossing == crossings - 1) wait (!hit_map_running);
    case (test)
      "top_counters": begin
        if (crossing == 0) counters_setup();
        if (crossing >= 40 && crossing < crossings - 60 && crossing % 8 == 0) mask_storm();
        if (crossing == 200) long_frames();
        if (crossing == 260) drain_error_log();
      end
      "top_masked_links": begin
        if (crossing == 0) masked_links_setup();
        if (crossing >= 40 && crossing < crossings - 60 && crossing % 4 == 0) masked_run();
      end
      "top_cut_frame_end", "top_cut_crc": begin
        if (crossing >= 40 && crossing < crossings - 60 && crossing % 20 == 0)
          split_cluster(crossing / 20 % 4, test == "top_cut_crc");
      end
      "top_ts_slip": begin
        if (crossing == 900) resync_phase();
      end
      "top_table_swap": begin
        if (crossing == 500) table_swap();
      end
      "top_table_first": begin
        if (crossing == 200) idle_reset();
      end
      "top_reset_traffic": begin
        if (crossing == crossings / 2) traffic_reset();
      end
      default: ;
    endcase
  endtask

  // Counters after the run, and the checks that need no model
  task automatic front_checks();
    logic [31:0] value;
    if (test == "e2e_load") begin
      read_register(AK_REG_HMAP_DROPS, value);
      $display("[tb] HMAP_DROPS %0d", value);
      if (value != 0) problem($sformatf("HMAP_DROPS %0d at the target load", value));
    end
    if (!front_cases) begin
      front_close();
      return;
    end
    front_note($sformatf("CASE %s", test));
    front_note($sformatf("READ %0d", now()));
    front_note($sformatf("RELEASE %0d", release_cycle));
    for (int index = 0; index < 13; index++) begin
      read_register(AK_REG_FLAG_COUNT + 16'(4 * index), value);
      front_note($sformatf("COUNTER flag%0d %0d", index, value));
    end
    for (int address = AK_REG_LATE_HITS; address <= AK_REG_CLOSED; address += 4) begin
      read_register(16'(address), value);
      front_note($sformatf("COUNTER 0x%03x %0d", address, value));
    end
    for (int link = 0; link < 16; link++) begin
      if (!link_drive[link]) continue;
      for (int offset = 0; offset < 8; offset++) begin
        read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * link + 16'(4 * offset), value);
        front_note($sformatf("LINK %0d %0d %0d %0d", link, offset, value, now()));
      end
    end
    for (int link = 0; link < 16; link++)
      if (front_ts_slip_from[link] >= 0) front_note($sformatf("TS_SLIP %0d %0d %0d", link, front_ts_slip_from[link],
                                                               front_ts_slip[link]));
    if ((test == "top_cut_frame_end" || test == "top_cut_crc") && front_splits == 0) problem("no split cluster sent");
    front_close();
  endtask

  // Hand the notes to the checker
  task automatic front_close();
    if (front_fd == 0) return;
    $fclose(front_fd);
    front_fd = 0;
    check_args = {check_args, " --front"};
  endtask
