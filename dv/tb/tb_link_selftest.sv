// Ackee-PDC testbench component self-test

`timescale 1ns / 1ps

module tb_link_selftest;
  import ak_tb_pkg::*;

  localparam int MODELS = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [511:0] link_data;
  logic [15:0]  link_valid;
  logic strobe, mark, l1a_valid;
  logic [9:0] l1a_crossing;

  always #1 clk = ~clk;

  // Timing system and links
  ak_tb_timing timing (.clk, .rst_n, .strobe, .mark, .l1a_valid, .l1a_crossing);

  for (genvar link = 0; link < 16; link++) begin : g_link
    if (link < MODELS) begin : g_model
      ak_tb_link #(.LINK(link)) model (.clk, .rst_n, .strobe, .mark,
                                       .data(link_data[32*link +: 32]), .valid(link_valid[link]));
      ak_tb_link_check #(.LINK(link)) check (.clk, .rst_n, .data(link_data[32*link +: 32]),
                                             .valid(link_valid[link]),
                                             .context_format(model.context_format),
                                             .group_mode(model.group_mode));
    end else begin : g_idle
      assign link_data[32*link +: 32] = '0;
      assign link_valid[link] = 1'b0;
    end
  end

  ak_tb_logger logger (.clk, .rst_n, .link_data, .link_valid, .strobe, .mark, .l1a_valid, .l1a_crossing);

  // Zone and readout sinks fed by a random source
  logic [8:0]  source_valid;
  logic [8:0]  sink_ready;
  logic [63:0] source_data[9];
  logic [8:0]  source_last;
  longint      source_beats[9];

  for (genvar sink = 0; sink < 9; sink++) begin : g_sink
    ak_tb_random source_random;

    initial source_random = new($sformatf("source%0d", sink));

    ak_tb_sink #(.ZONE(sink < 8), .INDEX(sink)) sink_model (
      .clk, .rst_n, .tvalid(source_valid[sink]), .tready(sink_ready[sink]), .tdata(source_data[sink]),
      .tlast(source_last[sink]));

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        source_valid[sink] <= 1'b0;
        source_data[sink] <= '0;
        source_last[sink] <= 1'b0;
        source_beats[sink] = 0;
      end else if (!source_valid[sink] || sink_ready[sink]) begin
        if (source_valid[sink]) source_beats[sink]++;
        source_valid[sink] <= source_random.chance(700000);
        source_data[sink] <= source_random.next64();
        source_last[sink] <= source_random.chance(200000);
      end
    end
  end

  // APB driver against a small slave with wait states
  logic        psel, penable, pwrite, pready, pslverr;
  logic [15:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] slave_regs[4];
  int          slave_wait;
  ak_tb_random slave_random;

  initial slave_random = new("apb.slave");

  ak_tb_apb apb (.clk, .rst_n, .psel, .penable, .pwrite, .paddr, .pwdata, .pstrb, .pprot, .prdata, .pready,
                 .pslverr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      slave_wait = 0;
      foreach (slave_regs[i]) slave_regs[i] <= '0;
    end else begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      if (psel && penable && !pready) begin
        if (slave_wait == 0) slave_wait = 1 + slave_random.draw(3);
        if (--slave_wait == 0) begin
          pready <= 1'b1;
          if (paddr[15:4] != 12'h001) pslverr <= 1'b1;
          else if (pwrite) slave_regs[paddr[3:2]] <= pwdata;
          else prdata <= slave_regs[paddr[3:2]];
        end
      end
    end
  end

  // Watchdog
  longint limit = 2000000;
  always @(posedge clk) if (now() > limit) fail($sformatf("watchdog at cycle %0d", now()));

  // Poisson load of the target: fifteen links at 9/16 and one at 27/16
  task automatic check_occupancy();
    ak_tb_random occupancy_random = new("occupancy");
    int draws = 4000;
    real sum = 0.0, squares = 0.0, mean, variance;
    for (int crossing = 0; crossing < draws; crossing++) begin
      int total = 0;
      for (int link = 0; link < 16; link++) total += occupancy_random.poisson(link == 15 ? 27.0 / 16.0 : 9.0 / 16.0);
      sum += total;
      squares += total * total;
    end
    mean = sum / draws;
    variance = squares / draws - mean * mean;
    $display("[tb] occupancy: mean %.3f clusters per crossing, variance %.3f over %0d crossings", mean, variance,
             draws);
    if (mean < 9.875 || mean > 10.375) fail($sformatf("occupancy mean %.3f, expected 10.125", mean));
    if (variance < 8.6 || variance > 11.7) fail($sformatf("occupancy variance %.3f, expected 10.125", variance));
  endtask

  task automatic check_apb();
    logic [31:0] value;
    bit error;
    apb.write(16'h010, 32'h0000_001F, error);
    if (error) fail("APB write to a mapped register returned PSLVERR");
    apb.write(16'h014, 32'h0000_000C, error);
    apb.write(16'h018, 32'h0000_000A, error);
    apb.write(16'h01C, 32'(window), error);
    if (error) fail($sformatf("WINDOW %0d refused", window));
    apb.read(16'h014, value, error);
    if (error || value != 32'h0000_000C) fail($sformatf("APB read back 0x%08x", value));
    apb.write(16'h200, 32'h1, error);
    if (!error) fail("APB write to an unmapped address returned no PSLVERR");
    $display("[tb] APB: %0d writes, %0d reads, %0d errors, %0d wait cycles", apb.writes, apb.reads, apb.errors,
             apb.waits);
  endtask

  // Each good frame must be a clean frame of the model, in order
  task automatic check_link(int link, int losses_allowed, ref logic [31:0] clean_marker[$],
                            ref int clean_length[$], ref int clean_hits[$], ref logic [31:0] good_marker[$],
                            ref int good_length[$], ref int good_hits[$], input int decode_errors);
    int position = 0;
    int skipped = 0;
    foreach (good_marker[i]) begin
      while (position < clean_marker.size() &&
             (clean_marker[position] != good_marker[i] || clean_length[position] != good_length[i])) begin
        position++;
        skipped++;
      end
      if (position >= clean_marker.size())
        fail($sformatf("link %0d: good frame %0d (marker 0x%08x) was never sent", link, i, good_marker[i]));
      if (clean_hits[position] != good_hits[i])
        fail($sformatf("link %0d: frame %0d decodes to %0d hits, %0d sent", link, i, good_hits[i],
                       clean_hits[position]));
      position++;
    end
    skipped += clean_marker.size() - position;
    $display("[tb] link %0d: %0d frames sent, %0d received good, %0d lost (%0d allowed), %0d decode errors", link,
             clean_marker.size(), good_marker.size(), skipped, losses_allowed, decode_errors);
    if (skipped > losses_allowed) fail($sformatf("link %0d lost %0d frames", link, skipped));
    if (decode_errors != 0) fail($sformatf("link %0d: %0d bodies break the format", link, decode_errors));
  endtask

  string stim_path, stream_path, intent_path, model_folder;
  int crossings = 3000;
  int window = 8;
  int seed = 1;
  int intent_fd;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 3000;
    if (!$value$plusargs("period=%d", timing.period)) timing.period = 12;
    if (!$value$plusargs("window=%d", window)) window = 8;
    if (!$value$plusargs("stimlog=%s", stim_path)) stim_path = "stim.log";
    if (!$value$plusargs("streamlog=%s", stream_path)) stream_path = "streams.log";
    if (!$value$plusargs("intentlog=%s", intent_path)) intent_path = "intent.log";
    $display("[tb] seed %0d, %0d crossings at period %0d, window %0d", seed, crossings, timing.period, window);
    logger.open_log(stim_path);
    stream_fd = $fopen(stream_path, "w");
    intent_fd = $fopen(intent_path, "w");

    // Formats, modes, offsets and faults of the five link models
    g_link[0].g_model.model.offset = 0;
    g_link[1].g_model.model.offset = 7;
    g_link[1].g_model.model.group_mode = 1'b1;
    g_link[2].g_model.model.offset = 19;
    g_link[2].g_model.model.context_format = 1'b1;
    g_link[3].g_model.model.offset = 31;
    g_link[3].g_model.model.context_format = 1'b1;
    g_link[3].g_model.model.group_mode = 1'b1;
    g_link[3].g_model.model.mean = 27.0 / 16.0;
    g_link[4].g_model.model.offset = 12;
    g_link[4].g_model.model.corrupt_per_million = 1000;
    g_link[4].g_model.model.slip_every = 500;
    g_link[4].g_model.model.late_per_million = 20000;
    g_link[4].g_model.model.gap_per_million = 50000;
    g_link[0].g_model.model.intent_fd = intent_fd;
    g_link[1].g_model.model.intent_fd = intent_fd;
    g_link[2].g_model.model.intent_fd = intent_fd;
    g_link[3].g_model.model.intent_fd = intent_fd;
    g_link[4].g_model.model.intent_fd = intent_fd;
    g_sink[0].sink_model.ready_per_million = 900000;
    for (int sink = 1; sink < 9; sink++) begin
      case (sink)
        1: g_sink[1].sink_model.ready_per_million = 900000;
        2: g_sink[2].sink_model.ready_per_million = 900000;
        3: g_sink[3].sink_model.ready_per_million = 900000;
        4: g_sink[4].sink_model.ready_per_million = 900000;
        5: g_sink[5].sink_model.ready_per_million = 900000;
        6: g_sink[6].sink_model.ready_per_million = 900000;
        7: g_sink[7].sink_model.ready_per_million = 900000;
        default: g_sink[8].sink_model.ready_per_million = 500000;
      endcase
    end

    // Reset, the sweep, then traffic
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    check_occupancy();
    check_apb();
    repeat (4200 - int'(now())) @(posedge clk);
    timing.running = 1'b1;
    limit = now() + longint'(crossings + 10) * timing.period + 1000;
    for (int crossing = 0; crossing < crossings; crossing++) begin
      repeat (timing.period) @(posedge clk);
      if (crossing % 500 == 0) $display("[tb] crossing %0d at cycle %0d", crossing, now());
      if (crossing == crossings / 2) g_link[0].g_model.model.slip(9);
      if (crossing == crossings / 3) begin
        timing.accept(timing.crossing - 20);
        timing.accept(timing.crossing - 20);
      end
    end
    timing.running = 1'b0;
    repeat (200) @(posedge clk);
    logger.close_log();
    $fclose(stream_fd);
    $fclose(intent_fd);

    // Link models against the checkers
    check_link(0, 2, g_link[0].g_model.model.clean_marker, g_link[0].g_model.model.clean_length,
               g_link[0].g_model.model.clean_hits, g_link[0].g_model.check.good_marker,
               g_link[0].g_model.check.good_length, g_link[0].g_model.check.good_hits,
               g_link[0].g_model.check.decode_errors);
    check_link(1, 0, g_link[1].g_model.model.clean_marker, g_link[1].g_model.model.clean_length,
               g_link[1].g_model.model.clean_hits, g_link[1].g_model.check.good_marker,
               g_link[1].g_model.check.good_length, g_link[1].g_model.check.good_hits,
               g_link[1].g_model.check.decode_errors);
    check_link(2, 0, g_link[2].g_model.model.clean_marker, g_link[2].g_model.model.clean_length,
               g_link[2].g_model.model.clean_hits, g_link[2].g_model.check.good_marker,
               g_link[2].g_model.check.good_length, g_link[2].g_model.check.good_hits,
               g_link[2].g_model.check.decode_errors);
    check_link(3, 0, g_link[3].g_model.model.clean_marker, g_link[3].g_model.model.clean_length,
               g_link[3].g_model.model.clean_hits, g_link[3].g_model.check.good_marker,
               g_link[3].g_model.check.good_length, g_link[3].g_model.check.good_hits,
               g_link[3].g_model.check.decode_errors);
    check_link(4, 2 * (g_link[4].g_model.model.words_corrupted + g_link[4].g_model.model.slips) + 1,
               g_link[4].g_model.model.clean_marker, g_link[4].g_model.model.clean_length,
               g_link[4].g_model.model.clean_hits, g_link[4].g_model.check.good_marker,
               g_link[4].g_model.check.good_length, g_link[4].g_model.check.good_hits,
               g_link[4].g_model.check.decode_errors);
    if (g_link[4].g_model.model.words_corrupted == 0 || g_link[4].g_model.model.slips == 0)
      fail("link 4 injected no fault");
    if (g_link[4].g_model.check.bad + g_link[4].g_model.check.losses == 0)
      fail("link 4 faults were not seen by the checker");

    // Sinks: every beat moved, readiness near its setting
    for (int sink = 0; sink < 9; sink++) begin
      real fraction;
      longint got, ready, cycles;
      case (sink)
        0: begin got = g_sink[0].sink_model.beats; ready = g_sink[0].sink_model.ready_cycles; cycles = g_sink[0].sink_model.cycles; end
        1: begin got = g_sink[1].sink_model.beats; ready = g_sink[1].sink_model.ready_cycles; cycles = g_sink[1].sink_model.cycles; end
        2: begin got = g_sink[2].sink_model.beats; ready = g_sink[2].sink_model.ready_cycles; cycles = g_sink[2].sink_model.cycles; end
        3: begin got = g_sink[3].sink_model.beats; ready = g_sink[3].sink_model.ready_cycles; cycles = g_sink[3].sink_model.cycles; end
        4: begin got = g_sink[4].sink_model.beats; ready = g_sink[4].sink_model.ready_cycles; cycles = g_sink[4].sink_model.cycles; end
        5: begin got = g_sink[5].sink_model.beats; ready = g_sink[5].sink_model.ready_cycles; cycles = g_sink[5].sink_model.cycles; end
        6: begin got = g_sink[6].sink_model.beats; ready = g_sink[6].sink_model.ready_cycles; cycles = g_sink[6].sink_model.cycles; end
        7: begin got = g_sink[7].sink_model.beats; ready = g_sink[7].sink_model.ready_cycles; cycles = g_sink[7].sink_model.cycles; end
        default: begin got = g_sink[8].sink_model.beats; ready = g_sink[8].sink_model.ready_cycles; cycles = g_sink[8].sink_model.cycles; end
      endcase
      fraction = real'(ready) / real'(cycles);
      $display("[tb] sink %0d: %0d beats, ready %.3f of %0d cycles", sink, got, fraction, cycles);
      if (got != source_beats[sink] && got != source_beats[sink] + 1)
        fail($sformatf("sink %0d took %0d beats, source sent %0d", sink, got, source_beats[sink]));
      if (sink < 8 ? (fraction < 0.88 || fraction > 0.92) : (fraction < 0.48 || fraction > 0.52))
        fail($sformatf("sink %0d ready for %.3f of cycles", sink, fraction));
    end
    if (timing.accepts < crossings / 50) fail($sformatf("only %0d accepts", timing.accepts));

    // Transaction model on the log, against the intent of the link models
    if ($value$plusargs("modelcheck=%s", model_folder)) begin
      string command;
      command = $sformatf("python3 dv/tb/tb_model_check.py %s > %s/model.log 2>&1", model_folder, model_folder);
      $display("[tb] running the model: %s", command);
      if ($system(command) != 0) fail($sformatf("model check failed, see %s/model.log", model_folder));
      $display("[tb] model check passed, see %s/model.log", model_folder);
    end
    $display("[tb] timing: %0d strobes, %0d accepts", timing.strobes, timing.accepts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
