// Clusterizer and mask load test
module tb_ak_clu_load;

  import ak_tb_pkg::print_random;

`include "ak_pdc_defs.vh"
`include "ak_front_defs.vh"

  localparam int LINKS = 16;
  localparam int WORDS = 8192;
  localparam int FIFO_WORDS = 64;
  localparam int HOT_LINK = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int period = 12;
  int crossings = 20000;
  int noisy_words = 1500;
  int cycle = 0;

  // Reference read count per link, checked only with +reads
  bit reads_mode = 1'b0;

  // Random source of the mask contents; every link has its own for its frames
  ak_tb_pkg::ak_tb_random mask_random;

  // Sixteen clusterizers on one mask
  logic [LINKS-1:0] prs_valid;
  logic [LINKS-1:0] prs_ready;
  logic [LINKS*AK_PITEM_W-1:0] prs_data;
  wire [LINKS-1:0] mask_req;
  wire [LINKS*13-1:0] mask_addr;
  wire [LINKS-1:0] mask_gnt;
  wire [LINKS-1:0] mask_rvalid;
  wire [LINKS*64-1:0] mask_rdata;
  wire [LINKS-1:0] mask_corr;
  wire [LINKS-1:0] mask_unc;
  wire mask_flush;
  wire [LINKS-1:0] lb_valid;
  logic [LINKS-1:0] lb_ready;
  wire [LINKS*AK_LBEAT_W-1:0] lb_data;
  wire [LINKS*3-1:0] masked_evt;
  wire [LINKS-1:0] clu_idle;

  logic tbl_req = 1'b0;
  logic tbl_we = 1'b0;
  logic [23:0] tbl_idx = '0;
  logic [63:0] tbl_wdata = '0;
  wire tbl_ack;
  wire [63:0] tbl_rdata;
  wire tbl_corr;
  wire tbl_unc;
  wire mask_ready;
  wire [3:0] corr_evt;
  wire [3:0] unc_evt;
  wire log_valid;
  wire [37:0] log_entry;
  logic scrub_enable = 1'b0;

  for (genvar l = 0; l < LINKS; l++) begin : g_clu
    ak_clu #(
        .LINK(l)
    ) u_clu (
        .ak_clk(clk),
        .ak_rst_n(rst_n),
        .ak_resync_hold(1'b0),
        .ak_prs_valid(prs_valid[l]),
        .ak_prs_ready(prs_ready[l]),
        .ak_prs_data(prs_data[l*AK_PITEM_W+:AK_PITEM_W]),
        .ak_mask_req(mask_req[l]),
        .ak_mask_addr(mask_addr[l*13+:13]),
        .ak_mask_gnt(mask_gnt[l]),
        .ak_mask_rvalid(mask_rvalid[l]),
        .ak_mask_rdata(mask_rdata[l*64+:64]),
        .ak_mask_corr(mask_corr[l]),
        .ak_mask_unc(mask_unc[l]),
        .ak_mask_flush(mask_flush),
        .ak_lb_valid(lb_valid[l]),
        .ak_lb_ready(lb_ready[l]),
        .ak_lb_data(lb_data[l*AK_LBEAT_W+:AK_LBEAT_W]),
        .ak_clu_masked_evt(masked_evt[l*3+:3]),
        .ak_clu_idle(clu_idle[l])
    );
  end

  ak_mon_mask u_mask (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_cn(12'd0),
      .ak_cfg_scrub_enable(scrub_enable),
      .ak_cfg_scrub_interval(16'd16),
      .ak_mask_req(mask_req),
      .ak_mask_addr(mask_addr),
      .ak_mask_gnt(mask_gnt),
      .ak_mask_rvalid(mask_rvalid),
      .ak_mask_rdata(mask_rdata),
      .ak_mask_corr(mask_corr),
      .ak_mask_unc(mask_unc),
      .ak_mask_flush(mask_flush),
      .ak_tbl_req(tbl_req),
      .ak_tbl_we(tbl_we),
      .ak_tbl_sel(3'd2),
      .ak_tbl_idx(tbl_idx),
      .ak_tbl_wdata(tbl_wdata),
      .ak_tbl_ack(tbl_ack),
      .ak_tbl_rdata(tbl_rdata),
      .ak_tbl_corr(tbl_corr),
      .ak_tbl_unc(tbl_unc),
      .ak_mask_ready(mask_ready),
      .ak_mask_corr_evt(corr_evt),
      .ak_mask_unc_evt(unc_evt),
      .ak_mask_log_valid(log_valid),
      .ak_mask_log(log_entry)
  );

  // Reference mask, by table index {device, column, row[7:6]}
  logic [63:0] mask_mem[WORDS];

  task automatic fail(input string reason);
    print_random();
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  // Count cycles; the mask is written clean, so no read may report an ECC error
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (corr_evt != 0 || unc_evt != 0)) fail("ECC event on a clean mask");
  end

  function automatic logic [AK_PITEM_W-1:0] pixel(input logic [11:0] c, input logic [5:0] dev,
                                                  input logic [4:0] col, input logic [7:0] row,
                                                  input logic [15:0] ph, input bit group);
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

  function automatic logic [AK_PITEM_W-1:0] frame_end(input logic [11:0] c);
    logic [AK_PITEM_W-1:0] it = '0;
    it[AK_PITEM_TYPE_LSB+:2] = AK_LBEAT_FRAME_END;
    it[AK_TOK_FIRST_LSB+:12] = c;
    it[AK_TOK_LAST_LSB+:12] = c;
    return it;
  endfunction

  // One link: frame FIFO model, reference clusterizer and output check
  class link_model;
    int link;
    bit group_mode;
    bit context_format;
    real mean;
    logic [AK_PITEM_W-1:0] items[$];
    int costs[$];
    int ends_at[$];
    int fifo_words;
    int peak_words;
    int overflows;
    int worst_end;
    logic [AK_LBEAT_W-1:0] expq[$];
    int exp_masked;
    int got_masked;
    int clusters;
    int frames;
    int exp_reads;
    int got_reads;
    ak_tb_pkg::ak_tb_random link_random;

    // Mask word of the pixel item before
    bit w_valid;
    logic [12:0] w_index;

    bit o_valid;
    logic [11:0] o_cn;
    logic [5:0] o_dev;
    logic [4:0] o_col;
    logic [7:0] o_row;
    int o_n;
    logic [15:0] o_ph;
    logic [3:0] o_hm;

    function new(int l, real m);
      link = l;
      group_mode = l[1];
      context_format = l[0];
      mean = m;
      link_random = new($sformatf("link%0d", l));
    endfunction

    function logic [AK_LBEAT_W-1:0] beat(input logic [11:0] c, input logic [5:0] dev, input logic [4:0] col,
                                         input logic [7:0] row, input logic [15:0] ph, input logic [3:0] hm);
      logic [AK_LBEAT_W-1:0] b = '0;
      b[AK_LBEAT_TYPE_LSB+:2] = AK_LBEAT_CLUSTER;
      b[AK_CLU_CN_LSB+:12] = c;
      b[AK_CLU_DEV_LSB+:6] = dev;
      b[AK_CLU_COL_LSB+:5] = col;
      b[AK_CLU_ROW_LSB+:8] = row;
      b[AK_CLU_PH_LSB+:16] = ph;
      b[AK_CLU_HMASK_LSB+:4] = hm;
      b[AK_CLU_LINK_LSB+:4] = 4'(link);
      return b;
    endfunction

    function void close_open();
      if (o_valid) expq.push_back(beat(o_cn, o_dev, o_col, o_row, o_ph, o_hm));
      o_valid = 0;
    endfunction

    // Expected beats of one item, from the interface reference
    function void model(input logic [AK_PITEM_W-1:0] it);
      logic [1:0] t = it[AK_PITEM_TYPE_LSB+:2];
      logic [11:0] c = it[AK_CLU_CN_LSB+:12];
      logic [5:0] dev = it[AK_CLU_DEV_LSB+:6];
      logic [4:0] col = it[AK_CLU_COL_LSB+:5];
      logic [7:0] row = it[AK_CLU_ROW_LSB+:8];
      logic [15:0] ph = it[AK_CLU_PH_LSB+:16];
      logic [63:0] word = mask_mem[{dev, col, row[7:6]}];
      if (t != AK_LBEAT_CLUSTER) begin
        logic [AK_LBEAT_W-1:0] b = '0;
        close_open();
        b[AK_LBEAT_TYPE_LSB+:2] = t;
        b[AK_TOK_W-1:0] = it[AK_TOK_W-1:0];
        b[AK_TOK_LINK_LSB+:4] = 4'(link);
        expq.push_back(b);
        return;
      end

      // Count a read unless the pixel item before lay in the same word. No mask word is written while
      // the links run, so no flush drops the word in between.
      if (!w_valid || w_index != {dev, col, row[7:6]}) exp_reads++;
      w_valid = 1;
      w_index = {dev, col, row[7:6]};

      if (it[AK_PITEM_GROUP_BIT]) begin
        logic [15:0] kept = 0;
        logic [3:0] hm = 0;
        for (int i = 0; i < 4; i++) begin
          if (ph[4*i+:4] != 0) begin
            if (word[int'(row[5:0])+i]) exp_masked++;
            else begin
              kept[4*i+:4] = ph[4*i+:4];
              hm[i] = 1;
            end
          end
        end
        close_open();
        if (hm != 0) expq.push_back(beat(c, dev, col, row, kept, hm));
        return;
      end

      if (word[row[5:0]]) begin
        exp_masked++;
        return;
      end
      if (o_valid && c == o_cn && dev == o_dev && col == o_col && int'(row) == int'(o_row) + o_n && o_n < 4) begin
        o_ph[4*o_n+:4] = ph[3:0];
        o_hm[o_n] = 1;
        o_n++;
        if (o_n == 4) close_open();
      end else begin
        close_open();
        o_valid = 1;
        o_cn = c;
        o_dev = dev;
        o_col = col;
        o_row = row;
        o_n = 1;
        o_ph = {12'd0, ph[3:0]};
        o_hm = 4'b0001;
      end
    endfunction

    function void push(input logic [AK_PITEM_W-1:0] it, input int cost);
      items.push_back(it);
      costs.push_back(cost);
      fifo_words += cost;
      model(it);
    endfunction

    // Commit the frame of crossing n at once, as the receiver does at its marker
    function void commit(input int n, input int now);
      int count = link_random.poisson(mean);
      int last_device = -1;
      for (int i = 0; i < count; i++) begin
        int device;
        int column;
        int extra;
        device = link * 4 + link_random.draw(4);
        column = link_random.draw(32);
        extra = (context_format && device != last_device) ? 1 : 0;
        last_device = device;
        if (group_mode) begin
          logic [15:0] pulses;
          logic [15:0] raw;
          logic [3:0] height_mask;
          int group;
          group = link_random.draw(64);
          do begin
            raw = 16'(link_random.next());
            height_mask = link_random.draw(2) ? 4'hF : 4'h7;
            pulses = raw & {4{height_mask}};
          end while (pulses == 0);
          push(pixel(12'(n), 6'(device), 5'(column), 8'(4 * group), pulses, 1), context_format ? 1 + extra : 2);
        end else begin
          int size;
          int row;
          size = 1 + link_random.draw(4);
          row = link_random.draw(256 - size);
          for (int k = 0; k < size; k++) begin
            int pulse;
            pulse = 1 + link_random.draw(15);
            push(pixel(12'(n), 6'(device), 5'(column), 8'(row + k), 16'(pulse), 0), 1 + (k == 0 ? extra : 0));
          end
        end
        clusters++;
      end
      push(frame_end(12'(n)), 1);
      ends_at.push_back(now);
      frames++;
      if (fifo_words > FIFO_WORDS) overflows++;
      if (fifo_words > peak_words) peak_words = fifo_words;
    endfunction
  endclass

  link_model links[LINKS];

  // Present items at one per cycle, as a parser at full rate
  always @(posedge clk) begin
    if (!rst_n) begin
      prs_valid <= '0;
    end else begin
      for (int l = 0; l < LINKS; l++) begin
        if (prs_valid[l] && prs_ready[l]) begin
          void'(links[l].items.pop_front());
          links[l].fifo_words -= links[l].costs.pop_front();
        end
        if (links[l].items.size() != 0) begin
          prs_valid[l] <= 1'b1;
          prs_data[l*AK_PITEM_W+:AK_PITEM_W] <= links[l].items[0];
        end else begin
          prs_valid[l] <= 1'b0;
        end
      end
    end
  end

  // Check every beat and the frame-end delay
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        links[l].got_masked += int'(masked_evt[l*3+:3]);
        if (lb_valid[l] && lb_ready[l]) begin
          automatic logic [AK_LBEAT_W-1:0] got = lb_data[l*AK_LBEAT_W+:AK_LBEAT_W];
          if (links[l].expq.size() == 0) fail($sformatf("link %0d: unexpected beat %h", l, got));
          if (got !== links[l].expq[0]) fail($sformatf("link %0d: beat %h, expected %h", l, got, links[l].expq[0]));
          void'(links[l].expq.pop_front());
          if (got[AK_LBEAT_TYPE_LSB+:2] == AK_LBEAT_FRAME_END) begin
            automatic int delay = cycle - links[l].ends_at.pop_front();
            if (delay > links[l].worst_end) links[l].worst_end = delay;
          end
        end
      end
    end
  end

  always @(posedge clk) lb_ready <= '1;

  // Count the reads of every link, and measure the wait of each read in the mask's port queue by bank and the
  // cycles each link is held back. The credit comes back two cycles after a request sent to an idle bank.
  int sent_at[LINKS][$];
  int sent_bank[LINKS][$];
  longint bank_reads[4];
  longint bank_wait[4];
  int bank_worst[4];
  longint bank_late[4];
  longint held[LINKS];
  int flushes;
  bit measure = 1'b0;
  bit traffic = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        if (mask_gnt[l]) begin
          automatic int wait_cycles = cycle - sent_at[l].pop_front() - 2;
          automatic int bank = sent_bank[l].pop_front();
          if (measure) begin
            bank_reads[bank]++;
            bank_wait[bank] += wait_cycles;
            if (wait_cycles > bank_worst[bank]) bank_worst[bank] = wait_cycles;
            if (wait_cycles > 3) bank_late[bank]++;
          end
        end
        if (mask_req[l]) begin
          links[l].got_reads++;
          sent_at[l].push_back(cycle);
          sent_bank[l].push_back(int'(mask_addr[l*13+11+:2]));
        end
        if (measure && prs_valid[l] && !prs_ready[l]) held[l]++;
      end
      if (traffic && mask_flush) flushes++;
    end
  end

  task automatic table_write(input logic [12:0] index, input logic [63:0] data);
    @(negedge clk);
    tbl_req = 1'b1;
    tbl_we = 1'b1;
    tbl_idx = {11'd0, index};
    tbl_wdata = data;
    do @(negedge clk); while (!tbl_ack);
    @(posedge clk);
    tbl_req <= 1'b0;
  endtask

  initial begin
    int start;
    int overflows = 0;
    int worst = 0;
    int read_mismatches = 0;
    mask_random = new("mask");
    if ($value$plusargs("period=%d", period)) $display("[load] period %0d", period);
    void'($value$plusargs("crossings=%d", crossings));
    reads_mode = $test$plusargs("reads");
    if (reads_mode) $display("[load] mask reads checked against the reference count");
    for (int l = 0; l < LINKS; l++) begin
      automatic real scale = real'(period) / 12.0;
      links[l] = new(l, scale * ((l == HOT_LINK) ? 27.0 / 16.0 : 9.0 / 16.0));
    end
    for (int i = 0; i < WORDS; i++) mask_mem[i] = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (mask_ready);
    $display("[load] sweep done at cycle %0d, writing %0d noisy words", cycle, noisy_words);
    for (int i = 0; i < noisy_words; i++) begin
      automatic logic [12:0] index = 13'(mask_random.next());
      automatic logic [63:0] word = 0;
      for (int k = 0; k < 64; k++) word[k] = mask_random.draw(100) < 5;
      mask_mem[index] = word;
      table_write(index, word);
    end
    scrub_enable = 1'b1;
    $display("[load] %0d crossings at period %0d, link means %.4f and %.4f (hot link %0d)", crossings, period,
             links[0].mean, links[HOT_LINK].mean, HOT_LINK);
    start = cycle;
    measure = 1'b1;
    for (int n = 0; n < crossings; n++) begin
      // Frames commit a few cycles after the next strobe, every link at once
      repeat (period) @(posedge clk);
      traffic = 1'b1;
      for (int l = 0; l < LINKS; l++) links[l].commit(n, cycle);
      if (n % 1000 == 999) $display("[load] crossing %0d, hot link backlog %0d words", n + 1, links[HOT_LINK].fifo_words);
    end
    for (int t = 0; t < 20000; t++) begin
      automatic bit busy = 0;
      for (int l = 0; l < LINKS; l++) busy |= links[l].expq.size() != 0 || links[l].items.size() != 0;
      if (!busy) break;
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    measure = 1'b0;
    for (int b = 0; b < 4; b++)
      $display("[load] bank %0d: %0d reads, %.3f per cycle, mean queue wait %.2f cycles, worst %0d, %0d waited over 3",
               b, bank_reads[b], real'(bank_reads[b]) / real'(cycle - start),
               real'(bank_wait[b]) / real'(bank_reads[b] > 0 ? bank_reads[b] : 1), bank_worst[b], bank_late[b]);
    for (int l = 0; l < LINKS; l++) begin
      if (links[l].expq.size() != 0 || links[l].items.size() != 0)
        fail($sformatf("link %0d did not drain: %0d items, %0d beats left", l, links[l].items.size(), links[l].expq.size()));
      if (links[l].got_masked != links[l].exp_masked)
        fail($sformatf("link %0d: %0d masked hits counted, expected %0d", l, links[l].got_masked, links[l].exp_masked));
      overflows += links[l].overflows;
      if (links[l].worst_end > worst) worst = links[l].worst_end;
      if (l == HOT_LINK || links[l].overflows != 0)
        $display("[load] link %0d: %0d frames, %0d clusters, peak %0d words, %0d overflows, worst frame end %0d cycles",
                 l, links[l].frames, links[l].clusters, links[l].peak_words, links[l].overflows, links[l].worst_end);
    end
    $display("[load] %0d cycles, %0d overflows of the %0d-word frame FIFO, worst frame-end delay %0d cycles", cycle - start,
             overflows, FIFO_WORDS, worst);
    if (overflows != 0) fail($sformatf("%0d frame FIFO overflows", overflows));

    // Compare each link's reads with the count from its stimulus
    if (reads_mode) begin
      if (flushes != 0) fail($sformatf("%0d mask flushes while the links ran, the count assumes none", flushes));
      for (int l = 0; l < LINKS; l++) begin
        if (links[l].got_reads != links[l].exp_reads) read_mismatches++;
        $display("[load] link %0d: %0d mask reads, %0d expected from the stimulus, held back %0d cycles", l,
                 links[l].got_reads, links[l].exp_reads, held[l]);
      end
      if (read_mismatches != 0) fail($sformatf("mask reads differ from the reference count on %0d links", read_mismatches));
    end
    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
