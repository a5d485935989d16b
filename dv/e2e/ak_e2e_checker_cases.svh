// Checker cases of the top-level testbench

  // A case runs beside a base test, named by +chk=, and adds its own register writes and sink settings
  // while the base test's traffic runs. Its APB writes fall in the traffic loop, where the base tests
  // named in tests.mk make no APB access of their own.
  string       chk_name = "";
  ak_tb_random chk_random;

  task automatic chk_zones(int ready);
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = ready;
    ->configure_sinks;
    if (stim_fd != 0) $fwrite(stim_fd, "Z %0d %02x\n", now(), ready == 0 ? 8'h00 : 8'hFF);
  endtask

  task automatic chk_strobes(int count);
    repeat (count) wait_strobe();
  endtask

  // Links whose parser has a word waiting that it cannot take
  logic [15:0] chk_rx_waiting;
  for (genvar link = 0; link < 16; link++) begin : g_chk_rx
    assign chk_rx_waiting[link] = dut.u_front[link].u_link.ak_rx_valid && !dut.u_front[link].u_link.ak_rx_ready;
  end

  // Disable fifteen links between frames while their frame FIFOs hold words that the parsers cannot take.
  // Link 5 lags 20 crossings behind the others, and the zone outputs stall, so the merger holds the rest.
  task automatic chk_rx_disable();
    int tries = 0;
    link_delay[5] = 20 * period;
    chk_strobes(60);
    chk_zones(0);
    $display("[tb] %s: link 5 delayed by 20 crossings, zone outputs stalled at cycle %0d", test, now());
    chk_strobes(12);
    do begin
      wait_strobe();
      repeat (period * 5 / 8) @(posedge clk);
      tries++;
    end while (chk_rx_waiting[15:1] == '0 && tries < 100);
    if (chk_rx_waiting[15:1] == '0) problem("no link held a word that its parser could not take");
    write_register(AK_REG_LINK_ENABLE, 32'h0001);
    $display("[tb] %s: LINK_ENABLE 0x0001 written at cycle %0d, words waiting on links 0x%04x before it", test,
             now(), chk_rx_waiting);
    chk_strobes(6);
    chk_zones(1000000);
    $display("[tb] %s: zone outputs released at cycle %0d", test, now());
  endtask

  // Lower SCRUB.INTERVAL while the previous read is already further back than the new interval
  task automatic chk_scrub_step(logic [15:0] interval, int hold);
    write_register(AK_REG_SCRUB, {interval, 16'h0001});
    $display("[tb] %s: SCRUB.INTERVAL %0d written at cycle %0d", test, interval, now());
    repeat (hold) @(posedge clk);
  endtask

  task automatic chk_scrub_lower();
    chk_scrub_step(16'd65535, 3600);
    chk_scrub_step(16'd16, 2000);
    chk_scrub_step(16'd8, 500);
    chk_scrub_step(16'd65535, 3000);
    chk_scrub_step(16'd8, 2000);
    chk_scrub_step(16'd768, 1000);
    chk_scrub_step(16'd8, 1000);
    chk_scrub_step(16'd16, 0);
  endtask

  // Accepts of ages 0 to L + 2, on average one every gap cycles, until the traffic ends
  task automatic chk_accepts(int gap);
    int sent = 0;
    while (timing.running) begin
      repeat (1 + chk_random.draw(2 * gap - 1)) @(posedge clk);
      if (!timing.running) break;
      accept_age(chk_random.draw(latency + 3));
      sent++;
    end
    $display("[tb] %s: %0d accepts sent beside the base test's", test, sent);
  endtask

  // Busy banks at the largest STARVE_LIMIT
  task automatic chk_starve_max();
    write_register(AK_REG_STARVE_LIMIT, 32'd255);
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 750000;
    ->configure_sinks;
    $display("[tb] %s: STARVE_LIMIT 255, an accept every 8 cycles, zone outputs ready 3 cycles in 4", test);
    chk_accepts(8);
  endtask

  // STARVE_LIMIT lowered from 7 to 1 after waits long enough for every count to have settled, then
  // written alternately to 1 and 16 every 20 to 60 cycles until the traffic ends
  task automatic chk_starve_change();
    int writes = 0;
    bit low = 1'b1;
    for (int zone = 0; zone < 8; zone++) sink_ready[zone] = 750000;
    ->configure_sinks;
    $display("[tb] %s: an accept every 80 cycles, zone outputs ready 3 cycles in 4", test);
    fork
      chk_accepts(80);
    join_none
    for (int step = 0; step < 10; step++) begin
      write_register(AK_REG_STARVE_LIMIT, 32'd7);
      repeat (1100) @(posedge clk);
      write_register(AK_REG_STARVE_LIMIT, 32'd1);
      repeat (1100) @(posedge clk);
    end
    $display("[tb] %s: STARVE_LIMIT lowered from 7 to 1 ten times by cycle %0d", test, now());
    while (timing.running) begin
      write_register(AK_REG_STARVE_LIMIT, low ? 32'd1 : 32'd16);
      low = !low;
      writes++;
      if (writes % 500 == 0) $display("[tb] %s: %0d writes of STARVE_LIMIT by cycle %0d", test, writes, now());
      repeat (20 + chk_random.draw(41)) @(posedge clk);
    end
    $display("[tb] %s: %0d writes of STARVE_LIMIT", test, writes);
  endtask

  initial begin
    if ($value$plusargs("chk=%s", chk_name)) begin
      chk_random = new("checkers");
      wait (timing.running);
      $display("[tb] %s: checker case %s from cycle %0d", test, chk_name, now());
      case (chk_name)
        "rx_disable": chk_rx_disable();
        "scrub_lower": chk_scrub_lower();
        "starve_max": chk_starve_max();
        "starve_change": chk_starve_change();
        default: fail($sformatf("unknown checker case %s", chk_name));
      endcase
      $display("[tb] %s: checker case %s done at cycle %0d", test, chk_name, now());
    end
  end
