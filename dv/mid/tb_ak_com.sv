// Centroid testbench
module tb_ak_com;

  import ak_tb_pkg::ak_tb_random;
  import ak_tb_pkg::print_random;

  `include "ak_pdc_defs.vh"

  localparam int WATCHDOG_CYCLES = 6_000_000;
  localparam int ROWS[5] = '{0, 1, 100, 254, 255};

  typedef struct packed {
    logic clu_valid;
    logic [AK_CLU_W-1:0] clu;
    logic [63:0] entry;
    logic [AK_ZONE_W-1:0] zone;
    logic tick_valid;
    logic [AK_CN_W-1:0] tick_cn;
    logic [AK_LINKS-1:0] tick_mask;
    logic tick_restart;
    logic prog_valid;
    logic [AK_CN_W-1:0] prog_cn;
    logic tok_valid;
    logic [AK_TOK_W-1:0] tok;
  } beat_t;

  typedef struct packed {
    logic hit_valid;
    logic [AK_HIT_W-1:0] hit;
    logic tick_valid;
    logic [AK_CN_W-1:0] tick_cn;
    logic [AK_LINKS-1:0] tick_mask;
    logic tick_restart;
    logic prog_valid;
    logic [AK_CN_W-1:0] prog_cn;
    logic tok_valid;
    logic [AK_TOK_W-1:0] tok;
  } result_t;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b1;
  logic resync_hold = 1'b0;
  logic com_idle;
  beat_t in_beat;
  logic in_valid = 1'b0;
  logic in_ready;
  result_t out_beat;
  logic out_valid;
  logic out_ready = 1'b0;

  always #5 ak_clk = ~ak_clk;

  ak_com u_dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_resync_hold(resync_hold),
      .ak_xlt_valid(in_valid),
      .ak_xlt_ready(in_ready),
      .ak_xlt_clu_valid(in_beat.clu_valid),
      .ak_xlt_clu(in_beat.clu),
      .ak_xlt_entry(in_beat.entry),
      .ak_xlt_zone(in_beat.zone),
      .ak_xlt_tick_valid(in_beat.tick_valid),
      .ak_xlt_tick_cn(in_beat.tick_cn),
      .ak_xlt_tick_mask(in_beat.tick_mask),
      .ak_xlt_tick_restart(in_beat.tick_restart),
      .ak_xlt_prog_valid(in_beat.prog_valid),
      .ak_xlt_prog_cn(in_beat.prog_cn),
      .ak_xlt_tok_valid(in_beat.tok_valid),
      .ak_xlt_tok(in_beat.tok),
      .ak_com_valid(out_valid),
      .ak_com_ready(out_ready),
      .ak_com_hit_valid(out_beat.hit_valid),
      .ak_com_hit(out_beat.hit),
      .ak_com_tick_valid(out_beat.tick_valid),
      .ak_com_tick_cn(out_beat.tick_cn),
      .ak_com_tick_mask(out_beat.tick_mask),
      .ak_com_tick_restart(out_beat.tick_restart),
      .ak_com_prog_valid(out_beat.prog_valid),
      .ak_com_prog_cn(out_beat.prog_cn),
      .ak_com_tok_valid(out_beat.tok_valid),
      .ak_com_tok(out_beat.tok),
      .ak_com_idle(com_idle)
  );

  // Test state
  string test_case;
  int unsigned cycle = 0;
  int unsigned sent = 0;
  int unsigned received = 0;
  int unsigned clusters_checked = 0;
  int unsigned stall_cycles = 0;
  int unsigned idle_cycles = 0;
  int unsigned busy_hold_cycles = 0;
  int unsigned idle_held_cycles = 0;
  bit hold_before = 1'b0;
  int valid_percent = 80;
  int ready_percent = 70;
  int side_percent = 10;
  bit generating = 1'b0;
  bit exhaustive = 1'b0;
  int unsigned pattern = 1;
  int unsigned mask = 0;
  int unsigned variant = 0;
  real worst_error = 0.0;
  typedef struct {
    beat_t   beat;
    result_t result;
  } record_t;

  record_t expected_queue[$];
  beat_t strobe_queue[$];

  // Random sources: input beats, output ready and the test sequence
  ak_tb_random beat_random = new("beat");
  ak_tb_random ready_random = new("ready");
  ak_tb_random test_random = new("test");

  task automatic fail(input string reason);
    print_random();
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  // Reference centroid, written from the formula with integer division
  function automatic int reference_center(input logic [AK_PHS_W-1:0] heights,
                                          input logic [3:0] hits);
    int weight[4];
    int sum = 0;
    int moment = 0;
    for (int i = 0; i < 4; i++) weight[i] = (heights == 0) ? hits[i] : heights[4*i+:4];
    for (int i = 0; i < 4; i++) begin
      sum += weight[i];
      moment += i * weight[i];
    end
    return (64 * moment + sum) / (2 * sum);
  endfunction

  // Reference hit record
  function automatic result_t reference_result(input beat_t beat);
    result_t result;
    int row = beat.clu[AK_CLU_ROW_LSB+:AK_ROW_W];
    int center = reference_center(beat.clu[AK_CLU_PH_LSB+:AK_PHS_W], beat.clu[AK_CLU_HMASK_LSB+:4]);
    int rowpos = 32 * row + center;
    int x = beat.entry[AK_XLT_X_LSB+:AK_XY_W];
    int y = beat.entry[AK_XLT_Y_LSB+:AK_XY_W];
    int step = beat.entry[AK_XLT_SIGN_BIT] ? -rowpos : rowpos;
    if (beat.entry[AK_XLT_AXIS_BIT]) y = (y + step) & 16'h7FFF;
    else x = (x + step) & 16'h7FFF;
    result = '0;
    result.hit_valid = beat.clu_valid;
    result.tick_valid = beat.tick_valid;
    result.tick_cn = beat.tick_cn;
    result.tick_mask = beat.tick_mask;
    result.tick_restart = beat.tick_restart;
    result.prog_valid = beat.prog_valid;
    result.prog_cn = beat.prog_cn;
    result.tok_valid = beat.tok_valid;
    result.tok = beat.tok;
    if (beat.clu_valid) begin
      result.hit[AK_HIT_CN_LSB+:AK_CN_W] = beat.clu[AK_CLU_CN_LSB+:AK_CN_W];
      result.hit[AK_HIT_X_LSB+:AK_XY_W] = x[14:0];
      result.hit[AK_HIT_Y_LSB+:AK_XY_W] = y[14:0];
      result.hit[AK_HIT_Z_BIT] = beat.entry[AK_XLT_Z_BIT];
      result.hit[AK_HIT_ZONE_LSB+:AK_ZONE_W] = beat.zone;
      result.hit[AK_HIT_PH_LSB+:AK_PHS_W] = beat.clu[AK_CLU_PH_LSB+:AK_PHS_W];
      result.hit[AK_HIT_CUT_BIT] = beat.clu[AK_CLU_CUT_BIT];
      result.hit[AK_HIT_CORR_BIT] = beat.clu[AK_CLU_CORR_BIT];
      result.hit[AK_HIT_UNC_BIT] = beat.clu[AK_CLU_UNC_BIT];
      result.hit[AK_HIT_LINK_LSB+:AK_LINK_W] = beat.clu[AK_CLU_LINK_LSB+:AK_LINK_W];
    end
    return result;
  endfunction

  // Check the center of mass in real arithmetic
  task automatic check_center(input beat_t beat, input result_t result);
    real weight[4];
    real sum = 0.0;
    real moment = 0.0;
    real error;
    int row = beat.clu[AK_CLU_ROW_LSB+:AK_ROW_W];
    int base;
    int moved;
    int center;
    logic [AK_PHS_W-1:0] heights = beat.clu[AK_CLU_PH_LSB+:AK_PHS_W];
    for (int i = 0; i < 4; i++) begin
      weight[i] = (heights == 0) ? real'(beat.clu[AK_CLU_HMASK_LSB+i]) : real'(heights[4*i+:4]);
      sum += weight[i];
      moment += real'(i) * weight[i];
    end
    if (beat.entry[AK_XLT_AXIS_BIT]) begin
      base  = beat.entry[AK_XLT_Y_LSB+:AK_XY_W];
      moved = result.hit[AK_HIT_Y_LSB+:AK_XY_W];
    end else begin
      base  = beat.entry[AK_XLT_X_LSB+:AK_XY_W];
      moved = result.hit[AK_HIT_X_LSB+:AK_XY_W];
    end
    center = (beat.entry[AK_XLT_SIGN_BIT] ? base - moved : moved - base) & 16'h7FFF;
    center = center - 32 * row;
    if (center < 0 || center > 96) fail($sformatf("center %0d out of range", center));
    error = real'(center) / 32.0 - moment / sum;
    if (error < 0.0) error = -error;
    if (error > worst_error) worst_error = error;
    if (error > 1.0 / 64.0 + 1.0e-9)
      fail($sformatf("center %0d is %f pixel from %f", center, error, moment / sum));
  endtask

  // Make the next input beat
  function automatic beat_t next_beat();
    beat_t beat;
    int row;
    beat = '0;
    beat.tick_valid = beat_random.draw(100) < side_percent;
    beat.tick_cn = AK_CN_W'(beat_random.next());
    beat.tick_mask = AK_LINKS'(beat_random.next());
    beat.tick_restart = beat.tick_cn[0] ^ beat.tick_mask[0];
    beat.prog_valid = beat_random.draw(100) < side_percent;
    beat.prog_cn = AK_CN_W'(beat_random.next());
    beat.tok_valid = beat_random.draw(100) < side_percent;
    beat.tok = AK_TOK_W'(beat_random.next64());
    beat.clu = AK_CLU_W'(beat_random.next64());
    beat.entry = beat_random.next64();
    beat.zone = AK_ZONE_W'(beat_random.next());
    beat.clu_valid = 1'b1;
    if (beat_random.draw(100) < side_percent) beat.clu_valid = 1'b0;
    if (beat.clu_valid) begin
      if (exhaustive) begin
        beat.clu[AK_CLU_PH_LSB+:AK_PHS_W] = AK_PHS_W'(pattern);
        beat.clu[AK_CLU_HMASK_LSB+:4] = 4'(mask);
        row = ROWS[variant%5];
        beat.entry[AK_XLT_AXIS_BIT] = variant[0];
        beat.entry[AK_XLT_SIGN_BIT] = variant[1];
        variant++;
        if (pattern == 16'hFFFF) begin
          pattern = 0;
          mask++;
        end else begin
          pattern++;
        end
        if (pattern == 0 && mask == 16) generating = 1'b0;
      end else begin
        row = beat_random.draw(256);
      end
      beat.clu[AK_CLU_ROW_LSB+:AK_ROW_W] = AK_ROW_W'(row);
      if (beat.clu[AK_CLU_PH_LSB+:AK_PHS_W] == 0 && beat.clu[AK_CLU_HMASK_LSB+:4] == 0)
        beat.clu[AK_CLU_HMASK_LSB+:4] = 4'b0001;
    end
    return beat;
  endfunction

  // Count the held beats that carry a cluster or a token
  function automatic int held_work();
    int count = 0;
    foreach (expected_queue[i]) if (expected_queue[i].beat.clu_valid || expected_queue[i].beat.tok_valid) count++;
    return count;
  endfunction

  `include "dv/mid/ak_mid_strobe.svh"

  // Drive, collect and compare
  always @(posedge ak_clk) begin
    bit moved;
    record_t expected;
    result_t observed;
    logic [223:0] junk;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    moved = in_valid && in_ready && ak_rst_n;
    if (ak_rst_n) begin
      // Idle exactly when the hold was seen and no held beat carries a cluster or a token
      if (com_idle !== (hold_before && held_work() == 0))
        fail($sformatf("idle %b with hold seen %b and %0d of %0d held beats with a cluster or token",
                       com_idle, hold_before, held_work(), expected_queue.size()));
      if (com_idle) idle_cycles++;
      if (com_idle && expected_queue.size() != 0) idle_held_cycles++;
      else if (hold_before) busy_hold_cycles++;
      if (out_valid && out_ready) begin
        if (expected_queue.size() == 0) fail("output beat with nothing sent");
        expected = expected_queue.pop_front();
        observed = out_beat;
        if (!observed.hit_valid) observed.hit = '0;
        if (observed !== expected.result)
          fail($sformatf("beat %0d: got %h expected %h", received, observed, expected.result));
        if (expected.result.hit_valid) begin
          check_center(expected.beat, out_beat);
          clusters_checked++;
          if (clusters_checked % 131072 == 0)
            $display(
                "[%0d] %0d clusters checked, worst error %f pixel",
                cycle,
                clusters_checked,
                worst_error
            );
        end
        received++;
      end else if (out_valid) begin
        stall_cycles++;
      end
      if (moved) begin
        expected_queue.push_back('{beat: in_beat, result: reference_result(in_beat)});
        sent++;
      end
    end else if (out_valid || com_idle) begin
      fail("output valid or idle in reset");
    end
    hold_before = resync_hold && ak_rst_n;
    #1;
    if (!ak_rst_n) begin
      in_valid <= 1'b0;
    end else if (!in_valid || moved) begin
      if (strobe_queue.size() != 0) begin
        in_beat  <= strobe_queue.pop_front();
        in_valid <= 1'b1;
      end else if (generating && beat_random.draw(100) < valid_percent) begin
        in_beat  <= next_beat();
        in_valid <= 1'b1;
      end else begin
        for (int word = 0; word < 7; word++) junk[32*word+:32] = beat_random.next();
        in_beat  <= junk[$bits(beat_t)-1:0];
        in_valid <= 1'b0;
      end
    end
    out_ready <= ready_random.draw(100) < ready_percent;
  end

  // Wait until every beat sent has come out
  task automatic drain(input int limit);
    int waited = 0;
    while (generating || in_valid || strobe_queue.size() != 0 || expected_queue.size() != 0) begin
      @(posedge ak_clk);
      waited++;
      if (waited > limit) fail("drain timed out");
    end
  endtask

  // Reset with beats in flight
  task automatic reset_in_traffic();
    #3 ak_rst_n = 1'b0;
    repeat (1 + test_random.draw(4)) @(posedge ak_clk);
    expected_queue.delete();
    #3 ak_rst_n = 1'b1;
  endtask

  // Full rate with no stall
  task automatic check_full_rate();
    int unsigned start;
    valid_percent = 100;
    ready_percent = 100;
    side_percent = 0;
    generating = 1'b1;
    repeat (20) @(posedge ak_clk);
    start = received;
    repeat (200) @(posedge ak_clk);
    if (received - start != 200) fail($sformatf("%0d beats in 200 cycles", received - start));
    $display("[%0d] full rate: 200 beats in 200 cycles", cycle);
    generating = 1'b0;
    drain(100);
  endtask

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "exhaustive";
    $display("[0] ak_com test %s", test_case);
    #1 ak_rst_n = 1'b0;
    repeat (3) @(posedge ak_clk);
    #3 ak_rst_n = 1'b1;
    repeat (2) @(posedge ak_clk);

    case (test_case)
      "exhaustive": begin
        int unsigned first_count;
        check_full_rate();
        first_count = clusters_checked;
        valid_percent = 85;
        ready_percent = 75;
        side_percent = 5;
        exhaustive = 1'b1;
        generating = 1'b1;
        drain(WATCHDOG_CYCLES);
        if (clusters_checked - first_count != 16 * 65536 - 1)
          fail($sformatf("%0d patterns checked", clusters_checked - first_count));
        if (stall_cycles == 0) fail("no stall seen");
      end
      "reset": begin
        valid_percent = 70;
        ready_percent = 60;
        side_percent = 20;
        generating = 1'b1;
        for (int round = 0; round < 8; round++) begin
          repeat (2000 + test_random.draw(2000)) @(posedge ak_clk);
          $display("[%0d] reset with %0d beats in flight", cycle, expected_queue.size());
          reset_in_traffic();
        end
        repeat (3000) @(posedge ak_clk);
        generating = 1'b0;
        drain(1000);
        if (clusters_checked < 10000)
          fail($sformatf("only %0d clusters checked", clusters_checked));
      end
      "idle": begin
        valid_percent = 70;
        ready_percent = 60;
        side_percent = 20;
        for (int round = 0; round < 8; round++) begin
          generating = 1'b1;
          repeat (200 + test_random.draw(800)) @(posedge ak_clk);
          #1 resync_hold = 1'b1;
          $display("[%0d] hold raised with %0d beats held", cycle, expected_queue.size());
          repeat (test_random.draw(50)) @(posedge ak_clk);
          generating = 1'b0;
          drain(1000);
          repeat (5 + test_random.draw(20)) @(posedge ak_clk);
          if (!com_idle) fail("not idle after the drain under hold");
          #1 resync_hold = 1'b0;
          repeat (2 + test_random.draw(10)) @(posedge ak_clk);
        end
        if (busy_hold_cycles == 0) fail("hold never seen with beats held");
        $display("[%0d] %0d idle cycles, %0d busy cycles under hold", cycle, idle_cycles,
                 busy_hold_cycles);
      end
      "idle_strobes": begin
        // Strobes at periods 8 to 11 go on under the hold with every output ready
        logic [AK_CN_W-1:0] crossing = '0;
        valid_percent = 70;
        ready_percent = 100;
        side_percent = 20;
        for (int period = 8; period <= 11; period++) begin
          int unsigned idle_seen;
          idle_seen  = 0;
          generating = 1'b1;
          repeat (200 + test_random.draw(200)) @(posedge ak_clk);
          #1 resync_hold = 1'b1;
          $display("[%0d] period %0d: hold raised with %0d beats held", cycle, period,
                   expected_queue.size());
          repeat (test_random.draw(20)) @(posedge ak_clk);
          generating = 1'b0;
          for (int count = 0; count < 60; count++) begin
            #1 strobe_queue.push_back(strobe_beat(crossing, 1'b0));
            if (count % 2 == 0) strobe_queue.push_back(strobe_beat(crossing, 1'b1));
            crossing++;
            repeat (period) begin
              @(posedge ak_clk);
              if (count >= 40 && com_idle) idle_seen++;
            end
          end
          if (idle_seen == 0) fail($sformatf("never idle under strobes at period %0d", period));
          $display("[%0d] period %0d: idle in %0d of the last %0d cycles", cycle, period,
                   idle_seen, 20 * period);
          drain(1000);
          #1 resync_hold = 1'b0;
          repeat (2 + test_random.draw(10)) @(posedge ak_clk);
        end
        if (idle_held_cycles == 0) fail("never idle with a tick or progress beat held");
        $display("[%0d] %0d idle cycles, %0d of them with a tick or progress beat held", cycle,
                 idle_cycles, idle_held_cycles);
      end
      default: fail({"unknown case ", test_case});
    endcase

    $display("[%0d] %0d beats, %0d clusters checked, worst error %f pixel", cycle, received,
             clusters_checked, worst_error);
    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
