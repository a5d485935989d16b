// Writer-lag wrap, WINDOW change and adopt-mode frame-end cases of tb_ak_pdc

  localparam int WINDOW_ENGINE_FIXED = 40;
  localparam int WINDOW_CATCH_UP_FIXED = 56;
  localparam int WINDOW_TRANSPORT = 64;
  localparam int WINDOW_STARVE = 16;
  localparam int WINDOW_ZONE_SLACK = 64;

  int     window_fd = 0;
  longint window_cycles = 0;
  bit     window_done = 1'b0;
  bit     window_links_on = 1'b1;
  event   window_links;
  longint window_ends = 0;
  longint window_last_end = 0;
  longint window_strobes = 0;
  int     window_stall = 4200;
  int     window_stall_from = 40;
  int     window_lag = 0;
  int     window_back = 0;
  int     window_after = 400;
  int     window_tail = 200;
  int     window_drops = 8;
  int     window_return = 0;
  int     window_catch_up_period = 0;
  int     window_tail_period = 0;
  int     window_stopped_wait = 100;
  bit     window_accepts = 1'b1;
  longint window_released = 0;
  int     window_rewrite_from = 303;
  int     window_swap_at = 885;
  int     window_swap_first = 985;

  function automatic bit window_lag_case(string name);
    return name == "top_lag_wrap" || name == "top_lag_wrap_running" || name == "top_lag_stall_long"
           || name == "top_stall_traffic" || name == "top_stall_traffic_wrap" || name == "top_stall_swap";
  endfunction

  function automatic bit window_case(string name);
    return window_lag_case(name) || name == "top_window_lower" || name == "top_adopt_reject";
  endfunction

  // Claim the case before any process starts. The main process takes an unknown name as a front-end
  // case, and fails it unless front_cases is set by then.
  function automatic bit window_claim();
    string name;
    if ($value$plusargs("test=%s", name) && window_case(name)) front_cases = 1'b1;
    return front_cases;
  endfunction

  bit window_claimed = window_claim();

  function automatic void window_note(string text);
    if (window_fd != 0) $fwrite(window_fd, "%s\n", text);
  endfunction

  // Stop or restart the frames of the link models, leaving the port driven
  for (genvar link = 0; link < 16; link++) begin : g_window
    initial forever begin
      @(window_links);
      g_link[link].model.enable = window_links_on && link_drive[link];
    end
  end

  // Count end markers on zone 0 and strobes after the release edge. Every crossing ends with one end marker,
  // in order, so the count names the newest closed crossing.
  always @(posedge clk) begin
    if (window_claimed && rst_n) begin
      if (zone_tvalid[0] && zone_tready[0] && zone_tlast[0]) begin
        window_ends++;
        window_last_end = now();
      end
      if (strobe && release_cycle != 0) window_strobes++;
    end
  end

  task automatic window_setup();
    window_fd = $fopen({folder, "/window.log"}, "w");
    if (window_fd == 0) fail($sformatf("cannot write %s/window.log", folder));
    window_note($sformatf("CASE %s", test));
    case (test)
      "top_lag_wrap", "top_lag_wrap_running", "top_lag_stall_long": begin
        void'($value$plusargs("stall=%d", window_stall));
        void'($value$plusargs("catch_up_period=%d", window_catch_up_period));
        void'($value$plusargs("tail_period=%d", window_tail_period));
        link_drive[0] = 1'b1;
        link_mean[0] = 0.0;
        if (test != "top_lag_wrap") window_tail = 1100;
        window_accepts = test != "top_lag_stall_long";
      end

      // Every link sends clusters through the stall. The stall lasts until the lag surely reaches its target,
      // since up to WINDOW_ZONE_SLACK closed crossings can wait in the zone FIFOs.
      "top_stall_traffic", "top_stall_traffic_wrap", "top_stall_swap": begin
        void'($value$plusargs("lag=%d", window_lag));
        window_stall = window_lag + WINDOW_ZONE_SLACK;
        window_stall_from = 4;

        // Stall for a given number of strobes, the lag target then being what the zone FIFOs leave of it
        if ($value$plusargs("stall=%d", window_stall)) window_lag = window_stall - WINDOW_ZONE_SLACK;
        void'($value$plusargs("stall_from=%d", window_stall_from));
        void'($value$plusargs("rewrite_from=%d", window_rewrite_from));
        void'($value$plusargs("swap_at=%d", window_swap_at));
        void'($value$plusargs("swap_first=%d", window_swap_first));
        window_catch_up_period = 64;
        window_tail_period = 12;
        window_back = 49;
        window_tail = 300;
        window_accepts = 1'b0;
        for (int link = 0; link < 16; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = test == "top_stall_swap" ? 1'b0 : link[0];
          link_group[link] = test == "top_stall_swap" ? 1'b0 : link[1];
          link_mean[link] = 0.3;
        end
        window_note($sformatf("V lag %0d", window_lag));
      end
      "top_window_lower": begin
        void'($value$plusargs("drops=%d", window_drops));
        for (int link = 0; link < 16; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_group[link] = link[1];
          link_mean[link] = 0.6;
        end
        timing.accept_age_max = 200;
      end
      default: begin
        link_drive[7] = 1'b1;
        link_mean[7] = 0.0;
        front_ts_slip[7] = 2;
        front_ts_slip_from[7] = 0;
        timing.accept_per_million = 0;
      end
    endcase

    // Budgets of the lag cases
    if (window_lag_case(test)) begin
      timing.accept_per_million = 0;
      if (window_back == 0) window_back = window + 2;
      window_cycles = longint'(window_stall + window_after + 2) * (WINDOW_CATCH_UP_FIXED + 2 * WINDOW_STARVE)
                      + longint'(1024 - latency) * (WINDOW_ENGINE_FIXED + 2 * WINDOW_STARVE) + 10000;

      // Wait for the return as long as the reference allows for the catch-up with the strobe stopped. With it
      // running the reference gives no bound, because a gap between end markers may be longer than the period.
      if (test != "top_lag_wrap") begin
        window_return = int'(longint'(window_stall + 2) * (WINDOW_CATCH_UP_FIXED + 2 * WINDOW_STARVE)
                             / (window_catch_up_period != 0 ? window_catch_up_period : period));
        void'($value$plusargs("tail=%d", window_tail));
        void'($value$plusargs("return=%d", window_return));
      end
    end
    ->configure_links;
    $display("[tb] %s: links set up at cycle %0d", test, now());
  endtask

  function automatic void window_zones(logic [7:0] ready);
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = ready[zone] ? 1000000 : 0;
    ->configure_sinks;
    if (stim_fd != 0) $fwrite(stim_fd, "Z %0d %02x\n", now(), ready);
  endfunction

  task automatic window_busy(string tag);
    logic [31:0] status;
    read_register(AK_REG_STATUS, status);
    window_note($sformatf("B %0d %0d %0d %s %0d %0d", now(), busy, status[AK_STATUS_L1_BUSY], tag,
                          status[AK_STATUS_MRG_BUSY], status[AK_STATUS_BUSY]));
    $display("[tb] %s: ak_busy_o %0d, STATUS.L1_BUSY %0d (%s)", test, busy, status[AK_STATUS_L1_BUSY], tag);
  endtask

  function automatic void window_caught(string how);
    window_note($sformatf("P %0d caught", now()));
    if (stim_fd != 0) $fwrite(stim_fd, "C %0d\n", now());
    $display("[tb] %s: crossing %0d closed at cycle %0d, %s", test, window_ends - 1, now(), how);
  endfunction

  // Cycles without an end marker after which the writer counts as stopped, four gaps of the catch-up and the
  // transport
  function automatic longint window_quiet_limit();
    return 4 * (WINDOW_CATCH_UP_FIXED + 2 * WINDOW_STARVE) + WINDOW_TRANSPORT;
  endfunction

  // Change the strobe period. The interval up to the next strobe keeps the old one.
  function automatic void window_period(int value, string phase);
    if (value == 0) return;
    timing.period = value;
    window_note($sformatf("P %0d period %0d", now(), value));
    $display("[tb] %s: strobe period %0d from cycle %0d (%s)", test, value, now(), phase);
  endfunction

  // Stall every zone output for the crossings of the stall, then release them for good with the strobe running
  task automatic window_stall_release();
    int step;
    int every = window_stall > 20000 ? 10000 : 1000;
    repeat (window_stall_from) wait_strobe();

    // Stall every zone output
    window_zones(8'h00);
    window_note($sformatf("P %0d stall", now()));
    $display("[tb] %s: zone outputs stalled at cycle %0d for %0d crossings", test, now(), window_stall);
    for (step = 0; step < window_stall; step++) begin
      wait_strobe();
      if ((step + 1) % every == 0)
        $display("[tb] %s: %0d crossings of stall, %0d end markers on zone 0", test, step + 1, window_ends);
    end
    window_busy("stalled");

    // Release for good, with the strobe running
    window_zones(8'hFF);
    window_released = now();
    window_note($sformatf("P %0d release", now()));
    window_period(window_catch_up_period, "catch-up");
    $display("[tb] %s: zone outputs released at cycle %0d, crossing %0d, %0d end markers", test, now(),
             window_strobes, window_ends);
  endtask

  // Send accepts of young crossings with the strobe running, then note the counts for the checker
  task automatic window_accept_tail();
    window_note($sformatf("P %0d resume", now()));
    window_period(window_tail_period, "tail");
    for (int step = 0; step < window_tail; step++) begin
      wait_strobe();
      if (window_accepts && step % 20 == 5) begin
        accept_age(2 + step % 7);
        accept_age(window + 4);
      end
    end
    window_busy("end");
    if (test == "top_stall_swap") window_swap_end();
    window_note($sformatf("V ends %0d", window_ends));
    window_note($sformatf("V strobes %0d", window_strobes));
  endtask

  // Stop the strobe for the catch-up once the zones have run window_after crossings after the release
  task automatic window_catch_up_stopped();
    longint current, quiet_limit;
    for (int step = 0; step < window_after; step++) begin
      wait_strobe();
      if (step % 100 == 99) $display("[tb] %s: %0d crossings after the release, %0d crossings not closed", test,
                                     step + 1, window_strobes - window_ends);
    end

    // Stop the strobe and wait while end markers keep coming within the reference's gap
    @(posedge clk);
    timing.running = 1'b0;
    current = window_strobes;
    window_note($sformatf("P %0d stop", now()));
    window_note($sformatf("V current %0d", current));
    window_note($sformatf("V behind %0d", current - window_ends));
    $display("[tb] %s: strobe stopped at crossing %0d, %0d crossings not closed", test, current,
             current - window_ends);
    quiet_limit = window_quiet_limit();
    while (window_ends < current && now() - window_last_end <= quiet_limit) @(posedge clk);
    if (window_ends >= current) window_caught("strobe stopped");
    else $display("[tb] %s: no end marker for %0d cycles with %0d crossings not closed", test, quiet_limit,
                  current - window_ends);

    // Let the expiry engine pass every crossing that came due, one pass at a time
    repeat ((1024 - latency) * (WINDOW_ENGINE_FIXED + 2 * WINDOW_STARVE) + 100) @(posedge clk);
    window_busy("settled");
    timing.running = 1'b1;
  endtask

  // Keep the strobe running until the crossings not closed fit the window again, or until the writer has stopped.
  // Where the case has accepts, send them while the writer is far past its lag limit, and one below the limit
  // that waits for its open crossing.
  task automatic window_catch_up_running(output bit stopped);
    longint behind, quiet;
    bit below = 1'b0;
    int step = 0;
    do begin
      wait_strobe();
      step++;
      behind = window_strobes - window_ends;
      quiet = now() - (window_last_end > window_released ? window_last_end : window_released);
      if (step == 100 || step == 600) begin
        if (window_accepts) begin
          accept_age(5);
          accept_age(window + 4);
        end
        window_busy("lagging");
      end
      if (!below && behind < 1500) begin
        below = 1'b1;
        if (window_accepts) accept_age(3);
        window_busy("lagging");
      end
      if (step % 2000 == 0) $display("[tb] %s: %0d crossings after the release, %0d crossings not closed", test,
                                     step, behind);
    end while (behind > window_back && step < window_return && quiet <= window_quiet_limit());
    window_note($sformatf("V return_budget %0d", window_return));
    stopped = behind > window_back && quiet > window_quiet_limit();
    if (behind <= window_back) begin
      window_caught($sformatf("%0d crossings after the release", step));
      window_busy("back");
    end else if (stopped) begin
      window_note($sformatf("P %0d stopped", now()));
      window_note($sformatf("V stopped_behind %0d", behind));
      $display("[tb] %s: no end marker since cycle %0d, %0d crossings not closed, %0d crossings after the release",
               test, window_last_end, behind, step);
    end else begin
      $display("[tb] %s: %0d crossings not closed after %0d crossings with the strobe running", test, behind, step);
    end
  endtask

  // Keep the strobe running for a while after the writer stopped, and count the end markers that still come
  task automatic window_stopped_tail();
    longint ends = window_ends;
    repeat (window_stopped_wait) wait_strobe();
    window_note($sformatf("V stopped_ends %0d", window_ends - ends));
    $display("[tb] %s: %0d end markers on zone 0 in the %0d crossings after the stop", test, window_ends - ends,
             window_stopped_wait);
    window_busy("lagging");
  endtask

  // New value of a translator entry, with X base, Y base and zone boundary all different from the old one
  function automatic logic [63:0] window_new_entry(int index);
    logic [63:0] old = translator_written.exists(index) ? translator_written[index] : 64'h0;
    logic [63:0] entry;
    do entry = translator_entry(index);
    while (entry[14:0] == old[14:0] || entry[29:15] == old[29:15] || entry[44:36] == old[44:36]);
    return entry;
  endfunction

  task automatic window_wait_crossing(int crossing);
    while (window_strobes < crossing) wait_strobe();
  endtask

  // Rewrite entries of the driven links in the shadow copy at the APB rate until the crossing before the swap
  // request, then request the swap. A table write takes 7 bus cycles with its low word, so at period 8 only
  // about a third of the 2,048 entries fit between the default crossings. The rewrite therefore takes blocks of
  // eight columns from each link in turn and from each of its devices in turn. An entry left out still holds
  // zero in the new copy, which tells the copies apart as well.
  task automatic window_swap();
    logic [31:0] status;
    logic [63:0] entry;
    longint started;
    int entries = 0, block = 0;
    window_wait_crossing(window_rewrite_from);
    started = now();
    window_note($sformatf("P %0d rewrite", now()));
    $display("[tb] %s: shadow copy rewrite from crossing %0d at cycle %0d", test, window_strobes, now());
    while (block < 16 && window_strobes < window_swap_at - 1) begin
      for (int link = 0; link < 16 && window_strobes < window_swap_at - 1; link++) begin
        int first = link * 128 + 32 * (block % 4) + 8 * (block / 4);
        if (!link_drive[link]) continue;
        write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'(first)});
        for (int index = first; index < first + 8; index++) begin
          entry = window_new_entry(index);
          write_register_next(AK_REG_TBL_WDATA_LO, entry[31:0]);
          write_register_next(AK_REG_TBL_WDATA_HI, entry[63:32]);
          entries++;
        end
      end
      block++;
    end
    window_note($sformatf("V rewrite_entries %0d", entries));
    window_note($sformatf("V rewrite_cycles %0d", now() - started));
    $display("[tb] %s: %0d shadow entries written in %0d cycles, done at crossing %0d", test, entries, now() - started,
             window_strobes);

    // Request the swap at its crossing
    window_wait_crossing(window_swap_at);
    @(posedge clk);
    write_register(AK_REG_XLT_SWAP_CN, 32'(window_swap_first));
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_SWAP);
    window_note($sformatf("P %0d swap %0d", now(), window_swap_first));
    read_register(AK_REG_STATUS, status);
    if (!status[AK_STATUS_SWAP_PENDING]) problem("STATUS.SWAP_PENDING clear after CTRL.SWAP");
    $display("[tb] %s: swap from crossing %0d requested at crossing %0d, cycle %0d", test, window_swap_first,
             window_strobes, now());
  endtask

  // The swap is done once the writer has caught up
  task automatic window_swap_end();
    logic [31:0] status, irq_status;
    read_register(AK_REG_STATUS, status);
    read_register(AK_REG_IRQ_STATUS, irq_status);
    window_note($sformatf("V swap_pending %0d", status[AK_STATUS_SWAP_PENDING]));
    window_note($sformatf("V swap_done_irq %0d", irq_status[AK_IRQ_SWAP_DONE]));
    $display("[tb] %s: at the end STATUS.SWAP_PENDING %0d, IRQ_STATUS.SWAP_DONE %0d", test,
             status[AK_STATUS_SWAP_PENDING], irq_status[AK_IRQ_SWAP_DONE]);
  endtask

  task automatic window_lag_wrap();
    bit stopped = 1'b0;
    if (test == "top_stall_swap") fork window_swap(); join_none
    window_stall_release();
    if (test == "top_lag_wrap") window_catch_up_stopped();
    else window_catch_up_running(stopped);
    if (stopped) window_stopped_tail();
    else window_accept_tail();

    // End the run with the tail, because its length is only a budget for the catch-up
    if (test != "top_lag_wrap") crossings = int'(window_strobes) + 2;
  endtask

  // Stop every link after a strobe and lower WINDOW while the last frames arrive, then restart the links
  task automatic window_lower();
    int targets[] = '{1, 3, 1, 2};
    repeat (60) wait_strobe();
    for (int drop = 0; drop < window_drops; drop++) begin
      int target = targets[drop % 4];
      int delay = 30 + test_random.draw(11);

      // Clusters in the last frames only
      wait_strobe();
      @(posedge clk);
      for (int link = 0; link < 16; link++) link_mean[link] = 0.0;
      ->configure_links;
      wait_strobe();
      @(posedge clk);
      window_links_on = 1'b0;
      ->window_links;
      window_note($sformatf("P %0d stop", now()));

      // Lower the window while their crossings are open
      repeat (delay - 1) @(posedge clk);
      write_register(AK_REG_WINDOW, 32'(target));
      window_note($sformatf("P %0d lower %0d", now(), target));
      $display("[tb] %s: WINDOW 8 to %0d at cycle %0d, %0d cycles after the links stopped", test, target, now(),
               delay);
      repeat (12) wait_strobe();
      write_register(AK_REG_WINDOW, 32'(window));
      window_note($sformatf("P %0d restore", now()));

      // Restart the links, which the parsers adopt again
      repeat (4) wait_strobe();
      repeat (3) @(posedge clk);
      write_register(AK_REG_LINK_ENABLE, 32'h0);
      write_register(AK_REG_LINK_ENABLE, 32'hFFFF);
      for (int link = 0; link < 16; link++) link_mean[link] = 0.6;
      ->configure_links;
      window_links_on = 1'b1;
      ->window_links;
      window_note($sformatf("P %0d restart", now()));
      repeat (40) wait_strobe();
    end
  endtask

  // A two-hit cluster in frame s of link 7, whose markers adopt mode rejects, then eight empty frames and
  // one hit. Hits name their own crossing, and the link's markers name the crossing two ahead.
  task automatic window_adopt_reject();
    int rounds = 4;
    repeat (30) wait_strobe();
    for (int round = 0; round < rounds; round++) begin
      int crossing, device, column, single_device, single_column, single_row;
      logic [15:0] pulses, single;
      wait_strobe();
      @(posedge clk);
      crossing = link_crossing(7);
      device = 28 + test_random.draw(4);
      column = test_random.draw(32);
      pulses = {8'h00, 4'(1 + test_random.draw(15)), 4'(1 + test_random.draw(15))};
      front_cluster(7, crossing - 2, device, column, 50, pulses, 0);
      window_note($sformatf("K %0d %0d %0d %0d %0d 50 %04x", now(), crossing, window_strobes, device, column, pulses));
      $display("[tb] %s: cluster of rows 50 and 51 in the frame of crossing %0d", test, crossing);
      repeat (9) wait_strobe();
      @(posedge clk);
      single_device = 28 + test_random.draw(4);
      single_column = test_random.draw(32);
      single_row = 100 + test_random.draw(100);
      single = {12'h000, 4'(1 + test_random.draw(15))};
      front_cluster(7, link_crossing(7) - 2, single_device, single_column, single_row, single, 0);
      window_note($sformatf("J %0d %0d %0d %0d %0d %0d %04x", now(), link_crossing(7), window_strobes,
                            single_device, single_column, single_row, single));
      repeat (3) wait_strobe();
      accept_age(12);
      repeat (10) wait_strobe();
    end
  endtask

  initial begin
    if (window_claimed) begin
      wait (release_cycle != 0);
      window_setup();
      wait (timing.running);
      limit += window_cycles;
      case (test)
        "top_window_lower": window_lower();
        "top_adopt_reject": window_adopt_reject();
        default: window_lag_wrap();
      endcase
      window_done = 1'b1;
      window_note($sformatf("P %0d done", now()));
      $display("[tb] %s: case done at cycle %0d", test, now());
    end
  end

  // Run the checks of the case once the logs are closed. The WINDOW, adopt-mode and traffic-stall checks read
  // the model's expectation, so the model runs first for them, and the main process then takes its output.
  initial begin
    if (window_claimed) begin
      @(collect_links);
      if (!window_done) problem($sformatf("%s did not finish within %0d crossings", test, crossings));
      window_note($sformatf("V starve %0d", WINDOW_STARVE));
      $fclose(window_fd);
      window_fd = 0;
      if (test == "top_window_lower" || test == "top_adopt_reject" || test == "top_stall_traffic"
          || test == "top_stall_traffic_wrap" || test == "top_stall_swap") begin
        run_python("model", $sformatf(
                   "python3 dv/refmodel/ak_model.py %s/stim.log -o %s/expected.json > %s/model.log 2>&1", folder,
                   folder, folder), {folder, "/model.log"},
                   "^\\[model\\] (read|timeline|close|writer|trigger|store|events|variant|APB)");
        model_done = 1'b1;
      end
      run_python("checks of the case", $sformatf(
                 "python3 dv/e2e/ak_e2e_window_check.py %s --case %s --window %0d --period %0d --latency %0d > %s/window_check.log 2>&1",
                 folder, test, window, period, latency, folder), {folder, "/window_check.log"}, "^\\[window\\]");
    end
  end
