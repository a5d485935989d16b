// Bus, table-readback, writer-lag and backlog cases of tb_ak_pdc

  int     bus_fd = 0;
  longint bus_cycles = 0;
  bit     bus_reading = 1'b0;
  bit     bus_stop_reading = 1'b0;

  // Shadow writes under full load: bursts of single-hit clusters, the write and read pairs beside them
  // Space the bursts 20 crossings apart. At 16 a burst reached the link FIFOs before the merger had drained
  // the one before, and the FIFOs overflowed.
  localparam int BUS_BURST_HITS = 60;
  localparam int BUS_BURST_EVERY = 20;
  localparam int BUS_ROUND_ENTRIES = 256;
  localparam int BUS_PAIRS_FROM = 70;
  localparam int BUS_PAIRS_UNTIL = 800;
  event   bus_burst;
  int     bus_burst_device[16][BUS_BURST_HITS];
  int     bus_burst_column[16][BUS_BURST_HITS];
  int     bus_burst_row[16][BUS_BURST_HITS];
  logic [3:0] bus_burst_pulse[16][BUS_BURST_HITS];
  longint bus_burst_strobe = 0;
  bit     bus_pairs_on = 1'b0;
  bit     bus_write_done = 1'b0;
  longint bus_pair_cycles = 0, bus_pair_full = 0, bus_pair_moved = 0;
  int     bus_writes_full = 0, bus_reads_full = 0;

  // Decide at the start whether this run logs the translator's holds, so the per-cycle process tests a bit
  function automatic bit bus_write_load_case();
    string name;
    return $value$plusargs("test=%s", name) && name == "top_xlt_write_load";
  endfunction

  bit     bus_hold_log = bus_write_load_case();

  function automatic bit bus_case(string name);
    case (name)
      "top_swap_no_wait", "top_swap_restart", "top_xlt_readback", "top_writer_lag", "top_link_backlog",
      "top_xlt_write_load":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void bus_note(string text);
    if (bus_fd != 0) $fwrite(bus_fd, "%s\n", text);
  endfunction

  // Log the readout ready, so that the readout bound counts only ready cycles
  logic bus_ro_ready_seen = 1'b1;
  always @(posedge clk) begin
    if (bus_fd != 0 && ro_tready !== bus_ro_ready_seen) bus_note($sformatf("R %0d %0d", now(), ro_tready));
    bus_ro_ready_seen <= ro_tready;
  end

  task automatic bus_setup();
    bus_fd = $fopen({folder, "/bus.log"}, "w");
    if (bus_fd == 0) fail($sformatf("cannot write %s/bus.log", folder));
    case (test)
      "top_swap_no_wait", "top_swap_restart": begin
        for (int link = 0; link < 2; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_offset[link] = 4 + 9 * link;
        end
        timing.accept_per_million = 0;
        latency_bound = 1'b1;
        bus_cycles = 120000;
      end
      "top_xlt_readback": begin
        target_load(1.0);
        for (int sink = 0; sink < 9; sink++) sink_ready[sink] = 900000;
        latency_bound = 1'b1;
        check_args = "--healthy";
      end
      "top_writer_lag": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_offset[link] = 2 + 7 * link;
        end
        timing.accept_per_million = 0;
        bus_cycles = 2400 * period;
      end
      "top_xlt_write_load": begin
        for (int link = 0; link < 16; link++) begin
          link_drive[link] = 1'b1;
          link_offset[link] = test_random.draw(32);
          link_mean[link] = 0.0;
        end
        timing.accept_per_million = 0;
        check_args = "--healthy";
        bus_cycles = 40000;
      end
      "top_link_backlog": begin
        for (int link = 0; link < 2; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_offset[link] = 6 + 11 * link;
          link_mean[link] = 0.3;
        end
        timing.accept_per_million = 0;
        bus_cycles = 400 * period;
      end
      default: ;
    endcase
  endtask

  // Shadow-copy write of one entry, which must be refused at once while the swap is pending
  task automatic bus_refused_write(string when, int index);
    logic [31:0] address, low, high, before_low, before_high;
    int held;
    longint started;
    bit error;
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(index)});
    read_register(AK_REG_TBL_RDATA_LO, before_low);
    read_register(AK_REG_TBL_RDATA_HI, before_high);
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(index)});
    write_register(AK_REG_TBL_WDATA_LO, ~before_low);
    held = apb.waits;
    started = now();
    apb.write(AK_REG_TBL_WDATA_HI, ~before_high & 32'h0001_FFFF, error);
    held = apb.waits - held;
    bus_note($sformatf("X %0d %s %0d %0d %0d", now(), when, error, held, now() - started));
    $display("[tb] shadow write %s: PSLVERR %0d, %0d wait cycles", when, error, held);
    if (!error) problem($sformatf("shadow write %s completed without PSLVERR while the swap is pending", when));
    if (held != 0) problem($sformatf("shadow write %s held %0d wait cycles, the reference gives none", when, held));
    read_register(AK_REG_TBL_ADDR, address);
    if (address[23:0] != 24'(index))
      problem($sformatf("TBL_ADDR index %0d after the refused write %s, expected %0d", address[23:0], when, index));
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(index)});
    read_register(AK_REG_TBL_RDATA_LO, low);
    read_register(AK_REG_TBL_RDATA_HI, high);
    if ({high, low} != {before_high, before_low})
      problem($sformatf("shadow entry %0d reads 0x%08x%08x after the refused write %s, 0x%08x%08x before", index,
                        high, low, when, before_high, before_low));
  endtask

  // Read of one entry of a copy, with its wait checked
  task automatic bus_table_read(int copy, int index, output logic [63:0] value, output int held);
    logic [31:0] low, high;
    write_register(AK_REG_TBL_ADDR, {4'(copy), 4'h0, 24'(index)});
    held = apb.waits;
    read_register(AK_REG_TBL_RDATA_LO, low);
    held = apb.waits - held;
    read_register(AK_REG_TBL_RDATA_HI, high);
    value = {high, low};
  endtask

  task automatic bus_arm_links();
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
  endtask

  // Swap far ahead, strobe stopped, then a resync written over APB while the swap is pending
  task automatic bus_swap_no_wait();
    logic [31:0] value;
    logic [63:0] entry;
    int held, first;
    bit error;
    longint started;

    read_register(AK_REG_CROSSING, value);
    first = (value + 2000) % 4096;
    write_register(AK_REG_XLT_SWAP_CN, 32'(first));
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_SWAP);
    read_register(AK_REG_STATUS, value);
    if (!value[AK_STATUS_SWAP_PENDING]) problem("STATUS.SWAP_PENDING clear after CTRL.SWAP");
    $display("[tb] swap requested from crossing %0d, 2,000 crossings ahead", first);
    bus_refused_write("strobe running", 300);

    // Stop the strobe and try again
    timing.running = 1'b0;
    repeat (20 * period) @(posedge clk);
    bus_note($sformatf("P %0d strobe stopped", now()));
    bus_refused_write("strobe stopped", 301);

    // Reads of both copies go ahead
    for (int copy = 0; copy < 2; copy++) begin
      bus_table_read(copy, 302, entry, held);
      bus_note($sformatf("Q %0d %0d %0d", now(), copy, held));
      if (held > 18) problem($sformatf("read of copy %0d waited %0d cycles with the strobe stopped", copy, held));
    end

    // A second swap request is refused
    apb.write(AK_REG_CTRL, 32'h1 << AK_CTRL_SWAP, error);
    if (!error) problem("second CTRL.SWAP while a swap is pending completed without PSLVERR");

    // Resync over APB, with the strobe still stopped
    started = now();
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_RESYNC);
    if (now() - started > 8) problem($sformatf("resync write took %0d cycles", now() - started));
    bus_note($sformatf("P %0d resync", now()));
    bus_arm_links();
    bus_refused_write("during the resync", 303);
    do begin
      repeat (200) @(posedge clk);
      read_register(AK_REG_STATUS, value);
    end while (!value[AK_STATUS_RESYNC_WAIT_MARK] && now() - started < 45000);
    $display("[tb] resync waits for the mark %0d cycles after its write, strobe stopped", now() - started);
    if (!value[AK_STATUS_RESYNC_WAIT_MARK])
      problem("STATUS.RESYNC_WAIT_MARK clear 45,000 cycles after the resync write with the strobe stopped");
    if (!value[AK_STATUS_SWAP_PENDING]) problem("the resync cancelled the pending swap");
    if (value[AK_STATUS_RESYNC_WAIT_MARK] && stim_fd != 0) $fwrite(stim_fd, "M %0d\n", now());
    bus_refused_write("waiting for the mark", 304);

    // Mark at once, or only once the resync has had its full budget
    if (!$test$plusargs("mark_soon")) while (now() - started < 41000) repeat (100) @(posedge clk);

    // Marked strobe
    timing.mark_every = 1;
    timing.running = 1'b1;
    wait_strobe();
    timing.mark_every = 0;
    repeat (40) @(posedge clk);
    bus_note($sformatf("P %0d restart", now()));
    read_register(AK_REG_STATUS, value);
    if (value[AK_STATUS_RESYNC_BUSY]) problem("STATUS.RESYNC_BUSY set after the marked strobe");
    if (!value[AK_STATUS_SWAP_PENDING]) problem("SWAP_PENDING clear after the restart, S is 2,000 crossings ahead");
    read_register(AK_REG_IRQ_STATUS, value);
    if (!value[AK_IRQ_RESYNC_DONE]) problem("IRQ_STATUS.RESYNC_DONE clear after the restart");
    crossing_wait(20);
    bus_refused_write("after the restart", 305);
  endtask

  // Wait a crossing at a time until no swap is pending
  task automatic bus_swap_wait();
    logic [31:0] status;
    do begin
      crossing_wait(1);
      read_register(AK_REG_STATUS, status);
    end while (status[AK_STATUS_SWAP_PENDING]);
  endtask

  // Both copies read back in turn, beside the target load
  task automatic bus_readback();
    logic [63:0] entry, expected;
    int held, worst = 0, reads = 0, errors = 0, index = 0;
    bus_swap_wait();
    bus_reading = 1'b1;
    bus_note($sformatf("P %0d readback", now()));
    while (!bus_stop_reading) begin
      for (int copy = 0; copy < 2; copy++) begin
        bus_table_read(copy, index, entry, held);
        expected = copy == AK_TBL_XLT_ACTIVE && translator_written.exists(index) ? translator_written[index] : 64'h0;
        if (entry != expected && errors++ < 5)
          problem($sformatf("copy %0d entry %0d reads 0x%016x, expected 0x%016x", copy, index, entry, expected));
        worst = held > worst ? held : worst;
        reads++;
      end
      index = (index + 1) % 2048;
    end
    bus_note($sformatf("P %0d readback end", now()));
    bus_note($sformatf("V reads %0d", reads));
    bus_note($sformatf("V worst_wait %0d", worst));
    $display("[tb] readback: %0d table reads, longest wait %0d cycles", reads, worst);
    bus_reading = 1'b0;
  endtask

  // Zone outputs stalled for a stretch, with the links disabled so that nothing overflows
  task automatic bus_zone_stall(bit stall);
    logic [31:0] value;
    if (stall) write_register(AK_REG_LINK_ENABLE, 32'h0);
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = stall ? 0 : 1000000;
    ->configure_sinks;
    if (stim_fd != 0) $fwrite(stim_fd, "Z %0d %02x\n", now(), stall ? 8'h00 : 8'hFF);
    bus_note($sformatf("P %0d %s", now(), stall ? "stall" : "release"));
    if (!stall) begin
      // Hold the strobe until the zone outputs have been quiet for 400 cycles. The reference bounds
      // the catch-up only by the expiry engine's 72 cycles per crossing, so the model is told when
      // the writer has caught up instead of guessing it.
      int quiet = 0;
      timing.running = 1'b0;
      while (quiet < 400) begin
        @(posedge clk);
        quiet = zone_tvalid != 0 ? 0 : quiet + 1;
      end
      if (stim_fd != 0) $fwrite(stim_fd, "C %0d\n", now());
      bus_note($sformatf("P %0d caught up", now()));
      timing.running = 1'b1;
      crossing_wait(40);
      write_register(AK_REG_LINK_ENABLE, 32'hF);
    end
  endtask

  task automatic bus_status_sample();
    logic [31:0] value;
    read_register(AK_REG_STATUS, value);
    bus_note($sformatf("L %0d %0d %0d", now(), value[AK_STATUS_L1_BUSY], busy));
  endtask

  // Accepts of several ages while the writer lags, below and at the limit
  task automatic bus_writer_lag();
    int ages[] = '{2, 30, 300, 700, 990, 1010};
    bus_zone_stall(1'b1);
    for (int step = 1; step <= 2200; step++) begin
      wait_strobe();
      if (step % 10 == 0) bus_status_sample();
      if (step == 200 || step == 1200 || step == 1850) begin
        foreach (ages[i]) if (ages[i] < timing.crossing - 50) accept_age(ages[i]);
        bus_note($sformatf("P %0d accepts %0d", now(), step));
      end
      if (step == 2100) begin
        for (int i = 0; i < 4; i++) accept_age(i * 100);
        bus_note($sformatf("P %0d accepts %0d", now(), step));
      end
    end
    bus_zone_stall(1'b0);
    crossing_wait(60);
    accept_age(5);
    bus_note($sformatf("P %0d accepts after", now()));
  endtask

  // Pop the error log while the case runs, noting every entry
  task automatic bus_drain_log();
    logic [31:0] first, detail, status;
    bus_reading = 1'b1;
    while (!bus_stop_reading) begin
      read_register(AK_REG_ERRLOG0, first);
      if (first[31]) begin
        read_register(AK_REG_ERRLOG1, detail);
        bus_note($sformatf("E %0d %0d %0d %0d %0d", now(), first[30:26], first[25:21], first[11:0], detail[15:0]));
      end else begin
        repeat (4) @(posedge clk);
      end
    end
    read_register(AK_REG_ERRLOG_STATUS, status);
    bus_note($sformatf("V lost %0d", status[31:16]));
    bus_reading = 1'b0;
  endtask

  // Zone outputs stalled with the links running, so that their frames wait and then overflow
  task automatic bus_backlog_stall(int count);
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 0;
    ->configure_sinks;
    if (stim_fd != 0) $fwrite(stim_fd, "Z %0d %02x\n", now(), 8'h00);
    bus_note($sformatf("P %0d stall", now()));
    crossing_wait(count);
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 1000000;
    ->configure_sinks;
    if (stim_fd != 0) $fwrite(stim_fd, "Z %0d %02x\n", now(), 8'hFF);
    bus_note($sformatf("P %0d release", now()));
  endtask

  // Hand each link its clusters of a burst, taken into the frame after the next strobe
  for (genvar link = 0; link < 16; link++) begin : g_bus
    initial forever begin
      @(bus_burst);
      for (int hit = 0; hit < BUS_BURST_HITS; hit++)
        g_link[link].model.add_cluster(g_link[link].model.crossing, bus_burst_device[link][hit],
                                       bus_burst_column[link][hit], bus_burst_row[link][hit],
                                       {12'h000, bus_burst_pulse[link][hit]}, 0);
    end
  end

  // Count the merger's moves while the pairs run
  always @(posedge clk) begin
    if (bus_pairs_on && rst_n) begin
      bus_pair_cycles++;
      if (&dut.ak_lb_valid) bus_pair_full++;
      if (dut.ak_mrg_valid && dut.ak_mrg_ready && dut.ak_mrg_clu_valid) bus_pair_moved++;
      if (psel && penable && pready && !pslverr && &dut.ak_lb_valid) begin
        if (pwrite && paddr == AK_REG_TBL_WDATA_HI) bus_writes_full++;
        if (!pwrite && paddr == AK_REG_TBL_RDATA_LO) bus_reads_full++;
      end
    end
  end

  // Log every cycle in which the translator holds an offered beat, with what its ports show of the cause, and
  // the start and end of every translator table read
  int bus_fill = 0, bus_fill_most = 0;
  bit bus_read_prev = 1'b0, bus_write_prev = 1'b0, bus_push_prev = 1'b0, bus_stall_prev = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_fill = 0;
      bus_read_prev = 1'b0;
      bus_write_prev = 1'b0;
      bus_push_prev = 1'b0;
      bus_stall_prev = 1'b0;
    end else if (bus_hold_log) begin
      bit push, pop, stall, read, write;
      push = dut.u_xlt.ak_mrg_valid && dut.u_xlt.ak_mrg_ready;
      pop = dut.u_xlt.ak_xlt_valid && dut.u_xlt.ak_xlt_ready;
      stall = dut.u_xlt.ak_xlt_valid && !dut.u_xlt.ak_xlt_ready;
      read = dut.u_xlt.ak_tbl_req && !dut.u_xlt.ak_tbl_we && dut.u_xlt.ak_tbl_sel <= AK_TBL_XLT_ACTIVE;
      write = dut.u_xlt.ak_tbl_req && dut.u_xlt.ak_tbl_we && dut.u_xlt.ak_tbl_sel == AK_TBL_XLT_SHADOW;
      if (bus_fill > bus_fill_most) bus_fill_most = bus_fill;

      // Note a hold and the table access
      if (dut.u_xlt.ak_mrg_valid && !dut.u_xlt.ak_mrg_ready)
        bus_note($sformatf("H %0d %0d %0d %0d %0d %0d %0d", now(), bus_read_prev, bus_write_prev, bus_push_prev,
                           bus_fill, stall, bus_stall_prev));
      if (read && !bus_read_prev) bus_note($sformatf("J %0d", now()));
      if (read && dut.u_xlt.ak_tbl_ack) bus_note($sformatf("K %0d", now()));

      bus_fill += int'(push) - int'(pop);
      bus_read_prev = read;
      bus_write_prev = write;
      bus_push_prev = push;
      bus_stall_prev = stall;
    end
  end

  // Sixty single-hit clusters on every link in the frame of one crossing, which the merger takes about 960
  // cycles to pass
  task automatic bus_load_burst();
    repeat (2) @(posedge clk);
    for (int link = 0; link < 16; link++) begin
      for (int hit = 0; hit < BUS_BURST_HITS; hit++) begin
        bus_burst_device[link][hit] = 4 * link + test_random.draw(4);
        bus_burst_column[link][hit] = test_random.draw(32);
        bus_burst_row[link][hit] = test_random.draw(256);
        bus_burst_pulse[link][hit] = 4'(1 + test_random.draw(15));
      end
    end
    ->bus_burst;
    fork begin
      wait_strobe();
      bus_burst_strobe = now();
    end join_none
  endtask

  // Shadow write of an entry, then at once a read of the same entry, both chained to the transfer before
  task automatic bus_write_read(int index, logic [63:0] value, bit chained, ref int errors);
    logic [31:0] low, high;
    if (chained) write_register_next(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(index)});
    else write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(index)});
    write_register_next(AK_REG_TBL_WDATA_LO, value[31:0]);
    write_register_next(AK_REG_TBL_WDATA_HI, value[63:32]);
    write_register_next(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(index)});
    read_register_next(AK_REG_TBL_RDATA_LO, low);
    read_register_next(AK_REG_TBL_RDATA_HI, high);
    if ({high, low} != value && errors++ < 5)
      problem($sformatf("shadow entry %0d reads 0x%08x%08x right after its write of 0x%016x at cycle %0d", index,
                        high, low, value, now()));
  endtask

  // Two rounds, each writing one device of every link into the shadow copy beside the bursts and then
  // swapping it in
  task automatic bus_write_load();
    logic [31:0] value;
    int errors = 0, pairs = 0, first;
    longint seen = 0;
    for (int round = 0; round < 2; round++) begin
      int done = 0;
      while (done < BUS_ROUND_ENTRIES) begin
        bit started = 1'b0;

        // Pairs from the commit of a burst's frames until the merger is about to run dry
        wait (bus_burst_strobe != seen);
        seen = bus_burst_strobe;
        while (now() < seen + BUS_PAIRS_FROM) @(posedge clk);
        bus_pairs_on = 1'b1;
        while (done < BUS_ROUND_ENTRIES && now() < seen + BUS_PAIRS_UNTIL) begin
          int link = done % 16;
          int index = link * 128 + 32 * round + done / 16;
          logic [63:0] entry = translator_entry(index);
          bus_write_read(index, entry, started, errors);
          started = 1'b1;
          bus_note($sformatf("T %0d %0d %0d %016x", now(), round, index, entry));
          done++;
          pairs++;
        end
        bus_pairs_on = 1'b0;
      end
      $display("[tb] %s: round %0d, %0d shadow entries written and read back by cycle %0d", test, round, done,
               now());

      // Swap the written copy in a few crossings ahead
      read_register(AK_REG_CROSSING, value);
      first = (value + 3) % 4096;
      write_register(AK_REG_XLT_SWAP_CN, 32'(first));
      write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_SWAP);
      bus_note($sformatf("P %0d swap %0d %0d", now(), round, first));
      bus_swap_wait();
      bus_note($sformatf("P %0d swapped %0d", now(), round));
      $display("[tb] %s: swap from crossing %0d done at cycle %0d", test, first, now());
    end
    bus_note($sformatf("V pairs %0d", pairs));
    bus_note($sformatf("V pair_cycles %0d", bus_pair_cycles));
    bus_note($sformatf("V pair_full %0d", bus_pair_full));
    bus_note($sformatf("V pair_moved %0d", bus_pair_moved));
    bus_note($sformatf("V writes_full %0d", bus_writes_full));
    bus_note($sformatf("V reads_full %0d", bus_reads_full));
    bus_note($sformatf("V fill_most %0d", bus_fill_most));
    $display({"[tb] %s: %0d pairs in %0d cycles, every link backlogged in %0d, a cluster out of the merger in %0d, ",
              "%0d writes and %0d reads made with every link backlogged"}, test, pairs, bus_pair_cycles, bus_pair_full,
             bus_pair_moved, bus_writes_full, bus_reads_full);
    bus_write_done = 1'b1;
  endtask

  task automatic bus_crossing(int crossing);
    if ((test == "top_swap_no_wait" || test == "top_swap_restart") && crossing == 60) bus_swap_no_wait();
    if (test == "top_xlt_readback") begin
      if (crossing == 0) fork bus_readback(); join_none
      if (crossing == crossings - 20) begin
        bus_stop_reading = 1'b1;
        wait (!bus_reading);
      end
    end
    if (test == "top_xlt_write_load") begin
      if (crossing == 10) fork bus_write_load(); join_none
      if (crossing >= BUS_BURST_EVERY && crossing % BUS_BURST_EVERY == 0 && crossing < crossings - 40)
        bus_load_burst();
      if (crossing == crossings - 1 && !bus_write_done) problem("the shadow write rounds did not finish");
    end
    if (test == "top_writer_lag" && crossing == 40) bus_writer_lag();
    if (test == "top_link_backlog") begin
      if (crossing == 30) fork bus_drain_log(); join_none
      if (crossing == 40) bus_backlog_stall(300);
      if (crossing == 400 || crossing == 2500) begin
        link_corrupt[1] = crossing == 400 ? 1000000 : 0;
        ->configure_links;
        bus_note($sformatf("P %0d %s", now(), crossing == 400 ? "corrupt" : "clean"));
      end
      if (crossing == crossings - 20) begin
        bus_stop_reading = 1'b1;
        wait (!bus_reading);
      end
    end
  endtask

  task automatic bus_finish();
    logic [31:0] value;
    for (int link = 0; link < 16; link++) begin
      if (!link_drive[link]) continue;
      for (int offset = 0; offset < 8; offset++) begin
        read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * link + 4 * offset, value);
        bus_note($sformatf("V link%0d_%0d %0d", link, offset, value));
      end
    end
    $fclose(bus_fd);
    bus_fd = 0;
  endtask

  task automatic bus_check();
    run_python("checks of the case", $sformatf(
               "python3 dv/e2e/ak_e2e_bus_check.py %s --case %s --window %0d --period %0d --latency %0d > %s/bus_check.log 2>&1",
               folder, test, window, period, latency, folder), {folder, "/bus_check.log"}, "^\\[bus\\]");
  endtask
