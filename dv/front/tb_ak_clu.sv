// Clusterizer unit test
module tb_ak_clu;

  import ak_tb_pkg::print_random;

`include "ak_pdc_defs.vh"
`include "ak_front_defs.vh"

  localparam int WATCHDOG = 600000;
  localparam int LINK = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic prs_valid = 1'b0;
  logic prs_ready;
  logic [AK_PITEM_W-1:0] prs_data = '0;
  logic mask_req;
  logic [12:0] mask_addr;
  logic mask_gnt = 1'b0;
  logic gnt_roll = 1'b0;
  logic mask_rvalid;
  logic [63:0] mask_rdata;
  logic mask_corr;
  logic mask_unc;
  logic mask_flush = 1'b0;
  logic lb_valid;
  logic lb_ready = 1'b0;
  logic [AK_LBEAT_W-1:0] lb_data;
  logic [2:0] masked_evt;
  logic resync_hold = 1'b0;
  logic clu_idle;

  ak_clu #(
      .LINK(LINK)
  ) u_dut (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_resync_hold(resync_hold),
      .ak_prs_valid(prs_valid),
      .ak_prs_ready(prs_ready),
      .ak_prs_data(prs_data),
      .ak_mask_req(mask_req),
      .ak_mask_addr(mask_addr),
      .ak_mask_gnt(mask_gnt),
      .ak_mask_rvalid(mask_rvalid),
      .ak_mask_rdata(mask_rdata),
      .ak_mask_corr(mask_corr),
      .ak_mask_unc(mask_unc),
      .ak_mask_flush(mask_flush),
      .ak_lb_valid(lb_valid),
      .ak_lb_ready(lb_ready),
      .ak_lb_data(lb_data),
      .ak_clu_masked_evt(masked_evt),
      .ak_clu_idle(clu_idle)
  );

  logic [AK_PITEM_W-1:0] inq[$];
  logic [AK_LBEAT_W-1:0] expq[$];
  logic [63:0] mask_mem[8192];
  int ecc_kind[8192];
  int valid_pct = 90;
  int ready_pct = 80;
  int gnt_pct = 60;
  int flush_pct = 0;
  bit flush_now = 1'b0;
  int cycle = 0;
  int exp_masked, got_masked, lookups, beats, clusters, cut_clusters, tokens, flagged;
  int pixel_items;

  // Reference read count, checked only with +reads
  bit reads_mode = 1'b0;
  int exp_reads;
  int reads_at[8192];
  int section_lookups, section_reads;
  int read_checks, read_mismatches;

  // Random sources: parser stream, mask port, mask contents, frames and the test sequence
  ak_tb_pkg::ak_tb_random stream_random;
  ak_tb_pkg::ak_tb_random port_random;
  ak_tb_pkg::ak_tb_random mask_random;
  ak_tb_pkg::ak_tb_random frames_random;
  ak_tb_pkg::ak_tb_random test_random;

  task automatic fail(input string reason);
    print_random();
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Drive the parser stream and the output backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      prs_valid <= 1'b0;
    end else begin
      automatic int valid_roll = stream_random.draw(100);
      automatic logic [63:0] junk = stream_random.next64();
      automatic int ready_roll = stream_random.draw(100);
      if (prs_valid && prs_ready) void'(inq.pop_front());
      if (!prs_valid || prs_ready) begin
        if (inq.size() != 0 && valid_roll < valid_pct) begin
          prs_valid <= 1'b1;
          prs_data  <= inq[0];
        end else begin
          prs_valid <= 1'b0;
          prs_data  <= AK_PITEM_W'(junk);
        end
      end
      lb_ready <= ready_roll < ready_pct;
    end
  end

  // Model mask port: queue each request, take it after a random delay, return the credit in the next
  // cycle and the data AK_MASK_ANSWER_DELAY cycles after the credit
  logic [2:0] rv_pipe;
  logic [63:0] rd_pipe[3];
  logic [1:0] fl_pipe[3];
  logic [63:0] idle_rdata;
  logic [12:0] port_queue[$];

  // Take at random, or with gnt_wait set, gnt_wait cycles after the item was queued in the clusterizer
  int gnt_wait = -1;
  int req_age[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_roll <= 1'b0;
      mask_gnt <= 1'b0;
      rv_pipe <= '0;
      port_queue.delete();
      req_age.delete();
    end else begin
      automatic int gnt_draw = port_random.draw(100);
      automatic logic [63:0] upset = 64'(port_random.next());
      automatic int flush_roll = port_random.draw(1000);
      automatic bit take = port_queue.size() != 0 && ((gnt_wait >= 0) ? req_age[0] >= gnt_wait : gnt_roll);
      gnt_roll <= gnt_draw < gnt_pct;
      idle_rdata <= 64'(port_random.next());
      mask_gnt <= take;
      rv_pipe <= {rv_pipe[1:0], take};
      rd_pipe[2] <= rd_pipe[1];
      rd_pipe[1] <= rd_pipe[0];
      fl_pipe[2] <= fl_pipe[1];
      fl_pipe[1] <= fl_pipe[0];
      if (mask_req && port_queue.size() >= AK_MASK_CREDITS)
        fail($sformatf("request %h beyond the %0d credits", mask_addr, AK_MASK_CREDITS));
      if (take) begin
        automatic logic [12:0] addr = port_queue.pop_front();
        void'(req_age.pop_front());
        lookups++;
        reads_at[addr]++;
        rd_pipe[0] <= ecc_kind[addr] == 2 ? mask_mem[addr] ^ upset : mask_mem[addr];
        fl_pipe[0] <= 2'(ecc_kind[addr]);
      end
      foreach (req_age[i]) req_age[i]++;
      if (u_dut.take_s1 && u_dut.issue_s1) req_age.push_back(0);
      if (mask_req) port_queue.push_back(mask_addr);
      mask_flush <= flush_now || (flush_roll < flush_pct);
    end
  end

  assign mask_rvalid = rv_pipe[AK_MASK_ANSWER_DELAY];
  assign mask_rdata = rv_pipe[AK_MASK_ANSWER_DELAY] ? rd_pipe[AK_MASK_ANSWER_DELAY] : idle_rdata;
  assign mask_corr = rv_pipe[AK_MASK_ANSWER_DELAY] && fl_pipe[AK_MASK_ANSWER_DELAY] == 2'd1;
  assign mask_unc = rv_pipe[AK_MASK_ANSWER_DELAY] && fl_pipe[AK_MASK_ANSWER_DELAY] == 2'd2;

  // Check every link beat against the model
  always @(posedge clk) begin
    if (rst_n) begin
      got_masked += int'(masked_evt);
      if (lb_valid && lb_ready) begin
        if (expq.size() == 0) fail($sformatf("unexpected beat %h", lb_data));
        if (lb_data !== expq[0]) fail($sformatf("beat %h, expected %h", lb_data, expq[0]));
        void'(expq.pop_front());
        beats++;
        if (lb_data[AK_LBEAT_TYPE_LSB+:2] == AK_LBEAT_CLUSTER) begin
          clusters++;
          if (lb_data[AK_CLU_CUT_BIT]) cut_clusters++;
          if (lb_data[AK_CLU_CORR_BIT] || lb_data[AK_CLU_UNC_BIT]) flagged++;
        end else begin
          tokens++;
        end
      end
    end
  end

  // Idle only under the hold, and never with a beat still owed
  int idle_cycles;
  always @(posedge clk) begin
    if (rst_n) begin
      if (clu_idle && !resync_hold) fail("idle without the resync hold");
      if (clu_idle && inq.size() == 0 && !prs_valid && expq.size() != 0)
        fail($sformatf("idle with %0d beats still owed", expq.size()));
      if (clu_idle) idle_cycles++;
    end
  end

  // Reference clusterizer, written from the interface reference
  bit o_valid;
  logic [11:0] o_cn;
  logic [5:0] o_dev;
  logic [4:0] o_col;
  logic [7:0] o_row;
  int o_n;
  logic [15:0] o_ph;
  logic [3:0] o_hm;
  bit o_corr, o_unc;

  function automatic logic [AK_LBEAT_W-1:0] cluster(input logic [11:0] c, input logic [5:0] dev,
                                                    input logic [4:0] col, input logic [7:0] row,
                                                    input logic [15:0] ph, input logic [3:0] hm, input bit cut,
                                                    input bit corr, input bit unc);
    logic [AK_LBEAT_W-1:0] b = '0;
    b[AK_LBEAT_TYPE_LSB+:2] = AK_LBEAT_CLUSTER;
    b[AK_CLU_CN_LSB+:12] = c;
    b[AK_CLU_DEV_LSB+:6] = dev;
    b[AK_CLU_COL_LSB+:5] = col;
    b[AK_CLU_ROW_LSB+:8] = row;
    b[AK_CLU_PH_LSB+:16] = ph;
    b[AK_CLU_HMASK_LSB+:4] = hm;
    b[AK_CLU_CUT_BIT] = cut;
    b[AK_CLU_CORR_BIT] = corr;
    b[AK_CLU_UNC_BIT] = unc;
    b[AK_CLU_LINK_LSB+:4] = 4'(LINK);
    return b;
  endfunction

  function automatic void close_open(input bit cut);
    if (o_valid) expq.push_back(cluster(o_cn, o_dev, o_col, o_row, o_ph, o_hm, cut, o_corr, o_unc));
    o_valid = 0;
  endfunction

  function automatic int word_index(input logic [5:0] dev, input logic [4:0] col, input logic [7:0] row);
    return int'({dev[1:0], dev[5:2], col, row[7:6]});
  endfunction

  // Word the clusterizer holds, as the model expects it: read by the last pixel item that found another word
  // or came after a flush, and kept through mask changes that no flush announced
  bit c_valid;
  int c_idx;
  logic [63:0] c_word;
  int c_kind;

  function automatic void use_word(input int idx);
    if (!c_valid || c_idx != idx) begin
      c_valid = 1;
      c_idx = idx;
      c_word = mask_mem[idx];
      c_kind = ecc_kind[idx];
    end
  endfunction

  // Count the mask reads at the clusterizer's input: a pixel item reads unless the pixel item before it lay
  // in its word and no flush came between them. A flush in the cycle of the item still makes it read.
  bit t_valid;
  int t_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid = 0;
    end else if (prs_valid && prs_ready && prs_data[AK_PITEM_TYPE_LSB+:2] == AK_LBEAT_CLUSTER) begin
      automatic int idx = word_index(prs_data[AK_CLU_DEV_LSB+:6], prs_data[AK_CLU_COL_LSB+:5],
                                     prs_data[AK_CLU_ROW_LSB+:8]);
      if (!t_valid || t_idx != idx || mask_flush) exp_reads++;
      t_valid = 1;
      t_idx = idx;
    end else if (mask_flush) begin
      t_valid = 0;
    end
  end

  function automatic void model_item(input logic [AK_PITEM_W-1:0] it);
    logic [1:0] t = it[AK_PITEM_TYPE_LSB+:2];
    logic [11:0] c = it[AK_CLU_CN_LSB+:12];
    logic [5:0] dev = it[AK_CLU_DEV_LSB+:6];
    logic [4:0] col = it[AK_CLU_COL_LSB+:5];
    logic [7:0] row = it[AK_CLU_ROW_LSB+:8];
    logic [15:0] ph = it[AK_CLU_PH_LSB+:16];
    if (t == AK_LBEAT_FRAME_END && it[AK_PITEM_QUIET_BIT]) begin
      close_open(0);
      return;
    end
    if (t != AK_LBEAT_CLUSTER) begin
      logic [AK_LBEAT_W-1:0] b = '0;
      close_open(t == AK_LBEAT_ERROR);
      b[AK_LBEAT_TYPE_LSB+:2] = t;
      b[AK_TOK_W-1:0] = it[AK_TOK_W-1:0];
      b[AK_TOK_LINK_LSB+:4] = 4'(LINK);
      expq.push_back(b);
      return;
    end
    pixel_items++;
    begin
      int idx = word_index(dev, col, row);
      bit corr;
      bit unc;
      use_word(idx);
      corr = c_kind == 1;
      unc = c_kind == 2;
      if (it[AK_PITEM_GROUP_BIT]) begin
        logic [15:0] kept = 0;
        logic [3:0] hm = 0;
        for (int i = 0; i < 4; i++) begin
          if (ph[4*i+:4] != 0) begin
            if (!unc && c_word[int'(row[5:0]) + i]) exp_masked++;
            else begin
              kept[4*i+:4] = ph[4*i+:4];
              hm[i] = 1;
            end
          end
        end
        close_open(0);
        if (hm != 0) expq.push_back(cluster(c, dev, col, row, kept, hm, 0, corr, unc));
      end else begin
        if (!unc && c_word[row[5:0]]) begin
          exp_masked++;
          return;
        end
        if (o_valid && c == o_cn && dev == o_dev && col == o_col && int'(row) == int'(o_row) + o_n && o_n < 4) begin
          o_ph[4*o_n+:4] = ph[3:0];
          o_hm[o_n] = 1;
          o_n++;
          o_corr |= corr;
          o_unc |= unc;
          // A full cluster can take no more hits, so it closes at its size
          if (o_n == 4) close_open(0);
        end else begin
          close_open(0);
          o_valid = 1;
          o_cn = c; o_dev = dev; o_col = col; o_row = row; o_n = 1;
          o_ph = {12'd0, ph[3:0]};
          o_hm = 4'b0001;
          o_corr = corr;
          o_unc = unc;
        end
      end
    end
  endfunction

  function automatic logic [AK_PITEM_W-1:0] hit(input logic [11:0] c, input logic [5:0] dev, input logic [4:0] col,
                                                input logic [7:0] row, input logic [15:0] ph, input bit group);
    logic [AK_PITEM_W-1:0] it = '0;
    it[AK_PITEM_TYPE_LSB+:2] = AK_LBEAT_CLUSTER;
    it[AK_PITEM_GROUP_BIT] = group;
    it[AK_CLU_CN_LSB+:12] = c;
    it[AK_CLU_DEV_LSB+:6] = dev;
    it[AK_CLU_COL_LSB+:5] = col;
    it[AK_CLU_ROW_LSB+:8] = row;
    it[AK_CLU_PH_LSB+:16] = ph;
    return it;
  endfunction

  function automatic logic [AK_PITEM_W-1:0] tok(input logic [1:0] t, input logic [11:0] first,
                                                input logic [11:0] last, input logic [15:0] cause);
    logic [AK_PITEM_W-1:0] it = '0;
    it[AK_PITEM_TYPE_LSB+:2] = t;
    it[AK_TOK_FIRST_LSB+:12] = first;
    it[AK_TOK_LAST_LSB+:12] = last;
    it[AK_TOK_CAUSE_LSB+:16] = cause;
    return it;
  endfunction

  task automatic push(input logic [AK_PITEM_W-1:0] it);
    inq.push_back(it);
    model_item(it);
  endtask

  // Fill the model mask; devices and columns are kept few so words are shared
  task automatic fill_mask(input int density_pct, input int corr_pct, input int unc_pct);
    for (int i = 0; i < 8192; i++) begin
      logic [63:0] w;
      int unc_roll;
      int corr_roll;
      w = 0;
      for (int k = 0; k < 64; k++) w[k] = mask_random.draw(100) < density_pct;
      mask_mem[i] = w;
      unc_roll = mask_random.draw(100);
      corr_roll = mask_random.draw(100);
      ecc_kind[i] = (unc_roll < unc_pct) ? 2 : (corr_roll < corr_pct) ? 1 : 0;
    end
  endtask

  // One frame of hits for crossing c
  task automatic frame(input logic [11:0] c, input bit group);
    int runs = frames_random.draw(6);
    for (int r = 0; r < runs; r++) begin
      logic [5:0] dev;
      logic [4:0] col;
      logic [7:0] row;
      logic [11:0] hc;
      int len;
      dev = 6'(frames_random.draw(6));
      col = 5'(frames_random.draw(4));
      row = 8'(frames_random.next());
      hc = (frames_random.draw(4) == 0) ? c - 1 : c;
      len = 1 + frames_random.draw(7);
      if (frames_random.draw(8) == 0) row = 8'd252;
      for (int k = 0; k < len; k++) begin
        if (group) begin
          logic [15:0] ph;
          logic [5:0] place;
          ph = 16'(frames_random.next());
          if (frames_random.draw(6) == 0) ph = 0;
          place = 6'(frames_random.next());
          push(hit(hc, dev, col, {place, 2'b00}, ph, 1));
        end else begin
          logic [15:0] ph;
          ph = 16'(frames_random.draw(16));
          push(hit(hc, dev, col, row, ph, 0));
          row = row + 8'((frames_random.draw(6) == 0) ? 2 : 1);
          if (frames_random.draw(12) == 0) col = col + 1;
        end
      end
      if (frames_random.draw(10) == 0) push(tok(AK_LBEAT_ERROR, c, c, 16'h0010));
    end
    if (frames_random.draw(8) == 0) push(tok(AK_LBEAT_RANGE, c - 3, c - 1, 16'h0003));
    push(tok(AK_LBEAT_FRAME_END, c, c, 16'h0000));
  endtask

  // Pulse the flush of a mask write, so the clusterizer drops its word
  task automatic flush_word();
    flush_now = 1'b1;
    @(posedge clk);
    flush_now = 1'b0;
    c_valid = 0;
  endtask

  task automatic drain();
    while (inq.size() != 0 || expq.size() != 0 || prs_valid) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    inq.delete();
    expq.delete();
    o_valid = 0;
    c_valid = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Reads of the items lost at the reset are unknown, so the count starts again here
    section_lookups = lookups;
    section_reads = exp_reads;
  endtask

  // Record a read count that differs from the reference; the test fails at its end
  function automatic void expect_reads(input string where, input int seen, input int expected);
    read_checks++;
    if (seen != expected) begin
      read_mismatches++;
      $display("[clu] %s: %0d mask reads, expected %0d", where, seen, expected);
    end
  endfunction

  // Compare the reads since the last comparison with the reference count
  function automatic void check_reads(input string where);
    expect_reads(where, lookups - section_lookups, exp_reads - section_reads);
    section_lookups = lookups;
    section_reads = exp_reads;
  endfunction

  task automatic report(input string where);
    drain();
    if (got_masked != exp_masked) fail($sformatf("%s: %0d masked hits counted, expected %0d", where, got_masked, exp_masked));
    if (reads_mode) check_reads(where);
    $display("[clu] %s: %0d beats, %0d clusters (%0d cut, %0d ECC flagged), %0d tokens, %0d masked, %0d lookups for %0d hits",
             where, beats, clusters, cut_clusters, flagged, tokens, got_masked, lookups, pixel_items);
  endtask

  // Take count items and return the cycles from the second to the last
  task automatic time_items(input int count, output int span);
    int first_cycle, last_cycle, taken;
    taken = 0;
    while (taken < count) begin
      @(posedge clk);
      if (prs_valid && prs_ready) begin
        if (taken == 1) first_cycle = cycle;
        last_cycle = cycle;
        taken++;
      end
    end
    span = last_cycle - first_cycle;
  endtask

  // One hit word per cycle from a cached mask word
  task automatic throughput();
    int span;
    drain();
    valid_pct = 100;
    ready_pct = 100;
    for (int k = 0; k < 200; k++) push(hit(12'd7, 6'd3, 5'd2, (k < 100) ? 8'(64 + (k % 60)) : 8'(64 + 4 * (k % 15)), 16'd5, k >= 100));
    push(tok(AK_LBEAT_FRAME_END, 12'd7, 12'd7, 16'h0));
    time_items(201, span);
    if (span > 201) fail($sformatf("200 cached hits took %0d cycles", span));
    $display("[clu] throughput: 200 cached hit words in %0d cycles", span);
  endtask

  // One hit word per cycle while every read is granted in the third cycle after it is queued: runs of four
  // hits and single groups that alternate between two words, so that each reads, then groups on one word that
  // share its read
  task automatic throughput_runs();
    int span, lookups_before;
    drain();
    valid_pct = 100;
    ready_pct = 100;
    gnt_wait = 2;
    lookups_before = lookups;
    for (int k = 0; k < 100; k++)
      push(hit(12'd7, 6'd3, 5'd2, 8'(((k / 4) % 2 == 0 ? 64 : 128) + 4 * ((k / 8) % 15) + k % 4), 16'd5, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd7, 12'd7, 16'h0));
    time_items(101, span);
    drain();
    expect_reads("throughput, 25 runs of four hits", lookups - lookups_before, 25);
    if (span > 101) fail($sformatf("100 hits in runs of four took %0d cycles", span));
    $display("[clu] throughput: 100 hits in runs of four, %0d reads, in %0d cycles", lookups - lookups_before, span);
    lookups_before = lookups;
    for (int k = 0; k < 100; k++) push(hit(12'd8, 6'd3, 5'd2, 8'((k % 2 == 0 ? 128 : 64) + 4 * (k % 15)), 16'd5, 1));
    push(tok(AK_LBEAT_FRAME_END, 12'd8, 12'd8, 16'h0));
    time_items(101, span);
    drain();
    expect_reads("throughput, 100 groups on two words in turn", lookups - lookups_before, 100);
    if (span > 101) fail($sformatf("100 groups on two words took %0d cycles", span));
    $display("[clu] throughput: 100 groups on two words in turn, %0d reads, in %0d cycles", lookups - lookups_before,
             span);
    lookups_before = lookups;
    for (int k = 0; k < 100; k++) push(hit(12'd9, 6'd3, 5'd2, 8'(128 + 4 * (k % 15)), 16'd5, 1));
    push(tok(AK_LBEAT_FRAME_END, 12'd9, 12'd9, 16'h0));
    time_items(101, span);
    drain();
    expect_reads("throughput, 100 groups on one word", lookups - lookups_before, 1);
    if (span > 101) fail($sformatf("100 groups on one word took %0d cycles", span));
    $display("[clu] throughput: 100 groups on one word, %0d reads, in %0d cycles", lookups - lookups_before, span);
    gnt_wait = -1;
  endtask

  // A quiet frame end closes the open cluster, so a hit of the next frame opens a new one, and is not sent on
  task automatic quiet_ends();
    logic [AK_PITEM_W-1:0] quiet = tok(AK_LBEAT_FRAME_END, 12'd11, 12'd11, 16'h0);
    quiet[AK_PITEM_QUIET_BIT] = 1'b1;
    drain();
    mask_mem[word_index(6'd1, 5'd2, 8'd20)] = '0;
    for (int k = 0; k < 20; k++) begin
      push(hit(12'd10, 6'd1, 5'd2, 8'(20 + 2 * (k % 10)), 16'd1, 0));
      push(hit(12'd10, 6'd1, 5'd2, 8'(21 + 2 * (k % 10)), 16'd2, 0));
      push(quiet);
      if (k % 2 == 0) push(quiet);
    end
    push(hit(12'd10, 6'd1, 5'd2, 8'd40, 16'd3, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd11, 12'd11, 16'h0));
    drain();
  endtask

  // One hit word per cycle when every item needs a new word
  task automatic throughput_misses();
    int span, lookups_before;
    drain();
    valid_pct = 100;
    ready_pct = 100;
    gnt_pct = 100;
    lookups_before = lookups;
    for (int k = 0; k < 200; k++) push(hit(12'd9, 6'(k % 64), 5'(k / 64), 8'(4 * (k % 16)), 16'h1111, 1));
    push(tok(AK_LBEAT_FRAME_END, 12'd9, 12'd9, 16'h0));
    time_items(201, span);
    drain();
    if (lookups - lookups_before != 200) fail($sformatf("%0d lookups for 200 words", lookups - lookups_before));
    if (span > 210) fail($sformatf("200 hits on distinct words took %0d cycles", span));
    $display("[clu] throughput: 200 hit words on distinct mask words in %0d cycles", span);
  endtask

  // Several clusters on one erroneous word sharing its read, against counts made by hand from the
  // interface reference
  task automatic read_cases();
    localparam logic [5:0] DEV = 6'd2;
    localparam logic [4:0] COL = 5'd3;
    int word = word_index(DEV, COL, 8'd64);
    int upper = word_index(DEV, COL, 8'd128);
    int lower = word_index(DEV, COL, 8'd0);
    int other = word_index(6'd9, 5'd0, 8'd0);
    int lookups_before;
    drain();
    valid_pct = 100;
    ready_pct = 70;
    gnt_pct = 50;
    for (int i = 0; i < 8192; i++) reads_at[i] = 0;
    lookups_before = lookups;
    mask_mem[word] = 64'h0000_0100_0000_0400;  // rows 74 and 104 masked
    mask_mem[upper] = 64'h0000_0000_0000_0001;
    mask_mem[lower] = 64'h8000_0000_0000_0000;  // row 63 masked
    mask_mem[other] = 64'h0;
    ecc_kind[word] = 1;
    ecc_kind[upper] = 2;
    ecc_kind[lower] = 0;
    ecc_kind[other] = 0;

    // Two clusters back to back on the word, another word, then a full run
    push(hit(12'd40, DEV, COL, 8'd70, 16'd1, 0));
    push(hit(12'd40, DEV, COL, 8'd71, 16'd2, 0));
    push(hit(12'd40, DEV, COL, 8'd73, 16'd3, 0));
    push(hit(12'd40, DEV, COL, 8'd74, 16'd4, 0));
    push(hit(12'd40, DEV, COL, 8'd75, 16'd5, 0));
    push(hit(12'd40, 6'd9, 5'd0, 8'd5, 16'd6, 0));
    for (int k = 0; k < 5; k++) push(hit(12'd40, DEV, COL, 8'(80 + k), 16'(7 + k), 0));

    // Runs across the 64-row blocks, one with the last row of its block masked
    for (int k = 0; k < 4; k++) push(hit(12'd40, DEV, COL, 8'(126 + k), 16'(1 + k), 0));
    for (int k = 0; k < 4; k++) push(hit(12'd40, DEV, COL, 8'(62 + k), 16'(5 + k), 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd40, 12'd40, 16'h0));

    // A run continued in the next frame, and one split by an error token
    push(hit(12'd41, DEV, COL, 8'd85, 16'd1, 0));
    push(hit(12'd41, DEV, COL, 8'd86, 16'd2, 0));
    push(tok(AK_LBEAT_ERROR, 12'd41, 12'd41, 16'h0010));
    push(hit(12'd41, DEV, COL, 8'd87, 16'd3, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd41, 12'd41, 16'h0));

    // Groups on the word and on the word above, one without a pulse height
    push(hit(12'd42, DEV, COL, 8'd64, 16'h1234, 1));
    push(hit(12'd42, DEV, COL, 8'd68, 16'h0500, 1));
    push(hit(12'd42, DEV, COL, 8'd72, 16'h0000, 1));
    push(hit(12'd42, DEV, COL, 8'd160, 16'h0011, 1));
    push(hit(12'd42, DEV, COL, 8'd100, 16'h7000, 1));
    push(tok(AK_LBEAT_FRAME_END, 12'd42, 12'd42, 16'h0));

    // A group without a pulse height reads its word like any other pixel item
    push(hit(12'd43, DEV, COL, 8'd0, 16'h0000, 1));
    push(hit(12'd43, DEV, COL, 8'd90, 16'd1, 0));
    push(hit(12'd43, DEV, COL, 8'd92, 16'h0000, 1));
    push(hit(12'd43, DEV, COL, 8'd96, 16'd2, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd43, 12'd43, 16'h0));

    // A mask write between two items on the word
    drain();
    flush_word();
    push(hit(12'd44, DEV, COL, 8'd97, 16'd3, 0));
    push(hit(12'd44, DEV, COL, 8'd98, 16'd4, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd44, 12'd44, 16'h0));

    // A resync hold between two items on the word
    drain();
    @(negedge clk);
    resync_hold = 1'b1;
    while (!clu_idle) @(posedge clk);
    @(negedge clk);
    resync_hold = 1'b0;
    push(hit(12'd45, DEV, COL, 8'd99, 16'd5, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd45, 12'd45, 16'h0));

    // The word turns uncorrectable with no write, as an upset does: the word held keeps masking row 74 and
    // flags corrected, and after a flush the new read masks nothing and flags uncorrectable
    drain();
    ecc_kind[word] = 2;
    push(hit(12'd46, DEV, COL, 8'd74, 16'd6, 0));
    push(hit(12'd46, DEV, COL, 8'd75, 16'd7, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd46, 12'd46, 16'h0));
    drain();
    flush_word();
    push(hit(12'd47, DEV, COL, 8'd74, 16'd8, 0));
    push(hit(12'd47, DEV, COL, 8'd75, 16'd9, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd47, 12'd47, 16'h0));

    // A reset drops the word
    drain();
    do_reset();
    push(hit(12'd48, DEV, COL, 8'd80, 16'd10, 0));
    push(tok(AK_LBEAT_FRAME_END, 12'd48, 12'd48, 16'h0));
    drain();
    expect_reads("reads, corrected word", reads_at[word], 8);
    expect_reads("reads, uncorrectable word above it", reads_at[upper], 2);
    expect_reads("reads, word below it", reads_at[lower], 2);
    expect_reads("reads, word of another device", reads_at[other], 1);
    expect_reads("reads, all words", lookups - lookups_before, 13);
    $display("[clu] reads: corrected word read %0d times by its clusters, %0d reads in all", reads_at[word],
             lookups - lookups_before);
  endtask

  // Resync hold in the middle of traffic: idle once every item has left
  task automatic resync_cases(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      int waited = 0;
      int frames;
      int lead;
      int tail;
      valid_pct = 50 + test_random.draw(51);
      ready_pct = 30 + test_random.draw(71);
      gnt_pct = 20 + test_random.draw(81);
      frames = 1 + test_random.draw(4);
      for (int f = 0; f < frames; f++) begin
        bit group;
        group = test_random.draw(3) == 0;
        frame(12'(100 + f), group);
      end
      lead = test_random.draw(20);
      repeat (lead) @(posedge clk);
      @(negedge clk);
      resync_hold = 1'b1;
      while (inq.size() != 0 || prs_valid) @(posedge clk);
      while (!clu_idle) begin
        @(posedge clk);
        if (++waited > 300) fail($sformatf("no idle %0d cycles after the last item, %0d beats owed", waited, expq.size()));
      end
      if (expq.size() != 0) fail("idle before every beat left");
      tail = test_random.draw(10);
      repeat (tail) @(posedge clk);
      @(negedge clk);
      resync_hold = 1'b0;
      @(negedge clk);
      if (clu_idle) fail("idle after the hold fell");
    end
    $display("[clu] resync: %0d holds drained to idle, %0d idle cycles", rounds, idle_cycles);
  endtask

  initial begin
    stream_random = new("stream");
    port_random = new("port");
    mask_random = new("mask");
    frames_random = new("frames");
    test_random = new("test");
    reads_mode = $test$plusargs("reads");
    if (reads_mode) $display("[clu] mask reads checked against the reference count");
    fill_mask(8, 5, 3);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    $display("[clu] directed joins and closes");
    for (int i = 0; i < 8192; i++) ecc_kind[i] = 0;
    mask_mem[word_index(6'd1, 5'd1, 8'd10)] = 64'h0000_0000_0000_0800;  // row 11 masked
    push(hit(12'd5, 6'd1, 5'd1, 8'd8, 16'd1, 0));
    push(hit(12'd5, 6'd1, 5'd1, 8'd9, 16'd2, 0));
    push(hit(12'd5, 6'd1, 5'd1, 8'd10, 16'd3, 0));
    push(hit(12'd5, 6'd1, 5'd1, 8'd11, 16'd4, 0));
    push(hit(12'd5, 6'd1, 5'd1, 8'd12, 16'd5, 0));
    push(hit(12'd5, 6'd1, 5'd1, 8'd13, 16'd6, 0));
    push(hit(12'd5, 6'd1, 5'd1, 8'd14, 16'd7, 0));
    push(hit(12'd5, 6'd1, 5'd1, 8'd15, 16'd8, 0));
    push(hit(12'd5, 6'd1, 5'd1, 8'd16, 16'd9, 0));
    push(hit(12'd6, 6'd1, 5'd1, 8'd17, 16'd1, 0));
    push(tok(AK_LBEAT_ERROR, 12'd6, 12'd6, 16'h8));
    push(hit(12'd6, 6'd1, 5'd1, 8'd255, 16'd1, 0));
    push(hit(12'd6, 6'd1, 5'd1, 8'd0, 16'd1, 0));
    push(hit(12'd6, 6'd1, 5'd1, {6'd3, 2'b00}, 16'h1230, 1));
    push(hit(12'd6, 6'd1, 5'd1, {6'd2, 2'b00}, 16'h0f00, 1));
    push(tok(AK_LBEAT_FRAME_END, 12'd6, 12'd6, 16'h0));
    report("directed");
    if (reads_mode) begin
      read_cases();
      report("reads");
      throughput_runs();
    end else begin
      throughput();
    end
    report("throughput");
    throughput_misses();
    report("throughput with misses");
    if (!reads_mode) begin
      quiet_ends();
      report("quiet frame ends");
    end

    $display("[clu] random frames with a random mask");
    fill_mask(8, 5, 3);
    for (int i = 0; i < 3000; i++) begin
      bit group;
      valid_pct = 30 + test_random.draw(71);
      ready_pct = 20 + test_random.draw(81);
      gnt_pct = 20 + test_random.draw(81);
      group = test_random.draw(3) == 0;
      frame(12'(i), group);
      if (i % 200 == 199) begin
        // Change the mask while idle and tell the cache
        drain();
        if (reads_mode) check_reads($sformatf("random frames to %0d", i));
        fill_mask(15, 10, 5);
        flush_word();
      end
      if (i % 500 == 250) begin
        int lead;
        lead = test_random.draw(30);
        repeat (lead) @(posedge clk);
        do_reset();
        got_masked = exp_masked;
      end
    end
    report("random");

    $display("[clu] random flushes on an unchanged mask");
    flush_pct = 50;
    for (int i = 0; i < 1500; i++) begin
      bit group;
      valid_pct = 50 + test_random.draw(51);
      ready_pct = 50 + test_random.draw(51);
      group = test_random.draw(3) == 0;
      frame(12'(i), group);
    end
    report("flushes");
    resync_cases(40);
    report("resync");
    if (cut_clusters < 50 || flagged < 50 || lookups >= pixel_items || clusters < 5000)
      fail("coverage too low");
    if (reads_mode) begin
      $display("[clu] mask reads: %0d of %0d counts differ from the reference", read_mismatches, read_checks);
      if (read_mismatches != 0 || read_checks == 0)
        fail($sformatf("mask reads differ from the reference count in %0d of %0d checks", read_mismatches, read_checks));
    end
    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
