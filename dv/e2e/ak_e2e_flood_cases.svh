// Token-flood cases of tb_ak_pdc

  int     flood_fd = 0;
  longint flood_cycles = 0;
  bit     flood_done = 1'b0;
  bit     flood_links_on = 1'b1;
  event   flood_links;
  int     flood_gap_first = 16;
  int     flood_gap_last = 18;
  int     flood_solo_at = 31;
  int     flood_all_at = 48;
  int     flood_rounds = 8;
  int     flood_slip_from = 50;
  int     flood_log_slip_from = 20;
  int     flood_entries = 0;

  function automatic bit flood_case(string name);
    return name == "top_flood_gap" || name == "top_flood_window" || name == "top_flood_slipped"
           || name == "top_flood_stall" || name == "top_flood_resync"
           || flood_log_case(name);
  endfunction

  function automatic void flood_note(string text);
    if (flood_fd != 0) $fwrite(flood_fd, "%s\n", text);
  endfunction

  // Stop or restart the frames of the link models, and place the gaps and slips
  for (genvar link = 0; link < 16; link++) begin : g_flood
    initial forever begin
      @(flood_links);
      g_link[link].model.enable = flood_links_on && link_drive[link];
    end

    initial begin
      wait (flood_fd != 0);
      if (test == "top_flood_gap" || test == "top_flood_resync") begin
        g_link[link].model.drop_first = flood_gap_first;
        g_link[link].model.drop_last = flood_gap_last;
      end
      if (test == "top_flood_slipped" || test == "top_flood_stall") begin
        g_link[link].model.ts_slip = -1;
        g_link[link].model.ts_slip_from = flood_slip_from;
      end
      if (flood_log_case(test)) begin
        g_link[link].model.ts_slip = -1;
        g_link[link].model.ts_slip_from = flood_log_slip_from;
      end
    end
  end

  task automatic flood_setup();
    flood_fd = $fopen({folder, "/flood.log"}, "w");
    if (flood_fd == 0) fail($sformatf("cannot write %s/flood.log", folder));
    flood_note($sformatf("CASE %s", test));
    for (int link = 0; link < 16; link++) begin
      link_drive[link] = 1'b1;
      link_offset[link] = test_random.draw(32);
    end
    timing.accept_per_million = 0;
    check_args = "";
    case (test)
      "top_flood_gap": begin
        for (int link = 0; link < 16; link++) link_mean[link] = 0.4;
      end
      "top_flood_window": begin
        void'($value$plusargs("rounds=%d", flood_rounds));
        for (int link = 0; link < 16; link++) begin
          link_context[link] = link[0];
          link_group[link] = link[1];
          link_mean[link] = 0.6;
        end
      end
      default: begin
        for (int link = 0; link < 16; link++) begin
          link_context[link] = link[0];
          link_group[link] = link[1];
          link_mean[link] = 0.0;
        end
      end
    endcase
    flood_cycles = 20000;
    if (flood_log_case(test)) flood_log_setup();
    if (test == "top_flood_resync") flood_resync_setup();
  endtask

  task automatic flood_write(logic [15:0] address, logic [31:0] data, string what);
    write_register(address, data);
    flood_note($sformatf("P %0d %s", now(), what));
    $display("[tb] %s: %s at cycle %0d, crossing %0d", test, what, now(), timing.crossing);
  endtask

  // Pop one error-log entry when the log holds one. The stimulus log keeps every read for the checker.
  task automatic flood_pop();
    logic [31:0] first, detail;
    read_register(AK_REG_ERRLOG0, first);
    if (!first[31]) begin
      repeat (4) @(posedge clk);
      return;
    end
    read_register(AK_REG_ERRLOG1, detail);
    flood_entries++;
  endtask

  // Drain the error log until the strobe of a crossing, then wait for it. The count of strobes names the
  // crossing, since no case resets or resyncs.
  task automatic flood_until(int crossing);
    while (timing.strobes < crossing - 1) flood_pop();
    while (timing.strobes < crossing) @(posedge clk);
  endtask

  // Leave out three frames on every link, then write LINK_ENABLE twice while every later marker names e + 3
  task automatic flood_gap();
    flood_until(flood_solo_at);
    repeat (1) @(posedge clk);
    flood_write(AK_REG_LINK_ENABLE, 32'h0001, "enable 0001");
    flood_until(flood_all_at);
    flood_write(AK_REG_LINK_ENABLE, 32'hFFFF, "enable ffff");
  endtask

  // Stop every link for three crossings and resume it while WINDOW is lowered and restored, then enable the
  // links again, which the parsers adopt
  task automatic flood_window();
    int start = 40;
    for (int round = 0; round < flood_rounds; round++) begin
      int at = start + 40 * round;
      int low = 3 + test_random.draw(4);

      // Stop the frames once the link models have taken the strobe
      flood_until(at);
      repeat (2) @(posedge clk);
      flood_links_on = 1'b0;
      ->flood_links;
      flood_note($sformatf("P %0d stop", now()));

      // Lower WINDOW before the resume and restore it after
      flood_until(at + 2);
      repeat (1 + test_random.draw(period - 2)) @(posedge clk);
      flood_write(AK_REG_WINDOW, 32'(low), $sformatf("window %0d", low));
      flood_until(at + 3);
      repeat (2) @(posedge clk);
      flood_links_on = 1'b1;
      ->flood_links;
      flood_note($sformatf("P %0d resume", now()));
      flood_until(at + 5);
      repeat (1 + test_random.draw(period - 2)) @(posedge clk);
      flood_write(AK_REG_WINDOW, 32'(window), $sformatf("window %0d", window));

      // Let the links run slipped, then disable them until the tokens already parsed have gone out. A frame that
      // a parser still held at the enable could otherwise be adopted after it.
      flood_until(at + 9);
      repeat (3) @(posedge clk);
      flood_write(AK_REG_LINK_ENABLE, 32'h0, "enable 0000");
      flood_until(at + 33);
      repeat (3) @(posedge clk);
      flood_write(AK_REG_LINK_ENABLE, 32'hFFFF, "enable ffff");
    end
  endtask

  // Called at every crossing of the traffic loop
  task automatic flood_crossing(int crossing);
    if (crossing != 0) return;
    fork
      begin
        case (test)
          "top_flood_gap": flood_gap();
          "top_flood_window": flood_window();
          "top_flood_log": flood_log_drain();
          "top_flood_resync": flood_resync();
          default: ;
        endcase
        flood_until(crossings - 20);
        flood_done = 1'b1;
        flood_note($sformatf("P %0d done", now()));
        $display("[tb] %s: case done at cycle %0d, %0d error-log entries popped", test, now(), flood_entries);
      end
    join_none
  endtask

  // Counters of the case, read after the run
  task automatic flood_finish();
    logic [31:0] value;
    if (!flood_done) problem($sformatf("%s did not finish within %0d crossings", test, crossings));
    do begin
      read_register(AK_REG_ERRLOG0, value);
      if (value[31]) read_register(AK_REG_ERRLOG1, value);
    end while (value[31]);
    read_register(AK_REG_ERRLOG_STATUS, value);
    flood_note($sformatf("V lost %0d", value[31:16]));
    if (flood_log_case(test)) flood_log_finish();
    for (int address = AK_REG_LATE_HITS; address <= AK_REG_CLOSED; address += 4) begin
      read_register(16'(address), value);
      flood_note($sformatf("V 0x%03x %0d", address, value));
    end
    for (int index = 0; index < 13; index++) begin
      read_register(AK_REG_FLAG_COUNT + 16'(4 * index), value);
      flood_note($sformatf("V flag%0d %0d", index, value));
    end
    for (int link = 0; link < 16; link++)
      for (int offset = 0; offset < 8; offset++) begin
        read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * link + 16'(4 * offset), value);
        flood_note($sformatf("L %0d %0d %0d", link, offset, value));
      end
    if (test == "top_flood_resync") flood_resync_finish();
    $fclose(flood_fd);
    flood_fd = 0;
  endtask

  task automatic flood_check();
    run_python("checks of the case", $sformatf(
               "python3 dv/e2e/ak_e2e_flood_check.py %s --case %s --window %0d --period %0d > %s/flood_check.log 2>&1",
               folder, test, window, period, folder), {folder, "/flood_check.log"}, "^\\[flood\\]");
    if (test == "top_flood_resync") resync_check();
  endtask

  // Zone stall under a slipped flood
  int flood_stall_from = 100;
  int flood_stall_for = 40;

  // Error log under a flood of closed crossings
  int     flood_log_lag = 12;
  bit     flood_log_on = 1'b0;
  longint flood_log_dropped = 0;
  longint flood_log_first_drop = -1;
  int     flood_log_reads = 0;

  function automatic bit flood_log_case(string name);
    return name == "top_flood_log";
  endfunction

  function automatic void flood_zones(logic [7:0] ready);
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = ready[zone] ? 1000000 : 0;
    ->configure_sinks;
    if (stim_fd != 0) $fwrite(stim_fd, "Z %0d %02x\n", now(), ready);
  endfunction

  // Stall every zone output for a stretch of strobes, then keep them ready for good
  task automatic flood_stall();
    void'($value$plusargs("stall_from=%d", flood_stall_from));
    void'($value$plusargs("stall=%d", flood_stall_for));
    while (timing.strobes < flood_stall_from) @(posedge clk);

    // Hold every zone output
    repeat (3) @(posedge clk);
    flood_zones(8'h00);
    flood_note($sformatf("P %0d stall", now()));
    $display("[tb] %s: zone outputs stalled at cycle %0d, crossing %0d", test, now(), timing.crossing);
    while (timing.strobes < flood_stall_from + flood_stall_for) @(posedge clk);

    // Release them for good
    repeat (3) @(posedge clk);
    flood_zones(8'hFF);
    flood_note($sformatf("P %0d release", now()));
    $display("[tb] %s: zone outputs released at cycle %0d, crossing %0d", test, now(), timing.crossing);
  endtask

  initial begin
    wait (flood_fd != 0);
    if (test == "top_flood_stall") flood_stall();
  end

  // Count the drops of the writer's own queue
  always @(posedge clk)
    if (flood_log_on && rst_n && dut.u_wr.ak_wr_log_drop != 0) begin
      if (flood_log_first_drop < 0) flood_log_first_drop = now();
      flood_log_dropped += dut.u_wr.ak_wr_log_drop;
    end

  // Delay every link past the latest close of its crossings
  task automatic flood_log_setup();
    void'($value$plusargs("lag=%d", flood_log_lag));
    void'($value$plusargs("slip_from=%d", flood_log_slip_from));
    if (flood_log_lag * period >= 1024) fail($sformatf("a lag of %0d crossings exceeds the delay line", flood_log_lag));
    for (int link = 0; link < 16; link++) link_delay[link] = flood_log_lag * period;
    flood_log_on = 1'b1;
    flood_note($sformatf("P %0d lag %0d slip %0d", now(), flood_log_lag, flood_log_slip_from));
    $display("[tb] %s: every link %0d crossings late, markers one crossing back from crossing %0d", test,
             flood_log_lag, flood_log_slip_from);
  endtask

  // Pop the log with back-to-back transfers. The read of ERRLOG0 goes on while the log is empty, so that no
  // cycle of the bus is left idle.
  task automatic flood_log_drain();
    logic [31:0] first, detail;

    // Stop the frames 40 crossings before the end, so that every token names a crossing that has had its latest
    // tick when the token reaches the writer
    fork
      begin
        wait (timing.strobes >= crossings - 40);
        repeat (2) @(posedge clk);
        flood_links_on = 1'b0;
        ->flood_links;
        flood_note($sformatf("P %0d stop", now()));
      end
    join_none

    read_register(AK_REG_ERRLOG0, first);
    while (timing.strobes < crossings - 20) begin
      if (first[31]) begin
        read_register_next(AK_REG_ERRLOG1, detail);
        flood_entries++;
      end
      read_register_next(AK_REG_ERRLOG0, first);
      flood_log_reads++;
      if (flood_log_reads % 20000 == 0)
        $display("[tb] %s: %0d entries popped by cycle %0d, crossing %0d", test, flood_entries, now(),
                 timing.crossing);
    end
  endtask

  task automatic flood_log_finish();
    flood_note($sformatf("V wr_drop %0d", flood_log_dropped));
    flood_note($sformatf("V wr_drop_first %0d", flood_log_first_drop));
    $display("[tb] %s: %0d entries popped, %0d dropped by the writer's queue", test, flood_entries,
             flood_log_dropped);
  endtask

  // Resync in a flood, then WINDOW lowered and raised in the new run
  int  flood_resync_at = 50;
  int  flood_lower_at = 24;
  int  flood_lower_step = 6;
  int  flood_lower_rounds = 2;
  int  flood_resync_tail = 20;
  real flood_record_mean = 0.25;

  task automatic flood_resync_setup();
    void'($value$plusargs("resync_at=%d", flood_resync_at));
    void'($value$plusargs("lower_at=%d", flood_lower_at));
    void'($value$plusargs("lower_step=%d", flood_lower_step));
    void'($value$plusargs("lower_rounds=%d", flood_lower_rounds));
    void'($value$plusargs("record_mean=%f", flood_record_mean));
    for (int link = 0; link < 16; link++) link_mean[link] = link[0] ? 0.0 : flood_record_mean;
    resync_fd = $fopen({folder, "/resync.log"}, "w");
    if (resync_fd == 0) fail($sformatf("cannot write %s/resync.log", folder));
    resync_note($sformatf("CASE %s %0d %0d", test, period, window));
    check_args = "--resync";
    flood_cycles += AK_RESYNC_MAX_TB + 10000;
  endtask

  // Drain the error log until the strobe of a crossing of the new run, then wait for it
  task automatic flood_until_new(int crossing);
    while (timing.crossing < crossing - 1) flood_pop();
    while (timing.crossing < crossing) @(posedge clk);
  endtask

  task automatic flood_resync();
    longint restart;

    // Write CTRL.RESYNC within a strobe period of the flood
    flood_until(flood_resync_at);
    repeat (1 + test_random.draw(period - 2)) @(posedge clk);
    resync_write();
    flood_note($sformatf("P %0d resync", resync_written));
    $display("[tb] %s: resync written at cycle %0d, strobe %0d", test, resync_written, timing.strobes);

    // Mark the first strobe after RESYNC_WAIT_MARK reads 1
    resync_wait_mark();
    timing.mark_every = 1;
    do @(posedge clk); while (!(strobe && mark));
    timing.mark_every = 0;
    restart = now();
    flood_note($sformatf("P %0d restart", restart));
    resync_note($sformatf("MARK %0d 0", restart));
    $display("[tb] %s: restart at the marked strobe at cycle %0d, strobe %0d", test, restart, timing.strobes);
    resync_restarted(restart, 1'b0);

    // Lower WINDOW within a period and raise it four crossings later
    for (int round = 0; round < flood_lower_rounds; round++) begin
      int at = flood_lower_at + round * flood_lower_step;
      int low = 3 + test_random.draw(4);
      flood_until_new(at);
      repeat (1 + test_random.draw(period - 2)) @(posedge clk);
      flood_write(AK_REG_WINDOW, 32'(low), $sformatf("window %0d", low));
      flood_until_new(at + 4);
      repeat (1 + test_random.draw(period - 2)) @(posedge clk);
      flood_write(AK_REG_WINDOW, 32'(window), $sformatf("window %0d", window));
    end

    // Stop the flood by a disable, so the run ends on links that the parsers have adopted again
    flood_until_new(flood_lower_at + (flood_lower_rounds - 1) * flood_lower_step + 7);
    repeat (3) @(posedge clk);
    flood_write(AK_REG_LINK_ENABLE, 32'h0, "enable 0000");
    flood_until_new(flood_lower_at + (flood_lower_rounds - 1) * flood_lower_step + 31);
    repeat (3) @(posedge clk);
    flood_write(AK_REG_LINK_ENABLE, 32'hFFFF, "enable ffff");
    flood_until_new(flood_lower_at + (flood_lower_rounds - 1) * flood_lower_step + 31 + flood_resync_tail);
    if (timing.strobes > crossings - 20)
      problem($sformatf("new run reached its tail at strobe %0d, past the %0d strobes of the run", timing.strobes,
                        crossings - 20));
  endtask

  task automatic flood_resync_finish();
    resync_note($sformatf("RUNS %0d", resync_runs));
    if (resync_runs != 1) problem($sformatf("%0d resyncs run in %s, 1 expected", resync_runs, test));
    $fclose(resync_fd);
    resync_fd = 0;
  endtask
