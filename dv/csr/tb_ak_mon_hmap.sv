// Hit map testbench
`timescale 1ns / 1ps
module tb_ak_mon_hmap #(
    // Chips held by the map, 64 in the product and fewer in the layout setting
    parameter int CHIPS = 64
);

  `include "ak_pdc_defs.vh"

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int STROBE_PERIOD = 12;
  localparam int WORDS = 2048;
  localparam int BANKS = CHIPS / 8;
  localparam int QUEUE_DEPTH = 6;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  always #5 ak_clk = ~ak_clk;

  logic strobe = 1'b0;
  logic [15:0] mon_period = 16'd4;
  logic mrg_valid = 1'b0;
  logic mrg_ready = 1'b0;
  logic clu_valid = 1'b0;
  logic [AK_CLU_W-1:0] clu = '0;
  logic tbl_req = 1'b0;
  logic tbl_we = 1'b0;
  logic [2:0] tbl_sel = 3'd3;
  logic [23:0] tbl_idx = '0;
  logic [63:0] tbl_wdata = '0;
  wire tbl_ack;
  wire [63:0] tbl_rdata;
  wire tbl_corr;
  wire tbl_unc;
  wire hmap_idle;
  wire swap_evt;
  wire drop_evt;
  wire log_valid;
  wire [37:0] log_entry;

  ak_mon_hmap #(
      .CHIPS(CHIPS)
  ) u_dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_strobe(strobe),
      .ak_cfg_mon_period(mon_period),
      .ak_mrg_valid(mrg_valid),
      .ak_mrg_ready(mrg_ready),
      .ak_mrg_clu_valid(clu_valid),
      .ak_mrg_clu(clu),
      .ak_tbl_req(tbl_req),
      .ak_tbl_we(tbl_we),
      .ak_tbl_sel(tbl_sel),
      .ak_tbl_idx(tbl_idx),
      .ak_tbl_wdata(tbl_wdata),
      .ak_tbl_ack(tbl_ack),
      .ak_tbl_rdata(tbl_rdata),
      .ak_tbl_corr(tbl_corr),
      .ak_tbl_unc(tbl_unc),
      .ak_hmap_idle(hmap_idle),
      .ak_hmap_swap_evt(swap_evt),
      .ak_hmap_drop_evt(drop_evt),
      .ak_hmap_log_valid(log_valid),
      .ak_hmap_log(log_entry)
  );

  // Test state
  string test_name;
  int unsigned cycle = 0;
  int unsigned checks = 0;
  bit strobes_on = 1'b0;
  bit swap_model_on = 1'b1;
  bit paused = 1'b0;
  int fire_percent = 30;
  int hot_percent = 30;
  int hot_words[4] = '{5, 700, 701, 2047};

  // Random sources: handshakes, cluster contents, the target load and the table reads
  ak_tb_pkg::ak_tb_random handshake_random;
  ak_tb_pkg::ak_tb_random cluster_random;
  ak_tb_pkg::ak_tb_random load_random;
  ak_tb_pkg::ak_tb_random table_random;

  initial begin
    handshake_random = new("handshake");
    cluster_random = new("clusters");
    load_random = new("load");
    table_random = new("table");
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  always @(posedge ak_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // Coverage of merged updates
  int merges = 0;
  logic [BANKS-1:0] bank_merges;
  for (genvar k = 0; k < BANKS; k++) begin : g_merge
    assign bank_merges[k] = u_dut.u_bank[k].u_bank.merge;
  end
  always @(posedge ak_clk) if (ak_rst_n && bank_merges != 0) merges <= merges + 1;

  // Bit-map model: the updates of the current and the last period
  typedef struct {
    int word;
    logic [255:0] bits;
    int cn;
    bit dropped;
  } update_t;

  update_t current_updates[$];
  update_t idle_updates[$];
  bit model_idle = 1'b0;
  bit model_swap_evt = 1'b0;
  int strobes_in_period = 0;
  int swaps = 0;
  int fired = 0;
  int drops = 0;
  int drop_events = 0;
  int serial = 0;

  function automatic logic [255:0] cluster_bits(input int row, input logic [3:0] mask);
    logic [255:0] bits = '0;
    for (int i = 0; i < 4; i++) if (mask[i] && row + i < 256) bits[row+i] = 1'b1;
    return bits;
  endfunction

  // Target load: clusters per link and crossing, one link at three times the rate
  localparam real LINK_MEAN = 9.0 / 16.0;
  localparam int HOT_LINK = 6;
  localparam int CHIPS_PER_LINK = 4;
  bit load_on = 1'b0;
  int one_bank = -1;
  int load_crossing = 0;
  logic [AK_CLU_W-1:0] backlog[$];
  int backlog_peak = 0;

  function automatic logic [AK_CLU_W-1:0] make_cluster(input int word, input int cn);
    int row = load_random.draw(256);
    logic [3:0] mask = 4'(1 + load_random.draw(15));
    return {
      4'(load_random.next()),
      3'(load_random.next()),
      1'(load_random.next()),
      mask,
      16'(load_random.next()),
      8'(row),
      5'(word),
      6'(word >> 5),
      12'(cn)
    };
  endfunction

  // Queue the clusters of one crossing in a random link order
  task automatic queue_crossing();
    logic [AK_CLU_W-1:0] crossing[$];
    for (int link = 0; link < 16; link++) begin
      int count = load_random.poisson(link == HOT_LINK ? 3.0 * LINK_MEAN : LINK_MEAN);
      for (int i = 0; i < count; i++) begin
        int device = link * CHIPS_PER_LINK + load_random.draw(CHIPS_PER_LINK);
        int column = load_random.draw(32);
        crossing.push_back(make_cluster(device * 32 + column, load_crossing));
      end
    end

    // Shuffle by swaps from the top
    for (int i = crossing.size() - 1; i > 0; i--) begin
      int other = load_random.draw(i + 1);
      logic [AK_CLU_W-1:0] held = crossing[i];
      crossing[i] = crossing[other];
      crossing[other] = held;
    end
    foreach (crossing[i]) backlog.push_back(crossing[i]);
    if (backlog.size() > backlog_peak) backlog_peak = backlog.size();
    load_crossing++;
  endtask

  // Pick a word of one bank, the column bits that select it undone by the device bits
  function automatic int word_of_bank(input int bank, input ak_tb_pkg::ak_tb_random source);
    int device = source.draw(CHIPS);
    int column = {2'(source.next()), 3'((bank ^ device) % BANKS)};
    return device * 32 + column;
  endfunction

  // Drive clusters and strobes
  int strobe_phase = 0;
  always @(negedge ak_clk) begin
    int word;
    int row;
    logic [3:0] mask;
    bit strobe_now;
    strobe <= 1'b0;
    strobe_now = 1'b0;
    if (strobes_on) begin
      strobe_phase = strobe_phase + 1;
      if (strobe_phase >= STROBE_PERIOD) begin
        strobe_phase = 0;
        strobe <= 1'b1;
        strobe_now = 1'b1;
      end
    end
    if (load_on) begin
      // The merger sends its backlog at one cluster per cycle
      if (strobe_now) queue_crossing();
      mrg_ready <= 1'b1;
      clu_valid <= 1'b1;
      mrg_valid <= (backlog.size() != 0);
      if (backlog.size() != 0) clu <= backlog.pop_front();
    end else begin
    mrg_valid <= (handshake_random.draw(100) < fire_percent + 10);
    mrg_ready <= (handshake_random.draw(100) < 90);
    clu_valid <= (handshake_random.draw(100) < 90);
    // Keep the hot words on chips that the map holds
    word = (cluster_random.draw(100) < hot_percent) ? hot_words[cluster_random.draw(4)] % (CHIPS * 32) :
        cluster_random.draw(WORDS);
    if (one_bank >= 0 && cluster_random.draw(100) >= hot_percent) word = word_of_bank(one_bank, cluster_random);
    mask = 4'(1 + cluster_random.draw(15));
    row = cluster_random.draw(253);
    if (cluster_random.draw(10) == 0) row = 252;
    clu <= {
      4'(cluster_random.next()),
      3'(cluster_random.next()),
      1'(cluster_random.next()),
      mask,
      16'(cluster_random.next()),
      8'(row),
      5'(word),
      6'(word >> 5),
      12'(serial)
    };
    end
  end

  // Record each update in its period, then swap after MON_PERIOD strobes
  always @(posedge ak_clk) begin
    if (ak_rst_n) begin
      model_swap_evt <= 1'b0;
      if (mrg_valid && mrg_ready && clu_valid) begin
        update_t u;
        u.word = {clu[AK_CLU_DEV_LSB+:6], clu[AK_CLU_COL_LSB+:5]};
        u.bits = cluster_bits(clu[AK_CLU_ROW_LSB+:8], clu[AK_CLU_HMASK_LSB+:4]);
        u.cn = clu[11:0];
        u.dropped = 1'b0;
        // A chip beyond the map leaves no update
        if (u.word < CHIPS * 32) current_updates.push_back(u);
        fired++;
        serial <= serial + 1;
      end
      if (strobe && swap_model_on && mon_period != 0) begin
        if (strobes_in_period + 1 >= mon_period) begin
          idle_updates = current_updates;
          current_updates = {};
          model_idle <= !model_idle;
          model_swap_evt <= 1'b1;
          strobes_in_period = 0;
          swaps++;
        end else begin
          strobes_in_period++;
        end
      end
    end
  end

  // Match each drop report to its update
  always @(negedge ak_clk) begin
    if (ak_rst_n) begin
      if (swap_model_on) begin
        if (hmap_idle !== model_idle) fail("idle buffer differs from the model");
        if (swap_evt !== model_swap_evt) fail("swap pulse differs from the model");
      end
      if (paused && swap_evt) fail("swap while MON_PERIOD is 0");
      if (drop_evt !== log_valid) fail("drop pulse without its log entry");
      if (log_valid) begin
        int word;
        int cn;
        bit found;
        word = int'(log_entry[37:22]);
        cn = int'(log_entry[11:0]);
        found = 1'b0;
        drop_events++;
        if (log_entry[21:17] != AK_SRC_MON || log_entry[16:12] != AK_CAUSE_HMAP_DROP)
          fail($sformatf("drop log entry %h has the wrong source or cause", log_entry));
        for (int i = current_updates.size() - 1; i >= 0 && !found; i--)
        if (current_updates[i].word == word && current_updates[i].cn == cn &&
            !current_updates[i].dropped) begin
          current_updates[i].dropped = 1'b1;
          found = 1'b1;
        end
        for (int i = idle_updates.size() - 1; i >= 0 && !found; i--)
        if (idle_updates[i].word == word && idle_updates[i].cn == cn && !idle_updates[i].dropped) begin
          idle_updates[i].dropped = 1'b1;
          found = 1'b1;
        end
        if (!found) fail($sformatf("drop of word %0d crossing %0d matches no update", word, cn));
        drops++;
      end
    end
  end

  // Table reads as the control unit issues them
  task automatic table_access(input bit write, input logic [2:0] sel, input int index,
                              output logic [63:0] data);
    int waited = 0;
    @(negedge ak_clk);
    tbl_req = 1'b1;
    tbl_we = write;
    tbl_sel = sel;
    tbl_idx = 24'(index);
    tbl_wdata = table_random.next64();
    do begin
      @(negedge ak_clk);
      if (++waited > 200) fail("table access never acknowledged");
    end while (!tbl_ack);
    data = tbl_rdata;
    if (tbl_corr || tbl_unc) fail("hit map reported an ECC result");
    @(negedge ak_clk);
    tbl_req = 1'b0;
  endtask

  task automatic compare_idle(input int sample_words);
    logic [255:0] expected[int];
    logic [63:0] data;
    int words[$];
    foreach (idle_updates[i]) begin
      if (!expected.exists(idle_updates[i].word)) expected[idle_updates[i].word] = '0;
      if (!idle_updates[i].dropped)
        expected[idle_updates[i].word] = expected[idle_updates[i].word] | idle_updates[i].bits;
    end
    if (sample_words < 0) begin
      for (int w = 0; w < WORDS; w++) words.push_back(w);
    end else begin
      foreach (expected[w]) words.push_back(w);
      for (int i = words.size() - 1; i > 0; i--) begin
        int other = table_random.draw(i + 1);
        int held = words[i];
        words[i] = words[other];
        words[other] = held;
      end
      while (words.size() > sample_words) void'(words.pop_back());
      for (int i = 0; i < 8; i++) words.push_back(table_random.draw(WORDS));
    end
    foreach (words[i]) begin
      logic [255:0] want = expected.exists(words[i]) ? expected[words[i]] : '0;
      for (int chunk = 0; chunk < 4; chunk++) begin
        table_access(1'b0, 3'd3, words[i] * 4 + chunk, data);
        checks++;
        if (data !== want[chunk*64+:64])
          fail($sformatf(
               "word %0d chunk %0d: got %h, expected %h", words[i], chunk, data, want[chunk*64+:64]
               ));
      end
    end
  endtask

  task automatic reset_dut();
    ak_rst_n = 1'b0;
    repeat (4) @(negedge ak_clk);
    ak_rst_n = 1'b1;
    repeat (2) @(negedge ak_clk);
  endtask

  // Stop swaps while the idle buffer is read, then take up the model at the next swap
  task automatic pause_swaps();
    @(negedge ak_clk);
    swap_model_on = 1'b0;
    mon_period = 16'd0;
    repeat (2) @(negedge ak_clk);
    paused = 1'b1;
  endtask

  task automatic resume_swaps(input logic [15:0] period);
    int waited = 0;
    paused = 1'b0;
    mon_period = period;
    do begin
      @(negedge ak_clk);
      if (++waited > 2 * STROBE_PERIOD * period + 10) fail("no swap after MON_PERIOD was set");
    end while (!swap_evt);
    model_idle = hmap_idle;
    strobes_in_period = 0;
    idle_updates = current_updates;
    current_updates = {};
    swaps++;
    // Compare again once the swap pulse has passed
    @(negedge ak_clk);
    swap_model_on = 1'b1;
  endtask

  task automatic check_idle(input int sample_words);
    logic [15:0] period = mon_period;
    pause_swaps();
    compare_idle(sample_words);
    resume_swaps(period);
  endtask

  task automatic wait_swaps(input int count);
    int target = swaps + count;
    while (swaps < target) @(negedge ak_clk);
    repeat (10) @(negedge ak_clk);
  endtask

  task automatic test_random();
    mon_period = 16'd100;
    reset_dut();
    strobes_on = 1'b1;
    for (int round = 0; round < 6; round++) begin
      fire_percent = (round % 2 == 0) ? 30 : 55;
      wait_swaps(1);
      $display("[%0d] swap %0d: %0d updates in the idle buffer, %0d drops so far", cycle, swaps,
               idle_updates.size(), drops);
      if (round < 3) check_idle(60);
      else compare_idle(30);
    end
    $display("[%0d] table writes and indexes beyond the map answer zero", cycle);
    begin
      logic [63:0] data;
      table_access(1'b1, 3'd3, 12, data);
      if (data !== 64'd0) fail("table write answered with data");
      table_access(1'b0, 3'd3, 8192, data);
      if (data !== 64'd0) fail("index beyond the map answered with data");
    end
    $display("[%0d] full read of the idle buffer", cycle);
    fire_percent = 30;
    wait_swaps(1);
    check_idle(-1);
    if (fired < 1000) fail($sformatf("only %0d updates", fired));
    if (merges == 0) fail("no update merged in the queue");
  endtask

  task automatic test_swap();
    logic [63:0] data;
    mon_period = 16'd3;
    reset_dut();
    if (hmap_idle !== 1'b0) fail("buffer 0 is not idle after reset");
    strobes_on  = 1'b1;
    hot_percent = 60;
    $display("[%0d] swaps every 3 strobes", cycle);
    wait_swaps(4);
    check_idle(40);
    $display("[%0d] an empty period reads zero", cycle);
    wait_swaps(1);
    fire_percent = -10;
    wait_swaps(2);
    if (idle_updates.size() != 0) fail("updates in a quiet period");
    check_idle(-1);
    fire_percent = 40;
    wait_swaps(2);
    check_idle(40);
    $display("[%0d] period 0 stops swaps, then period 7", cycle);
    pause_swaps();
    repeat (STROBE_PERIOD * 20) @(negedge ak_clk);
    resume_swaps(16'd7);
    wait_swaps(3);
    check_idle(40);
    if (swaps < 10) fail("too few swaps");
  endtask

  task automatic test_drops();
    logic [63:0] data;
    int unsigned started;
    mon_period = 16'd40;
    reset_dut();
    strobes_on   = 1'b1;
    fire_percent = 95;
    hot_percent  = 0;
    one_bank     = 3 % BANKS;
    $display("[%0d] updates of one bank faster than its queue drains", cycle);
    wait_swaps(2);
    check_idle(100);
    if (drops == 0) fail("no update dropped");
    $display("[%0d] %0d of %0d updates dropped", cycle, drops, fired);
    hot_percent = 90;
    wait_swaps(1);
    check_idle(-1);
    $display("[%0d] table reads at the shortest period while the bank is overrun", cycle);
    hot_percent = 0;
    mon_period  = 16'd2;
    wait_swaps(2);
    for (int i = 0; i < 200; i++) begin
      started = cycle;
      table_access(1'b0, 3'd3, word_of_bank(one_bank, table_random) * 4 + table_random.draw(4), data);
      checks++;
      if (cycle - started > 2 * QUEUE_DEPTH + 12)
        fail($sformatf("table read waited %0d cycles", cycle - started));
    end
    mon_period = 16'd40;
    wait_swaps(1);
    check_idle(-1);
    one_bank = -1;
    if (drop_events != drops) fail("drop pulses and log entries disagree");
  endtask

  task automatic test_rate();
    int unsigned start_cycle;
    int start_fired;
    real rate;
    mon_period = 16'd100;
    reset_dut();
    strobes_on = 1'b1;
    load_on = 1'b1;
    $display("[%0d] target load, 15 links at 9/16 cluster per crossing and one at 27/16", cycle);
    wait_swaps(1);
    start_cycle = cycle;
    start_fired = fired;
    for (int round = 0; round < 30; round++) begin
      wait_swaps(1);
      $display("[%0d] swap %0d: %0d updates in the idle buffer, %0d drops, backlog peak %0d",
               cycle, swaps, idle_updates.size(), drops, backlog_peak);
      if (drop_events != 0) fail($sformatf("%0d updates dropped at the target load", drop_events));
      if (round % 10 == 9) check_idle(-1);
      else if (round % 3 == 0) check_idle(100);
    end
    rate = real'(fired - start_fired) / real'(cycle - start_cycle);
    $display("[%0d] %0d updates in %0d cycles, %0.3f per cycle", cycle, fired - start_fired,
             cycle - start_cycle, rate);
    if (rate < 0.8) fail($sformatf("offered load %0.3f per cycle is below the target", rate));
    if (drop_events != 0 || drops != 0) fail("updates dropped at the target load");
    load_on = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("[0] hit map test %s", test_name);
    case (test_name)
      "random": test_random();
      "swap":   test_swap();
      "drops":  test_drops();
      "rate":   test_rate();
      default:  fail({"unknown test ", test_name});
    endcase
    $display("[%0d] %0d checks, %0d updates, %0d merged, %0d drops, %0d swaps", cycle, checks,
             fired, merges, drops, swaps);
    foreach (ak_tb_pkg::sources[i])
      $display("[%0d] source %s: %0d draws", cycle, ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    $display("TEST PASSED");
    $finish;
  end

endmodule
