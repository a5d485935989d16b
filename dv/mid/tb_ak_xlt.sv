// Translator testbench
module tb_ak_xlt;

  import ak_tb_pkg::ak_tb_random;
  import ak_tb_pkg::print_random;

  `include "ak_pdc_defs.vh"
  `include "ak_csr_regs.vh"

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int SWEEP_LIMIT = 2048 + 4;
  localparam int TABLE_LIMIT = 200;
  localparam int WRITE_LIMIT = 3;
  localparam int READ_LIMIT = 21;
  localparam int READ_GAP = 16;
  // Head age limit of the merger (interface reference, Long stalls)
  localparam int HEAD_AGE_MAX = 1984;
  // A swap whose close was missed at the lag limit ends this far past S, once the lag is below it
  localparam logic [AK_CN_W-1:0] SWAP_PASS = 12'd2047;

  typedef struct packed {
    logic clu_valid;
    logic [AK_CLU_W-1:0] clu;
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
    logic [63:0] entry;
    logic [AK_ZONE_W-1:0] zone;
    beat_t beat;
  } result_t;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b1;
  logic [AK_CN_W-1:0] cn = '0;
  logic scrub_enable = 1'b0;
  logic [15:0] scrub_interval = 16'd16;
  logic resync_hold = 1'b0;
  logic xlt_idle;
  beat_t in_beat;
  logic in_valid = 1'b0;
  logic in_ready;
  result_t out_beat;
  logic out_valid;
  logic out_ready = 1'b0;
  logic swap_req = 1'b0;
  logic [AK_CN_W-1:0] swap_cn = '0;
  logic swap_pending;
  logic swap_done;
  logic closed_valid = 1'b0;
  logic [AK_CN_W-1:0] closed_cn = '0;
  logic lag_limit = 1'b0;
  logic tbl_req = 1'b0;
  logic tbl_we = 1'b0;
  logic [2:0] tbl_sel = '0;
  logic [23:0] tbl_idx = '0;
  logic [63:0] tbl_wdata = '0;
  logic tbl_ack;
  logic [63:0] tbl_rdata;
  logic tbl_corr;
  logic tbl_unc;
  logic sweep_done;
  logic ecc_corr;
  logic ecc_unc;
  logic log_valid;
  logic [37:0] log_entry;

  always #5 ak_clk = ~ak_clk;

  ak_xlt u_dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(cn),
      .ak_cfg_scrub_enable(scrub_enable),
      .ak_cfg_scrub_interval(scrub_interval),
      .ak_resync_hold(resync_hold),
      .ak_mrg_valid(in_valid),
      .ak_mrg_ready(in_ready),
      .ak_mrg_clu_valid(in_beat.clu_valid),
      .ak_mrg_clu(in_beat.clu),
      .ak_mrg_tick_valid(in_beat.tick_valid),
      .ak_mrg_tick_cn(in_beat.tick_cn),
      .ak_mrg_tick_mask(in_beat.tick_mask),
      .ak_mrg_tick_restart(in_beat.tick_restart),
      .ak_mrg_prog_valid(in_beat.prog_valid),
      .ak_mrg_prog_cn(in_beat.prog_cn),
      .ak_mrg_tok_valid(in_beat.tok_valid),
      .ak_mrg_tok(in_beat.tok),
      .ak_xlt_valid(out_valid),
      .ak_xlt_ready(out_ready),
      .ak_xlt_clu_valid(out_beat.beat.clu_valid),
      .ak_xlt_clu(out_beat.beat.clu),
      .ak_xlt_entry(out_beat.entry),
      .ak_xlt_zone(out_beat.zone),
      .ak_xlt_tick_valid(out_beat.beat.tick_valid),
      .ak_xlt_tick_cn(out_beat.beat.tick_cn),
      .ak_xlt_tick_mask(out_beat.beat.tick_mask),
      .ak_xlt_tick_restart(out_beat.beat.tick_restart),
      .ak_xlt_prog_valid(out_beat.beat.prog_valid),
      .ak_xlt_prog_cn(out_beat.beat.prog_cn),
      .ak_xlt_tok_valid(out_beat.beat.tok_valid),
      .ak_xlt_tok(out_beat.beat.tok),
      .ak_swap_req(swap_req),
      .ak_swap_cn(swap_cn),
      .ak_swap_pending(swap_pending),
      .ak_swap_done(swap_done),
      .ak_wr_closed_valid(closed_valid),
      .ak_wr_closed_cn(closed_cn),
      .ak_lag_limit(lag_limit),
      .ak_tbl_req(tbl_req),
      .ak_tbl_we(tbl_we),
      .ak_tbl_sel(tbl_sel),
      .ak_tbl_idx(tbl_idx),
      .ak_tbl_wdata(tbl_wdata),
      .ak_tbl_ack(tbl_ack),
      .ak_tbl_rdata(tbl_rdata),
      .ak_tbl_corr(tbl_corr),
      .ak_tbl_unc(tbl_unc),
      .ak_xlt_sweep_done(sweep_done),
      .ak_xlt_ecc_corr(ecc_corr),
      .ak_xlt_ecc_unc(ecc_unc),
      .ak_xlt_log_valid(log_valid),
      .ak_xlt_log(log_entry),
      .ak_xlt_idle(xlt_idle)
  );

  // Reference tables and swap state
  logic [63:0] active_table[AK_XLT_DEPTH];
  logic [63:0] shadow_table[AK_XLT_DEPTH];
  bit model_pending = 1'b0;
  bit model_reached = 1'b0;
  bit model_passed = 1'b0;
  logic [AK_CN_W-1:0] model_swap_cn = '0;
  // Crossings counted without wrapping, for S and for every cluster sent
  longint cn_count = 0;
  longint model_first = 0;
  longint cluster_crossings[$];
  longint in_crossing = 0;
  int upset_kind[int];
  logic [63:0] upset_flip[int];

  // Test state
  string test_case;
  int unsigned cycle = 0;
  int unsigned received = 0;
  int unsigned clusters_checked = 0;
  int unsigned accepted = 0;
  int unsigned corr_events = 0;
  int unsigned unc_events = 0;
  int unsigned done_pulses = 0;
  int unsigned idle_cycles = 0;
  int unsigned busy_hold_cycles = 0;
  int unsigned idle_held_cycles = 0;
  bit hold_before = 1'b0;
  int valid_percent = 80;
  int ready_percent = 70;
  int side_percent = 15;
  beat_t send_queue[$];
  result_t expected_queue[$];
  int unsigned odd_entries = 0;
  int unsigned even_entries = 0;
  logic [37:0] log_queue[$];

  // Random sources: input valid gaps, output ready and the test sequence
  ak_tb_random input_random = new("input");
  ak_tb_random ready_random = new("ready");
  ak_tb_random test_random = new("test");

  task automatic fail(input string reason);
    print_random();
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  // Zone code by the rows table of the translator
  function automatic logic [AK_ZONE_W-1:0] reference_zone(input int row, input logic [63:0] entry);
    int bound = entry[AK_XLT_BOUND_LSB+:AK_XLT_BOUND_W];
    int margin = entry[AK_XLT_MARGIN_LSB+:AK_XLT_MARGIN_W];
    logic [2:0] zone = entry[AK_XLT_ZONE_LSB+:3];
    if (row < bound - margin) return {1'b0, zone};
    if (row < bound + margin) return {1'b1, zone};
    return {1'b0, 3'(zone + 3'd1)};
  endfunction

  // A cluster reads the new copy from S on, while the swap is pending
  function automatic bit reads_new(input longint crossing);
    return model_pending && model_reached && crossing >= model_first;
  endfunction

  // Count a crossing number of the last 4,096 crossings without wrapping
  function automatic longint past_crossing(input logic [AK_CN_W-1:0] crossing);
    return cn_count - longint'(AK_CN_W'(cn - crossing));
  endfunction

  // Entry as the decoder returns it, with the flags of an upset word
  function automatic void apply_upset(input int index, inout logic [63:0] entry, output bit corr,
                                      output bit unc);
    corr = 1'b0;
    unc  = 1'b0;
    if (upset_kind.exists(index)) begin
      if (upset_kind[index] == 1) corr = 1'b1;
      else begin
        unc   = 1'b1;
        entry = entry ^ upset_flip[index];
      end
    end
  endfunction

  function automatic result_t reference_result(input beat_t beat, input longint crossing);
    result_t result;
    int index;
    bit corr;
    bit unc;
    result = '0;
    result.beat = beat;
    if (beat.clu_valid) begin
      index = {beat.clu[AK_CLU_DEV_LSB+:AK_DEV_W], beat.clu[AK_CLU_COL_LSB+:AK_COL_W]};
      result.entry = reads_new(crossing) ? shadow_table[index] : active_table[index];
      apply_upset(index, result.entry, corr, unc);
      result.zone = reference_zone(beat.clu[AK_CLU_ROW_LSB+:AK_ROW_W], result.entry);
      result.beat.clu[AK_CLU_CORR_BIT] |= corr;
      result.beat.clu[AK_CLU_UNC_BIT] |= unc;
    end
    return result;
  endfunction

  // Count the held beats that carry a cluster or a token
  function automatic int held_work();
    int count = 0;
    foreach (expected_queue[i]) if (expected_queue[i].beat.clu_valid || expected_queue[i].beat.tok_valid) count++;
    return count;
  endfunction

  // Drive beats, check outputs and count events
  always @(posedge ak_clk) begin
    bit moved;
    beat_t next_beat;
    result_t expected;
    result_t observed;
    logic [255:0] junk;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    moved = in_valid && in_ready && ak_rst_n;
    if (ak_rst_n) begin
      // Idle exactly when the hold was seen and no held beat carries a cluster or a token
      if (xlt_idle !== (hold_before && held_work() == 0))
        fail($sformatf("idle %b with hold seen %b and %0d of %0d held beats with a cluster or token",
                       xlt_idle, hold_before, held_work(), expected_queue.size()));
      if (xlt_idle) idle_cycles++;
      if (xlt_idle && expected_queue.size() != 0) idle_held_cycles++;
      else if (hold_before) busy_hold_cycles++;
      if (out_valid && out_ready) begin
        if (expected_queue.size() == 0) fail("output beat with nothing sent");
        expected = expected_queue.pop_front();
        observed = out_beat;
        if (!observed.beat.clu_valid) begin
          observed.entry = '0;
          observed.zone = '0;
          observed.beat.clu = expected.beat.clu;
        end
        if (observed !== expected)
          fail($sformatf("beat %0d: got %h expected %h", received, observed, expected));
        if (expected.beat.clu_valid) clusters_checked++;
        if (expected.beat.clu_valid && observed.entry[0]) odd_entries++;
        if (expected.beat.clu_valid && !observed.entry[0]) even_entries++;
        received++;
      end
      if (moved) begin
        expected_queue.push_back(reference_result(in_beat, in_crossing));
        accepted++;
      end
      if (ecc_corr) corr_events++;
      if (ecc_unc) unc_events++;
      if (log_valid) log_queue.push_back(log_entry);
      if (swap_done) done_pulses++;
    end else begin
      if (out_valid || in_ready || tbl_ack || xlt_idle) fail("activity in reset");
    end
    hold_before = resync_hold && ak_rst_n;
    #1;
    if (!ak_rst_n) begin
      in_valid <= 1'b0;
    end else if (!in_valid || moved) begin
      if (send_queue.size() != 0 && input_random.draw(100) < valid_percent) begin
        next_beat = send_queue.pop_front();
        if (next_beat.clu_valid) in_crossing <= cluster_crossings.pop_front();
        in_beat  <= next_beat;
        in_valid <= 1'b1;
      end else begin
        for (int word = 0; word < 8; word++) junk[32*word+:32] = input_random.next();
        in_beat  <= junk[$bits(beat_t)-1:0];
        in_valid <= 1'b0;
      end
    end
    out_ready <= ready_random.draw(100) < ready_percent;
  end

  // Beat builders
  function automatic beat_t side_beat();
    beat_t beat;
    beat.clu_valid = 1'b0;
    beat.clu = AK_CLU_W'(test_random.next64());
    beat.tick_valid = test_random.draw(100) < 50;
    beat.tick_cn = AK_CN_W'(test_random.next());
    beat.tick_mask = AK_LINKS'(test_random.next());
    beat.tick_restart = beat.tick_cn[0] ^ beat.tick_mask[0];
    beat.prog_valid = test_random.draw(100) < 50;
    beat.prog_cn = AK_CN_W'(test_random.next());
    beat.tok_valid = test_random.draw(100) < 50;
    beat.tok = AK_TOK_W'(test_random.next64());
    return beat;
  endfunction

  function automatic beat_t cluster_beat(input logic [AK_CN_W-1:0] crossing, input int index,
                                         input int row);
    beat_t beat;
    beat = side_beat();
    if (test_random.draw(100) >= side_percent) begin
      beat.tick_valid = 1'b0;
      beat.prog_valid = 1'b0;
      beat.tok_valid  = 1'b0;
    end
    beat.clu_valid = 1'b1;
    beat.clu[AK_CLU_CN_LSB+:AK_CN_W] = crossing;
    beat.clu[AK_CLU_DEV_LSB+:AK_DEV_W] = AK_DEV_W'(index >> AK_COL_W);
    beat.clu[AK_CLU_COL_LSB+:AK_COL_W] = AK_COL_W'(index);
    beat.clu[AK_CLU_ROW_LSB+:AK_ROW_W] = AK_ROW_W'(row);
    return beat;
  endfunction

  // Queue a cluster of one of the last 4,096 crossings
  task automatic queue_cluster(input logic [AK_CN_W-1:0] crossing, input int index, input int row);
    send_queue.push_back(cluster_beat(crossing, index, row));
    cluster_crossings.push_back(past_crossing(crossing));
  endtask

  // Queue a cluster of a recent crossing, with side-band beats between clusters
  task automatic send_cluster(input logic [AK_CN_W-1:0] crossing, input int index, input int row);
    if (test_random.draw(100) < side_percent) send_queue.push_back(side_beat());
    queue_cluster(crossing, index, row);
  endtask

  task automatic send_random(input int count, input int oldest);
    for (int i = 0; i < count; i++) begin
      logic [AK_CN_W-1:0] crossing = cn - AK_CN_W'(test_random.draw(oldest + 1));
      int index = test_random.draw(AK_XLT_DEPTH);
      send_cluster(crossing, index, test_random.draw(256));
    end
  endtask

  // Wait until every queued beat has come out
  task automatic drain();
    int waited = 0;
    int limit = 20 * (send_queue.size() + 100);
    while (send_queue.size() != 0 || in_valid || expected_queue.size() != 0) begin
      @(posedge ak_clk);
      waited++;
      if (waited > limit) fail("drain timed out");
    end
    #1;
  endtask

  // One table access, checked against the reference tables
  task automatic table_access(input bit write, input logic [2:0] sel, input int index,
                              input logic [63:0] data, output logic [63:0] rdata, output bit corr,
                              output bit unc, output int latency);
    bit refused;
    latency = 0;
    @(posedge ak_clk);
    #1;
    refused = write && model_pending;
    tbl_req = 1'b1;
    tbl_we = write;
    tbl_sel = sel;
    tbl_idx = 24'(index);
    tbl_wdata = data;
    do begin
      @(posedge ak_clk);
      latency++;
      if (latency > TABLE_LIMIT + 4 * AK_XLT_DEPTH) fail("table access never acknowledged");
    end while (!tbl_ack);
    rdata = tbl_rdata;
    corr  = tbl_corr;
    unc   = tbl_unc;
    if (write && sweep_done && latency > WRITE_LIMIT)
      fail($sformatf("write to index %0d answered after %0d cycles", index, latency));
    if (!write && sweep_done && latency > READ_LIMIT)
      fail($sformatf("read of index %0d answered after %0d cycles", index, latency));
    if (write && sel == AK_TBL_XLT_SHADOW && !refused) shadow_table[index] = data;
    #1;
    tbl_req   = 1'b0;
    tbl_wdata = 64'(test_random.next64());
  endtask

  task automatic table_write(input int index, input logic [63:0] data);
    logic [63:0] rdata;
    bit corr;
    bit unc;
    int latency;
    table_access(1'b1, AK_TBL_XLT_SHADOW, index, data, rdata, corr, unc, latency);
  endtask

  task automatic table_check(input logic [2:0] sel, input int index);
    logic [63:0] rdata;
    logic [63:0] expected;
    bit corr;
    bit unc;
    bit expected_corr;
    bit expected_unc;
    int latency;
    table_access(1'b0, sel, index, '0, rdata, corr, unc, latency);
    expected = (sel == AK_TBL_XLT_ACTIVE) ? active_table[index] : shadow_table[index];
    apply_upset(index, expected, expected_corr, expected_unc);
    if (rdata !== expected || corr !== expected_corr || unc !== expected_unc)
      fail($sformatf(
           "table %0d index %0d: read %h %b%b expected %h %b%b",
           sel,
           index,
           rdata,
           corr,
           unc,
           expected,
           expected_corr,
           expected_unc
           ));
  endtask

  // Make the new copy active in the reference
  function automatic void finish_model();
    logic [63:0] table_copy[AK_XLT_DEPTH];
    table_copy = active_table;
    active_table = shadow_table;
    shadow_table = table_copy;
    model_pending = 1'b0;
    model_passed  = 1'b0;
  endfunction

  // Lower the lag below its limit, which ends a swap already past S + SWAP_PASS
  task automatic lag_release();
    lag_limit = 1'b0;
    if (model_pending && model_passed) finish_model();
  endtask

  // Crossing strobe, swap request and close, with the reference kept in step
  task automatic strobe();
    @(posedge ak_clk);
    #1;
    cn = cn + 1'b1;
    cn_count++;
    if (model_pending && !model_reached && cn == model_swap_cn) begin
      model_reached = 1'b1;
      model_first = cn_count;
    end
    else if (model_pending && model_reached && cn == model_swap_cn + SWAP_PASS) model_passed = 1'b1;
    if (model_pending && model_passed && !lag_limit) finish_model();
  endtask

  task automatic request_swap(input logic [AK_CN_W-1:0] first);
    @(posedge ak_clk);
    #1;
    swap_req = 1'b1;
    swap_cn  = first;
    if (!model_pending) begin
      model_pending = 1'b1;
      model_swap_cn = first;
      model_reached = (cn == first);
      model_first = cn_count;
    end
    @(posedge ak_clk);
    #1;
    swap_req = 1'b0;
    swap_cn  = AK_CN_W'(test_random.next());
  endtask

  task automatic close(input logic [AK_CN_W-1:0] crossing);
    @(posedge ak_clk);
    #1;
    closed_valid = 1'b1;
    closed_cn = crossing;
    if (model_pending && model_reached && !lag_limit && crossing == model_swap_cn - 1'b1)
      finish_model();
    @(posedge ak_clk);
    #1;
    closed_valid = 1'b0;
    closed_cn = AK_CN_W'(test_random.next());
  endtask

  // Move the counter to a crossing, counted as a run forward
  task automatic set_counter(input logic [AK_CN_W-1:0] crossing);
    cn_count += longint'(AK_CN_W'(crossing - cn));
    cn = crossing;
  endtask

  // Make the shadow active with a swap at the next crossing
  task automatic swap_now();
    logic [AK_CN_W-1:0] first = cn + 1'b1;
    int done_before = done_pulses;
    request_swap(first);
    strobe();
    close(first - 1'b1);
    repeat (2) @(posedge ak_clk);
    if (done_pulses != done_before + 1 || swap_pending) fail("swap did not complete");
  endtask

  task automatic wait_sweep();
    int waited = 0;
    while (!sweep_done) begin
      @(posedge ak_clk);
      waited++;
      if (waited > SWEEP_LIMIT) fail("sweep did not end");
    end
  endtask

  // The sweep leaves both tables zero
  function automatic void clear_model();
    foreach (active_table[i]) begin
      active_table[i] = '0;
      shadow_table[i] = '0;
    end
    model_pending = 1'b0;
    model_reached = 1'b0;
  endfunction

  // Reset, with the tables zero after the sweep
  task automatic reset_block();
    #3 ak_rst_n = 1'b0;
    repeat (2) @(posedge ak_clk);
    send_queue.delete();
    cluster_crossings.delete();
    expected_queue.delete();
    log_queue.delete();
    clear_model();
    tbl_req = 1'b0;
    swap_req = 1'b0;
    closed_valid = 1'b0;
    #3 ak_rst_n = 1'b1;
  endtask

  function automatic logic [63:0] random_entry();
    logic [63:0] entry;
    entry = test_random.next64();
    entry[63:49] = '0;
    return entry;
  endfunction

  // Write a random entry at a random index
  task automatic write_random();
    int index = test_random.draw(AK_XLT_DEPTH);
    table_write(index, random_entry());
  endtask

  // Flip bits of one word in both copies
  task automatic upset(input int index, input int first_bit, input int second_bit);
    logic [71:0] flip = 72'd1 << first_bit;
    if (second_bit >= 0) flip |= 72'd1 << second_bit;
    u_dut.g_copy[0].u_ram.mem[index] = u_dut.g_copy[0].u_ram.mem[index] ^ flip;
    u_dut.g_copy[1].u_ram.mem[index] = u_dut.g_copy[1].u_ram.mem[index] ^ flip;
    upset_kind[index] = (second_bit >= 0) ? 2 : 1;
    upset_flip[index] = flip[63:0];
  endtask

  // Test cases

  // Sweep with a table write held from the first cycle after reset
  task automatic test_sweep();
    int release_cycle = 0;
    int ack_cycle = 0;
    int sweep_cycle = 0;
    int index = test_random.draw(AK_XLT_DEPTH);
    logic [63:0] data = random_entry();
    #3 ak_rst_n = 1'b1;
    release_cycle = cycle;
    tbl_req = 1'b1;
    tbl_we = 1'b1;
    tbl_sel = AK_TBL_XLT_SHADOW;
    tbl_idx = 24'(index);
    tbl_wdata = data;
    for (int i = 0; i < 40; i++) send_queue.push_back(side_beat());
    do begin
      @(posedge ak_clk);
      if (sweep_done && sweep_cycle == 0) sweep_cycle = cycle;
      if (cycle - release_cycle > SWEEP_LIMIT + TABLE_LIMIT) fail("write never acknowledged");
    end while (!tbl_ack);
    ack_cycle = cycle;
    if (!sweep_done) fail("write acknowledged before the sweep ended");
    #1 tbl_req = 1'b0;
    shadow_table[index] = data;
    $display("[%0d] sweep ended after %0d cycles, write acknowledged after %0d", cycle,
             sweep_cycle - release_cycle, ack_cycle - release_cycle);
    if (sweep_cycle - release_cycle > SWEEP_LIMIT) fail("sweep too long");

    // Copy 0 is active after reset, so the shadow write lands in copy 1
    if (u_dut.g_copy[1].u_ram.mem[index][63:0] !== data || u_dut.g_copy[0].u_ram.mem[index] !== '0)
      fail("shadow write not in copy 1");
    if (received < 40) fail("side bands held during the sweep");
    for (int i = 0; i < AK_XLT_DEPTH; i++) begin
      table_check(AK_TBL_XLT_ACTIVE, i);
      table_check(AK_TBL_XLT_SHADOW, i);
    end
    if (corr_events != 0 || unc_events != 0) fail("ECC events after the sweep");
    $display("[%0d] both tables read back zero with valid check bits", cycle);
  endtask

  // Table writes and reads beside cluster traffic
  task automatic test_table();
    int index;
    wait_sweep();
    for (int round = 0; round < 400; round++) begin
      send_random(4, 20);
      index = test_random.draw(AK_XLT_DEPTH);
      case (test_random.draw(4))
        0, 1: table_write(index, random_entry());
        2: table_check(AK_TBL_XLT_SHADOW, index);
        default: table_check(AK_TBL_XLT_ACTIVE, index);
      endcase
      if (round % 100 == 99) $display("[%0d] %0d table accesses", cycle, round + 1);
    end
    drain();

    // Write to the read-only copy has no effect
    begin
      logic [63:0] rdata;
      bit corr;
      bit unc;
      int latency;
      index = 7;
      table_access(1'b1, AK_TBL_XLT_ACTIVE, index, 64'hFFFF, rdata, corr, unc, latency);
      table_check(AK_TBL_XLT_ACTIVE, index);
    end

    // Swap the written copy in and read both through clusters and the port
    swap_now();
    for (int i = 0; i < 64; i++) begin
      index = test_random.draw(AK_XLT_DEPTH);
      send_cluster(cn, index, test_random.draw(256));
      table_check(AK_TBL_XLT_ACTIVE, index);
    end
    drain();

    // Full rate with no table access
    begin
      int start;
      valid_percent = 100;
      ready_percent = 100;
      side_percent  = 0;
      send_random(400, 10);
      repeat (50) @(posedge ak_clk);
      start = received;
      repeat (200) @(posedge ak_clk);
      if (received - start != 200) fail($sformatf("%0d beats in 200 cycles", received - start));
      $display("[%0d] full rate: 200 beats in 200 cycles", cycle);
      drain();
    end
  endtask

  // Lookups at one per cycle while shadow writes and then table reads go in
  task automatic test_shadow();
    int writes = 512;
    int reads = 64;
    int written[$];
    int start_cycle;
    int start_accepted;
    int lost;
    int index;
    wait_sweep();

    // Distinct entries in the active copy, so that a lookup of the wrong word is seen
    for (int i = 0; i < AK_XLT_DEPTH; i++) table_write(i, random_entry());
    swap_now();
    $display("[%0d] active copy filled", cycle);

    valid_percent = 100;
    ready_percent = 100;
    side_percent  = 0;
    send_random(12000, 10);
    repeat (20) @(posedge ak_clk);
    #1;

    // Write the shadow copy with the stream running
    start_cycle = cycle;
    start_accepted = accepted;
    for (int i = 0; i < writes; i++) begin
      index = test_random.draw(AK_XLT_DEPTH);
      table_write(index, random_entry());
      written.push_back(index);
      repeat (test_random.draw(3)) @(posedge ak_clk);
    end
    #1;
    if (send_queue.size() == 0) fail("stream ran dry during the writes");
    lost = (cycle - start_cycle) - (accepted - start_accepted);
    $display("[%0d] %0d shadow writes in %0d cycles, %0d lookup cycles lost", cycle, writes,
             cycle - start_cycle, lost);
    if (lost != 0) fail($sformatf("%0d lookup cycles lost to %0d shadow writes", lost, writes));

    // Read both copies with the stream running
    start_cycle = cycle;
    start_accepted = accepted;
    for (int i = 0; i < reads; i++) begin
      table_check((i % 2) ? AK_TBL_XLT_ACTIVE : AK_TBL_XLT_SHADOW, test_random.draw(AK_XLT_DEPTH));
      repeat (test_random.draw(4)) @(posedge ak_clk);
    end
    #1;
    if (send_queue.size() == 0) fail("stream ran dry during the reads");
    lost = (cycle - start_cycle) - (accepted - start_accepted);
    $display("[%0d] %0d table reads in %0d cycles, %0d lookup cycles lost", cycle, reads,
             cycle - start_cycle, lost);
    if (lost == 0 || lost > reads || lost > (cycle - start_cycle) / READ_GAP + 1)
      fail($sformatf("%0d lookup cycles lost to %0d table reads in %0d cycles", lost, reads,
                     cycle - start_cycle));

    // Read back to back for a while, each read costing at most one cycle in READ_GAP
    start_cycle = cycle;
    start_accepted = accepted;
    for (int i = 0; i < 4 * reads; i++)
      table_check((i % 2) ? AK_TBL_XLT_ACTIVE : AK_TBL_XLT_SHADOW, test_random.draw(AK_XLT_DEPTH));
    #1;
    if (send_queue.size() == 0) fail("stream ran dry during the back-to-back reads");
    lost = (cycle - start_cycle) - (accepted - start_accepted);
    $display("[%0d] %0d back-to-back table reads in %0d cycles, %0d lookup cycles lost", cycle,
             4 * reads, cycle - start_cycle, lost);
    if (lost == 0 || lost > (cycle - start_cycle) / READ_GAP + 1)
      fail($sformatf("%0d lookup cycles lost in %0d cycles of reads", lost, cycle - start_cycle));
    drain();

    // Read back every written entry, then look it up after a swap
    foreach (written[i]) table_check(AK_TBL_XLT_SHADOW, written[i]);
    swap_now();
    foreach (written[i]) send_cluster(cn, written[i], test_random.draw(256));
    drain();
    $display("[%0d] %0d written entries read back and looked up", cycle, written.size());
  endtask

  // Zone code over every row
  task automatic test_zone();
    int bounds[9] = '{0, 1, 4, 100, 128, 255, 256, 300, 511};
    int margins[4] = '{0, 1, 3, 15};
    int zones[3] = '{0, 3, 7};
    int index = 0;
    logic [63:0] entry;
    wait_sweep();
    foreach (bounds[b])
      foreach (margins[m]) begin
        entry = random_entry();
        entry[AK_XLT_BOUND_LSB+:AK_XLT_BOUND_W] = AK_XLT_BOUND_W'(bounds[b]);
        entry[AK_XLT_MARGIN_LSB+:AK_XLT_MARGIN_W] = AK_XLT_MARGIN_W'(margins[m]);
        entry[AK_XLT_ZONE_LSB+:3] = 3'(zones[index%3]);
        table_write(index * 37, entry);
        index++;
      end
    swap_now();
    for (int i = 0; i < index; i++) begin
      for (int row = 0; row < 256; row++) send_cluster(cn - AK_CN_W'(test_random.draw(4)), i * 37, row);
      drain();
    end
    $display("[%0d] %0d entries, every row, %0d clusters checked", cycle, index, clusters_checked);
    if (clusters_checked != index * 256) fail("not every row checked");
  endtask

  // Swap at a named crossing with clusters of both sides interleaved
  task automatic test_swap();
    logic [AK_CN_W-1:0] first;
    logic [63:0] held_data = random_entry();
    logic [63:0] rdata;
    int held_index = 5;
    int latency;
    int old_seen = 0;
    int new_seen = 0;
    bit corr;
    bit unc;
    wait_sweep();
    set_counter(12'd4090);

    // Old copy active, new copy in the shadow
    for (int i = 0; i < 64; i++) table_write(i, random_entry() | 64'h1);
    swap_now();
    for (int i = 0; i < 64; i++) table_write(i, random_entry() & ~64'h1);
    first = cn + 3;
    request_swap(first);
    if (!swap_pending) fail("swap not pending");
    $display("[%0d] swap requested at crossing %0d, current %0d", cycle, first, cn);

    // A second request while pending is ignored
    request_swap(first + 7);

    // Crossings before S use the old copy
    for (int step = 0; step < 6; step++) begin
      for (int i = 0; i < 80; i++) begin
        logic [AK_CN_W-1:0] crossing = cn - AK_CN_W'(test_random.draw(6));
        int index = test_random.draw(64);
        if (reads_new(past_crossing(crossing))) new_seen++;
        else old_seen++;
        send_cluster(crossing, index, test_random.draw(256));
      end
      if (step == 3) begin
        // Reads go ahead while pending
        table_check(AK_TBL_XLT_SHADOW, 9);
        table_check(AK_TBL_XLT_ACTIVE, 9);
      end
      if (step == 4) begin
        // Shadow write during the pending swap is answered at once and changes nothing
        table_access(1'b1, AK_TBL_XLT_SHADOW, held_index, held_data, rdata, corr, unc, latency);
        table_check(AK_TBL_XLT_SHADOW, held_index);
      end
      drain();
      strobe();
    end
    $display("[%0d] %0d old and %0d new clusters while pending", cycle, old_seen, new_seen);
    if (old_seen == 0 || new_seen == 0) fail("clusters not on both sides of S");
    if (done_pulses != 1) fail("swap finished early");

    // Close S - 2, then only new clusters around the close of S - 1
    close(first - 2);
    repeat (4) @(posedge ak_clk);
    if (!swap_pending || done_pulses != 1) fail("swap finished at the wrong close");
    for (int i = 0; i < 40; i++) begin
      logic [AK_CN_W-1:0] crossing = first + AK_CN_W'(test_random.draw(3));
      send_cluster(crossing, test_random.draw(64), 9);
    end
    close(first - 1);
    for (int i = 0; i < 40; i++) begin
      logic [AK_CN_W-1:0] crossing = first + AK_CN_W'(test_random.draw(3));
      send_cluster(crossing, test_random.draw(64), 9);
    end
    drain();
    if (swap_pending || done_pulses != 2) fail("swap not done after the close of S - 1");
    $display("[%0d] swap done", cycle);

    // After the swap every crossing uses the new copy, those below S included
    for (int i = 0; i < 40; i++) begin
      logic [AK_CN_W-1:0] crossing = first - 1'b1 - AK_CN_W'(test_random.draw(8));
      int index = test_random.draw(64);
      send_cluster(crossing, index, test_random.draw(256));
    end
    send_random(200, 30);
    drain();

    // The refused write left no trace
    table_check(AK_TBL_XLT_SHADOW, held_index);
    table_check(AK_TBL_XLT_ACTIVE, held_index);
    if (active_table[held_index] === held_data || shadow_table[held_index] === held_data)
      fail("refused write reached a copy");
    table_write(held_index, held_data);
    table_check(AK_TBL_XLT_SHADOW, held_index);
  endtask

  // Shadow writes while a swap far ahead is pending, with the strobe stopped and under a resync
  task automatic test_pending();
    logic [71:0] kept[2][64];
    logic [AK_CN_W-1:0] first;
    logic [63:0] rdata;
    bit corr;
    bit unc;
    int latency;
    int index;
    int refused = 0;
    wait_sweep();
    for (int i = 0; i < 64; i++) table_write(i, random_entry());
    swap_now();
    for (int i = 0; i < 64; i++) table_write(i, random_entry());
    for (int i = 0; i < 64; i++) begin
      kept[0][i] = u_dut.g_copy[0].u_ram.mem[i];
      kept[1][i] = u_dut.g_copy[1].u_ram.mem[i];
    end
    first = cn + 12'd2000;
    request_swap(first);
    if (!swap_pending) fail("swap not pending");
    $display("[%0d] swap requested at crossing %0d, current %0d, strobe stopped", cycle, first, cn);

    // Strobe stopped: every write is answered at once, and reads go ahead beside lookups
    send_random(600, 10);
    for (int i = 0; i < 200; i++) begin
      index = test_random.draw(64);
      table_access(1'b1, AK_TBL_XLT_SHADOW, index, random_entry(), rdata, corr, unc, latency);
      refused++;
      if (i % 4 == 0) table_check((i % 8 == 0) ? AK_TBL_XLT_SHADOW : AK_TBL_XLT_ACTIVE, test_random.draw(64));
    end
    drain();
    $display("[%0d] %0d writes answered with the strobe stopped", cycle, refused);

    // Resync: the hold drains the stream, writes are still answered, then the counter restarts
    send_random(300, 10);
    repeat (20) @(posedge ak_clk);
    #1 resync_hold = 1'b1;
    for (int i = 0; i < 40; i++) begin
      index = test_random.draw(64);
      table_access(1'b1, AK_TBL_XLT_SHADOW, index, random_entry(), rdata, corr, unc, latency);
      refused++;
      table_check(AK_TBL_XLT_ACTIVE, test_random.draw(64));
    end
    drain();
    repeat (4) @(posedge ak_clk);
    if (!xlt_idle) fail("not idle under the hold");
    if (!swap_pending) fail("resync ended the swap");
    #1 resync_hold = 1'b0;
    set_counter('0);
    $display("[%0d] %0d writes answered in all, counter restarted, swap still pending", cycle,
             refused);

    for (int i = 0; i < 64; i++) begin
      if (u_dut.g_copy[0].u_ram.mem[i] !== kept[0][i] || u_dut.g_copy[1].u_ram.mem[i] !== kept[1][i])
        fail($sformatf("word %0d changed while the swap was pending", i));
    end

    // Run on to S and close S - 1
    while (cn != first) begin
      strobe();
      if (cn % 500 == 0) send_random(20, 3);
    end
    drain();
    close(first - 1'b1);
    repeat (2) @(posedge ak_clk);
    if (swap_pending || done_pulses != 2) fail("swap not done after the close of S - 1");
    for (int i = 0; i < 64; i++) begin
      table_check(AK_TBL_XLT_ACTIVE, i);
      send_cluster(cn, i, test_random.draw(256));
    end
    drain();
    table_write(5, random_entry());
    table_check(AK_TBL_XLT_SHADOW, 5);
    $display("[%0d] swap done with the copy written before the request", cycle);
  endtask

  // Send clusters of the last 1,984 crossings and count the copies they should read
  task automatic send_recent(input int count, inout int old_seen, inout int new_seen);
    for (int i = 0; i < count; i++) begin
      int age = test_random.draw(2) == 0 ? test_random.draw(32) : test_random.draw(HEAD_AGE_MAX);
      logic [AK_CN_W-1:0] crossing = cn - AK_CN_W'(age);
      if (reads_new(past_crossing(crossing))) new_seen++;
      else old_seen++;
      send_cluster(crossing, test_random.draw(64), test_random.draw(256));
    end
    drain();
  endtask

  // Swaps while the writer lags at its limit or more
  task automatic test_swap_lag();
    logic [AK_CN_W-1:0] first;
    int old_seen = 0;
    int new_seen = 0;
    wait_sweep();
    for (int i = 0; i < 64; i++) table_write(i, random_entry() | 64'h1);
    swap_now();
    for (int i = 0; i < 64; i++) table_write(i, random_entry() & ~64'h1);
    set_counter(12'd4000);

    // Request S two crossings ahead while the writer lags about 4,200 crossings
    lag_limit = 1'b1;
    first = cn + 2;
    request_swap(first);
    repeat (2) strobe();
    $display("[%0d] swap requested at crossing %0d, counter at S, lag at the limit", cycle, first);

    // The close of S - 1 - 4096 has the 12-bit number of S - 1 and leaves the swap pending
    close(first - 1'b1);
    repeat (4) @(posedge ak_clk);
    if (!swap_pending || done_pulses != 1) fail("swap ended by the close of S - 1 - 4096");

    // Clusters below S read the old copy while the writer catches up
    for (int step = 0; step < 20; step++) begin
      send_recent(40, old_seen, new_seen);
      strobe();
    end
    $display("[%0d] %0d old and %0d new clusters after the close of S - 1 - 4096", cycle, old_seen,
             new_seen);
    if (old_seen == 0 || new_seen == 0) fail("clusters not on both sides of S");

    // Below the limit the close of S - 1 ends the swap
    lag_limit = 1'b0;
    close(first - 2);
    close(first - 1);
    repeat (4) @(posedge ak_clk);
    if (swap_pending || done_pulses != 2) fail("swap not done after the close of S - 1 below the limit");
    send_recent(200, old_seen, new_seen);
    $display("[%0d] swap done at the close of S - 1", cycle);

    // The close of S - 1 at the limit leaves the swap pending until the counter has passed
    // S + SWAP_PASS and the lag is below the limit
    for (int i = 0; i < 64; i++) table_write(i, random_entry() | 64'h1);
    lag_limit = 1'b1;
    first = cn + 2;
    request_swap(first);
    repeat (2) strobe();
    close(first - 1);
    repeat (4) @(posedge ak_clk);
    if (!swap_pending || done_pulses != 2) fail("swap ended by a close at the lag limit");
    while (cn != first + SWAP_PASS - 1'b1) begin
      strobe();
      if (cn % 128 == 0) send_recent(40, old_seen, new_seen);
    end
    repeat (4) @(posedge ak_clk);
    if (!swap_pending) fail("swap ended before the counter passed S + SWAP_PASS");
    repeat (8) strobe();
    repeat (4) @(posedge ak_clk);
    if (!swap_pending) fail("swap ended past S + SWAP_PASS with the lag at its limit");
    send_recent(100, old_seen, new_seen);
    lag_release();
    repeat (4) @(posedge ak_clk);
    if (swap_pending || done_pulses != 3) fail("swap not done past S + SWAP_PASS below the lag limit");
    send_recent(200, old_seen, new_seen);
    $display("[%0d] swap done past S + SWAP_PASS below the lag limit, %0d old and %0d new clusters in all",
             cycle, old_seen, new_seen);
  endtask

  // Hold the output until the unit is full and the first of two clusters waits at the input, the
  // second queued behind it as in the merger's output slice
  task automatic hold_clusters(input logic [AK_CN_W-1:0] first_crossing,
                               input logic [AK_CN_W-1:0] second_crossing);
    int waited = 0;
    ready_percent = 0;
    repeat (2) @(posedge ak_clk);
    for (int i = 0; i < 5; i++) send_queue.push_back(side_beat());
    queue_cluster(first_crossing, test_random.draw(64), test_random.draw(256));
    queue_cluster(second_crossing, test_random.draw(64), test_random.draw(256));
    while (!(in_valid && !in_ready && in_beat.clu_valid && send_queue.size() == 1)) begin
      @(posedge ak_clk);
      waited++;
      if (waited > 200) fail("held cluster never reached the input");
    end
    repeat (20) @(posedge ak_clk);
    if (!in_valid || in_ready || in_beat.clu[AK_CLU_CN_LSB+:AK_CN_W] !== first_crossing)
      fail("cluster not held at the input");
  endtask

  // Release the output and check the copies of the two held clusters by the low entry bit
  task automatic release_clusters(input bit first_odd, input bit second_odd);
    int unsigned odd_before = odd_entries;
    int unsigned even_before = even_entries;
    int unsigned odd_expected = int'(first_odd) + int'(second_odd);
    ready_percent = 70;
    drain();
    if (odd_entries - odd_before != odd_expected || even_entries - even_before != 2 - odd_expected)
      fail($sformatf("held clusters read %0d odd and %0d even entries, expected %0d odd",
                     odd_entries - odd_before, even_entries - even_before, odd_expected));
  endtask

  // Send clusters of recent crossings and check that all read the entries of one parity
  task automatic send_fresh(input int count, input bit odd);
    int unsigned odd_before = odd_entries;
    int unsigned even_before = even_entries;
    for (int i = 0; i < count; i++) begin
      logic [AK_CN_W-1:0] crossing = cn - AK_CN_W'(test_random.draw(HEAD_AGE_MAX));
      send_cluster(crossing, test_random.draw(64), test_random.draw(256));
    end
    drain();
    if ((odd ? even_entries - even_before : odd_entries - odd_before) != 0)
      fail($sformatf("%0d of %0d recent clusters read the other copy", odd ?
                     even_entries - even_before : odd_entries - odd_before, count));
  endtask

  // Clusters held at the input while the counter runs more than 4,096 crossings past S
  task automatic test_swap_hold();
    logic [AK_CN_W-1:0] first;
    wait_sweep();
    for (int i = 0; i < 64; i++) table_write(i, random_entry() | 64'h1);
    swap_now();
    for (int i = 0; i < 64; i++) table_write(i, random_entry() & ~64'h1);

    // Hold two clusters from before S while the counter runs 6,596 crossings past it
    first = cn + 3;
    request_swap(first);
    lag_limit = 1'b1;
    hold_clusters(first - 12'd1900, first - 12'd4);
    $display("[%0d] clusters of S - 1900 and S - 4 held, S %0d, counter %0d", cycle, first, cn);
    repeat (3 + 4096 + 2500) strobe();
    if (!swap_pending) fail("swap ended during the hold");
    $display("[%0d] counter %0d crossings past S, swap pending, releasing", cycle,
             cn_count - model_first);
    release_clusters(1'b1, 1'b1);
    $display("[%0d] both held clusters read the old copy", cycle);
    send_fresh(200, 1'b0);
    $display("[%0d] later clusters read the new copy", cycle);
    lag_release();
    repeat (4) @(posedge ak_clk);
    if (swap_pending || done_pulses != 2) fail("swap not done below the lag limit");

    // Hold a cluster from below S and one from S on, taken in after S, through 6,396 crossings
    for (int i = 0; i < 64; i++) table_write(i, random_entry() | 64'h1);
    first = cn + 2;
    request_swap(first);
    lag_limit = 1'b1;
    repeat (2 + 100) strobe();
    hold_clusters(first - 12'd1800, first + 12'd90);
    $display("[%0d] clusters of S - 1800 and S + 90 held, S %0d, counter %0d", cycle, first, cn);
    repeat (4096 + 2300) strobe();
    if (!swap_pending) fail("second swap ended during the hold");
    $display("[%0d] counter %0d crossings past S, swap pending, releasing", cycle,
             cn_count - model_first);
    release_clusters(1'b0, 1'b1);
    $display("[%0d] the held cluster below S read the old copy, the one from S on the new", cycle);
    send_fresh(200, 1'b1);
    lag_release();
    repeat (4) @(posedge ak_clk);
    if (swap_pending || done_pulses != 3) fail("second swap not done below the lag limit");
    $display("[%0d] swaps done", cycle);
  endtask

  // Single and double upsets through lookups and table reads
  task automatic test_ecc();
    int expected_corr = 0;
    int expected_unc = 0;
    logic [37:0] log;
    wait_sweep();
    for (int i = 0; i < 32; i++) table_write(i, random_entry());
    swap_now();
    for (int i = 0; i < 32; i++) table_write(i, random_entry());
    drain();

    // Upset data bits, check bits and pairs
    for (int i = 0; i < 8; i++) upset(i, test_random.draw(64), -1);
    for (int i = 8; i < 12; i++) upset(i, 64 + test_random.draw(8), -1);
    for (int i = 12; i < 18; i++) begin
      int first_bit = test_random.draw(32);
      upset(i, first_bit, 32 + test_random.draw(40));
    end
    for (int i = 18; i < 20; i++) upset(i, 64, 71);

    // Lookups, one at a time so that the events can be matched
    for (int i = 0; i < 24; i++) begin
      send_cluster(cn, i, test_random.draw(256));
      drain();
      repeat (2) @(posedge ak_clk);
      if (upset_kind.exists(i)) begin
        if (upset_kind[i] == 1) expected_corr++;
        else expected_unc++;
        if (log_queue.size() != 1)
          fail($sformatf("index %0d: %0d log entries", i, log_queue.size()));
        log = log_queue.pop_front();
        if (log[11:0] !== cn || log[21:17] !== AK_SRC_XLT || log[16:12] !== 5'(upset_kind[i] == 1 ?
            AK_FLAG_ECC_CORR : AK_FLAG_ECC_UNC) || log[32:22] !== 11'(i))
          fail($sformatf("index %0d: log entry %h", i, log));
      end else if (log_queue.size() != 0) begin
        fail($sformatf("index %0d: log entry without an upset", i));
      end
    end
    if (corr_events != expected_corr || unc_events != expected_unc)
      fail($sformatf("%0d corrected and %0d uncorrectable events", corr_events, unc_events));
    $display("[%0d] lookups: %0d corrected, %0d uncorrectable", cycle, corr_events, unc_events);

    // Table reads see the same errors
    for (int i = 0; i < 24; i++) table_check(AK_TBL_XLT_ACTIVE, i);
    $display("[%0d] table reads: %0d corrected, %0d uncorrectable", cycle, corr_events, unc_events);
    if (corr_events != 2 * expected_corr || unc_events != 2 * expected_unc)
      fail("table reads not counted");

    // Mixed traffic over upset words
    send_random(500, 20);
    for (int i = 0; i < 300; i++) begin
      int index = test_random.draw(24);
      send_cluster(cn, index, test_random.draw(256));
    end
    drain();
  endtask

  // Scrub corrects single upsets in idle cycles and leaves double ones
  task automatic test_scrub();
    logic [71:0] clean[2][16];
    int single_count = 0;
    int written[$];
    int index;
    wait_sweep();
    for (int i = 0; i < 16; i++) table_write(i * 128, random_entry());
    for (int i = 0; i < 16; i++) begin
      clean[0][i] = u_dut.g_copy[0].u_ram.mem[i*128];
      clean[1][i] = u_dut.g_copy[1].u_ram.mem[i*128];
    end
    for (int i = 0; i < 12; i++) upset(i * 128, test_random.draw(72), -1);
    for (int i = 12; i < 16; i++) upset(i * 128, 3, 40);
    scrub_interval = 16'd2;
    scrub_enable   = 1'b1;

    // Light traffic and shadow writes on other words while the scrubbers pass every word
    valid_percent  = 30;
    for (int pass = 0; pass < 16; pass++) begin
      for (int i = 0; i < 300; i++) begin
        logic [AK_CN_W-1:0] crossing = cn - AK_CN_W'(test_random.draw(20));
        index = 1 + 2 * test_random.draw(1024);
        send_cluster(crossing, index, test_random.draw(256));
      end
      for (int i = 0; i < 20; i++) begin
        index = 1 + 2 * test_random.draw(1024);
        table_write(index, random_entry());
        written.push_back(index);
      end
      drain();
      $display("[%0d] scrub: %0d corrected, %0d uncorrectable", cycle, corr_events, unc_events);
    end
    for (int i = 0; i < 16; i++) begin
      for (int copy = 0; copy < 2; copy++) begin
        logic [71:0] word = (copy == 0) ? u_dut.g_copy[0].u_ram.mem[i*128] :
            u_dut.g_copy[1].u_ram.mem[i*128];
        if (i < 12 && word !== clean[copy][i])
          fail($sformatf("word %0d copy %0d not corrected", i * 128, copy));
        if (i >= 12 && word === clean[copy][i])
          fail($sformatf("word %0d copy %0d rewritten", i * 128, copy));
      end
    end
    if (corr_events < 24 || unc_events < 8) fail("scrub results not reported");
    $display("[%0d] 24 words corrected in place, 8 left uncorrectable", cycle);
    foreach (written[i]) table_check(AK_TBL_XLT_SHADOW, written[i]);
    $display("[%0d] %0d shadow writes beside the scrubbers read back", cycle, written.size());
  endtask

  // Reset in mid-traffic, several times
  task automatic test_reset();
    for (int round = 0; round < 5; round++) begin
      wait_sweep();
      for (int i = 0; i < 16; i++) write_random();
      swap_now();
      for (int i = 0; i < 16; i++) write_random();
      send_random(2000, 25);
      request_swap(cn + 2);
      repeat (200 + test_random.draw(800)) @(posedge ak_clk);
      if (test_random.draw(2) == 0) begin
        // Leave a table read in flight, raised after the edge like every other request
        #1;
        tbl_req = 1'b1;
        tbl_we  = 1'b0;
        tbl_sel = AK_TBL_XLT_SHADOW;
        tbl_idx = 24'(test_random.draw(AK_XLT_DEPTH));
        repeat (test_random.draw(3)) @(posedge ak_clk);
      end
      $display("[%0d] reset with %0d beats queued or in flight, %0d checked", cycle,
               expected_queue.size() + send_queue.size(), clusters_checked);
      reset_block();
      for (int i = 0; i < 8; i++) send_queue.push_back(side_beat());
    end
    wait_sweep();
    send_random(500, 25);
    drain();
  endtask

  // Resync hold raised under traffic, several times
  task automatic test_idle();
    wait_sweep();
    for (int i = 0; i < 32; i++) write_random();
    for (int round = 0; round < 6; round++) begin
      send_random(400, 25);
      repeat (50 + test_random.draw(300)) @(posedge ak_clk);
      #1 resync_hold = 1'b1;
      $display("[%0d] hold raised with %0d beats queued or held", cycle,
               send_queue.size() + expected_queue.size());
      drain();
      repeat (5 + test_random.draw(20)) @(posedge ak_clk);
      if (!xlt_idle) fail("not idle after the drain under hold");
      #1 resync_hold = 1'b0;
      repeat (2 + test_random.draw(10)) @(posedge ak_clk);
    end
    if (busy_hold_cycles == 0) fail("hold never seen with beats held");
    $display("[%0d] %0d idle cycles, %0d busy cycles under hold", cycle, idle_cycles,
             busy_hold_cycles);
  endtask

  `include "dv/mid/ak_mid_strobe.svh"

  // Strobes at periods 8 to 11 go on under the hold with every output ready
  task automatic test_idle_strobes();
    wait_sweep();
    for (int i = 0; i < 32; i++) write_random();
    ready_percent = 100;
    for (int period = 8; period <= 11; period++) begin
      int unsigned idle_seen = 0;
      send_random(200, 25);
      repeat (50 + test_random.draw(100)) @(posedge ak_clk);
      #1 resync_hold = 1'b1;
      $display("[%0d] period %0d: hold raised with %0d beats queued or held", cycle, period,
               send_queue.size() + expected_queue.size());
      for (int count = 0; count < 60; count++) begin
        send_queue.push_back(strobe_beat(cn, 1'b0));
        if (count % 2 == 0) send_queue.push_back(strobe_beat(cn, 1'b1));
        for (int step = 0; step < period; step++) begin
          if (step == period - 1) strobe();
          else @(posedge ak_clk);
          if (count >= 40 && xlt_idle) idle_seen++;
        end
      end
      if (idle_seen == 0) fail($sformatf("never idle under strobes at period %0d", period));
      $display("[%0d] period %0d: idle in %0d of the last %0d cycles", cycle, period, idle_seen,
               20 * period);
      drain();
      #1 resync_hold = 1'b0;
      repeat (2 + test_random.draw(10)) @(posedge ak_clk);
    end
    if (idle_held_cycles == 0) fail("never idle with a tick or progress beat held");
    $display("[%0d] %0d idle cycles, %0d of them with a tick or progress beat held", cycle,
             idle_cycles, idle_held_cycles);
  endtask

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "table";
    $display("[0] ak_xlt test %s", test_case);
    #1 ak_rst_n = 1'b0;
    clear_model();
    repeat (3) @(posedge ak_clk);
    case (test_case)
      "sweep": test_sweep();
      default: begin
        #3 ak_rst_n = 1'b1;
        case (test_case)
          "table": test_table();
          "zone":  test_zone();
          "shadow": test_shadow();
          "swap":  test_swap();
          "pending": test_pending();
          "swap_lag": test_swap_lag();
          "swap_hold": test_swap_hold();
          "ecc":   test_ecc();
          "scrub": test_scrub();
          "reset": test_reset();
          "idle":  test_idle();
          "idle_strobes": test_idle_strobes();
          default: fail({"unknown case ", test_case});
        endcase
      end
    endcase
    drain();
    $display("[%0d] %0d beats, %0d clusters checked", cycle, received, clusters_checked);
    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
