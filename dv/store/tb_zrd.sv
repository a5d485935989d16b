// Zone reader testbench
module tb_zrd;

  import ak_tb_pkg::ak_tb_random;
  import ak_tb_pkg::print_random;

  `include "ak_pdc_defs.vh"
  `include "ak_secded.vh"
  `include "tb_store_lib.svh"

  localparam int NB = AK_BANKS;
  localparam int NZ = AK_ZONES;
  localparam int AW = AK_BANK_ADDR_W;
  localparam longint WATCHDOG = 4_000_000;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  logic [7:0] cfg_starve = AK_DEFAULT_STARVE;

  always #5 ak_clk = ~ak_clk;

  // Descriptor stream
  logic desc_valid = 1'b0;
  wire desc_ready;
  logic [63:0] desc = '0;
  logic [AK_CN_W-1:0] desc_cn = '0;
  logic desc_resync = 1'b0;
  logic resync_close = 1'b0;
  logic resync_finish = 1'b0;
  wire zrd_idle;

  // Store ports
  wire [NB-1:0] zrd_req;
  wire [NB-1:0] zrd_we;
  wire [NB*AW-1:0] zrd_addr;
  wire [NB*64-1:0] zrd_wdata;
  wire [NB-1:0] zrd_gnt;
  wire [NB-1:0] zrd_rvalid;
  wire [NB*64-1:0] zrd_rdata;
  wire [NB-1:0] zrd_corr;
  wire [NB-1:0] zrd_unc;
  logic [NB-1:0] l1_req = '0;
  logic [NB*AW-1:0] l1_addr = '0;
  wire [NB-1:0] l1_gnt;
  wire [NB-1:0] l1_rvalid;
  wire [NB*64-1:0] l1_rdata;
  wire [NB-1:0] l1_corr;
  wire [NB-1:0] l1_unc;
  wire [NB-1:0] wrq_gnt;
  wire [NB-1:0] wrq_rvalid;
  wire [NB*64-1:0] wrq_rdata;
  wire [NB-1:0] wrq_corr;
  wire [NB-1:0] wrq_unc;
  wire [NB-1:0] fl_gnt;
  wire [NB-1:0] fl_rvalid;
  wire [NB*64-1:0] fl_rdata;
  wire [NB-1:0] fl_corr;
  wire [NB-1:0] fl_unc;
  wire sto_ecc_corr;
  wire sto_ecc_unc;
  wire sto_log_valid;
  wire [37:0] sto_log;

  // Zone outputs and events
  wire [NZ-1:0] zone_tvalid;
  logic [NZ-1:0] zone_tready = '0;
  wire [NZ*64-1:0] zone_tdata;
  wire [NZ-1:0] zone_tlast;
  wire [NB-1:0] zrd_bank;
  wire done_valid;
  wire [AK_CN_W-1:0] done_cn;
  wire badlink_valid;
  wire zrd_ecc_corr;
  wire zrd_ecc_unc;
  wire zrd_log_valid;
  wire [37:0] zrd_log;

  ak_sto u_sto (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(12'd0),
      .ak_cfg_starve(cfg_starve),
      .ak_cfg_scrub_enable(1'b0),
      .ak_cfg_scrub_interval(AK_DEFAULT_SCRUB_INTERVAL),
      .ak_zrd_req(zrd_req),
      .ak_zrd_we(zrd_we),
      .ak_zrd_addr(zrd_addr),
      .ak_zrd_wdata(zrd_wdata),
      .ak_zrd_gnt(zrd_gnt),
      .ak_zrd_rvalid(zrd_rvalid),
      .ak_zrd_rdata(zrd_rdata),
      .ak_zrd_corr(zrd_corr),
      .ak_zrd_unc(zrd_unc),
      .ak_wrq_req(4'b0),
      .ak_wrq_we(4'b0),
      .ak_wrq_addr('0),
      .ak_wrq_wdata('0),
      .ak_wrq_gnt(wrq_gnt),
      .ak_wrq_rvalid(wrq_rvalid),
      .ak_wrq_rdata(wrq_rdata),
      .ak_wrq_corr(wrq_corr),
      .ak_wrq_unc(wrq_unc),
      .ak_fl_req(4'b0),
      .ak_fl_we(4'b0),
      .ak_fl_addr('0),
      .ak_fl_wdata('0),
      .ak_fl_gnt(fl_gnt),
      .ak_fl_rvalid(fl_rvalid),
      .ak_fl_rdata(fl_rdata),
      .ak_fl_corr(fl_corr),
      .ak_fl_unc(fl_unc),
      .ak_l1_req(l1_req),
      .ak_l1_we(4'b0),
      .ak_l1_addr(l1_addr),
      .ak_l1_wdata('0),
      .ak_l1_gnt(l1_gnt),
      .ak_l1_rvalid(l1_rvalid),
      .ak_l1_rdata(l1_rdata),
      .ak_l1_corr(l1_corr),
      .ak_l1_unc(l1_unc),
      .ak_sto_ecc_corr(sto_ecc_corr),
      .ak_sto_ecc_unc(sto_ecc_unc),
      .ak_sto_log_valid(sto_log_valid),
      .ak_sto_log(sto_log)
  );

  ak_zrd dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_desc_valid(desc_valid),
      .ak_desc_ready(desc_ready),
      .ak_desc(desc),
      .ak_desc_cn(desc_cn),
      .ak_desc_resync(desc_resync),
      .ak_zrd_req(zrd_req),
      .ak_zrd_we(zrd_we),
      .ak_zrd_addr(zrd_addr),
      .ak_zrd_wdata(zrd_wdata),
      .ak_zrd_gnt(zrd_gnt),
      .ak_zrd_rvalid(zrd_rvalid),
      .ak_zrd_rdata(zrd_rdata),
      .ak_zrd_corr(zrd_corr),
      .ak_zrd_unc(zrd_unc),
      .ak_zone_tvalid(zone_tvalid),
      .ak_zone_tready(zone_tready),
      .ak_zone_tdata(zone_tdata),
      .ak_zone_tlast(zone_tlast),
      .ak_zrd_bank(zrd_bank),
      .ak_zrd_done_valid(done_valid),
      .ak_zrd_done_cn(done_cn),
      .ak_zrd_badlink_valid(badlink_valid),
      .ak_zrd_ecc_corr(zrd_ecc_corr),
      .ak_zrd_ecc_unc(zrd_ecc_unc),
      .ak_zrd_log_valid(zrd_log_valid),
      .ak_zrd_log(zrd_log),
      .ak_resync_close(resync_close),
      .ak_resync_finish(resync_finish),
      .ak_zrd_idle(zrd_idle)
  );

  // One crossing as the writer would leave it
  typedef struct {
    int cn;
    int count;
    logic [9:0] flags;
    logic resync;
    int pages[$];
    logic [63:0] desc;
  } crossing_t;

  crossing_t batch[$];
  bit page_used[AK_PAGES];

  // Expected streams
  logic [63:0] exp_beat[NZ][$];
  int exp_done_cn[$];
  bit exp_done_bad[$];
  bit exp_done_resync[$];
  logic [37:0] exp_log[$];

  // Settings
  real ready_p = 1.0;
  real desc_p = 1.0;
  int idle_cycles = 0;
  int strobe_period = 0;
  int strobe_from = 0;
  int finish_after = -1;
  int owed = 0;
  bit close_before = 1'b0;
  bit finish_before = 1'b0;
  real l1_load = 0.0;
  real single_p = 0.0;
  real double_p = 0.0;
  real badlink_p = 0.0;
  int empty_pct = 15;
  int max_records = 120;

  int cycle = 0;
  int next_cn = 0;
  longint beats_seen = 0;
  longint records_seen = 0;
  int crossings_done = 0;
  int badlinks_done = 0;
  int stale_done = 0;
  int first_grant = -1;
  int last_grant = -1;
  longint grant_count = 0;
  int desc_sent = 0;
  int ecc_pulses = 0;
  bit desc_ready_seen = 1'b0;
  logic [NB-1:0] l1_gnt_seen = '0;

  // Random sources: chains, descriptor valid, zone ready, trigger reads and the test sequence
  ak_tb_random chain_random = new("chains");
  ak_tb_random descriptor_random = new("descriptor");
  ak_tb_random ready_random = new("ready");
  ak_tb_random l1_random = new("l1");
  ak_tb_random test_random = new("test");

  function automatic bit chance(ak_tb_random source, real p);
    return source.draw(1000000) < int'(p * 1_000_000.0);
  endfunction

  function automatic logic [71:0] mem_word(int b, int a);
    case (b)
      0: return u_sto.u_bank[0].u_ram.mem[a];
      1: return u_sto.u_bank[1].u_ram.mem[a];
      2: return u_sto.u_bank[2].u_ram.mem[a];
      default: return u_sto.u_bank[3].u_ram.mem[a];
    endcase
  endfunction

  task automatic mem_write(int b, int a, logic [71:0] code);
    case (b)
      0: u_sto.u_bank[0].u_ram.mem[a] = code;
      1: u_sto.u_bank[1].u_ram.mem[a] = code;
      2: u_sto.u_bank[2].u_ram.mem[a] = code;
      default: u_sto.u_bank[3].u_ram.mem[a] = code;
    endcase
  endtask

  function automatic int bank_of(int page);
    return page >> AK_PAGE_IDX_W;
  endfunction

  function automatic int word_of(int page, int slot);
    return ((page % (1 << AK_PAGE_IDX_W)) << AK_SLOT_W) | slot;
  endfunction

  // Build a chain in the banks and queue the expected outputs
  task automatic build_crossing(int count, int bad_page);
    crossing_t c;
    int npages;
    int prev;
    logic [63:0] rec;
    logic [71:0] code;
    c.cn = next_cn;
    next_cn = (next_cn + 1 + chain_random.draw(3)) % (1 << AK_CN_W);
    c.count = count;
    c.flags = 10'(chain_random.next());
    c.resync = (chain_random.draw(8) == 0);
    npages = (count + 3) / 4;
    c.pages.delete();
    for (int k = 0; k < npages; k++) begin
      int p;
      do p = chain_random.draw(AK_PAGES); while (page_used[p]);
      page_used[p] = 1'b1;
      c.pages.push_back(p);
    end
    for (int k = 0; k < npages; k++) begin
      int slots;
      slots = (k == 0) ? ((count - 1) % 4) + 1 : 4;
      for (int s = 0; s < slots; s++) begin
        int link;
        link = (k + 1 < npages) ? c.pages[k+1] : chain_random.draw(AK_PAGES);
        rec = chain_random.next64();
        rec[AK_REC_LINK_LSB+:AK_PAGE_W] = 12'(link);
        code = tb_encode(rec);
        if (k == bad_page && s == 0) begin
          int i;
          i = chain_random.draw(72);
          code[i] = ~code[i];
          code[(i+1+chain_random.draw(71))%72] ^= 1'b1;
        end else if (chance(chain_random, single_p)) begin
          code[chain_random.draw(72)] ^= 1'b1;
        end else if (chance(chain_random, double_p) && !(s == 0 && k >= 1 && k + 1 < npages)) begin
          int i;
          i = chain_random.draw(72);
          code[i] = ~code[i];
          code[(i+1+chain_random.draw(71))%72] ^= 1'b1;
        end
        mem_write(bank_of(c.pages[k]), word_of(c.pages[k], s), code);
      end
    end
    prev   = (npages > 1) ? c.pages[1] : ((npages == 1) ? c.pages[0] : 0);
    c.desc = '0;
    if (npages > 0) begin
      c.desc[AK_DESC_HEAD_LSB+:AK_PAGE_W] = 12'(c.pages[npages-1]);
      c.desc[AK_DESC_TAIL_LSB+:AK_PAGE_W] = 12'(c.pages[0]);
      c.desc[AK_DESC_PREV_LSB+:AK_PAGE_W] = 12'(prev);
    end else begin
      c.desc[AK_DESC_HEAD_LSB+:AK_PAGE_W] = 12'(chain_random.next());
      c.desc[AK_DESC_TAIL_LSB+:AK_PAGE_W] = 12'(chain_random.next());
      c.desc[AK_DESC_PREV_LSB+:AK_PAGE_W] = 12'(chain_random.next());
    end
    c.desc[AK_DESC_COUNT_LSB+:AK_COUNT_W] = 14'(count);
    c.desc[AK_DESC_FLAGS_LSB+:AK_DESC_FLAGS_W] = c.flags;
    c.desc[AK_DESC_CNHI_LSB+:2] = 2'(c.cn >> AK_CID_W);
    c.desc[AK_DESC_VALID_BIT] = 1'b1;
    batch.push_back(c);
  endtask

  // Expected zone streams of one crossing, from the chain in the banks
  task automatic expect_crossing(crossing_t c);
    int zcount[NZ];
    bit any_corr;
    bit any_unc;
    bit bad;
    int npages;
    logic [63:0] mark;
    for (int z = 0; z < NZ; z++) zcount[z] = 0;
    any_corr = 1'b0;
    any_unc = 1'b0;
    bad = 1'b0;
    npages = c.pages.size();
    for (int k = 0; k < npages && !bad; k++) begin
      int slots;
      slots = (k == 0) ? ((c.count - 1) % 4) + 1 : 4;
      for (int s = 0; s < slots; s++) begin
        logic [63:0] rec;
        bit corr;
        bit unc;
        logic [63:0] beat;
        int zone;
        int b;
        int a;
        b = bank_of(c.pages[k]);
        a = word_of(c.pages[k], s);
        tb_decode(mem_word(b, a), rec, corr, unc);
        beat = '0;
        beat[63:62] = AK_ZBEAT_RECORD;
        beat[61:52] = 10'(c.cn);
        beat[51:37] = rec[AK_REC_X_LSB+:15];
        beat[36:22] = rec[AK_REC_Y_LSB+:15];
        beat[21] = rec[AK_REC_Z_BIT];
        beat[20:17] = rec[AK_REC_ZONE_LSB+:4];
        beat[16] = rec[AK_REC_CUT_BIT];
        beat[15] = corr;
        beat[14] = unc;
        zone = rec[AK_REC_ZONE_LSB+:3];
        exp_beat[zone].push_back(beat);
        zcount[zone]++;
        if (rec[AK_REC_ZONE_LSB+3]) begin
          exp_beat[(zone+1)%NZ].push_back(beat);
          zcount[(zone+1)%NZ]++;
        end
        any_corr |= corr;
        any_unc |= unc;
        if (corr || unc)
          exp_log.push_back({2'b00, 2'(b), 12'(a), AK_SRC_ZRD, unc ? 5'd9 : 5'd8, 12'(c.cn)});
        if (s == 0 && k >= 1 && k + 1 < npages && unc) bad = 1'b1;
      end
    end
    for (int z = 0; z < NZ; z++) begin
      mark = '0;
      mark[63:62] = AK_ZBEAT_END;
      mark[61:52] = 10'(c.cn);
      mark[51:38] = 14'(zcount[z]);
      mark[37:22] = {3'b0, c.resync, 2'b0, c.flags | {any_unc, any_corr, 8'b0}};
      exp_beat[z].push_back(mark);
    end
    exp_done_cn.push_back(c.cn);
    exp_done_bad.push_back(bad);
    exp_done_resync.push_back(c.resync);
  endtask

  // Chains and expected streams are prepared in one process
  int spec_count[$];
  int spec_bad[$];
  bit prepare_build = 1'b1;
  bit prepare_busy = 1'b0;
  event prepare;

  always begin
    @(prepare);
    if (prepare_build) begin
      batch.delete();
      foreach (spec_count[n]) build_crossing(spec_count[n], spec_bad[n]);
    end
    foreach (batch[n]) expect_crossing(batch[n]);
    spec_count.delete();
    spec_bad.delete();
    desc_sent = 0;
    prepare_busy = 1'b0;
  end

  task automatic make_batch(bit build);
    prepare_build = build;
    prepare_busy  = 1'b1;
    ->prepare;
    wait (!prepare_busy);
  endtask

  task automatic add_crossing(int count, int bad);
    spec_count.push_back(count);
    spec_bad.push_back(bad);
  endtask

  task automatic finish_batch(string label);
    int start;
    start = cycle;
    while (!(desc_sent == batch.size() && expected_empty())) begin
      step();
      if (cycle - start > 200000) tb_fail({"batch did not finish: ", label});
    end
  endtask

  function automatic int pick_count();
    int r;
    r = test_random.draw(100);
    if (r < empty_pct) return 0;
    if (r < empty_pct + 25) return 1 + test_random.draw(4);
    if (r < 85) return 5 + test_random.draw(36);
    return 41 + test_random.draw(max_records - 40);
  endfunction

  // Drive, settle and check every cycle
  event sampled;

  always begin
    @(negedge ak_clk);
    drive();
    #4;
    sample ();
    ->sampled;
  end

  task automatic step();
    @(sampled);
  endtask

  task automatic drive();
    if (!ak_rst_n) return;
    if (desc_valid && desc_ready_seen) begin
      desc_valid = 1'b0;
      desc_sent++;
    end
    if (!desc_valid && desc_sent < batch.size() && (strobe_period == 0 || desc_sent < strobe_from ||
        cycle % strobe_period == 0) && chance(descriptor_random, desc_p)) begin
      desc_valid = 1'b1;
      desc = batch[desc_sent].desc;
      desc_cn = 12'(batch[desc_sent].cn);
      desc_resync = batch[desc_sent].resync;
    end
    for (int z = 0; z < NZ; z++) zone_tready[z] = chance(ready_random, ready_p);

    // Raise the step 4 level once the crossings of step 3 have been offered, as the sequencer
    // does once the writer is idle
    if (!resync_close) resync_finish = 1'b0;
    else if (!desc_valid && desc_sent >= (finish_after < 0 ? batch.size() : finish_after))
      resync_finish = 1'b1;
    for (int b = 0; b < NB; b++) begin
      if (l1_req[b] && l1_gnt_seen[b]) l1_req[b] = 1'b0;
      if (!l1_req[b] && chance(l1_random, l1_load)) begin
        l1_req[b] = 1'b1;
        l1_addr[b*AW+:AW] = AW'(l1_random.next());
      end
    end
  endtask

  task automatic sample ();
    cycle++;
    if (cycle > WATCHDOG) tb_fail("watchdog expired");
    desc_ready_seen = desc_valid && desc_ready;
    l1_gnt_seen = l1_gnt;
    if (!ak_rst_n) begin
      owed = 0;
      close_before = 1'b0;
      finish_before = 1'b0;
      return;
    end

    // Zone beats
    for (int z = 0; z < NZ; z++) begin
      if (zone_tvalid[z] && zone_tready[z]) begin
        logic [63:0] beat;
        beat = zone_tdata[z*64+:64];
        if (exp_beat[z].size() == 0) tb_fail($sformatf("zone %0d: unexpected beat %h", z, beat));
        if (beat !== exp_beat[z][0])
          tb_fail($sformatf("zone %0d: beat %h, expected %h", z, beat, exp_beat[z][0]));
        if (zone_tlast[z] !== (beat[63:62] == AK_ZBEAT_END))
          tb_fail($sformatf("zone %0d: TLAST %b on beat %h", z, zone_tlast[z], beat));
        void'(exp_beat[z].pop_front());
        beats_seen++;
        if (beat[63:62] == AK_ZBEAT_RECORD) records_seen++;
      end
      if (!zone_tvalid[z] && zone_tdata[z*64+:64] !== 64'h0)
        tb_fail("zone data not zero while idle");
    end

    // Idle exactly once both levels have been seen and every crossing taken before the step 4
    // level was seen has finished
    if (zrd_idle !== (close_before && resync_close && finish_before && owed == 0))
      tb_fail($sformatf("idle %b with close %b, step 4 %b and %0d crossings of step 3 unfinished",
                        zrd_idle, resync_close, finish_before, owed));
    if (zrd_idle) idle_cycles++;

    // Finished crossings, reported unless closed by a resync and finished after the close level
    // fell. The unit's own finish pulse only times the check.
    if (dut.done_valid_q) begin
      bit report;
      if (exp_done_cn.size() == 0) tb_fail("unexpected finished crossing");
      report = !(exp_done_resync[0] && !resync_close);
      if (done_valid !== report)
        tb_fail($sformatf("crossing %0d: finish reported %b, expected %b", exp_done_cn[0], done_valid,
                          report));
      if (done_cn !== 12'(exp_done_cn[0]))
        tb_fail($sformatf("finished crossing %0d, expected %0d", done_cn, exp_done_cn[0]));
      if (badlink_valid !== (exp_done_bad[0] && report))
        tb_fail($sformatf(
                "crossing %0d: bad link %b, expected %b", done_cn, badlink_valid, exp_done_bad[0]));
      if (exp_done_bad[0]) badlinks_done++;
      if (!report) stale_done++;
      void'(exp_done_cn.pop_front());
      void'(exp_done_bad.pop_front());
      void'(exp_done_resync.pop_front());
      crossings_done++;
      if (owed != 0) owed--;
    end else if (done_valid || badlink_valid) begin
      tb_fail("finish reported without a finished crossing");
    end

    // Count the crossings taken before the step 4 level was seen
    if (desc_ready_seen && !finish_before) owed++;
    close_before  = resync_close;
    finish_before = resync_finish;

    // ECC results of the walk
    if (zrd_log_valid) begin
      if (exp_log.size() == 0) tb_fail($sformatf("unexpected log entry %h", zrd_log));
      if (zrd_log !== exp_log[0])
        tb_fail($sformatf("log entry %h, expected %h", zrd_log, exp_log[0]));
      if (zrd_ecc_corr !== (zrd_log[16:12] == 5'd8) || zrd_ecc_unc !== (zrd_log[16:12] == 5'd9))
        tb_fail("ECC counter pulse differs from the log entry");
      void'(exp_log.pop_front());
      ecc_pulses++;
    end else if (zrd_ecc_corr || zrd_ecc_unc) begin
      tb_fail("ECC counter pulse without a log entry");
    end

    // Read issue rate
    if (zrd_gnt != 4'b0) begin
      if (first_grant < 0) first_grant = cycle;
      last_grant = cycle;
      grant_count++;
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge ak_clk);
    ak_rst_n = 1'b0;
    desc_valid = 1'b0;
    l1_req = '0;
    repeat (cycles) begin
      @(negedge ak_clk);
      #4;
      if (zone_tvalid !== '0 || zone_tdata !== '0) tb_fail("zone outputs not idle in reset");
      if (zrd_req !== '0 || done_valid !== 1'b0) tb_fail("zone reader active in reset");
    end
    ak_rst_n = 1'b1;
  endtask

  function automatic bit expected_empty();
    if (exp_done_cn.size() != 0 || exp_log.size() != 0) return 1'b0;
    for (int z = 0; z < NZ; z++) if (exp_beat[z].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Build a batch, run it to the end and free its pages
  task automatic run_batch(int crossings, string label);
    int start;
    int total;
    total = 0;
    for (int n = 0; n < crossings; n++) begin
      int count;
      int bad;
      count = pick_count();
      bad   = -1;
      if ((count + 3) / 4 >= 3 && chance(test_random, badlink_p))
        bad = 1 + test_random.draw((count + 3) / 4 - 2);
      add_crossing(count, bad);
      total += count;
    end
    make_batch(1'b1);
    start = cycle;
    first_grant = -1;
    grant_count = 0;
    finish_batch(label);
    $display("[tb_zrd] %s: %0d crossings, %0d records, %0d cycles, %0d reads in %0d cycles", label,
             crossings, total, cycle - start, grant_count, last_grant - first_grant + 1);
    free_batch();
  endtask

  task automatic free_batch();
    foreach (batch[n]) foreach (batch[n].pages[k]) page_used[batch[n].pages[k]] = 1'b0;
    batch.delete();
  endtask

  task automatic flush_expected();
    for (int z = 0; z < NZ; z++) exp_beat[z].delete();
    exp_done_cn.delete();
    exp_done_bad.delete();
    exp_done_resync.delete();
    exp_log.delete();
  endtask

  // Random chains, ECC upsets, readiness and contention
  task automatic test_walk();
    $display("[tb_zrd] every tail length with zero to two pages before it");
    for (int count = 0; count <= 12; count++) add_crossing(count, -1);
    make_batch(1'b1);
    finish_batch("every tail length");
    free_batch();
    empty_pct = 15;

    ready_p   = 1.0;
    run_batch(200, "all zones ready");
    ready_p = 0.9;
    run_batch(200, "zones ready 90%");
    ready_p = 0.5;
    desc_p  = 0.3;
    run_batch(200, "zones ready 50%, sparse descriptors");
    desc_p = 1.0;
    ready_p = 0.9;
    l1_load = 0.3;
    cfg_starve = 2;
    run_batch(200, "trigger reads competing, starvation limit 2");
    l1_load = 0.0;
    cfg_starve = AK_DEFAULT_STARVE;
    single_p = 0.05;
    double_p = 0.02;
    run_batch(200, "single and double upsets");
    max_records = 1000;
    empty_pct   = 5;
    run_batch(40, "long chains");
    single_p = 0.0;
    double_p = 0.0;
    max_records = 120;
    empty_pct = 100;
    ready_p = 0.9;
    run_batch(100, "empty crossings only");
    empty_pct = 15;
  endtask

  // One record per cycle with every output ready
  task automatic test_rate();
    int reads;
    int span;
    ready_p = 1.0;
    desc_p = 1.0;
    empty_pct = 0;
    for (int n = 0; n < 4; n++) begin
      run_batch(150, "rate, every zone ready");
      reads = int'(grant_count);
      span  = last_grant - first_grant + 1;
      $display("[tb_zrd]   %0.3f records per cycle", real'(reads) / real'(span));
      if (reads != span)
        tb_fail($sformatf("%0d reads took %0d cycles: the walk left gaps", reads, span));
    end
    ready_p = 0.9;
    run_batch(150, "rate, zones ready 90%");
    $display("[tb_zrd]   %0.3f records per cycle",
             real'(grant_count) / real'(last_grant - first_grant + 1));
  endtask

  // Uncorrectable links at every position
  task automatic test_badlink();
    empty_pct = 0;
    for (int n = 0; n < 40; n++) begin
      int count;
      count = 9 + test_random.draw(72);
      add_crossing(1 + test_random.draw(12), -1);
      add_crossing(count, 1 + test_random.draw((count + 3) / 4 - 2));
      add_crossing(0, -1);
      add_crossing(5 + test_random.draw(16), -1);
      make_batch(1'b1);
      ready_p = (n % 2 == 0) ? 1.0 : 0.9;
      finish_batch("bad link");
      free_batch();
    end
    $display("[tb_zrd] %0d walks ended on an uncorrectable link", badlinks_done);
    if (badlinks_done != 40) tb_fail("not every planted bad link ended its walk");
    badlink_p = 0.3;
    single_p  = 0.02;
    run_batch(200, "random bad links");
    badlink_p = 0.0;
    single_p  = 0.0;
  endtask

  // Resync level in mid-batch: idle only once every crossing has finished
  task automatic test_resync();
    for (int n = 0; n < 10; n++) begin
      int start;
      for (int k = 0; k < 30; k++) add_crossing(pick_count(), -1);
      make_batch(1'b1);
      ready_p = (n % 2 == 0) ? 1.0 : 0.7;
      repeat (test_random.draw(301)) step();
      resync_close = 1'b1;
      finish_batch("resync drain");
      start = cycle;
      while (!zrd_idle) begin
        step();
        if (cycle - start > 10) tb_fail("not idle after every crossing finished");
      end
      $display("[tb_zrd] resync %0d: idle %0d cycles after the last crossing", n, cycle - start);
      free_batch();

      // Crossings closed after step 4 began carry the flag and leave the idle alone
      for (int k = 0; k < 3; k++) add_crossing(0, -1);
      make_batch(1'b1);
      foreach (batch[k]) batch[k].resync = 1'b1;
      flush_expected();
      make_batch(1'b0);
      finish_batch("resync closes");
      free_batch();
      repeat (5) step();
      resync_close = 1'b0;
      step();
      if (zrd_idle) tb_fail("idle after the resync level fell");
    end
    if (idle_cycles == 0) tb_fail("never idle");
  endtask

  // Crossings of step 3, then an empty crossing closed at every strobe of periods 8 to 11
  task automatic test_resync_strobes();
    ready_p = 1.0;
    for (int period = 8; period <= 11; period++) begin
      int start;
      int idle_seen;
      for (int k = 0; k < 20; k++) add_crossing(pick_count(), -1);
      for (int k = 0; k < 60; k++) add_crossing(0, -1);
      make_batch(1'b1);
      for (int k = 20; k < 80; k++) batch[k].resync = 1'b1;
      flush_expected();
      make_batch(1'b0);
      strobe_period = period;
      strobe_from = 20;
      finish_after = 20 + test_random.draw(3);
      repeat (test_random.draw(101)) step();
      resync_close = 1'b1;
      start = cycle;
      idle_seen = 0;
      while (!(desc_sent == batch.size() && expected_empty())) begin
        step();
        if (desc_sent > 40 && zrd_idle) idle_seen++;
        if (cycle - start > 100000) tb_fail("strobe batch did not finish");
      end
      if (idle_seen == 0) tb_fail($sformatf("never idle under strobes at period %0d", period));
      $display("[tb_zrd] period %0d: idle in %0d cycles of the last 40 strobes", period, idle_seen);
      strobe_period = 0;
      finish_after = -1;
      free_batch();
      resync_close = 1'b0;
      repeat (2) step();
    end
  endtask

  // Restart with crossings of the resync still in flight or closed after it, as the writer does
  // with the ticks in flight at the restart
  task automatic test_restart();
    ready_p = 1.0;
    for (int n = 0; n < 8; n++) begin
      int start;
      int restart_at;
      int stale_before = stale_done;
      for (int k = 0; k < 10; k++) add_crossing(pick_count(), -1);
      for (int k = 0; k < 30; k++) add_crossing(0, -1);
      for (int k = 0; k < 10; k++) add_crossing(pick_count(), -1);
      make_batch(1'b1);
      foreach (batch[k]) batch[k].resync = (k < 40);
      flush_expected();
      make_batch(1'b0);
      strobe_period = 8 + n % 4;
      strobe_from = 10;
      finish_after = 10;
      resync_close = 1'b1;
      restart_at = 32 + test_random.draw(8);
      start = cycle;
      while (desc_sent < restart_at) begin
        step();
        if (cycle - start > 100000) tb_fail("restart point not reached");
      end
      repeat (test_random.draw(strobe_period)) step();
      resync_close = 1'b0;
      $display("[tb_zrd] restart %0d at period %0d with %0d crossings of the resync still to finish",
               n, strobe_period, exp_done_cn.size() - 10);
      finish_batch("after the restart");
      if (stale_done == stale_before) tb_fail("no crossing of the resync finished after the restart");
      strobe_period = 0;
      finish_after = -1;
      free_batch();
    end
    $display("[tb_zrd] %0d finishes of resync crossings held back after the restart", stale_done);
  endtask

  // Reset in mid-walk, then the same chains again
  task automatic test_reset();
    for (int n = 0; n < 20; n++) begin
      int wait_cycles;
      for (int k = 0; k < 30; k++) add_crossing(pick_count(), -1);
      make_batch(1'b1);
      ready_p = (n % 2 == 0) ? 1.0 : 0.7;
      wait_cycles = 1 + test_random.draw(400);
      repeat (wait_cycles) step();
      $display("[tb_zrd] reset after %0d cycles, %0d crossings finished so far", wait_cycles,
               crossings_done);
      reset_dut(1 + test_random.draw(5));
      flush_expected();
      make_batch(1'b0);
      finish_batch("after reset");
      free_batch();
    end
  endtask

  initial begin
    string name;
    for (int p = 0; p < AK_PAGES; p++) page_used[p] = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "walk";
    $display("[tb_zrd] test %s", name);
    reset_dut(3);
    case (name)
      "walk": test_walk();
      "rate": test_rate();
      "badlink": test_badlink();
      "reset": test_reset();
      "resync": test_resync();
      "resync_strobes": test_resync_strobes();
      "restart": test_restart();
      default: tb_fail({"unknown test ", name});
    endcase
    repeat (50) step();
    if (!expected_empty()) tb_fail("expected output left over");
    $display("[tb_zrd] %0d crossings, %0d records, %0d beats, %0d ECC results, %0d cycles",
             crossings_done, records_seen, beats_seen, ecc_pulses, cycle);
    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
