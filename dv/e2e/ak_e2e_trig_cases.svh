// Trigger, store and table cases of the top-level testbench

  int          trig_fd = 0;
  longint      trig_cycles = 0;
  int          trig_start = 50;
  int          trig_cid = -1;
  int          trig_busy_thresh = 12;
  logic        trig_busy_seen = 1'b0;
  bit          trig_sampling = 1'b0;

  function automatic bit trig_case(string name);
    case (name)
      "top_accept_open", "top_expiry", "top_expiry_short", "top_two_accepts", "top_overflow", "top_store_full",
      "top_resync_event", "top_desc_table", "top_upsets", "top_expired_read", "top_starve_banks",
      "top_lag_records":
        return 1'b1;
      default:
        return 1'b0;
    endcase
  endfunction

  function automatic void trig_note(string text);
    if (trig_fd != 0) $fwrite(trig_fd, "%s\n", text);
  endfunction

  // Log every change of ak_busy_o while a case samples it
  always @(posedge clk) begin
    if (trig_sampling && busy !== trig_busy_seen) trig_note($sformatf("B %0d %0d", now(), busy));
    trig_busy_seen <= busy;
  end

  // Log the readout ready, so that the readout bound counts only ready cycles
  logic trig_ro_ready_seen = 1'b1;
  always @(posedge clk) begin
    if (trig_fd != 0 && ro_tready !== trig_ro_ready_seen) trig_note($sformatf("R %0d %0d", now(), ro_tready));
    trig_ro_ready_seen <= ro_tready;
  end

  // Bank contention and catch-up cases
  int     trig_starve = 16;
  int     trig_stall = 1300;
  int     trig_hold_every = 0;
  int     trig_hold_zone = 0;
  int     trig_hold_readout = 0;
  int     trig_zone_ready = 1000000;
  int     trig_readout_ready = 1000000;
  bit     trig_watch_banks = 1'b0;
  bit     trig_poll_stop = 1'b0;
  bit     trig_polling = 1'b0;
  bit     trig_hold_stop = 1'b0;
  bit     trig_holding = 1'b0;
  int     trig_refused[4][4];
  int     trig_starved_now[4];
  logic [3:0] trig_starved_ports[4];
  int     trig_edge_every = 0;
  longint trig_starve_cycles[5];
  longint trig_starve_rises[5];
  int     trig_refused_worst[4];
  longint trig_refused_over = 0;
  longint trig_order_errors = 0;

  // Count the store requests of each bank that are starved, from the request and grant of the four
  // requesters in priority order (zone reader, record queue, free-list manager, trigger unit). A request
  // is starved in a cycle once it has been refused STARVE_LIMIT cycles in a row.
  always @(posedge clk) begin
    if (trig_watch_banks && rst_n) begin
      logic [3:0] request[4], grant[4];
      request[0] = dut.u_stall.ak_zrd_req;
      grant[0] = dut.u_stall.ak_zrd_gnt;
      request[1] = dut.u_stall.ak_wrq_req;
      grant[1] = dut.u_stall.ak_wrq_gnt;
      request[2] = dut.u_stall.ak_fl_req;
      grant[2] = dut.u_stall.ak_fl_gnt;
      request[3] = dut.u_stall.ak_l1_req;
      grant[3] = dut.u_stall.ak_l1_gnt;
      for (int bank = 0; bank < 4; bank++) begin
        int starved, oldest;
        logic [3:0] ports;
        starved = 0;
        oldest = 0;
        ports = '0;

        // Grant of a bank with starved requests: one of them, refused longest
        for (int port = 0; port < 4; port++)
          if (request[port][bank] && trig_refused[port][bank] >= trig_starve && trig_refused[port][bank] > oldest)
            oldest = trig_refused[port][bank];
        if (oldest > 0) begin
          bit granted_oldest, granted_any;
          granted_oldest = 1'b0;
          granted_any = 1'b0;
          for (int port = 0; port < 4; port++) begin
            if (grant[port][bank]) granted_any = 1'b1;
            if (grant[port][bank] && request[port][bank] && trig_refused[port][bank] == oldest) granted_oldest = 1'b1;
          end
          if (!granted_oldest) begin
            trig_order_errors++;
            trig_note($sformatf("O %0d %0d %x %x", now(), bank, {grant[3][bank], grant[2][bank], grant[1][bank],
                                                             grant[0][bank]}, granted_any));
          end
        end
        for (int port = 0; port < 4; port++) begin
          if (request[port][bank] && trig_refused[port][bank] >= trig_starve) begin
            starved++;
            ports[port] = 1'b1;
          end
          if (request[port][bank] && !grant[port][bank]) trig_refused[port][bank]++;
          else trig_refused[port][bank] = 0;
          if (trig_refused[port][bank] > trig_refused_worst[port]) trig_refused_worst[port] = trig_refused[port][bank];

          // Refused past STARVE_LIMIT + 2 cycles in a row
          if (trig_refused[port][bank] == trig_starve + 3) begin
            trig_refused_over++;
            trig_note($sformatf("G %0d %0d %0d", now(), port, bank));
          end
        end
        trig_starve_cycles[starved]++;
        if (starved > trig_starved_now[bank]) trig_starve_rises[starved]++;
        if (ports != trig_starved_ports[bank]) trig_note($sformatf("K %0d %0d %0d %x", now(), bank, starved, ports));
        trig_starved_now[bank] = starved;
        trig_starved_ports[bank] = ports;
      end
    end
  end

  // Read STORE_USED back to back, each read logged in the stimulus log
  task automatic trig_poll_used();
    logic [31:0] value;
    trig_polling = 1'b1;
    read_register(AK_REG_STORE_USED, value);
    while (!trig_poll_stop) read_register_next(AK_REG_STORE_USED, value);
    trig_polling = 1'b0;
  endtask

  // Hold the zone outputs and the readout together for a few cycles of every stretch, so that the zone
  // reader and the trigger unit restart their walks in the same cycle
  task automatic trig_hold_pattern();
    trig_holding = 1'b1;
    while (!trig_hold_stop) begin
      repeat (trig_hold_every - (trig_hold_zone > trig_hold_readout ? trig_hold_zone : trig_hold_readout))
        @(posedge clk);
      for (int zone = 0; zone < 8; zone++) sink_ready[zone] = trig_hold_zone > 0 ? 0 : trig_zone_ready;
      sink_ready[8] = trig_hold_readout > 0 ? 0 : trig_readout_ready;
      ->configure_sinks;
      for (int cycle = 0; cycle < trig_hold_zone || cycle < trig_hold_readout; cycle++) begin
        @(posedge clk);
        if (cycle + 1 == trig_hold_zone || cycle + 1 == trig_hold_readout) begin
          for (int zone = 0; zone < 8; zone++) sink_ready[zone] = cycle + 1 >= trig_hold_zone ? trig_zone_ready : 0;
          sink_ready[8] = cycle + 1 >= trig_hold_readout ? trig_readout_ready : 0;
          ->configure_sinks;
        end
      end
    end
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = trig_zone_ready;
    sink_ready[8] = trig_readout_ready;
    ->configure_sinks;
    trig_holding = 1'b0;
  endtask

  // Records on both sides of a long zone stall, then a catch-up with the strobe running
  task automatic trig_lag_records();
    int ages[] = '{12, 17, 20};
    for (int step = 0; step < 12; step++) begin
      trig_add_clusters(6);
      if (step == 6) begin
        for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 0;
        ->configure_sinks;
        if (stim_fd != 0) $fwrite(stim_fd, "Z %0d %02x\n", now(), 8'h00);
        trig_note($sformatf("P %0d stall", now()));
      end
      wait_strobe();
    end
    for (int step = 12; step < trig_stall; step++) begin
      if (step == 20) foreach (ages[i]) accept_age(ages[i]);
      if (step == 600) begin
        accept_age(560);
        accept_age(600);
      end
      if (step == trig_stall - 40) accept_age(latency + 20);
      if (step % 200 == 0) $display("[tb] zone outputs stalled for %0d crossings", step - 6);
      wait_strobe();
    end
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 1000000;
    ->configure_sinks;
    if (stim_fd != 0) $fwrite(stim_fd, "Z %0d %02x\n", now(), 8'hFF);
    trig_note($sformatf("P %0d release", now()));
    $display("[tb] zone outputs released after %0d crossings, strobe running", trig_stall - 6);
    crossing_wait(3);
    accept_age(trig_stall - 2);
    crossing_wait(30);
    accept_age(10);
  endtask

  task automatic trig_links(int count, real mean);
    for (int link = 0; link < count; link++) begin
      link_drive[link] = 1'b1;
      link_context[link] = link[0];
      link_group[link] = 1'b0;
      link_offset[link] = 3 + 5 * link;
      link_mean[link] = mean;
    end
  endtask

  task automatic trig_stall_readout(bit stall);
    sink_ready[8] = stall ? 0 : 1000000;
    ->configure_sinks;
    repeat (4) @(posedge clk);
  endtask

  task automatic trig_sample_store_used(string tag);
    logic [31:0] value;
    read_register(AK_REG_STORE_USED, value);
    trig_note($sformatf("U %0d %0d %s", now(), value, tag));
  endtask

  // Single-hit clusters added to the current crossing of links 0 to 3
  task automatic trig_add_clusters(int per_link);
    for (int cluster = 0; cluster < per_link; cluster++) begin
      int device[4], column[4], pulse[4];
      for (int link = 0; link < 4; link++) begin
        device[link] = 4 * link + test_random.draw(4);
        column[link] = test_random.draw(32);
        pulse[link] = test_random.draw(15);
      end
      g_link[0].model.add_cluster(g_link[0].model.crossing, device[0], column[0], 4 * cluster, 16'h0001 + 16'(pulse[0]), 0);
      g_link[1].model.add_cluster(g_link[1].model.crossing, device[1], column[1], 4 * cluster, 16'h0001 + 16'(pulse[1]), 0);
      g_link[2].model.add_cluster(g_link[2].model.crossing, device[2], column[2], 4 * cluster, 16'h0001 + 16'(pulse[2]), 0);
      g_link[3].model.add_cluster(g_link[3].model.crossing, device[3], column[3], 4 * cluster, 16'h0001 + 16'(pulse[3]), 0);
    end
  endtask

  // Settings of each case
  task automatic trig_setup();
    trig_fd = $fopen({folder, "/trig.log"}, "w");
    if (trig_fd == 0) fail($sformatf("cannot write %s/trig.log", folder));
    trig_links(4, 0.5625);
    timing.accept_per_million = 0;
    check_args = "";
    case (test)
      "top_accept_open": trig_start = 30;
      "top_expiry", "top_expiry_short": begin
        sink_ready[8] = 300000;
        trig_start = latency + 20;
        quiet_tail = 1'b1;
      end
      "top_two_accepts": begin
        trig_start = 40;
        quiet_tail = 1'b1;
        trig_cycles = 1200 * period;
      end
      "top_overflow": begin
        trig_start = 120;
        trig_cycles = 600 * period;
      end
      "top_store_full": begin
        trig_links(12, 4.0);
        timing.accept_per_million = 25000;
        trig_start = 1000;
        quiet_tail = 1'b1;
      end
      "top_resync_event": begin
        trig_start = 60;
        trig_cycles = 60000;
        check_args = "--resync";
      end
      "top_desc_table": begin
        trig_start = 300;
        trig_cycles = 20000;
      end
      "top_expired_read": begin
        trig_start = 30;
        trig_cycles = (2 * latency + 100) * period;
      end
      "top_starve_banks": begin
        int load = 400;
        int rate = 300000;
        void'($value$plusargs("starve=%d", trig_starve));
        void'($value$plusargs("load_percent=%d", load));
        void'($value$plusargs("accept_rate=%d", rate));
        void'($value$plusargs("hold_every=%d", trig_hold_every));
        void'($value$plusargs("hold_zone=%d", trig_hold_zone));
        void'($value$plusargs("hold_readout=%d", trig_hold_readout));
        void'($value$plusargs("zone_ready=%d", trig_zone_ready));
        void'($value$plusargs("readout_ready=%d", trig_readout_ready));
        void'($value$plusargs("edge_every=%d", trig_edge_every));
        target_load(load / 100.0);
        for (int zone = 0; zone < 8; zone++) sink_ready[zone] = trig_zone_ready;
        sink_ready[8] = trig_readout_ready;
        timing.accept_per_million = rate;
        timing.accept_age_min = 0;
        timing.accept_age_max = 40;
        trig_start = latency + 20;
        quiet_tail = 1'b1;
        check_args = "--healthy";
      end
      "top_lag_records": begin
        void'($value$plusargs("stall=%d", trig_stall));
        void'($value$plusargs("starve=%d", trig_starve));
        trig_start = 40;
        trig_cycles = longint'(trig_stall + 100) * period;
      end
      "top_upsets": begin
        link_mean[2] = 0.0;
        trig_start = 30;
        trig_cycles = 300 * period;
`ifdef AK_E2E_BACKDOOR
        void'($value$plusargs("store_path=%s", trig_store_path));
        void'($value$plusargs("desc_path=%s", trig_desc_path));
        void'($value$plusargs("mask_path=%s", trig_mask_path));
        void'($value$plusargs("xlt_path=%s", trig_xlt_path));
`endif
      end
      default: ;
    endcase
  endtask

  // Accepts of age 0 to W before the crossing closes
  task automatic trig_accept_open();
    for (int round = 0; round < 6; round++) begin
      crossing_wait(16);
      trig_add_clusters(2);
      wait_strobe();
      repeat (2 * round) @(posedge clk);
      for (int age = 0; age <= window; age++) accept_age(age);
      trig_note($sformatf("P %0d round %0d", now(), round));
    end
    crossing_wait(window + 6);
  endtask

  // Accepts of age L and L + 1 at every cycle of a strobe period
  task automatic trig_expiry();
    for (int offset = 0; offset < period; offset++) begin
      wait_strobe();
      repeat (offset) @(posedge clk);
      accept_age(latency);
      accept_age(latency + 1);
      trig_note($sformatf("P %0d offset %0d", now(), offset));
      crossing_wait(2);
      trig_sample_store_used("expiry");
    end
    for (int age = latency + 2; age < 1024; age += 61) begin
      accept_age(age);
      @(posedge clk);
    end
    crossing_wait(20);
    trig_sample_store_used("after");
  endtask

  // Two accepts for one crossing, readout stalled past the reuse of its descriptor
  task automatic trig_two_accepts();
    trig_stall_readout(1'b1);
    trig_cid = g_link[0].model.crossing & 10'h3FF;
    trig_add_clusters(3);
    crossing_wait(12);
    trig_sample_store_used("before");
    timing.accept(trig_cid);
    timing.accept(trig_cid);
    trig_note($sformatf("T %0d", trig_cid));
    $display("[tb] two accepts for crossing id %0d, readout stalled for 1,100 crossings", trig_cid);
    for (int step = 0; step < 11; step++) begin
      crossing_wait(100);
      trig_sample_store_used("stalled");
    end
    trig_stall_readout(1'b0);
    crossing_wait(latency + 30);
    trig_sample_store_used("released");
  endtask

  // Queue fill against L1_BUSY_THRESH, then bursts of 40 accepts into a stalled readout
  task automatic trig_overflow();
    logic [31:0] status;
    trig_sampling = 1'b1;
    trig_stall_readout(1'b1);
    trig_note($sformatf("P %0d busy", now()));
    for (int count = 1; count <= 20; count++) begin
      accept_age(10 + count);
      repeat (40) @(posedge clk);
      read_register(AK_REG_STATUS, status);
      trig_note($sformatf("Q %0d %0d %0d %0d", now(), count, busy, status[AK_STATUS_L1_BUSY]));
    end
    trig_stall_readout(1'b0);
    crossing_wait(100);
    trig_note($sformatf("P %0d drained", now()));
    for (int burst = 0; burst < 3; burst++) begin
      trig_stall_readout(1'b1);
      trig_note($sformatf("P %0d burst %0d", now(), burst));
      for (int count = 0; count < 40; count++) accept_age(count % 8 == 7 ? latency + 2 + count : 10 + (7 * count) % 80);
      crossing_wait(10);
      read_register(AK_REG_STATUS, status);
      trig_note($sformatf("Q %0d %0d %0d %0d", now(), 40, busy, status[AK_STATUS_L1_BUSY]));
      trig_stall_readout(1'b0);
      crossing_wait(150);
    end
    trig_note($sformatf("P %0d end", now()));
    trig_sampling = 1'b0;
  endtask

  // Event of 40 records in progress when the resync is written
  task automatic trig_resync_event();
    sink_ready[8] = 200000;
    ->configure_sinks;
    trig_cid = g_link[0].model.crossing & 10'h3FF;
    trig_add_clusters(10);
    crossing_wait(12);
    timing.accept(trig_cid);
    trig_note($sformatf("T %0d", trig_cid));
    fork
      begin
        repeat (2000) @(posedge clk);
        for (int count = 0; count < 6; count++) begin
          accept_age(10 + count);
          repeat (3000) @(posedge clk);
        end
      end
    join_none
    resync_phase();
    trig_note($sformatf("P %0d restart", now()));
    sink_ready[8] = 1000000;
    ->configure_sinks;
    timing.accept_per_million = 50000;
    timing.accept_age_min = 5;
    timing.accept_age_max = 60;
  endtask

  // Descriptor table read over APB while the scrubber runs
  task automatic trig_desc_table();
    logic [31:0] low, high, status;
    bit error;
    // Read the upper entries first, while they still hold what the sweep wrote
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'h0, 24'd600});
    for (int step = 0; step < 1024; step++) begin
      longint at = now();
      int index = (600 + step) % 1024;
      if (index == 0) write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'h0, 24'd0});
      at = now();
      read_register(AK_REG_TBL_RDATA_LO, low);
      read_register(AK_REG_TBL_RDATA_HI, high);
      read_register(AK_REG_TBL_STATUS, status);
      trig_note($sformatf("D %0d %0d %08x%08x %0d", at, index, high, low, status[1:0]));
      if (step % 256 == 255) $display("[tb] descriptor table: %0d entries read", step + 1);
    end

    // Read-only table refuses a write
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'h0, 24'd5});
    write_register(AK_REG_TBL_WDATA_LO, 32'h1234_5678);
    apb.write(AK_REG_TBL_WDATA_HI, 32'h0000_0001, error);
    if (!error) problem("write to the descriptor table completed without PSLVERR");
  endtask

  // Descriptor table entry read over APB, noted for the checker
  task automatic trig_note_desc(int cid, string tag);
    logic [31:0] low, high, status;
    longint at;
    write_register(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'h0, 24'(cid)});
    at = now();
    read_register(AK_REG_TBL_RDATA_LO, low);
    read_register(AK_REG_TBL_RDATA_HI, high);
    read_register(AK_REG_TBL_STATUS, status);
    trig_note($sformatf("D %0d %0d %08x%08x %0d %s", at, cid, high, low, status[1:0], tag));
    $display("[tb] descriptor %0d (%s) reads 0x%08x%08x, expired bit %0d", cid, tag, high, low, high[28]);
  endtask

  // Handed-over and expired descriptors read over APB, and later accepts of their crossings
  task automatic trig_expired_read();
    int handed, expired;

    // A live accept held by the stalled readout until its crossing expires, so the chain is handed over
    trig_stall_readout(1'b1);
    handed = g_link[0].model.crossing & 10'h3FF;
    trig_add_clusters(3);
    crossing_wait(3);
    expired = g_link[0].model.crossing & 10'h3FF;
    trig_add_clusters(2);
    crossing_wait(window + 4);
    timing.accept(handed);
    trig_note($sformatf("T %0d handover", handed));
    $display("[tb] accept of crossing id %0d held by the stalled readout past its expiry", handed);
    crossing_wait(latency - window + 6);

    // Both entries read as expired: one handed over, one freed by the expiry engine
    trig_note_desc(handed, "handover");
    trig_note_desc(expired, "expired");

    // Later accepts of both crossings, answered by empty events flagged expired
    timing.accept(handed);
    trig_note($sformatf("T %0d late", handed));
    timing.accept(expired);
    trig_note($sformatf("T %0d late", expired));
    crossing_wait(2);

    // The held event leaves and frees the chain, then the entry is read and accepted again
    trig_stall_readout(1'b0);
    crossing_wait(20);
    trig_note_desc(handed, "freed");
    timing.accept(handed);
    trig_note($sformatf("T %0d late", handed));
    crossing_wait(20);
  endtask

`ifdef AK_E2E_BACKDOOR
  string trig_store_path = "";
  string trig_desc_path = "";
  string trig_mask_path = "";
  string trig_xlt_path = "";
  int    trig_singles = 0;
  int    trig_doubles = 0;
  int    trig_xlt_upset = -1;

  // Memory name with its bank or copy placeholder replaced
  function automatic string trig_path(string path, string mark, int index);
    for (int at = 0; at + 2 < path.len(); at++)
      if (path.substr(at, at + 2) == mark)
        return $sformatf("tb_ak_pdc.%s%0d%s", path.substr(0, at), index, path.substr(at + 2, path.len() - 1));
    return {"tb_ak_pdc.", path};
  endfunction

  task automatic trig_peek(input string path, input int index, output bit [95:0] word);
    if (path == "tb_ak_pdc.") fail("backdoor path not given, see the test's plusargs");
    if (ak_e2e_peek(path, index, word) == 0) fail($sformatf("memory %s not found", path));
  endtask

  // Flip one or two data bits of a word and log the upset
  task automatic trig_flip(string memory, string path, int index, int logged, int flips, int low, int high);
    bit [95:0] word, check;
    bit [71:0] mask = '0;
    int first, second;
    trig_peek(path, index, word);
    first = low + upset_random.draw(high - low + 1);
    mask[first] = 1'b1;
    if (flips == 2) begin
      do second = low + upset_random.draw(high - low + 1); while (second == first);
      mask[second] = 1'b1;
    end
    logger.upset(memory, logged, mask, word[63:0]);
    word[71:0] = word[71:0] ^ mask;
    void'(ak_e2e_poke(path, index, word));
    trig_peek(path, index, check);
    if (check[71:0] != word[71:0]) fail($sformatf("backdoor write of %s word %0d had no effect", path, index));
    trig_note($sformatf("Y %0d %s %0d %0d %0d", now(), memory, logged, flips, trig_cid));
    $display("[tb] upset of %0d bits in %s word %0d at cycle %0d", flips, memory, logged, now());
    if (flips == 1) trig_singles++;
    else trig_doubles++;
  endtask

  task automatic trig_read_table(int table_number, int index, output logic [63:0] value);
    logic [31:0] low, high;
    write_register(AK_REG_TBL_ADDR, {4'(table_number), 4'h0, 24'(index)});
    read_register(AK_REG_TBL_RDATA_LO, low);
    read_register(AK_REG_TBL_RDATA_HI, high);
    value = {high, low};
  endtask

  // Clusters of link 2 with one pulse pattern in the current crossing
  task automatic trig_target(int count, int device, int column, int row, logic [15:0] pattern);
    trig_cid = g_link[2].model.crossing & 10'h3FF;
    for (int cluster = 0; cluster < count; cluster++) begin
      int cluster_device, cluster_column;
      cluster_device = device < 0 ? 8 + test_random.draw(4) : device;
      cluster_column = column < 0 ? test_random.draw(32) : column;
      g_link[2].model.add_cluster(g_link[2].model.crossing, cluster_device, cluster_column,
                                  row < 0 ? 4 * cluster : row + 4 * cluster, pattern, 0);
    end
  endtask

  // Stored record of a closed crossing, read by an accept after the upset
  task automatic trig_upset_store(int flips, bit link_bits);
    logic [15:0] pattern;
    bit [95:0] word;
    int bank = -1, address = -1;
    for (int slot = 3; slot >= 0; slot--) pattern[4*slot +: 4] = 4'(1 + upset_random.draw(15));
    trig_target(6, -1, -1, -1, pattern);

    // Wait past the end-marker bound, so the zone walk has read the crossing before the upset
    crossing_wait(window + 8);

    // Find a word of the crossing, not the first of a page for a double upset
    for (int candidate = 0; candidate < 4 && bank < 0; candidate++)
      for (int index = 0; index < 4096; index++) begin
        trig_peek(trig_path(trig_store_path, "[B]", candidate), index, word);
        if (word[62:47] == pattern && (flips == 1 || index % 4 != 0)) begin
          bank = candidate;
          address = index;
          break;
        end
      end
    if (bank < 0) fail($sformatf("no stored record with pulses 0x%04x in %s", pattern, trig_store_path));
    trig_flip("store", trig_path(trig_store_path, "[B]", bank), address, bank * 4096 + address, flips,
              link_bits ? 0 : 12, link_bits ? 11 : 62);
    crossing_wait(2);
    timing.accept(trig_cid);
    crossing_wait(4);
  endtask

  // Descriptor of a closed crossing, read by an accept after a single upset
  task automatic trig_upset_desc(int flips);
    logic [63:0] value;
    bit [95:0] word;
    trig_target(6, -1, -1, -1, 16'h0123 + 16'(upset_random.draw(1000)));
    crossing_wait(window + 4);
    trig_read_table(AK_TBL_DESC, trig_cid, value);
    trig_peek(trig_path(trig_desc_path, "[X]", 0), trig_cid, word);
    if (word[63:0] != value || !value[63])
      fail($sformatf("%s word %0d is 0x%016x, table 4 reads 0x%016x", trig_desc_path, trig_cid, word[63:0], value));
    trig_flip("desc", trig_path(trig_desc_path, "[X]", 0), trig_cid, trig_cid, flips, 0, 63);
    if (flips == 1) begin
      crossing_wait(2);
      timing.accept(trig_cid);
    end
    crossing_wait(4);
  endtask

  // Active translator entry, looked up by the clusters added after the upset
  task automatic trig_upset_xlt(int flips);
    logic [63:0] value;
    bit [95:0] word;
    int device, column, copy = -1;

    // Draw another entry than the last upset, whose raw word still holds its flip
    do begin
      device = 8 + upset_random.draw(4);
      column = upset_random.draw(32);
    end while (device * 32 + column == trig_xlt_upset);
    trig_xlt_upset = device * 32 + column;
    trig_read_table(AK_TBL_XLT_ACTIVE, device * 32 + column, value);
    for (int candidate = 0; candidate < 2; candidate++) begin
      trig_peek(trig_path(trig_xlt_path, "[C]", candidate), device * 32 + column, word);
      if (word[63:0] == value) copy = candidate;
    end
    if (copy < 0 || value == 0)
      fail($sformatf("no copy of %s holds the active entry %0d (0x%016x)", trig_xlt_path, device * 32 + column, value));
    trig_flip("xlt1", trig_path(trig_xlt_path, "[C]", copy), device * 32 + column, device * 32 + column, flips, 0, 63);

    // Look the entry up only once the model's parser slack has passed, so that its flag is required
    crossing_wait(6);
    trig_target(3, device, column, -1, 16'h0021 + 16'(upset_random.draw(100)));
    crossing_wait(window + 6);
  endtask

  // Mask word of the hits added after the upset, with row 63 of its group masked
  task automatic trig_upset_mask(int flips);
    bit [95:0] word;
    bit error;
    int device = 8 + upset_random.draw(4), column = upset_random.draw(32), group = upset_random.draw(4);
    int index = device * 128 + column * 4 + group;
    int address = (device / 4) * 128 + column * 4 + group;
    apb.table_write(AK_TBL_MASK, index, 64'h8000_0000_0000_0000, error);
    if (error) fail("mask table write returned PSLVERR");
    trig_peek(trig_path(trig_mask_path, "[B]", device % 4), address, word);
    if (word[63:0] != 64'h8000_0000_0000_0000)
      fail($sformatf("%s bank %0d word %0d is 0x%016x after the table write", trig_mask_path, device % 4, address,
                     word[63:0]));
    trig_flip("mask", trig_path(trig_mask_path, "[B]", device % 4), address, index, flips, 0, 63);
    crossing_wait(6);
    trig_target(3, device, column, group * 64, 16'h0011 + 16'(upset_random.draw(200)));
    crossing_wait(window + 6);
  endtask

  // Pop every error-log entry into the case log
  task automatic trig_drain_log();
    logic [31:0] first, detail;
    forever begin
      read_register(AK_REG_ERRLOG0, first);
      if (!first[31]) break;
      read_register(AK_REG_ERRLOG1, detail);
      trig_note($sformatf("E %0d %08x %08x", now(), first, detail));
    end
  endtask

  task automatic trig_upsets();
    logic [31:0] value;
    trig_upset_store(1, 1'b0);
    trig_upset_store(1, 1'b1);
    trig_upset_store(1, 1'b0);
    trig_drain_log();
    trig_upset_store(2, 1'b0);
    trig_upset_store(2, 1'b0);
    trig_drain_log();
    trig_upset_desc(1);
    trig_upset_desc(1);
    trig_upset_desc(2);
    trig_drain_log();
    trig_upset_xlt(1);
    trig_upset_xlt(2);
    trig_drain_log();
    trig_upset_mask(1);
    trig_upset_mask(2);
    trig_drain_log();

    // Quiet tail: every chain expires, retired and quarantined pages stay in use
    for (int link = 0; link < 16; link++) link_mean[link] = 0.0;
    ->configure_links;
    repeat (4) begin
      crossing_wait((latency + 33) / 4);
      trig_drain_log();
    end
    read_register(AK_REG_ERRLOG_STATUS, value);
    trig_note($sformatf("V errlog_lost %0d", value[31:16]));
    read_register(AK_REG_STORE_USED, value);
    trig_note($sformatf("V tail_used %0d", value));
    read_register(AK_REG_RETIRED, value);
    trig_note($sformatf("V tail_retired %0d", value));
    read_register(AK_REG_IRQ_STATUS, value);
    trig_note($sformatf("V irq_retired %0d", value[AK_IRQ_RETIRED]));
    trig_note($sformatf("V singles %0d", trig_singles));
    trig_note($sformatf("V doubles %0d", trig_doubles));
  endtask
`else
  task automatic trig_upsets();
    fail("top_upsets needs the backdoor build (+define+AK_E2E_BACKDOOR)");
  endtask
`endif

  // Configuration written once the block is ready
  task automatic trig_configure();
    bit error;
    case (test)
      "top_overflow": write_register(AK_REG_L1_BUSY_THRESH, 32'(trig_busy_thresh));
      "top_desc_table": begin
        apb.write(AK_REG_SCRUB, 32'h0007_0001, error);
        if (!error) problem("SCRUB with INTERVAL 7 accepted, the range is 8 to 65,535");
        write_register(AK_REG_SCRUB, 32'h0008_0001);
      end
      "top_upsets": write_register(AK_REG_SCRUB, 32'h0010_0000);
      "top_starve_banks", "top_lag_records": begin
        if (trig_starve != 16) write_register(AK_REG_STARVE_LIMIT, 32'(trig_starve));
        trig_watch_banks = 1'b1;
        trig_note($sformatf("P %0d starve %0d", now(), trig_starve));
      end
      default: ;
    endcase
  endtask

  // Pages in use and full drops sampled back to back while expiry starts to free pages
  task automatic trig_watch_full(int cycles);
    logic [31:0] used, drops;
    longint stop_at = now() + cycles;
    trig_sampling = 1'b1;
    while (now() < stop_at) begin
      read_register(AK_REG_STORE_USED, used);
      read_register(AK_REG_FULL_DROPS, drops);
      trig_note($sformatf("F %0d %0d %0d", now(), used, drops));
    end
    trig_sampling = 1'b0;
  endtask

  // Called at every crossing of the traffic loop
  task automatic trig_crossing(int crossing);
    if (crossing == 0) trig_configure();
    if (test == "top_store_full") begin
      if (crossing % 100 == 0 && !trig_sampling) trig_sample_store_used("fill");
      if (crossing == trig_start - 5) fork
        trig_watch_full(70 * period);
      join_none
      if (crossing == trig_start) begin
        for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 0;
        ->configure_sinks;
        trig_note($sformatf("P %0d zones stalled", now()));
      end
      if (crossing == trig_start + 4) begin
        for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 1000000;
        ->configure_sinks;
        trig_note($sformatf("P %0d zones released", now()));
      end
      // Quiet the links before the tail runs at period 12, so the shorter window finds no backlog
      if (crossing == crossings - 20) begin
        for (int link = 0; link < 16; link++) link_mean[link] = 0.0;
        ->configure_links;
      end
      if (crossing == crossings - 1) begin
        period = 12;
        timing.period = 12;
      end
    end
    if (test == "top_starve_banks") begin
      if (crossing == trig_start) begin
        fork
          trig_poll_used();
        join_none
        if (trig_hold_every > 0) fork
          trig_hold_pattern();
        join_none
      end
      // Accepts of age L - 1 and L, whose chains the expiry engine hands over while their events are read
      if (trig_edge_every > 0 && crossing > trig_start && crossing < crossings - 4 && crossing % trig_edge_every == 0)
      begin
        accept_age(latency - 1);
        accept_age(latency);
        trig_note($sformatf("P %0d edge", now()));
      end
      if (crossing == crossings - 1) begin
        trig_poll_stop = 1'b1;
        trig_hold_stop = 1'b1;
        wait (!trig_polling && !trig_holding);
        trig_note($sformatf("P %0d poll end", now()));
      end
    end
    if (crossing != trig_start) return;
    trig_note($sformatf("P %0d start %s", now(), test));
    case (test)
      "top_accept_open": trig_accept_open();
      "top_expiry", "top_expiry_short": trig_expiry();
      "top_two_accepts": trig_two_accepts();
      "top_overflow": trig_overflow();
      "top_resync_event": trig_resync_event();
      "top_desc_table": trig_desc_table();
      "top_upsets": trig_upsets();
      "top_expired_read": trig_expired_read();
      "top_lag_records": trig_lag_records();
      default: ;
    endcase
  endtask

  // Counters of the cases, read after the run
  task automatic trig_finish();
    logic [31:0] value;
    for (int flag = 0; flag < 13; flag++) begin
      read_register(AK_REG_FLAG_COUNT + 16'(4 * flag), value);
      trig_note($sformatf("V flag%0d %0d", flag, value));
    end
    read_register(AK_REG_CLUSTERS, value);
    trig_note($sformatf("V clusters %0d", value));
    trig_note($sformatf("V events %0d", events));
    trig_note($sformatf("V full_drops %0d", full_drops));
    trig_note($sformatf("V late_hits %0d", late_hits));
    trig_note($sformatf("V store_used %0d", store_used));
    trig_note($sformatf("V ecc_corrected %0d", ecc_corrected));
    trig_note($sformatf("V ecc_uncorrectable %0d", ecc_uncorrectable));
    trig_note($sformatf("V retired %0d", retired));
    if (trig_watch_banks) begin
      for (int count = 1; count < 5; count++) begin
        trig_note($sformatf("V starve_cycles%0d %0d", count, trig_starve_cycles[count]));
        trig_note($sformatf("V starve_rises%0d %0d", count, trig_starve_rises[count]));
      end
      for (int port = 0; port < 4; port++) trig_note($sformatf("V refused_worst%0d %0d", port, trig_refused_worst[port]));
      trig_note($sformatf("V refused_over %0d", trig_refused_over));
      trig_note($sformatf("V order_errors %0d", trig_order_errors));
      trig_note($sformatf("V starve_limit %0d", trig_starve));
      $display("[tb] starved requests of one bank: 2 at once in %0d cycles (%0d times), 3 at once in %0d cycles (%0d times)",
               trig_starve_cycles[2], trig_starve_rises[2], trig_starve_cycles[3], trig_starve_rises[3]);
    end
    $fclose(trig_fd);
    trig_fd = 0;
  endtask

  task automatic trig_check();
    run_python("checks of the case", $sformatf(
               "python3 dv/e2e/ak_e2e_trig_check.py %s --case %s --window %0d --latency %0d --threshold %0d > %s/trig_check.log 2>&1",
               folder, test, window, latency, trig_busy_thresh, folder), {folder, "/trig_check.log"}, "^\\[trig\\]");
  endtask
