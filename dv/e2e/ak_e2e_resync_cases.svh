// Resync end-marker and strobe-period cases of tb_ak_pdc

  localparam int AK_RESYNC_MAX_TB = 40000;

  int     resync_fd = 0;
  longint resync_cycles = 0;
  int     resync_runs = 0;
  int     resync_links = 8;
  real    resync_mean = 0.25;
  int     resync_accept_rate = 20000;

  // Distances from the marked strobe to the next CTRL.RESYNC write, in edges
  int     resync_distances[$] = '{0, 1, 2, 3, 4, 30, 13, 40, 6};
  longint resync_written = -1;

  // Distance that writes CTRL.RESYNC once every frame of crossing 0 is in, and none of crossing 1
  localparam int RESYNC_AFTER_ZERO = -2;

  function automatic bit resync_case(string name);
    case (name)
      "top_resync_markers", "top_resync_periods", "top_resync_again", "top_resync_old_zero",
      "top_resync_zero_again", "top_resync_zero_wrap": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void resync_note(string text);
    if (resync_fd != 0) $fwrite(resync_fd, "%s\n", text);
  endfunction

  task automatic resync_setup();
    resync_fd = $fopen({folder, "/resync.log"}, "w");
    if (resync_fd == 0) fail($sformatf("cannot write %s/resync.log", folder));

    // Draw the strobe period and the window of the restarts behind a crossing 0
    timing.accept_age_max = 100;
    case (test)
      "top_resync_zero_again": begin
        resync_links = 16;
        resync_mean = 0.3;
        resync_accept_rate = 166667;
        period = 34 + test_random.draw(17);
        window = 4 + test_random.draw(7);
        latency = 40;
        timing.accept_age_max = latency - 2;
      end
      "top_resync_zero_wrap": begin
        resync_links = 16;
        resync_mean = 0.4;
        period = 8;
        window = 2 + test_random.draw(9);
        latency = 100;
        timing.accept_age_max = latency - 2;
      end
      default: ;
    endcase
    timing.period = period;

    for (int link = 0; link < resync_links; link++) begin
      link_drive[link] = 1'b1;
      link_context[link] = link[0];
      link_group[link] = link[1];
      link_offset[link] = test_random.draw(32);
      link_mean[link] = resync_mean;
    end
    translator = 1'b0;
    timing.accept_per_million = resync_accept_rate;
    check_args = "--resync";
    case (test)
      "top_resync_markers": resync_cycles = 2 * (AK_RESYNC_MAX_TB + 30000);
      "top_resync_again": resync_cycles = resync_distances.size() * (AK_RESYNC_MAX_TB + 10000);
      "top_resync_old_zero", "top_resync_zero_again": resync_cycles = 2 * (AK_RESYNC_MAX_TB + 10000);
      default: resync_cycles = AK_RESYNC_MAX_TB + 30000;
    endcase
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
    timing.accept_per_million = on ? resync_accept_rate : 0;
  endtask

  // Write CTRL.RESYNC, arm the restarts of the links and the timing, and send one accept during the resync
  task automatic resync_write();
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_RESYNC);
    resync_begun();
  endtask

  task automatic resync_begun();
    resync_written = now();
    resync_arm_restarts();
    accept_age(20 + test_random.draw(40));
    resync_note($sformatf("RESYNC %0d %0d", resync_written, timing.period));
    $display("[tb] resync %0d written at cycle %0d, period %0d", resync_runs, resync_written, timing.period);
  endtask

  // Poll STATUS past the budget of steps 1 to 7, and log the read that shows RESYNC_WAIT_MARK
  task automatic resync_wait_mark();
    logic [31:0] value;
    longint waiting = -1;
    do begin
      repeat (5) @(posedge clk);
      read_register(AK_REG_STATUS, value);
      if (value[AK_STATUS_RESYNC_WAIT_MARK]) waiting = now();
    end while (waiting < 0 && now() < resync_written + AK_RESYNC_MAX_TB + 4);
    if (waiting < 0) begin
      problem($sformatf("period %0d: STATUS 0x%03x at cycle %0d, %0d cycles after the resync write, %s",
                        timing.period, value, now(), now() - resync_written, "without RESYNC_WAIT_MARK"));
      while (waiting < 0 && now() < resync_written + AK_RESYNC_MAX_TB + 5000) begin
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
      $display("[tb] resync %0d: RESYNC_WAIT_MARK read 1 %0d cycles after the write", resync_runs,
               waiting - resync_written);
    else
      $display("[tb] resync %0d: RESYNC_WAIT_MARK never read 1, STATUS 0x%03x", resync_runs, value);
  endtask

  // Check the values after the restart. STORE_USED is 0 only while the links send empty frames, since the
  // first hits of the new run are written within 40 cycles at the shortest periods.
  task automatic resync_restarted(longint restart, bit quiet);
    logic [31:0] value;
    int crossing_first, crossing_last;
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
    if (quiet && value != 0) problem($sformatf("STORE_USED %0d after the restart", value));
    read_register(AK_REG_RETIRED, value);
    if (value != 0) problem($sformatf("RETIRED %0d after the restart", value));
    resync_note($sformatf("RESTART %0d", now()));
    resync_runs++;
  endtask

  // Run a resync after light traffic and empty frames, and mark either the first strobe after
  // RESYNC_WAIT_MARK reads 1 or one a number of crossings later
  task automatic resync_run(int hold);
    logic [31:0] value;
    longint restart;

    // Send empty frames on every link
    resync_traffic(1'b0);
    crossing_wait(window + 4);
    resync_write();
    resync_wait_mark();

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
    resync_restarted(restart, 1'b1);

    // Start light traffic again
    resync_traffic(1'b1);
  endtask

  // Frame queues of the link models, sampled between edges
  bit resync_queue_empty[16];

  for (genvar link = 0; link < 16; link++) begin : g_resync_queue
    always @(negedge clk) resync_queue_empty[link] = g_link[link].model.words.size() == 0;
  end

  // Called at the edge that samples the strobe of a crossing 0. The links queue their frames of crossing 0
  // at the next strobe, and the CTRL.RESYNC write completes 12 edges after the last of their markers has
  // reached the port, before any marker of crossing 1 can, so step 1 commits every frame of crossing 0 and
  // none of crossing 1.
  task automatic resync_after_zero(output longint written);
    longint strobe_one, arrived;
    bit sending;

    // Wait for every driven link to send its frame of crossing 0
    wait_strobe();
    strobe_one = now();
    do begin
      @(posedge clk);
      sending = 1'b0;
      for (int link = 0; link < 16; link++) sending |= link_drive[link] && !resync_queue_empty[link];
    end while (sending);

    // A word popped at an edge is at the port one edge later, and its last bits one more at a bit offset
    arrived = now() + 1;
    repeat (10) @(posedge clk);
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_RESYNC);
    written = apb.done_at;
    resync_note($sformatf("ZERO %0d %0d %0d", strobe_one, arrived, written));
    $display("[tb] resync %0d: frames of crossing 0 at the port by cycle %0d, CTRL.RESYNC written at cycle %0d",
             resync_runs, arrived, written);
    if (written - arrived < 12)
      problem($sformatf("CTRL.RESYNC written at cycle %0d, %0d edges after the frames of crossing 0, where 12 %s",
                        written, written - arrived, "were meant"));
    if (written > strobe_one + timing.period)
      problem($sformatf("CTRL.RESYNC written at cycle %0d, after the frames of crossing 1 began at cycle %0d",
                        written, strobe_one + timing.period));
  endtask

  // Called at the edge that samples a strobe: mark the next strobe, send an accept with it when asked, and
  // complete a CTRL.RESYNC write a number of edges after it, or after the frames of crossing 0. A write at the
  // marked edge itself falls in the resync that the strobe ends, so it is ignored.
  task automatic resync_mark_again(int distance, bit accept_with_mark, output longint restart);
    logic [31:0] value;
    longint written = -1;
    int cid;

    timing.mark_every = 1;
    fork
      begin
        repeat (timing.period) @(posedge clk);
        restart = now();
        if (!(strobe && mark)) problem($sformatf("no marked strobe at cycle %0d", restart));
        timing.mark_every = 0;
      end
      if (accept_with_mark) begin
        repeat (timing.period - 2) @(posedge clk);
        @(negedge clk);
        cid = test_random.draw(1024);
        timing.accept(cid);
      end
      if (distance >= 0) begin
        repeat (timing.period + distance - 3) @(posedge clk);
        write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_RESYNC);
        written = apb.done_at;
      end
      if (distance == RESYNC_AFTER_ZERO) begin
        repeat (timing.period) @(posedge clk);
        resync_after_zero(written);
      end
    join
    resync_note($sformatf("MARK %0d 0", restart));
    $display("[tb] resync %0d: marked strobe at cycle %0d%s", resync_runs, restart,
             accept_with_mark ? $sformatf(", with an accept for crossing id %0d", cid) : "");
    if (distance == -1) begin
      resync_restarted(restart, 1'b0);
      return;
    end
    $display("[tb] resync %0d: CTRL.RESYNC written at cycle %0d, %0d edges after the marked strobe", resync_runs,
             written, written - restart);
    if (distance >= 0 && written - restart != distance)
      problem($sformatf("CTRL.RESYNC written %0d edges after the marked strobe, where %0d were meant",
                        written - restart, distance));

    // The restart, and the second resync unless its write fell on the marked edge
    if (distance == 0) begin
      resync_note($sformatf("IGNORED %0d", written));
      resync_restarted(restart, 1'b0);
      return;
    end
    resync_begun();

    // Write again when the block has ignored the write, so that the next distance still follows a restart
    read_register(AK_REG_STATUS, value);
    if (!value[AK_STATUS_RESYNC_BUSY]) begin
      problem($sformatf("STATUS 0x%03x after a CTRL.RESYNC write %0d edges after the restart at cycle %0d", value,
                        distance, restart));
      resync_note($sformatf("IGNORED %0d", written));
      resync_write();
    end
    read_register(AK_REG_IRQ_STATUS, value);
    if (!value[AK_IRQ_RESYNC_DONE]) problem("IRQ_STATUS.RESYNC_DONE clear after the restart");
    write_register(AK_REG_IRQ_STATUS, 32'h1 << AK_IRQ_RESYNC_DONE);
    resync_note($sformatf("RESTART %0d", now()));
    resync_runs++;
  endtask

  // Accepts of the newest crossings and of older ones, a crossing apart
  task automatic resync_accepts();
    for (int age = 0; age <= window + 2; age += 3) begin
      accept_age(age);
      crossing_wait(1);
    end
    accept_age(window + 20 + test_random.draw(60));
  endtask

  // Resyncs in a chain, each CTRL.RESYNC written at its distance after the marked strobe of the one before
  task automatic resync_again();
    longint restart;
    bit pending = 1'b0;
    foreach (resync_distances[k]) begin
      if (!pending) begin
        resync_accepts();
        resync_write();
      end
      resync_wait_mark();
      wait_strobe();
      resync_mark_again(resync_distances[k], k % 2 == 0, restart);
      pending = resync_distances[k] > 0;
      if (!pending) begin
        crossing_wait(2);
        resync_accepts();
        crossing_wait(20);
      end
    end
    if (pending) begin
      resync_wait_mark();
      wait_strobe();
      resync_mark_again(-1, 1'b1, restart);
    end
  endtask

  // Hold the mark until the crossing counter has wrapped to 0, and mark the strobe after that one, so the
  // old run's tick of crossing 0 is on its way at the restart
  task automatic resync_old_zero();
    longint restart;
    resync_accepts();
    resync_write();
    resync_wait_mark();
    if (timing.crossing < 3000) problem($sformatf("crossing %0d at the mark wait, past the wrap", timing.crossing));
    do wait_strobe(); while (timing.crossing != 0);
    $display("[tb] crossing counter wrapped to 0 at cycle %0d", now());
    resync_mark_again(2, 1'b1, restart);
    crossing_wait(1);
    resync_accepts();
    resync_wait_mark();
    wait_strobe();
    resync_mark_again(-1, 1'b0, restart);
    crossing_wait(2);
    resync_accepts();
  endtask

  // A first resync, and a second written once the frames of the new crossing 0 are in, so the old run's
  // completion pointers all stand at crossing 0 when the second restart reloads them
  task automatic resync_zero_again();
    longint restart;
    resync_accepts();
    resync_write();
    resync_wait_mark();
    wait_strobe();
    resync_mark_again(RESYNC_AFTER_ZERO, 1'b0, restart);
    resync_wait_mark();
    wait_strobe();
    resync_mark_again(-1, 1'b1, restart);
    crossing_wait(2);
    resync_accepts();
  endtask

  // One resync written once the frames of crossing 0 after the counter's wrap are in
  task automatic resync_zero_wrap();
    longint written, restart;
    $display("[tb] crossing counter wrapped to 0 at cycle %0d", now());
    resync_after_zero(written);
    resync_begun();
    resync_wait_mark();
    wait_strobe();
    resync_mark_again(-1, 1'b1, restart);
    crossing_wait(2);
    resync_accepts();
  endtask

  task automatic resync_crossing(int crossing);
    if (crossing == 0) limit += resync_cycles;
    if (test == "top_resync_markers") begin
      if (crossing == 150) resync_run(0);
      if (crossing == 400) resync_run(100 + test_random.draw(100));
    end
    if (test == "top_resync_periods" && crossing == 100) resync_run(0);
    if (test == "top_resync_again" && crossing == 60) resync_again();
    if (test == "top_resync_old_zero" && timing.crossing == 3850) resync_old_zero();
    if (test == "top_resync_zero_again" && crossing == 20) resync_zero_again();
    if (test == "top_resync_zero_wrap") begin
      // Lengthen the period before the wrap, so that a write fits between the frames of crossings 0 and 1
      if (timing.crossing == 4093) begin
        period = 64;
        timing.period = 64;
      end
      if (timing.crossing == 0 && resync_runs == 0) resync_zero_wrap();
    end
  endtask

  task automatic resync_finish();
    int runs;
    resync_note($sformatf("RUNS %0d", resync_runs));
    case (test)
      "top_resync_markers", "top_resync_old_zero", "top_resync_zero_again": runs = 2;
      "top_resync_again": runs = resync_distances.size() + 1;
      default: runs = 1;
    endcase
    if (resync_runs != runs) problem($sformatf("%0d resyncs run in %s, %0d expected", resync_runs, test, runs));
    $fclose(resync_fd);
    resync_fd = 0;
  endtask

  task automatic resync_check();
    run_python("end markers of the resync", $sformatf(
               "python3 dv/e2e/ak_e2e_resync_check.py %s --window %0d --period %0d --late-hits %0d > %s/%s",
               folder, window, period, late_hits, folder, "resync_check.log 2>&1"), {folder, "/resync_check.log"},
               "^\\[resync\\]");
  endtask
