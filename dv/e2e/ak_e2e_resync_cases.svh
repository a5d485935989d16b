// Resync end-marker and strobe-period cases of tb_ak_pdc

  localparam int AK_RESYNC_MAX_TB = 40000;

  int     resync_fd = 0;
  longint resync_cycles = 0;
  int     resync_runs = 0;
  real    resync_mean = 0.25;

  function automatic bit resync_case(string name);
    return name == "top_resync_markers" || name == "top_resync_periods";
  endfunction

  function automatic void resync_note(string text);
    if (resync_fd != 0) $fwrite(resync_fd, "%s\n", text);
  endfunction

  task automatic resync_setup();
    resync_fd = $fopen({folder, "/resync.log"}, "w");
    if (resync_fd == 0) fail($sformatf("cannot write %s/resync.log", folder));
    for (int link = 0; link < 8; link++) begin
      link_drive[link] = 1'b1;
      link_context[link] = link[0];
      link_group[link] = link[1];
      link_offset[link] = test_random.draw(32);
      link_mean[link] = resync_mean;
    end
    translator = 1'b0;
    timing.accept_per_million = 20000;
    timing.accept_age_max = 100;
    check_args = "--resync";
    resync_cycles = (test == "top_resync_markers" ? 2 : 1) * (AK_RESYNC_MAX_TB + 30000);
    resync_note($sformatf("CASE %s %0d %0d", test, period, window));
  endtask

  task automatic resync_arm_restarts();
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

  task automatic resync_traffic(bit on);
    for (int link = 0; link < 16; link++) link_mean[link] = on && link_drive[link] ? resync_mean : 0.0;
    ->configure_links;
    timing.accept_per_million = on ? 20000 : 0;
  endtask

  // Run a resync after light traffic and empty frames, and mark either the first strobe after
  // RESYNC_WAIT_MARK reads 1 or one a number of crossings later
  task automatic resync_run(int hold);
    logic [31:0] value;
    longint written, waiting = -1, restart;
    int crossing_first, crossing_last;

    // Send empty frames on every link
    resync_traffic(1'b0);
    crossing_wait(window + 4);

    // Write the resync and send one accept during it, then poll STATUS past the budget of steps 1 to 7
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_RESYNC);
    written = now();
    resync_arm_restarts();
    accept_age(20 + test_random.draw(40));
    resync_note($sformatf("RESYNC %0d %0d", written, timing.period));
    $display("[tb] resync %0d written at cycle %0d, period %0d", resync_runs, written, timing.period);
    do begin
      repeat (5) @(posedge clk);
      read_register(AK_REG_STATUS, value);
      if (value[AK_STATUS_RESYNC_WAIT_MARK]) waiting = now();
    end while (waiting < 0 && now() < written + AK_RESYNC_MAX_TB + 4);
    if (waiting < 0) begin
      problem($sformatf("period %0d: STATUS 0x%03x at cycle %0d, %0d cycles after the resync write, %s",
                        timing.period, value, now(), now() - written, "without RESYNC_WAIT_MARK"));
      while (waiting < 0 && now() < written + AK_RESYNC_MAX_TB + 5000) begin
        repeat (100) @(posedge clk);
        read_register(AK_REG_STATUS, value);
        if (value[AK_STATUS_RESYNC_WAIT_MARK]) waiting = now();
      end
    end
    if (!value[AK_STATUS_RESYNC_BUSY])
      problem($sformatf("STATUS 0x%03x waiting for the mark without RESYNC_BUSY", value));
    if (waiting >= 0 && stim_fd != 0) $fwrite(stim_fd, "M %0d\n", waiting);
    resync_note($sformatf("WAIT %0d %0d", waiting, value));
    if (waiting >= 0)
      $display("[tb] resync %0d: RESYNC_WAIT_MARK read 1 %0d cycles after the write", resync_runs, waiting - written);
    else
      $display("[tb] resync %0d: RESYNC_WAIT_MARK never read 1, STATUS 0x%03x", resync_runs, value);

    // Mark a strobe, at once or held back
    if (hold > 0) begin
      crossing_wait(hold);
      read_register(AK_REG_STATUS, value);
      if (!value[AK_STATUS_RESYNC_WAIT_MARK] || !value[AK_STATUS_RESYNC_BUSY])
        problem($sformatf("STATUS 0x%03x %0d crossings after RESYNC_WAIT_MARK, before the mark", value, hold));
    end
    // Wait for the marked strobe itself, since a strobe raised at the current edge goes out unmarked
    timing.mark_every = 1;
    do @(posedge clk); while (!(strobe && mark));
    timing.mark_every = 0;
    restart = now();
    resync_note($sformatf("MARK %0d %0d", restart, hold));
    $display("[tb] resync %0d: marked strobe at cycle %0d, %0d crossings held back", resync_runs, restart, hold);

    // Check the values after the restart, before the links send again
    repeat (40) @(posedge clk);
    crossing_first = timing.crossing;
    read_register(AK_REG_CROSSING, value);
    crossing_last = timing.crossing;
    if (value + 1 < crossing_first || value > crossing_last)
      problem($sformatf("CROSSING reads %0d after the restart, %0d strobes since the marked one", value,
                        crossing_last));
    read_register(AK_REG_STATUS, value);
    if (value[AK_STATUS_RESYNC_BUSY] || value[AK_STATUS_RESYNC_WAIT_MARK] || !value[AK_STATUS_READY])
      problem($sformatf("STATUS 0x%03x after the restart", value));
    read_register(AK_REG_IRQ_STATUS, value);
    if (!value[AK_IRQ_RESYNC_DONE]) problem("IRQ_STATUS.RESYNC_DONE clear after the restart");
    write_register(AK_REG_IRQ_STATUS, 32'h1 << AK_IRQ_RESYNC_DONE);
    read_register(AK_REG_STORE_USED, value);
    if (value != 0) problem($sformatf("STORE_USED %0d after the restart", value));
    read_register(AK_REG_RETIRED, value);
    if (value != 0) problem($sformatf("RETIRED %0d after the restart", value));
    resync_note($sformatf("RESTART %0d", now()));
    resync_runs++;

    // Start light traffic again
    resync_traffic(1'b1);
  endtask

  task automatic resync_crossing(int crossing);
    if (crossing == 0) limit += resync_cycles;
    if (test == "top_resync_markers") begin
      if (crossing == 150) resync_run(0);
      if (crossing == 400) resync_run(100 + test_random.draw(100));
    end
    if (test == "top_resync_periods" && crossing == 100) resync_run(0);
  endtask

  task automatic resync_finish();
    resync_note($sformatf("RUNS %0d", resync_runs));
    if (resync_runs != (test == "top_resync_markers" ? 2 : 1))
      problem($sformatf("%0d resyncs run in %s", resync_runs, test));
    $fclose(resync_fd);
    resync_fd = 0;
  endtask

  task automatic resync_check();
    run_python("end markers of the resync", $sformatf(
               "python3 dv/e2e/ak_e2e_resync_check.py %s --window %0d --period %0d > %s/resync_check.log 2>&1",
               folder, window, period, folder), {folder, "/resync_check.log"}, "^\\[resync\\]");
  endtask
