// Reset, resync, link-restart, clear and mixed random cases of tb_ak_pdc

  int     mixed_fd = 0;
  longint mixed_cycles = 0;
  longint mixed_discards = 0;
  longint mixed_window_start = -1, mixed_window_end = -1;
  longint mixed_irq_rise = -1;
  longint mixed_resync_at = -1;
  int     mixed_resyncs = 0;

  // Random schedule of top_mixed
  int     mixed_swap_at = -1;
  int     mixed_resync_crossing = -1;
  int     mixed_slip_at = -1;
  int     mixed_slip_link = 0;
  int     mixed_stall_until = -1;
  int     mixed_stall_zones = 0;
  longint mixed_stall_start = 0;
  int     mixed_bursts = 0;
  int     mixed_stalls = 0;
  int     mixed_table_reads = 0;
  int     mixed_counter_reads = 0;

  // Parts of the mixed run left out with +mixed_skip=, to narrow a failure down
  string  mixed_skip = "";

  function automatic bit mixed_skips(string part);
    for (int at = 0; at + part.len() <= mixed_skip.len(); at++)
      if (mixed_skip.substr(at, at + part.len() - 1) == part) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit mixed_case(string name);
    case (name)
      "top_reset_first", "top_resync_first", "top_link_restart", "top_link_midframe", "top_clear_first", "top_mixed":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void mixed_note(string text);
    if (mixed_fd != 0) $fwrite(mixed_fd, "%s\n", text);
  endfunction

  // Link words sampled inside a counting window, as the block samples them
  always @(posedge clk) begin
    if (mixed_window_start >= 0 && now() > mixed_window_start && now() < mixed_window_end)
      mixed_discards += $countones(link_valid);
  end

  // Event trailers sent, for the counter clears
  longint mixed_trailers = 0;
  always @(posedge clk) if (ro_tvalid && ro_tready && ro_tlast) mixed_trailers++;

  // First rise of the interrupt after a resync write
  always @(posedge clk) begin
    if (mixed_resync_at >= 0 && mixed_irq_rise < 0 && irq === 1'b1) mixed_irq_rise = now();
  end

  // Settings of each case
  task automatic mixed_setup();
    mixed_fd = $fopen({folder, "/mixed.log"}, "w");
    if (mixed_fd == 0) fail($sformatf("cannot write %s/mixed.log", folder));
    case (test)
      "top_reset_first": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_group[link] = link[1];
          link_offset[link] = 4 + 9 * link;
        end
        translator = 1'b0;
        rst_checks = 1'b1;
        check_args = "--reset";
        mixed_cycles = 30000;
      end
      "top_resync_first": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[1];
          link_group[link] = link[0];
          link_offset[link] = 2 + 11 * link;
        end
        translator = 1'b0;
        timing.accept_age_max = 300;
        check_args = "--resync";
        mixed_cycles = 2 * 60000;
      end
      "top_link_restart": begin
        for (int link = 0; link < 8; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_group[link] = link[1];
          link_offset[link] = 1 + 3 * link;
          link_mean[link] = 1.0;
        end
        translator = 1'b0;
        mixed_cycles = 20000;
      end
      "top_link_midframe": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_group[link] = link[1];
          link_offset[link] = 7 + 6 * link;
          link_mean[link] = 4.0;
        end
        translator = 1'b0;
        mixed_cycles = 40000;
      end
      "top_clear_first": begin
        for (int link = 0; link < 4; link++) begin
          link_drive[link] = 1'b1;
          link_context[link] = link[0];
          link_group[link] = link[1];
          link_offset[link] = 6 + 5 * link;
        end
        translator = 1'b0;
        mixed_cycles = 20000;
      end
      "top_mixed": begin
        target_load(1.0);
        for (int link = 0; link < 16; link++) link_corrupt[link] = 20 + test_random.draw(130);
        for (int sink = 0; sink < 9; sink++) sink_ready[sink] = 900000;
        mixed_swap_at = 300 + test_random.draw(1200);
        mixed_resync_crossing = 2600 + test_random.draw(1000);
        mixed_slip_at = 1600 + test_random.draw(800);
        mixed_slip_link = test_random.draw(16);
        void'($value$plusargs("mixed_skip=%s", mixed_skip));
        if (mixed_skip != "") $display("[tb] mixed: leaving out %s", mixed_skip);
        if (mixed_skips("faults")) begin
          for (int link = 0; link < 16; link++) link_corrupt[link] = 0;
          mixed_slip_at = -1;
        end
        if (mixed_skips("swap")) mixed_swap_at = -1;
        if (mixed_skips("resync")) mixed_resync_crossing = -10;
        check_args = "--resync";
        mixed_cycles = 70000;
        $display("[tb] mixed: swap at crossing %0d, slip of link %0d at %0d, resync at %0d", mixed_swap_at,
                 mixed_slip_link, mixed_slip_at, mixed_resync_crossing);
      end
      default: ;
    endcase
  endtask

  task automatic mixed_arm_restarts();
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

  task automatic mixed_expect(string what, logic [15:0] address, logic [31:0] want);
    logic [31:0] value;
    read_register(address, value);
    if (value !== want) problem($sformatf("%s: register 0x%03x reads 0x%08x, expected 0x%08x", what, address, value,
                                          want));
  endtask

  task automatic mixed_table_read(int table_number, int index, output logic [63:0] value, output logic [31:0] status);
    logic [31:0] low, high;
    write_register(AK_REG_TBL_ADDR, {4'(table_number), 4'h0, 24'(index)});
    read_register(AK_REG_TBL_RDATA_LO, low);
    read_register(AK_REG_TBL_RDATA_HI, high);
    read_register(AK_REG_TBL_STATUS, status);
    value = {high, low};
  endtask

  // Block quiet: no strobes, no clusters, no accepts, outputs drained
  task automatic mixed_quiet(bit strobes);
    timing.accept_per_million = 0;
    for (int link = 0; link < 16; link++) link_mean[link] = 0.0;
    ->configure_links;
    if (!strobes) timing.running = 1'b0;
    repeat ((window + 4) * period + 3000) @(posedge clk);
  endtask

  task automatic mixed_traffic(real mean, int accepts);
    for (int link = 0; link < 16; link++) link_mean[link] = link_drive[link] ? mean : 0.0;
    ->configure_links;
    timing.accept_per_million = accepts;
    timing.running = 1'b1;
  endtask

  // Every register at its reset value, read while the sweep runs
  task automatic mixed_reset_values(string what, logic [31:0] mon_period);
    mixed_expect(what, AK_REG_ID, AK_ID_VALUE);
    mixed_expect(what, AK_REG_VERSION, AK_VERSION_VALUE);
    mixed_expect(what, AK_REG_CTRL, 32'h0);
    mixed_expect(what, AK_REG_STATUS, 32'h1 << AK_STATUS_BUSY);
    mixed_expect(what, AK_REG_LINK_ENABLE, 32'hFFFF);
    mixed_expect(what, AK_REG_LINK_FORMAT, 32'h0);
    mixed_expect(what, AK_REG_HIT_MODE, 32'h0);
    mixed_expect(what, AK_REG_WINDOW, 32'd8);
    mixed_expect(what, AK_REG_LATENCY, 32'd1000);
    mixed_expect(what, AK_REG_MRG_BUSY_THRESH, 32'd48);
    mixed_expect(what, AK_REG_L1_BUSY_THRESH, 32'd24);
    mixed_expect(what, AK_REG_STARVE_LIMIT, 32'd16);
    mixed_expect(what, AK_REG_MON_PERIOD, mon_period);
    mixed_expect(what, AK_REG_SCRUB, 32'h0010_0001);
    mixed_expect(what, AK_REG_XLT_SWAP_CN, 32'h0);
    mixed_expect(what, AK_REG_CROSSING, 32'h0);
    mixed_expect(what, AK_REG_IRQ_STATUS, 32'h0);
    mixed_expect(what, AK_REG_IRQ_ENABLE, 32'h0);
    mixed_expect(what, AK_REG_ERRLOG0, 32'h0);
    mixed_expect(what, AK_REG_ERRLOG_STATUS, 32'h0);
    mixed_expect(what, AK_REG_STORE_PEAK, 32'h0);
    mixed_expect(what, AK_REG_RETIRED, 32'h0);
    mixed_expect(what, AK_REG_TMR_ERRORS, 32'h0);
    mixed_expect(what, AK_REG_HMAP_STATUS, 32'h0);
    for (int flag = 0; flag < 13; flag++) mixed_expect(what, AK_REG_FLAG_COUNT + 16'(4 * flag), 32'h0);
    for (int address = AK_REG_LATE_HITS; address <= AK_REG_CLOSED; address += 4)
      mixed_expect(what, 16'(address), 32'h0);
    for (int link = 0; link < 16; link++)
      for (int offset = 0; offset < 8; offset++)
        mixed_expect(what, AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * 16'(link) + 16'(4 * offset), 32'h0);
    mixed_expect(what, AK_REG_TBL_ADDR, 32'h0);
    mixed_expect(what, AK_REG_TBL_WDATA_LO, 32'h0);
    mixed_expect(what, AK_REG_TBL_WDATA_HI, 32'h0);
    mixed_expect(what, AK_REG_TBL_RDATA_HI, 32'h0);
    mixed_expect(what, AK_REG_TBL_STATUS, 32'h0);
    if (busy !== 1'b1 || irq !== 1'b0) problem($sformatf("%s: busy %b and irq %b in the sweep", what, busy, irq));
  endtask

  // Reset of a quiet block, with accesses in the first cycle after the release edge and after the sweep
  task automatic mixed_reset_first();
    logic [31:0] value, status;
    logic [63:0] written, entry;
    longint release_edge, started, low, high;
    bit error;
    int held;

    // Stop everything, then silence the links
    mixed_quiet(1'b0);
    for (int link = 0; link < 16; link++) link_drive[link] = 1'b0;
    repeat (20) @(posedge clk);

    // Reset with no traffic
    reset_assert_cycle = now();
    $display("[tb] reset of the quiet block at cycle %0d", reset_assert_cycle);
    rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    accepts_base = timing.accepts;
    rst_n <= 1'b1;
    release_edge = now() + 2;
    release_cycle = release_edge;
    mixed_window_start = release_edge;
    mixed_window_end = release_edge + AK_SWEEP_CYCLES_TB;
    @(posedge clk);

    // Register write with its setup phase in the cycle after the release edge
    started = now();
    apb.write(AK_REG_MON_PERIOD, 32'd512, error);
    $display("[tb] MON_PERIOD written from the first cycle after the release edge in %0d cycles", now() - started);
    if (error) problem("MON_PERIOD write after the release edge returned PSLVERR");
    if (now() - started != 3) problem($sformatf("register write after the release edge took %0d cycles",
                                               now() - started));
    mixed_reset_values("after the release edge", 32'd512);
    $display("[tb] registers at their reset values %0d cycles after the release edge", now() - release_edge);

    // Table write staged in the sweep and issued in the first cycle after it
    written = apb_random.next64() & 64'h0001_FFFF_FFFF_FFFF;
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'd1000});
    write_register(AK_REG_TBL_WDATA_LO, written[31:0]);
    // Drive the links between edges, so that edge 4,090 after the release takes their first word
    while (now() < release_edge + AK_SWEEP_CYCLES_TB - 7) @(posedge clk);
    @(negedge clk);
    for (int link = 0; link < 4; link++) link_drive[link] = 1'b1;
    while (now() < release_edge + AK_SWEEP_CYCLES_TB - 1) @(posedge clk);
    held = apb.waits;
    started = now();
    apb.write(AK_REG_TBL_WDATA_HI, written[63:32], error);
    held = apb.waits - held;
    $display("[tb] table write from the first cycle after the sweep: %0d wait cycles, done %0d cycles after the release edge",
             held, now() - release_edge);
    if (error) problem("table write after the sweep returned PSLVERR");

    // Values after the sweep
    wait_ready();
    read_register(AK_REG_SWEEP_DISCARDS, value);
    $display("[tb] SWEEP_DISCARDS %0d, %0d link words sampled inside the sweep", value, mixed_discards);
    if (value != mixed_discards || mixed_discards == 0)
      problem($sformatf("SWEEP_DISCARDS %0d, %0d link words sampled after the release edge and before the sweep end",
                        value, mixed_discards));
    mixed_window_start = -1;
    read_register(AK_REG_STATUS, value);
    if (value != 32'h1 << AK_STATUS_READY) problem($sformatf("STATUS 0x%03x after the sweep, expected READY only", value));
    mixed_expect("after the sweep", AK_REG_STORE_USED, 32'h0);
    mixed_expect("after the sweep", AK_REG_STORE_PEAK, 32'h0);
    mixed_expect("after the sweep", AK_REG_CROSSING, 32'h0);
    mixed_expect("after the sweep", AK_REG_ERRLOG_STATUS, 32'h0);
    for (int link = 0; link < 4; link++) begin
      read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * 16'(link), value);
      low = 1;
      high = now() - (release_edge + AK_SWEEP_CYCLES_TB - 6);
      if (value < low || value > high)
        problem($sformatf("LINK[%0d] raw words %0d, %0d to %0d words taken since the sweep", link, value, low, high));
    end
    mixed_table_read(AK_TBL_XLT_SHADOW, 1000, entry, status);
    if (entry != written || status != 0)
      problem($sformatf("shadow entry 1000 reads 0x%016x status %0d, written 0x%016x", entry, status, written));
    for (int table_number = 1; table_number <= 4; table_number++) begin
      if (table_number == 3) continue;
      mixed_table_read(table_number, table_number == 4 ? 777 : 1000, entry, status);
      if (entry != 0 || status != 0)
        problem($sformatf("table %0d reads 0x%016x status %0d after the sweep, expected zero", table_number, entry,
                          status));
    end
    $display("[tb] sweep values checked, shadow entry 0x%016x written after the sweep reads back", written);

    // Traffic again
    configure_block();
    mixed_traffic(0.5625, 25000);
  endtask

  // Resync, with a register write or a table write in the first cycle after the restart
  task automatic mixed_resync_first(bit quiet, bit table_write);
    logic [31:0] value, status;
    logic [63:0] written, entry;
    longint started, restart;
    bit error;
    int held;
    string what = quiet ? "quiet resync" : "resync in traffic";

    if (quiet) mixed_quiet(1'b1);
    write_register(AK_REG_IRQ_ENABLE, 32'h1 << AK_IRQ_RESYNC_DONE);
    mixed_irq_rise = -1;
    mixed_resync_at = now();
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_RESYNC);
    mixed_arm_restarts();
    $display("[tb] %s written at cycle %0d", what, now());
    written = apb_random.next64() & 64'h0001_FFFF_FFFF_FFFF;
    if (table_write) begin
      write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'h0, 24'd77});
      write_register(AK_REG_TBL_WDATA_LO, written[31:0]);
    end
    repeat (45000) @(posedge clk);
    read_register(AK_REG_STATUS, value);
    if (!value[AK_STATUS_RESYNC_WAIT_MARK] || !value[AK_STATUS_RESYNC_BUSY])
      problem($sformatf("%s: STATUS 0x%03x 45,000 cycles after the write", what, value));
    if (mixed_irq_rise >= 0) problem($sformatf("%s: ak_irq_o rose at cycle %0d, before the restart", what, mixed_irq_rise));

    // Mark the strobe after the next one, and start the access one cycle before it
    wait_strobe();
    timing.mark_every = 1;
    repeat (period - 1) @(posedge clk);
    restart = now() + 1;
    held = apb.waits;
    started = now();
    if (table_write) apb.write(AK_REG_TBL_WDATA_HI, written[63:32], error);
    else apb.write(AK_REG_IRQ_STATUS, 32'h1 << AK_IRQ_RESYNC_DONE, error);
    held = apb.waits - held;
    timing.mark_every = 0;
    $display("[tb] %s: %s from the first cycle after the restart at cycle %0d, %0d wait cycles", what,
             table_write ? "table write" : "IRQ_STATUS write", restart, held);
    if (error) problem($sformatf("%s: write after the restart returned PSLVERR", what));
    if (!table_write && now() - started != 3)
      problem($sformatf("%s: register write after the restart took %0d cycles", what, now() - started));

    // Values after the restart
    mixed_expect(what, AK_REG_CROSSING, 32'h0);
    mixed_expect(what, AK_REG_STORE_USED, 32'h0);
    mixed_expect(what, AK_REG_RETIRED, 32'h0);
    read_register(AK_REG_STATUS, value);
    if (value[AK_STATUS_RESYNC_BUSY] || value[AK_STATUS_RESYNC_WAIT_MARK] || !value[AK_STATUS_READY])
      problem($sformatf("%s: STATUS 0x%03x after the restart", what, value));
    if (mixed_irq_rise < restart || mixed_irq_rise > restart + 2)
      problem($sformatf("%s: ak_irq_o rose at cycle %0d, restart at %0d", what, mixed_irq_rise, restart));
    read_register(AK_REG_IRQ_STATUS, value);
    if (value[AK_IRQ_RESYNC_DONE] == !table_write)
      problem($sformatf("%s: IRQ_STATUS.RESYNC_DONE %0d, expected %0d", what, value[AK_IRQ_RESYNC_DONE], table_write));
    write_register(AK_REG_IRQ_STATUS, 32'h1 << AK_IRQ_RESYNC_DONE);
    write_register(AK_REG_IRQ_ENABLE, 32'h0);
    if (irq !== 1'b0) problem($sformatf("%s: ak_irq_o high with the interrupt cleared", what));

    // Configuration survives the resync
    begin
      logic [15:0] enable = 0, format = 0, mode = 0;
      for (int link = 0; link < 16; link++) begin
        enable[link] = link_drive[link];
        format[link] = link_context[link];
        mode[link] = link_group[link];
      end
      mixed_expect(what, AK_REG_LINK_ENABLE, 32'(enable));
      mixed_expect(what, AK_REG_LINK_FORMAT, 32'(format));
      mixed_expect(what, AK_REG_HIT_MODE, 32'(mode));
      mixed_expect(what, AK_REG_WINDOW, 32'(window));
      mixed_expect(what, AK_REG_LATENCY, 32'(latency));
    end
    if (table_write) begin
      mixed_table_read(AK_TBL_XLT_SHADOW, 77, entry, status);
      if (entry != written) problem($sformatf("%s: shadow entry 77 reads 0x%016x, written 0x%016x", what, entry, written));
    end

    // No descriptor from before the restart names records
    for (int index = 1023; index > 1023 - 120; index--) begin
      mixed_table_read(AK_TBL_DESC, index, entry, status);
      if (entry[49:36] != 0 || status != 0)
        problem($sformatf("%s: descriptor %0d reads 0x%016x status %0d after the restart", what, index, entry, status));
    end
    mixed_note($sformatf("RESTART %0d", restart));
    mixed_resyncs++;
    mixed_resync_at = -1;
    $display("[tb] %s: values after the restart checked", what);
    if (quiet) mixed_traffic(0.5625, 25000);
  endtask

  // Link disable and enable, then the link's format or hit mode changed by the next access
  task automatic mixed_link_restart(int link, bit quiet);
    logic [31:0] value, frames_before;
    logic [15:0] enable = 0;
    bit error;
    longint started;
    string what = quiet ? "quiet block" : "traffic";
    for (int index = 0; index < 16; index++) enable[index] = link_drive[index];
    if (quiet) mixed_quiet(1'b0);
    write_register(AK_REG_LINK_ENABLE, 32'(enable & ~(16'h1 << link)));
    read_register_next(AK_REG_LINK_ENABLE, value);
    if (value != 32'(enable & ~(16'h1 << link)))
      problem($sformatf("LINK_ENABLE reads 0x%04x in the first cycle after the disable", value));
    $display("[tb] link %0d disabled at cycle %0d, %s", link, now(), what);
    mixed_note($sformatf("DISABLE %0d %0d", link, now()));

    // The chip changes its format while the link is off
    if (quiet) link_context[link] = !link_context[link];
    else link_group[link] = !link_group[link];
    case (link)
      2: begin
        g_link[2].model.context_format = link_context[2];
        g_link[2].model.group_mode = link_group[2];
      end
      default: begin
        g_link[5].model.context_format = link_context[5];
        g_link[5].model.group_mode = link_group[5];
      end
    endcase
    // Take the good frames once a frame that ended before the disable has been counted
    crossing_wait(1);
    read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * 16'(link) + 16'h4, frames_before);
    crossing_wait(quiet ? 9 : 29);
    write_register(AK_REG_LINK_ENABLE, 32'(enable));
    started = now();
    apb.write_next(quiet ? AK_REG_LINK_FORMAT : AK_REG_HIT_MODE, 32'(quiet ? link_format_mask() : link_mode_mask()),
                   error);
    $display("[tb] link %0d enabled, %s written from the first cycle after, completed %0d cycles later", link,
             quiet ? "LINK_FORMAT" : "HIT_MODE", now() - started);
    if (now() - started != 2) problem($sformatf("format write after the link enable took %0d cycles", now() - started));
    if (error) problem("format write after the link enable returned PSLVERR");
    mixed_note($sformatf("ENABLE %0d %0d", link, now()));
    read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * 16'(link) + 16'h4, value);
    if (value != frames_before) problem($sformatf("link %0d good frames went from %0d to %0d while disabled", link, frames_before,
                                           value));
    if (quiet) mixed_traffic(1.0, 25000);
  endtask

  function automatic logic [15:0] link_format_mask();
    logic [15:0] mask = 0;
    for (int link = 0; link < 16; link++) mask[link] = link_context[link];
    return mask;
  endfunction

  function automatic logic [15:0] link_mode_mask();
    logic [15:0] mask = 0;
    for (int link = 0; link < 16; link++) mask[link] = link_group[link];
    return mask;
  endfunction

  // Words of the link model's current frame still to be sent, up to its marker
  function automatic int mixed_frame_left(int link);
    int left = 0;
    case (link)
      0: while (left < g_link[0].model.word_crossing.size() && g_link[0].model.word_crossing[left] >= 0) left++;
      1: while (left < g_link[1].model.word_crossing.size() && g_link[1].model.word_crossing[left] >= 0) left++;
      2: while (left < g_link[2].model.word_crossing.size() && g_link[2].model.word_crossing[left] >= 0) left++;
      default: while (left < g_link[3].model.word_crossing.size() && g_link[3].model.word_crossing[left] >= 0) left++;
    endcase
    return left == 0 ? 0 : left + 1;
  endfunction

  function automatic bit mixed_sync_next(int link);
    case (link)
      0: return g_link[0].model.words.size() > 0 && g_link[0].model.words[0] == SYNC_WORD;
      1: return g_link[1].model.words.size() > 0 && g_link[1].model.words[0] == SYNC_WORD;
      2: return g_link[2].model.words.size() > 0 && g_link[2].model.words[0] == SYNC_WORD;
      default: return g_link[3].model.words.size() > 0 && g_link[3].model.words[0] == SYNC_WORD;
    endcase
  endfunction

  // Wait until the link is inside a frame, its sync word sent and enough words to go
  task automatic mixed_wait_midframe(int link, int words);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(mixed_frame_left(link) >= words && !mixed_sync_next(link)) && waited < 100 * period);
    if (waited >= 100 * period) problem($sformatf("link %0d sent no frame of %0d words in 100 crossings", link, words));
  endtask

  // Link disabled and enabled in the middle of frames, with or without words while it is off. The good
  // frames are compared with the model after the run, because a frame that ended just before the disable
  // may be counted after it.
  task automatic mixed_midframe(int link, int round);
    logic [31:0] value;
    logic [15:0] enable = 0;
    bit silent = round % 2 == 1;
    int off_crossings = round / 2;
    int left;
    for (int index = 0; index < 16; index++) enable[index] = link_drive[index];

    // Disable inside a frame. A silent link stops sending before the disable, so no word arrives while it is off.
    mixed_wait_midframe(link, off_crossings == 0 && !silent ? 8 : 6);
    if (silent) begin
      @(negedge clk);
      link_drive[link] = 1'b0;
    end
    write_register(AK_REG_LINK_ENABLE, 32'(enable & ~(16'h1 << link)));
    left = mixed_frame_left(link);
    mixed_note($sformatf("DISABLE %0d %0d %0d", link, now(), left));
    if (left == 0) problem($sformatf("link %0d was not inside a frame at the disable", link));

    // Enable inside the same frame at once, or inside a later frame
    if (off_crossings == 0 && !silent) begin
      write_register_next(AK_REG_LINK_ENABLE, 32'(enable));
    end else begin
      read_register_next(AK_REG_LINK_ENABLE, value);
      if (value != 32'(enable & ~(16'h1 << link)))
        problem($sformatf("LINK_ENABLE reads 0x%04x in the first cycle after the disable of link %0d", value, link));
      crossing_wait(off_crossings);
      mixed_wait_midframe(link, 6);
      write_register(AK_REG_LINK_ENABLE, 32'(enable));
    end
    left = mixed_frame_left(link);
    mixed_note($sformatf("ENABLE %0d %0d %0d", link, now(), left));
    if (left == 0) problem($sformatf("link %0d was not inside a frame at the enable", link));

    // Enable read back in the first cycle after, then the link sends again
    read_register_next(AK_REG_LINK_ENABLE, value);
    if (silent) begin
      @(negedge clk);
      link_drive[link] = 1'b1;
    end
    $display("[tb] link %0d disabled and enabled in mid-frame, %s, %0d crossings off", link,
             silent ? "silent while off" : "sending while off", off_crossings);
    if (value != 32'(enable)) problem($sformatf("LINK_ENABLE reads 0x%04x in the first cycle after the enable", value));
    crossing_wait(window + 4);
  endtask

  // Counter and error-log clears, with the reads that follow them
  task automatic mixed_clear_first(bit quiet);
    logic [31:0] value;
    longint cleared, strobes, trailers;
    string what = quiet ? "clear of the quiet block" : "clear in traffic";

    // Fill the error log with incomplete crossings: link 1 stays enabled but silent past the window
    if (quiet) begin
      @(negedge clk);
      link_drive[1] = 1'b0;
      crossing_wait(window + 4);
      @(negedge clk);
      link_drive[1] = 1'b1;
      mixed_quiet(1'b0);
      read_register(AK_REG_ERRLOG_STATUS, value);
      $display("[tb] %s: error log holds %0d entries, %0d lost", what, value[5:0], value[31:16]);
      if (value[5:0] == 0) problem($sformatf("%s: no error-log entry after incomplete crossings", what));
      read_register(AK_REG_STATUS, value);
      if (!value[AK_STATUS_ERRLOG_NONEMPTY]) problem($sformatf("%s: STATUS.ERRLOG_NONEMPTY clear with entries", what));
    end else begin
      mixed_clear_burst(what);
      timing.accept_per_million = 0;
      crossing_wait(2);
    end

    // Clear, then read the counters from the next access on
    strobes = timing.strobes;
    trailers = mixed_trailers;
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_COUNTER_CLEAR);
    cleared = now();
    accepts_base = timing.accepts;
    read_register_next(AK_REG_CLOSED, value);
    if (value > timing.strobes - strobes + 1)
      problem($sformatf("%s: CLOSED %0d, %0d strobes since the clear", what, value, timing.strobes - strobes));
    read_register(AK_REG_EVENTS, value);
    if (value > mixed_trailers - trailers)
      problem($sformatf("%s: EVENTS %0d, %0d trailers since the clear", what, value, mixed_trailers - trailers));
    read_register(AK_REG_ACCEPTS, value);
    if (value != 0) problem($sformatf("%s: ACCEPTS %0d with no accept since the clear", what, value));
    $display("[tb] %s at cycle %0d, CLOSED, EVENTS and ACCEPTS read back from the next access", what, cleared);
    if (quiet) begin
      for (int flag = 0; flag < 13; flag++) mixed_expect(what, AK_REG_FLAG_COUNT + 16'(4 * flag), 32'h0);
      for (int address = AK_REG_LATE_HITS; address <= AK_REG_CLOSED; address += 4)
        mixed_expect(what, 16'(address), 32'h0);
      for (int link = 0; link < 4; link++) begin
        read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * 16'(link), value);
        if (value > now() - cleared + 1)
          problem($sformatf("%s: LINK[%0d] raw words %0d, %0d cycles after the clear", what, link, value,
                            now() - cleared));
        for (int offset = 1; offset < 8; offset++)
          mixed_expect(what, AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * 16'(link) + 16'(4 * offset), 32'h0);
      end

      // Error log emptied, the next read finds no entry
      write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_ERRLOG_CLEAR);
      read_register_next(AK_REG_ERRLOG0, value);
      if (value[31]) problem($sformatf("%s: ERRLOG0 0x%08x valid after ERRLOG_CLEAR", what, value));
      read_register(AK_REG_ERRLOG_STATUS, value);
      if (value[5:0] != 0) problem($sformatf("%s: ERRLOG_STATUS.FILL %0d after ERRLOG_CLEAR", what, value[5:0]));
      read_register(AK_REG_STATUS, value);
      if (value[AK_STATUS_ERRLOG_NONEMPTY]) problem($sformatf("%s: STATUS.ERRLOG_NONEMPTY set after ERRLOG_CLEAR", what));
      $display("[tb] %s: counters and error log empty", what);

      // Adopt link 1 again. Its frames stopped without a receiver error, so the parser takes every later
      // marker as a slip until the link is enabled again.
      write_register(AK_REG_LINK_ENABLE, 32'h000D);
      write_register(AK_REG_LINK_ENABLE, 32'h000F);
      mixed_note($sformatf("READOPT 1 %0d", now()));
      mixed_traffic(0.5625, 25000);
    end else begin
      mixed_errlog_clear_traffic(what);
      timing.accept_per_million = 25000;
    end
  endtask

  // Clear the counters every other cycle for 60 crossings while crossings close and events leave
  task automatic mixed_clear_burst(string what);
    longint started, trailers = mixed_trailers;
    int clears = 0;
    timing.accept_per_million = 1000000;
    crossing_wait(4);
    started = now();
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_COUNTER_CLEAR);
    while (now() < started + 60 * period) begin
      write_register_next(AK_REG_CTRL, 32'h1 << AK_CTRL_COUNTER_CLEAR);
      clears++;
    end
    mixed_note($sformatf("CLEAR_BURST %0d %0d %0d", started, now(), clears));
    $display("[tb] %s: %0d counter clears from cycle %0d to %0d, %0d trailers sent meanwhile", what, clears + 1,
             started, now(), mixed_trailers - trailers);
    if (mixed_trailers == trailers) problem($sformatf("%s: no event left during the counter clears", what));
  endtask

  // Error-log clear while entries keep arriving, then the log read from the first cycle after
  task automatic mixed_errlog_clear_traffic(string what);
    logic [31:0] value, first, detail;
    longint cleared;
    int entries = 0;
    int crossing_at_clear;

    // Fill the log with the incomplete crossings of a silent link
    @(negedge clk);
    link_drive[2] = 1'b0;
    crossing_wait(window + 40);
    read_register(AK_REG_ERRLOG_STATUS, value);
    $display("[tb] %s: error log holds %0d entries, %0d lost, before ERRLOG_CLEAR", what, value[5:0], value[31:16]);
    if (value[5:0] != 32) problem($sformatf("%s: error log holds %0d entries, expected it full", what, value[5:0]));

    // Clear, then the fill in the first cycle after: one entry a cycle enters the log
    read_register(AK_REG_CROSSING, value);
    crossing_at_clear = value[11:0];
    write_register(AK_REG_CTRL, 32'h1 << AK_CTRL_ERRLOG_CLEAR);
    cleared = now();
    read_register_next(AK_REG_ERRLOG_STATUS, value);
    mixed_note($sformatf("ERRLOG_CLEAR %0d %0d %0d", cleared, now(), value[5:0]));
    if (value[5:0] > now() - cleared + 1)
      problem($sformatf("%s: ERRLOG_STATUS.FILL %0d %0d cycles after ERRLOG_CLEAR", what, value[5:0],
                        now() - cleared));

    // Let the silent link close eight more crossings incomplete, then pop every entry for the checker.
    // The full log took no entry for 40 crossings, so an entry kept through the clear is older than 3 W.
    crossing_wait(8);
    do begin
      longint popped = now();
      read_register(AK_REG_ERRLOG0, first);
      if (!first[31]) break;
      read_register(AK_REG_ERRLOG1, detail);
      mixed_note($sformatf("ENTRY %0d %08x %08x", popped, first, detail));
      entries++;
      if (((crossing_at_clear - first[11:0]) & 12'hFFF) > 3 * window && ((first[11:0] - crossing_at_clear) & 12'hFFF) > 64)
        problem($sformatf("%s: error-log entry of crossing %0d read after ERRLOG_CLEAR at crossing %0d", what,
                          first[11:0], crossing_at_clear));
    end while (entries < 64);
    mixed_note($sformatf("ERRLOG_DRAINED %0d %0d", now(), entries));
    $display("[tb] %s: ERRLOG_CLEAR at cycle %0d, %0d entries read after it", what, cleared, entries);
    if (entries == 0) problem($sformatf("%s: no error-log entry read after ERRLOG_CLEAR", what));
    @(negedge clk);
    link_drive[2] = 1'b1;
  endtask

  // Reads of the mixed run, logged for the checker
  task automatic mixed_read_counter();
    logic [31:0] value;
    logic [15:0] address;
    int link;
    case (apb_random.draw(4))
      0: address = AK_REG_FLAG_COUNT + 16'(4 * apb_random.draw(13));
      1: address = AK_REG_LATE_HITS + 16'(4 * apb_random.draw(11));
      2: begin
        link = apb_random.draw(16);
        address = AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * 16'(link) + 16'(4 * apb_random.draw(8));
      end
      default: address = AK_REG_STORE_USED;
    endcase
    read_register(address, value);
    mixed_note($sformatf("C %0d %03x %0d", now(), address, value));
    mixed_counter_reads++;
  endtask

  task automatic mixed_read_descriptors(int count);
    logic [63:0] entry;
    logic [31:0] status;
    int index = apb_random.draw(1024);
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'h0, 24'(index)});
    for (int step = 0; step < count && index + step < 1024; step++) begin
      longint at = now();
      logic [31:0] low, high;
      read_register(AK_REG_TBL_RDATA_LO, low);
      read_register(AK_REG_TBL_RDATA_HI, high);
      read_register(AK_REG_TBL_STATUS, status);
      mixed_note($sformatf("D %0d %0d %08x%08x %0d", at, index + step, high, low, status[1:0]));
      mixed_table_reads++;
    end
  endtask

  // Zone stalls of a few crossings, on one zone or on all of them
  task automatic mixed_stall(int crossing);
    if (mixed_stall_until == crossing) begin
      for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 900000;
      ->configure_sinks;
      mixed_note($sformatf("STALL %0d %0d %02x", mixed_stall_start, now(), mixed_stall_zones));
      mixed_stall_until = -1;
    end
    if (mixed_stall_until < 0 && test_random.chance(8000)) begin
      mixed_stall_zones = test_random.draw(3) == 0 ? 8'hFF : 8'h1 << test_random.draw(8);
      for (int zone = 0; zone < 8; zone++) if (mixed_stall_zones[zone]) sink_ready[zone] = 0;
      ->configure_sinks;
      mixed_stall_start = now();
      mixed_stall_until = crossing + 1 + test_random.draw(6);
      mixed_stalls++;
    end
  endtask

  task automatic mixed_random(int crossing);
    bit resync_near = crossing >= mixed_resync_crossing - 2 && crossing <= mixed_resync_crossing + 2;
    if (!mixed_skips("stalls")) mixed_stall(crossing);
    if (crossing == mixed_slip_at) begin
      link_slip[mixed_slip_link] = 1 + test_random.draw(31);
      mixed_note($sformatf("SLIP %0d %0d", mixed_slip_link, now()));
      $display("[tb] forced misalignment of link %0d at crossing %0d", mixed_slip_link, crossing);
    end
    if (test_random.chance(5000) && !mixed_skips("bursts")) begin
      int count = 5 + test_random.draw(36);
      for (int accept = 0; accept < count; accept++) accept_age(10 + test_random.draw(890));
      mixed_note($sformatf("BURST %0d %0d", now(), count));
      mixed_bursts++;
    end
    if (crossing == mixed_swap_at) table_swap();
    if (crossing == mixed_resync_crossing) begin
      for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 900000;
      ->configure_sinks;
      mixed_stall_until = -1;
      mixed_note($sformatf("RESYNC %0d", now()));
      resync_phase();
      mixed_note($sformatf("RESTART %0d", now()));
      mixed_resyncs++;
    end
    if (resync_near || mixed_skips("reads")) return;
    if (apb_random.chance(60000)) mixed_read_counter();
    if (apb_random.chance(40000)) mixed_read_descriptors(1 + apb_random.draw(8));
  endtask

  // Called at every crossing of the traffic loop
  task automatic mixed_crossing(int crossing);
    if (crossing == 0) limit += mixed_cycles;
    case (test)
      "top_reset_first": if (crossing == 200) mixed_reset_first();
      "top_resync_first": begin
        if (crossing == 150) mixed_resync_first(1'b1, 1'b0);
        if (crossing == 350) mixed_resync_first(1'b0, 1'b1);
      end
      "top_link_restart": begin
        if (crossing == 150) mixed_link_restart(2, 1'b1);
        if (crossing == 400) mixed_link_restart(5, 1'b0);
      end
      "top_link_midframe": begin
        if (crossing >= 100 && crossing <= 200 && crossing % 50 == 0)
          for (int round = 0; round < 6; round++) mixed_midframe((crossing / 50 + round) % 4, round);
      end
      "top_clear_first": begin
        if (crossing == 150) mixed_clear_first(1'b1);
        if (crossing == 400) mixed_clear_first(1'b0);
      end
      "top_mixed": mixed_random(crossing);
      default: ;
    endcase
  endtask

  // Counters after the run, for the checker
  task automatic mixed_finish();
    logic [31:0] value;
    mixed_note($sformatf("READ %0d", now()));
    for (int index = 0; index < 13; index++) begin
      read_register(AK_REG_FLAG_COUNT + 16'(4 * index), value);
      mixed_note($sformatf("COUNTER flag%0d %0d", index, value));
    end
    for (int address = AK_REG_LATE_HITS; address <= AK_REG_CLOSED; address += 4) begin
      read_register(16'(address), value);
      mixed_note($sformatf("COUNTER 0x%03x %0d", address, value));
    end
    for (int link = 0; link < 16; link++) begin
      if (!link_drive[link]) continue;
      for (int offset = 0; offset < 8; offset++) begin
        read_register(AK_REG_LINK_BASE + AK_REG_LINK_STRIDE * link + 16'(4 * offset), value);
        mixed_note($sformatf("LINK %0d %0d %0d %0d", link, offset, value, now()));
      end
    end
    mixed_note($sformatf("TALLY %0d %0d %0d %0d %0d", mixed_stalls, mixed_bursts, mixed_counter_reads,
                         mixed_table_reads, mixed_resyncs));
    $display("[tb] %s: %0d zone stalls, %0d accept bursts, %0d counter reads, %0d descriptor reads, %0d resyncs", test,
             mixed_stalls, mixed_bursts, mixed_counter_reads, mixed_table_reads, mixed_resyncs);
    if (test == "top_resync_first" && mixed_resyncs != 2) problem($sformatf("%0d resyncs run, expected 2", mixed_resyncs));
    $fclose(mixed_fd);
    mixed_fd = 0;
  endtask

  task automatic mixed_check();
    if (test == "top_clear_first")
      run_python("checks of the clears", $sformatf(
                 "python3 dv/e2e/ak_e2e_mixed_check.py %s --clears > %s/mixed_check.log 2>&1", folder, folder),
                 {folder, "/mixed_check.log"}, "^\\[mixed\\]");
    if (test == "top_link_midframe")
      run_python("counters of the mid-frame run", $sformatf(
                 "python3 dv/e2e/ak_e2e_mixed_check.py %s --counters-only > %s/mixed_check.log 2>&1", folder, folder),
                 {folder, "/mixed_check.log"}, "^\\[mixed\\]");
    if (test != "top_mixed") return;
    run_python("checks of the mixed run", $sformatf(
               "python3 dv/e2e/ak_e2e_mixed_check.py %s --window %0d --period %0d --latency %0d > %s/mixed_check.log 2>&1",
               folder, window, period, latency, folder), {folder, "/mixed_check.log"}, "^\\[mixed\\]");
  endtask
