// Accept-loss and slipped-link cases of tb_ak_pdc

  localparam int LIMIT_QUEUE = 32;
  localparam int LIMIT_ANSWERED = 1023;
  localparam int LIMIT_BEYOND = 100;
  localparam logic [15:0] LIMIT_REG_ACCEPTS_LOST = 16'h016C;

  int     limit_fd = 0;
  longint limit_cycles = 0;
  int     limit_start = 60;
  int     limit_late_crossings = 0;
  int     limit_late_hits = 0;
  int     limit_late_per_frame = 60;
  bit     limit_pair = 1'b0;

  // Event trailers sent
  longint limit_trailers = 0;
  always @(posedge clk) if (ro_tvalid && ro_tready && ro_tlast) limit_trailers++;

  function automatic bit limit_case(string name);
    return name == "top_accepts_lost" || name == "top_slipped_link" || name == "top_slipped_pair";
  endfunction

  function automatic void limit_note(string text);
    if (limit_fd != 0) $fwrite(limit_fd, "%s\n", text);
  endfunction

  // Log the readout ready, so that the readout bound counts only ready cycles
  logic limit_ro_ready_seen = 1'b1;
  always @(posedge clk) begin
    if (limit_fd != 0 && ro_tready !== limit_ro_ready_seen) limit_note($sformatf("R %0d %0d", now(), ro_tready));
    limit_ro_ready_seen <= ro_tready;
  end

  task automatic limit_setup();
    limit_fd = $fopen({folder, "/limit.log"}, "w");
    if (limit_fd == 0) fail($sformatf("cannot write %s/limit.log", folder));
    for (int link = 0; link < 4; link++) begin
      link_drive[link] = 1'b1;
      link_context[link] = link[0];
      link_group[link] = 1'b0;
      link_offset[link] = 2 + 7 * link;
      link_mean[link] = 0.5625;
    end
    timing.accept_per_million = 0;
    check_args = "";
    case (test)
      "top_accepts_lost": begin
        limit_start = 60;
        limit_cycles = 3 * (LIMIT_QUEUE + LIMIT_ANSWERED + LIMIT_BEYOND) + 40000 + 300 * period;
      end
      "top_slipped_link", "top_slipped_pair": begin
        // Link 0 sends fixed single hits only for crossings that have closed
        link_context[0] = 1'b0;
        link_mean[0] = 0.0;

        // A second such link half a period behind fills the gaps between the frames of the first
        if (test == "top_slipped_pair") begin
          limit_pair = 1'b1;
          limit_late_per_frame = 30;
          link_context[1] = 1'b0;
          link_mean[1] = 0.0;
          link_delay[1] = period / 2;
        end
        timing.accept_per_million = 100000;
        timing.accept_age_min = 4;
        timing.accept_age_max = 40;
        latency_bound = 1'b1;
        limit_start = 20;
        limit_late_crossings = crossings - 40;
      end
      default: ;
    endcase
  endtask

  // Pop every error-log entry into the case log
  task automatic limit_drain_log(string tag);
    logic [31:0] first, detail;
    int entries = 0;
    forever begin
      read_register(AK_REG_ERRLOG0, first);
      if (!first[31]) break;
      read_register(AK_REG_ERRLOG1, detail);
      limit_note($sformatf("E %0d %08x %08x %s", now(), first, detail, tag));
      entries++;
    end
    $display("[tb] %s: %0d error-log entries popped (%s)", test, entries, tag);
  endtask

  // A refused read is a failed check and logs -1, so the run goes on to its other checks
  task automatic limit_value(string name, logic [15:0] address);
    logic [31:0] value;
    bit error;
    apb.read(address, value, error);
    if (error) begin
      problem($sformatf("read of 0x%03x (%s) returned PSLVERR", address, name));
      limit_note($sformatf("V %s -1", name));
    end else begin
      limit_note($sformatf("V %s %0d", name, value));
    end
  endtask

  // Accepts into a stalled readout: 32 take an entry, 1,023 are answered by overflow events, the rest get none
  task automatic limit_accepts_lost();
    logic [31:0] value;
    int total = LIMIT_QUEUE + LIMIT_ANSWERED + LIMIT_BEYOND;
    longint trailers = limit_trailers, released;

    // Start from an empty log and a stalled readout
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_ERRLOG_CLEAR);
    sink_ready[8] = 0;
    ->configure_sinks;
    repeat (4) @(posedge clk);
    limit_value("accepts_before", AK_REG_ACCEPTS);
    limit_note($sformatf("P %0d burst", now()));
    $display("[tb] %s: %0d accepts into the stalled readout from cycle %0d", test, total, now());

    // Send one accept a cycle, of ages 10 to 41
    for (int accept = 0; accept < total; accept++) accept_age(10 + accept % 32);
    while (timing.directed.size() > 0) @(posedge clk);
    repeat (8) @(posedge clk);
    limit_note($sformatf("P %0d sent", now()));

    // Counters and the log while the readout still stalls
    limit_value("stalled_accepts", AK_REG_ACCEPTS);
    limit_value("stalled_events", AK_REG_EVENTS);
    limit_value("stalled_lost", LIMIT_REG_ACCEPTS_LOST);
    read_register(AK_REG_ERRLOG_STATUS, value);
    limit_note($sformatf("V stalled_fill %0d", value[5:0]));
    limit_note($sformatf("V stalled_log_lost %0d", value[31:16]));
    $display("[tb] %s: log holds %0d entries, %0d dropped, with the readout stalled", test, value[5:0],
             value[31:16]);
    limit_drain_log("stalled");

    // Release the readout and let the queue drain
    sink_ready[8] = 1000000;
    ->configure_sinks;
    limit_note($sformatf("P %0d released", now()));
    released = now();
    while (limit_trailers < trailers + LIMIT_QUEUE + LIMIT_ANSWERED && now() < released + 30000) @(posedge clk);
    repeat (200) @(posedge clk);
    $display("[tb] %s: %0d events sent in %0d cycles after the release", test, limit_trailers - trailers,
             now() - released);
    limit_value("drained_accepts", AK_REG_ACCEPTS);
    limit_value("drained_events", AK_REG_EVENTS);
    limit_value("drained_lost", LIMIT_REG_ACCEPTS_LOST);
    limit_value("drained_overflow", AK_REG_FLAG_COUNT + 16'(4 * 10));

    // One more accept takes an entry, numbered after every accept before it
    limit_note($sformatf("P %0d after", now()));
    accept_age(12);
    crossing_wait(20);
    limit_value("final_accepts", AK_REG_ACCEPTS);
    limit_value("final_events", AK_REG_EVENTS);
    limit_value("final_lost", LIMIT_REG_ACCEPTS_LOST);
    limit_drain_log("final");
  endtask

  // Late hits of two closed crossings in turn, filling each frame of the slipped links
  task automatic limit_late_frame();
    int current = g_link[0].model.crossing;
    int back = window + 2;

    // Name crossings that tick current - 1 has already closed at the latest. The frame leaves after
    // strobe current + 1, so its hits are late however long the merger holds the other links' frame
    // ends, and the early close, which nothing bounds, never decides them.
    for (int hit = 0; hit < limit_late_per_frame; hit++) begin
      late_cluster(0, current - back - hit % 2, 0);
      if (!limit_pair) continue;
      late_cluster(1, current - back - 1 + hit % 2, 4);
    end
  endtask

  // Add one random cluster of crossing on link, each field drawn in turn
  task automatic late_cluster(int link, int crossing, int device_base);
    int device = device_base + test_random.draw(4);
    int column = test_random.draw(32);
    int row = test_random.draw(256);
    logic [15:0] pulses = 16'(1 + test_random.draw(15));
    if (link == 0) g_link[0].model.add_cluster(crossing, device, column, row, pulses, 0);
    else g_link[1].model.add_cluster(crossing, device, column, row, pulses, 0);
    limit_late_hits++;
  endtask

  // Called at every crossing of the traffic loop
  task automatic limit_crossing(int crossing);
    case (test)
      "top_accepts_lost": if (crossing == limit_start) limit_accepts_lost();
      "top_slipped_link", "top_slipped_pair": begin
        if (crossing == limit_start) limit_note($sformatf("P %0d late", now()));
        if (crossing >= limit_start && crossing < limit_late_crossings) limit_late_frame();
        if (crossing == limit_late_crossings) limit_note($sformatf("P %0d on_time", now()));
      end
      default: ;
    endcase
  endtask

  // Counters of the cases, read after the run
  task automatic limit_finish();
    limit_value("accepts", AK_REG_ACCEPTS);
    limit_value("events", AK_REG_EVENTS);
    limit_value("late_hits", AK_REG_LATE_HITS);
    limit_value("closed", AK_REG_CLOSED);
    for (int flag = 0; flag < 13; flag++) limit_value($sformatf("flag%0d", flag), AK_REG_FLAG_COUNT + 16'(4 * flag));
    limit_note($sformatf("V late_sent %0d", limit_late_hits));
    $fclose(limit_fd);
    limit_fd = 0;
  endtask

  task automatic limit_check();
    run_python("checks of the case", $sformatf(
               "python3 dv/e2e/ak_e2e_limit_check.py %s --case %s --window %0d --period %0d --latency %0d > %s/limit_check.log 2>&1",
               folder, test, window, period, latency, folder), {folder, "/limit_check.log"}, "^\\[limit\\]");
  endtask
