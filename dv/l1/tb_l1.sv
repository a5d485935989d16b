// Trigger unit testbench
module tb_l1;

  import ak_tb_pkg::ak_tb_random;
  import ak_tb_pkg::print_random;

  `include "ak_pdc_defs.vh"
  `include "ak_secded.vh"
  `include "tb_store_lib.svh"

  localparam int NB = AK_BANKS;
  localparam int AW = AK_BANK_ADDR_W;
  localparam int PAGES = AK_PAGES;
  localparam int DEPTH = AK_L1_QUEUE_DEPTH;
  localparam int IDS = AK_DESC_DEPTH;

  localparam int EV_LIVE = 0;
  localparam int EV_EXPIRED = 1;
  localparam int EV_RESYNC = 2;
  localparam int EV_OVERFLOW = 3;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  always #5 ak_clk = ~ak_clk;

  // Control unit side
  logic [11:0] cn = '0;
  logic strobe = 1'b0;
  logic ready = 1'b0;
  logic [9:0] cfg_latency = AK_DEFAULT_LATENCY;
  logic [5:0] cfg_busy = AK_DEFAULT_L1_BUSY;
  logic hold = 1'b0;
  logic restart = 1'b0;
  logic l1a_valid = 1'b0;
  logic [9:0] l1a_crossing = '0;

  // Writer and zone reader side
  logic closed_valid = 1'b0;
  logic [11:0] closed_cn = '0;
  logic zdone_valid = 1'b0;
  logic [11:0] zdone_cn = '0;
  logic zbad_valid = 1'b0;
  wire dt_req;
  wire [9:0] dt_idx;
  logic dt_ack = 1'b0;
  logic [63:0] dt_rdata = '0;
  logic dt_corr = 1'b0;
  logic dt_unc = 1'b0;
  wire free_valid;
  logic free_ready = 1'b0;
  wire [11:0] free_head;
  wire [11:0] free_tail;
  wire free_quar;
  wire free_expire;
  wire [11:0] free_cn;
  wire [13:0] free_count;

  // Store ports
  wire [NB-1:0] l1_req;
  wire [NB-1:0] l1_we;
  wire [NB*AW-1:0] l1_addr;
  wire [NB*64-1:0] l1_wdata;
  wire [NB-1:0] l1_gnt;
  wire [NB-1:0] l1_rvalid;
  wire [NB*64-1:0] l1_rdata;
  wire [NB-1:0] l1_corr;
  wire [NB-1:0] l1_unc;
  logic [NB-1:0] zrd_req = '0;
  logic [NB*AW-1:0] zrd_addr = '0;
  wire [NB-1:0] zrd_gnt;
  wire [NB-1:0] zrd_rvalid;
  wire [NB*64-1:0] zrd_rdata;
  wire [NB-1:0] zrd_corr;
  wire [NB-1:0] zrd_unc;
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
  wire [NB-1:0] l1_bank;

  // Readout and events
  wire ro_tvalid;
  logic ro_tready = 1'b0;
  wire [63:0] ro_tdata;
  wire ro_tlast;
  wire l1_busy;
  wire l1_idle;
  wire [11:0] expiry_cn;
  wire expiry_frozen;
  wire cnt_accept;
  wire cnt_lost;
  wire log_drop;
  wire cnt_event;
  wire [2:0] cnt_flag;
  wire ecc_corr;
  wire ecc_unc;
  wire log_valid;
  wire [37:0] log_entry;

  ak_sto u_sto (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(cn),
      .ak_cfg_starve(AK_DEFAULT_STARVE),
      .ak_cfg_scrub_enable(1'b0),
      .ak_cfg_scrub_interval(AK_DEFAULT_SCRUB_INTERVAL),
      .ak_zrd_req(zrd_req),
      .ak_zrd_we({NB{1'b0}}),
      .ak_zrd_addr(zrd_addr),
      .ak_zrd_wdata({NB * 64{1'b0}}),
      .ak_zrd_gnt(zrd_gnt),
      .ak_zrd_rvalid(zrd_rvalid),
      .ak_zrd_rdata(zrd_rdata),
      .ak_zrd_corr(zrd_corr),
      .ak_zrd_unc(zrd_unc),
      .ak_wrq_req({NB{1'b0}}),
      .ak_wrq_we({NB{1'b0}}),
      .ak_wrq_addr({NB * AW{1'b0}}),
      .ak_wrq_wdata({NB * 64{1'b0}}),
      .ak_wrq_gnt(wrq_gnt),
      .ak_wrq_rvalid(wrq_rvalid),
      .ak_wrq_rdata(wrq_rdata),
      .ak_wrq_corr(wrq_corr),
      .ak_wrq_unc(wrq_unc),
      .ak_fl_req({NB{1'b0}}),
      .ak_fl_we({NB{1'b0}}),
      .ak_fl_addr({NB * AW{1'b0}}),
      .ak_fl_wdata({NB * 64{1'b0}}),
      .ak_fl_gnt(fl_gnt),
      .ak_fl_rvalid(fl_rvalid),
      .ak_fl_rdata(fl_rdata),
      .ak_fl_corr(fl_corr),
      .ak_fl_unc(fl_unc),
      .ak_l1_req(l1_req),
      .ak_l1_we(l1_we),
      .ak_l1_addr(l1_addr),
      .ak_l1_wdata(l1_wdata),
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

  ak_l1 u_dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_l1a_valid(l1a_valid),
      .ak_l1a_crossing(l1a_crossing),
      .ak_cn(cn),
      .ak_strobe(strobe),
      .ak_ready(ready),
      .ak_cfg_latency(cfg_latency),
      .ak_cfg_l1_busy(cfg_busy),
      .ak_resync_hold(hold),
      .ak_resync_restart(restart),
      .ak_wr_cn(wr_cn),
      .ak_wr_closed_valid(closed_valid),
      .ak_wr_closed_cn(closed_cn),
      .ak_zrd_done_valid(zdone_valid),
      .ak_zrd_done_cn(zdone_cn),
      .ak_zrd_badlink_valid(zbad_valid),
      .ak_l1_dt_req(dt_req),
      .ak_l1_dt_idx(dt_idx),
      .ak_l1_dt_ack(dt_ack),
      .ak_l1_dt_rdata(dt_rdata),
      .ak_l1_dt_corr(dt_corr),
      .ak_l1_dt_unc(dt_unc),
      .ak_l1_free_valid(free_valid),
      .ak_l1_free_ready(free_ready),
      .ak_l1_free_head(free_head),
      .ak_l1_free_tail(free_tail),
      .ak_l1_free_quarantine(free_quar),
      .ak_l1_free_expire(free_expire),
      .ak_l1_free_cn(free_cn),
      .ak_l1_free_count(free_count),
      .ak_l1_expiry_cn(expiry_cn),
      .ak_l1_expiry_frozen(expiry_frozen),
      .ak_l1_req(l1_req),
      .ak_l1_we(l1_we),
      .ak_l1_addr(l1_addr),
      .ak_l1_wdata(l1_wdata),
      .ak_l1_gnt(l1_gnt),
      .ak_l1_rvalid(l1_rvalid),
      .ak_l1_rdata(l1_rdata),
      .ak_l1_corr(l1_corr),
      .ak_l1_unc(l1_unc),
      .ak_l1_bank(l1_bank),
      .ak_ro_tvalid(ro_tvalid),
      .ak_ro_tready(ro_tready),
      .ak_ro_tdata(ro_tdata),
      .ak_ro_tlast(ro_tlast),
      .ak_l1_busy(l1_busy),
      .ak_l1_idle(l1_idle),
      .ak_l1_cnt_accept(cnt_accept),
      .ak_l1_cnt_lost(cnt_lost),
      .ak_l1_cnt_event(cnt_event),
      .ak_l1_cnt_flag(cnt_flag),
      .ak_l1_ecc_corr(ecc_corr),
      .ak_l1_ecc_unc(ecc_unc),
      .ak_l1_log_valid(log_valid),
      .ak_l1_log(log_entry),
      .ak_l1_log_drop(log_drop)
  );

  // Store backdoor
  function automatic logic [71:0] mem_get(input int bank, input int a);
    case (bank)
      0: return u_sto.u_bank[0].u_ram.mem[a];
      1: return u_sto.u_bank[1].u_ram.mem[a];
      2: return u_sto.u_bank[2].u_ram.mem[a];
      default: return u_sto.u_bank[3].u_ram.mem[a];
    endcase
  endfunction

  task automatic mem_put(input int bank, input int a, input logic [71:0] code);
    case (bank)
      0: u_sto.u_bank[0].u_ram.mem[a] = code;
      1: u_sto.u_bank[1].u_ram.mem[a] = code;
      2: u_sto.u_bank[2].u_ram.mem[a] = code;
      default: u_sto.u_bank[3].u_ram.mem[a] = code;
    endcase
  endtask

  function automatic int word_of(input int page, input int slot);
    return ((page & 12'h3FF) << 2) | slot;
  endfunction

  // CRC-32/BZIP2, one bit at a time
  function automatic logic [31:0] crc_bits(input logic [31:0] crc, input logic [63:0] data);
    bit feedback;
    for (int b = 63; b >= 0; b--) begin
      feedback = crc[31] ^ data[b];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  // Chains built by the writer model
  class chain_c;
    int key;
    int n;
    int count;
    int pages[$];
    logic [63:0] rec[$];
    logic [71:0] flip[$];
    logic [9:0] flags;
    bit desc_bad;
    bit cut;
    bit freed;
    bit unknown;
  endclass

  typedef struct {
    int kind;
    int key;
    logic [9:0] cid;
    logic [7:0] num;
  } expect_t;

  chain_c chains[int];
  int key_of_cn[4096];
  int dt_key[IDS];
  logic [71:0] dt_code[IDS];
  int page_owner[PAGES];
  int pool[$];
  int retired_pages;
  int unknown_pages;
  expect_t expq[$];
  int epoch;

  // Test controls
  string test_name;
  int seed;
  int period = 12;
  int acc_rate = 0;
  int burst_rate = 0;
  int ready_pct = 100;
  int free_ready_pct = 80;
  int interfere_pct = 30;
  int max_records = 14;
  int close_hold = 1 << 30;
  int acc_age_max = 1023;
  int cmd_q[$];
  bit expect_overflow_model = 0;
  int model_fill;
  int zdone_hold = 1 << 30;
  int fixed_count[int];
  int expect_expire[int];
  int marks_checked = 0;
  int marks_taken = 0;
  bit wr_hold_en = 0;
  int wr_hold = 0;
  logic [11:0] wr_cn = '0;
  int wr_total = 0;
  bit close_gate = 0;
  bit fast_count = 0;
  bit count_stop = 0;
  bit lag_follow = 0;
  bit lag_watch = 0;
  localparam int LAG_MAX = 2048 - 64;
  localparam int LAG_BUSY = LAG_MAX / 2;
  localparam int OVF_ANSWERED = 1023;
  bit free_valid_prev = 0;
  bit hold_prev = 0;

  // Model state
  longint cycle = 0;
  int cn_total = 0;
  int strobe_count = 0;
  int sweep_left = 0;
  bit in_resync = 0;
  bit pending_acc = 0;
  bit judge_acc = 0;
  logic [9:0] judge_id;
  int judge_total;
  int judge_wr;
  bit judge_ready;
  logic [9:0] pending_id;
  int accept_number = 0;
  int close_next = 0;
  int zdone_next = 0;
  int dt_wait = -1;
  int accepts_sent = 0;
  int events_seen = 0;
  int accepts_counted = 0;
  int events_counted = 0;
  int flag_counted[3];
  int flag_seen[3];
  int frees = 0;
  int quarantines = 0;
  int unknown_quarantines = 0;
  int ovf_run = 0;
  int lost_model = 0;
  int lost_counted = 0;
  int lost_logged = 0;
  int log_drops = 0;
  int retired_log_cn[$];
  int retired_log_detail[$];
  logic [21:0] lost_expect[$];
  logic [21:0] log_expect[$];
  int stall_seen;
  int log_unc = 0;
  int log_corr = 0;
  int log_retired = 0;
  int ecc_results = 0;
  int dt_ecc_reads = 0;
  int store_ecc_reads = 0;
  int dt_ecc_logs = 0;
  logic [11:0] dt_log_cn = '1;
  logic [15:0] dt_log_detail = '1;
  bit free_valid_seen = 0;
  logic [63:0] beats[$];
  longint watchdog = 2_000_000;

  // Random sources: chains, close timing, readout and free ready, table waits, other store readers,
  // accepts and the test sequence
  ak_tb_random chain_random = new("chains");
  ak_tb_random close_random = new("close");
  ak_tb_random readout_random = new("readout.ready");
  ak_tb_random free_random = new("free.ready");
  ak_tb_random table_random = new("dt");
  ak_tb_random zrd_random = new("zrd");
  ak_tb_random accept_random = new("accepts");
  ak_tb_random sequence_random = new("test");

  task automatic fail(input string reason);
    print_random();
    tb_fail(reason);
  endtask

  // Build the chain of a closing crossing and write its descriptor
  task automatic close_crossing(input int n);
    chain_c c = new();
    int pages_needed;
    logic [63:0] desc;
    c.key = epoch * 65536 + n;
    c.n = n;
    c.count = (ready && !in_resync) ? chain_random.draw(max_records + 1) : 0;
    if (c.count > 0 && chain_random.draw(10) == 0) c.count = 0;
    if (fixed_count.exists(n)) c.count = fixed_count[n];
    c.flags = (ready && !in_resync) ? 10'(chain_random.draw(1024)) & 10'h0FF : 10'h000;
    pages_needed = (c.count + 3) / 4;
    if (pool.size() < pages_needed) fail($sformatf("store model ran out of pages at crossing %0d", n));
    for (int j = 0; j < pages_needed; j++) begin
      int pick = chain_random.draw(pool.size());
      c.pages.push_back(pool[pick]);
      pool.delete(pick);
      page_owner[c.pages[j]] = c.key;
    end
    for (int k = 0; k < c.count; k++) begin
      logic [63:0] r;
      r = chain_random.next64();
      r[11:0] = (k / 4 == 0) ? 12'h000 : 12'(c.pages[k/4-1]);
      c.rec.push_back(r);
      c.flip.push_back('0);
      mem_put(c.pages[k/4] >> 10, word_of(c.pages[k/4], k % 4), tb_encode(r));
    end
    desc = '0;
    if (c.count > 0) begin
      desc[AK_DESC_HEAD_LSB+:12] = 12'(c.pages[0]);
      desc[AK_DESC_TAIL_LSB+:12] = 12'(c.pages[pages_needed-1]);
      desc[AK_DESC_PREV_LSB+:12] = 12'(c.pages[(pages_needed > 1) ? pages_needed - 2 : 0]);
    end
    desc[AK_DESC_COUNT_LSB+:14] = 14'(c.count);
    desc[AK_DESC_FLAGS_LSB+:10] = c.flags;
    desc[AK_DESC_CNHI_LSB+:2] = 2'(n >> 10);
    desc[AK_DESC_VALID_BIT] = 1'b1;
    dt_code[n%IDS] = tb_encode(desc);
    dt_key[n%IDS] = c.key;
    chains[c.key] = c;
    key_of_cn[n%4096] = c.key;
  endtask

  // Upset two bits of a record word, or one
  task automatic upset_record(input int n, input int k, input int bits);
    chain_c c = chains[epoch*65536+n];
    logic [71:0] code;
    logic [71:0] mask;
    int page = c.pages[k/4];
    mask = '0;
    if (bits == 1) mask[40] = 1'b1;
    else if (k % 4 == 0) mask[1:0] = 2'b11;
    else mask[45:44] = 2'b11;
    code = mem_get(page >> 10, word_of(page, k % 4)) ^ mask;
    mem_put(page >> 10, word_of(page, k % 4), code);
    c.flip[k] = mask;
    if (bits == 2 && k % 4 == 0 && k / 4 >= 1 && k / 4 < (c.count + 3) / 4 - 1) c.cut = 1'b1;
  endtask

  task automatic upset_descriptor(input int n);
    chain_c c = chains[epoch*65536+n];
    dt_code[n%IDS] = dt_code[n%IDS] ^ (72'h3 << AK_DESC_FLAGS_LSB);
    c.desc_bad = 1'b1;
  endtask

  // Expected beats of one event
  task automatic expected_beats(input expect_t e, output logic [63:0] q[$]);
    logic [15:0] flags;
    logic [63:0] head;
    logic [31:0] crc;
    int sent = 0;
    bit any_corr = 0;
    bit any_unc = 0;
    chain_c c;
    q = {};
    head = '0;
    head[63:60] = AK_EVT_HEAD_MAGIC;
    head[AK_EVT_CID_LSB+:10] = (e.kind == EV_OVERFLOW) ? 10'h3FF : e.cid;
    head[AK_EVT_NUM_LSB+:8] = e.num;
    flags = '0;
    if (e.kind == EV_OVERFLOW) flags[AK_FLAG_TRIG_OVERFLOW] = 1'b1;
    if (e.kind == EV_EXPIRED) flags[AK_FLAG_EXPIRED] = 1'b1;
    if (e.kind == EV_RESYNC) flags[AK_FLAG_RESYNC] = 1'b1;
    if (e.kind == EV_LIVE) begin
      if (!chains.exists(e.key))
        fail($sformatf("live accept of crossing %0d answered before it closed, header %016h", e.key % 65536,
                       beats[0]));
      c = chains[e.key];
      if (c.desc_bad) begin
        flags[AK_FLAG_ECC_UNC] = 1'b1;
      end else begin
        flags[9:0] = c.flags;
        head[AK_EVT_COUNT_LSB+:14] = 14'(c.count);
      end
    end
    head[AK_EVT_FLAGS_LSB+:16] = flags;
    q.push_back(head);
    crc = crc_bits(AK_CRC32_INIT, head);
    if (e.kind == EV_LIVE && !c.desc_bad) begin
      int m = (c.count + 3) / 4;
      bit stop = 0;
      for (int j = m - 1; j >= 0 && !stop; j--) begin
        int in_page = (j == m - 1) ? ((c.count - 1) % 4) + 1 : 4;
        for (int s = 0; s < in_page; s++) begin
          int k = j * 4 + s;
          logic [63:0] beat;
          logic [63:0] data;
          bit corr;
          bit unc;
          tb_decode(tb_encode(c.rec[k]) ^ c.flip[k], data, corr, unc);
          beat = {data[63:12], 10'b0, unc, corr};
          any_corr |= corr;
          any_unc |= unc;
          q.push_back(beat);
          crc = crc_bits(crc, beat);
          sent++;
          if (s == 0 && unc && j >= 1 && j < m - 1) stop = 1;
        end
      end
    end
    if (any_corr) flags[AK_FLAG_ECC_CORR] = 1'b1;
    if (any_unc) flags[AK_FLAG_ECC_UNC] = 1'b1;
    q.push_back({2'b11, 14'(sent), flags, crc ^ AK_CRC32_XOROUT});
  endtask

  // Compare one received event with the oldest expected one
  task automatic check_event();
    expect_t e;
    logic [63:0] want[$];
    if (expq.size() == 0) fail("event received with no accept outstanding");
    e = expq.pop_front();
    expected_beats(e, want);
    if (want.size() != beats.size()) begin
      $display("[tb] kind %0d cid %03h num %0d: got %0d beats, want %0d", e.kind, e.cid, e.num,
               beats.size(), want.size());
      foreach (beats[i]) $display("[tb]   got  %016h", beats[i]);
      foreach (want[i]) $display("[tb]   want %016h", want[i]);
      fail($sformatf("event %0d has %0d beats, expected %0d", e.num, beats.size(), want.size()));
    end
    foreach (want[i]) begin
      if (want[i] !== beats[i]) begin
        foreach (beats[j]) $display("[tb]   got  %016h want %016h", beats[j], want[j]);
        fail($sformatf("event %0d (kind %0d, crossing id %03h) beat %0d is %016h, expected %016h",
                       e.num, e.kind, e.cid, i, beats[i], want[i]));
      end
    end
    for (int f = 0; f < 3; f++) flag_seen[f] += want[want.size()-1][AK_EVT_TFLAGS_LSB+10+f];
    events_seen++;
  endtask

  // Take an expired mark of a handed-over chain: the chain is still owned, and the table
  // entry is marked if it still names the crossing
  task automatic take_mark();
    int key = key_of_cn[free_cn];
    chain_c c;
    logic [63:0] d;
    bit corr;
    bit unc;
    if (key < 0 || !chains.exists(key)) fail($sformatf("expired mark of crossing %03h that has no chain", free_cn));
    c = chains[key];
    if (!free_expire) fail($sformatf("command of count 0 for crossing %03h without the expired mark", free_cn));
    if (c.freed || c.count == 0)
      fail($sformatf("expired mark of crossing %03h, whose chain is freed or empty", free_cn));
    if (cn_total - c.n <= cfg_latency)
      fail($sformatf("crossing %0d marked expired at crossing %0d, before age %0d", c.n, cn_total, cfg_latency + 1));
    tb_decode(dt_code[free_cn%IDS], d, corr, unc);
    if (dt_key[free_cn%IDS] == key && !unc) begin
      d[AK_DESC_EXPIRED_BIT] = 1'b1;
      dt_code[free_cn%IDS] = tb_encode(d);
    end
    marks_taken++;
  endtask

  // A read of the table entry of crossing n that answers expired
  function automatic bit desc_expired(input int n);
    logic [63:0] d;
    bit corr;
    bit unc;
    tb_decode(dt_code[n%IDS], d, corr, unc);
    return !unc && d[AK_DESC_VALID_BIT] && d[AK_DESC_EXPIRED_BIT];
  endfunction

  // Take the quarantine of a chain whose descriptor was uncorrectable. It names no page and no
  // count, and its pages stay out of every list until the rebuild.
  task automatic take_unknown();
    int key = key_of_cn[free_cn];
    chain_c c;
    if (key < 0 || !chains.exists(key)) fail($sformatf("quarantine of crossing %03h that has no chain", free_cn));
    c = chains[key];
    if (!c.desc_bad)
      fail($sformatf("quarantine of crossing %03h with count 0, but its descriptor is correctable", free_cn));
    if (c.freed) fail($sformatf("chain of crossing %03h freed twice", free_cn));
    if (free_head != 0 || free_tail != 0)
      fail($sformatf("quarantine of crossing %03h names head %03h and tail %03h of an uncorrectable descriptor",
                     free_cn, free_head, free_tail));
    c.freed = 1'b1;
    c.unknown = 1'b1;
    frees++;
    quarantines++;
    unknown_quarantines++;
    unknown_pages += c.pages.size();
    foreach (c.pages[j]) page_owner[c.pages[j]] = -3;
  endtask

  // Take a free command: check ownership, then splice or retire the pages
  task automatic take_free();
    int key;
    chain_c c;
    if (free_count == 0 && free_quar) begin
      take_unknown();
      return;
    end
    if (free_count == 0) begin
      take_mark();
      return;
    end
    key = key_of_cn[free_cn];
    if (key < 0 || !chains.exists(key)) fail($sformatf("free of crossing %03h that has no chain", free_cn));

    // Take an older chain of the same crossing number that names the head page, since an entry
    // can hold its chain through a readout stall of 4,096 crossings or more
    for (int older = key - 4096; older >= epoch * 65536; older -= 4096) begin
      if (chains.exists(older) && !chains[older].freed && chains[older].count > 0
          && chains[older].pages[0] == free_head)
        key = older;
    end
    c = chains[key];
    if (c.freed) fail($sformatf("chain of crossing %03h freed twice", free_cn));
    if (c.count == 0) fail($sformatf("free of the empty chain of crossing %03h", free_cn));
    if (free_head != c.pages[0] || free_tail != c.pages[c.pages.size()-1] || free_count != c.count)
      fail($sformatf("free of crossing %03h names head %03h tail %03h count %0d, chain has %03h %03h %0d",
                     free_cn, free_head, free_tail, free_count, c.pages[0],
                     c.pages[c.pages.size()-1], c.count));
    if (free_quar != (c.cut || c.desc_bad))
      fail($sformatf("free of crossing %03h has quarantine %0d, expected %0d", free_cn, free_quar,
                     c.cut || c.desc_bad));
    if (expect_expire.exists(key)) begin
      if (free_expire !== 1'(expect_expire[key]))
        fail($sformatf("free of crossing %03h has expire %0d, expected %0d", free_cn, free_expire,
                       expect_expire[key]));
      if (free_expire && cn_total - c.n <= cfg_latency)
        fail($sformatf("crossing %0d spliced and marked expired at crossing %0d, before age %0d",
                       c.n, cn_total, cfg_latency + 1));
      marks_checked++;
    end
    c.freed = 1'b1;
    frees++;
    if (free_quar) quarantines++;
    foreach (c.pages[j]) begin
      int p = c.pages[j];
      for (int s = 0; s < 4; s++) mem_put(p >> 10, word_of(p, s), tb_encode(64'hDEAD_0000_0000_0000 | p));
      page_owner[p] = free_quar ? -2 : -1;
      if (free_quar) retired_pages++;
      else pool.push_back(p);
    end
    if (free_expire && dt_key[free_cn%IDS] == key) begin
      logic [63:0] d;
      bit corr;
      bit unc;
      tb_decode(dt_code[free_cn%IDS], d, corr, unc);
      d[AK_DESC_EXPIRED_BIT] = 1'b1;
      dt_code[free_cn%IDS] = tb_encode(d);
    end
  endtask

  // Forget every chain, as the sweep and the resync rebuild do
  task automatic rebuild();
    chains.delete();
    pool = {};
    for (int p = 0; p < PAGES; p++) begin
      pool.push_back(p);
      page_owner[p] = -1;
    end
    for (int i = 0; i < IDS; i++) begin
      dt_code[i] = tb_encode(64'h0);
      dt_key[i] = -1;
    end
    for (int i = 0; i < 4096; i++) key_of_cn[i] = -1;
    retired_pages = 0;
    unknown_pages = 0;
  endtask

  // Decide what an accept should get, seen in the cycle after the port
  task automatic judge_accept(input logic [9:0] id, input int total, input int wr_now, input bit ready_now,
                              input bit resync_now);
    expect_t e;
    int age = (total - id) % 1024;
    int lag_seen = resync_now ? (total - wr_now) % 4096 : total - wr_now;
    if (age < 0) age += 1024;
    e.cid = id;
    e.num = 8'(accept_number);
    e.key = epoch * 65536 + (total - age);
    accept_number++;
    if (!ready_now || resync_now) e.kind = EV_RESYNC;
    else if (age <= cfg_latency && age <= total) e.kind = EV_LIVE;
    else e.kind = EV_EXPIRED;
    if (lag_follow ? lag_seen >= LAG_MAX : wr_hold_en && total - wr_hold >= LAG_MAX) begin
      e.kind = EV_OVERFLOW;
      e.cid = 10'h3FF;
    end else if (expect_overflow_model) begin
      if (model_fill >= DEPTH) begin
        e.kind = EV_OVERFLOW;
        e.cid = 10'h3FF;
      end else begin
        model_fill++;
      end
    end

    // Answer at most 1,023 accepts without an entry after the last one that took an entry
    if (e.kind == EV_OVERFLOW) begin
      ovf_run++;
      if (ovf_run > OVF_ANSWERED) begin
        lost_model++;
        lost_expect.push_back({12'(total), id});
        return;
      end
    end else begin
      ovf_run = 0;
    end
    expq.push_back(e);
  endtask

  // Take the model's next lost accept at each count of one, and expect its log entry unless
  // the unit reports it dropped in the same cycle
  task automatic take_lost();
    logic [21:0] want;
    if (lost_expect.size() == 0) fail("ACCEPTS_LOST counted an accept that the model answers");
    want = lost_expect.pop_front();
    if (!log_drop) log_expect.push_back(want);
  endtask

  // A lost accept is logged with its crossing id and the crossing current when it was judged,
  // or the next one when a strobe fell in between
  task automatic check_lost_log();
    logic [21:0] want;
    if (log_expect.size() == 0)
      fail($sformatf("trigger-overflow entry (crossing %03h, detail %04h) with no accept lost",
                     log_entry[11:0], log_entry[37:22]));
    want = log_expect.pop_front();
    if (log_entry[37:22] != 16'(want[9:0]) || (log_entry[11:0] != want[21:10] && log_entry[11:0] != want[21:10] + 12'd1))
      fail($sformatf("trigger-overflow entry has crossing %03h and detail %04h, expected crossing %03h and id %03h",
                     log_entry[11:0], log_entry[37:22], want[21:10], want[9:0]));
    lost_logged++;
  endtask

  // One clock of the models around the unit
  always @(posedge ak_clk) begin
    cycle++;
    if (cycle > watchdog) fail($sformatf("watchdog expired after %0d cycles", cycle));

    // Readout
    if (ak_rst_n && ro_tvalid && ro_tready) begin
      beats.push_back(ro_tdata);
      if (ro_tlast) begin
        check_event();
        beats = {};
      end
    end
    ro_tready <= readout_random.draw(100) < ready_pct;

    // Counters and error log
    if (ak_rst_n) begin
      accepts_counted += cnt_accept;
      lost_counted += cnt_lost;
      log_drops += log_drop;
      if (log_drop && !cnt_lost) fail("lost-accept log drop without a lost accept");
      if (cnt_lost) take_lost();
      events_counted += cnt_event;
      for (int f = 0; f < 3; f++) flag_counted[f] += cnt_flag[f];
      ecc_results += ecc_corr + ecc_unc;
      if (dt_ack && (dt_corr || dt_unc)) dt_ecc_reads++;
      store_ecc_reads += $countones(l1_rvalid & (l1_corr | l1_unc));
      if (log_valid && (log_entry[16:12] == AK_FLAG_ECC_UNC || log_entry[16:12] == AK_FLAG_ECC_CORR)
          && log_entry[11:0] == dt_log_cn && log_entry[37:22] == dt_log_detail)
        dt_ecc_logs++;
      if (log_valid) begin
        if (log_entry[21:17] != AK_SRC_L1) fail("error-log entry with a foreign source");
        if (log_entry[16:12] == AK_FLAG_ECC_UNC) log_unc++;
        else if (log_entry[16:12] == AK_FLAG_ECC_CORR) log_corr++;
        else if (log_entry[16:12] == AK_CAUSE_RETIRED) begin
          log_retired++;
          retired_log_cn.push_back(int'(log_entry[11:0]));
          retired_log_detail.push_back(int'(log_entry[37:22]));
        end else if (log_entry[16:12] == AK_FLAG_TRIG_OVERFLOW) begin
          check_lost_log();
        end else fail($sformatf("error-log entry with cause %0d", log_entry[16:12]));
      end
    end

    // Idle only once a resync has been seen
    if (ak_rst_n && l1_idle && !hold_prev) fail("idle outside a resync");

    // Free port, frozen for new commands during a resync
    if (ak_rst_n && free_valid && !free_valid_prev && hold_prev) fail("free command issued during a resync");
    free_valid_prev = ak_rst_n && free_valid && !free_ready;
    hold_prev = hold || in_resync;
    if (ak_rst_n && free_valid && free_ready) take_free();
    free_ready <= free_random.draw(100) < free_ready_pct && ready;

    // Store reads of the unit never touch a free page
    for (int b = 0; b < NB; b++) begin
      if (ak_rst_n && l1_req[b] && l1_gnt[b]) begin
        automatic int p = (b << 10) | (l1_addr[b*AW+:AW] >> 2);
        if (page_owner[p] < 0) begin
          automatic int k = key_of_cn[u_dut.u_reader.ev_cn_q];
          $display("[tb] key %0d close_next %0d chains %0d cn_total %0d dt %016h", k, close_next, chains.size(), cn_total, u_dut.u_reader.res_q);
          if (k >= 0 && chains.exists(k)) $display("[tb] reading crossing %0d: pages %p count %0d", chains[k].n, chains[k].pages, chains[k].count);
          fail($sformatf("event read of page %03h (crossing %03h), which no chain owns", p, u_dut.u_reader.ev_cn_q));
        end
      end
    end

    // Writer's crossing: follows the counter one step per cycle unless it is held, counted
    // in full so that it also catches up from a lag of a whole counter range
    if (!ak_rst_n) begin
      wr_cn <= '0;
      wr_total = 0;
    end else if (!wr_hold_en && wr_total != cn_total) begin
      wr_cn <= wr_cn + 1'b1;
      wr_total++;
    end

    // Crossing counter: the count changes in the cycle after the strobe, or in every cycle
    // for a fast count, and not at all while it is stopped
    restart <= 1'b0;
    strobe <= 1'b0;
    if (ak_rst_n && fast_count) begin
      cn <= cn + 1'b1;
      cn_total++;
    end else if (strobe) begin
      cn <= cn + 1'b1;
      cn_total++;
    end else if (ak_rst_n && !count_stop) begin
      strobe_count++;
      if (strobe_count >= period) begin
        strobe_count = 0;
        strobe <= 1'b1;
      end
    end
    if (sweep_left > 0) begin
      sweep_left--;
      if (sweep_left == 0) ready <= 1'b1;
    end

    // Accept seen by the unit in this cycle, judged at the next edge with the resync level
    // that the unit samples there, since a test changes the level between edges
    if (judge_acc) begin
      judge_accept(judge_id, judge_total, judge_wr, judge_ready, hold || in_resync);
      judge_acc = 0;
    end
    if (pending_acc) begin
      judge_acc = 1;
      judge_id = pending_id;
      judge_total = cn_total;
      judge_wr = wr_total;
      judge_ready = ready_next();
      pending_acc = 0;
    end
    if (hold) in_resync = 1;

    // Closes in order, then the zone reader
    closed_valid <= 1'b0;
    zdone_valid <= 1'b0;
    zbad_valid <= 1'b0;
    if (ak_rst_n && close_next < cn_total && close_next < close_hold && close_random.draw(2) == 0
        && (!close_gate || 12'(12'(close_next) - expiry_cn) < 12'(IDS))) begin
      close_crossing(close_next);
      closed_valid <= 1'b1;
      closed_cn <= 12'(close_next);
      close_next++;
    end else if (ak_rst_n && zdone_next < close_next && zdone_next < zdone_hold && close_random.draw(3) == 0) begin
      zdone_valid <= 1'b1;
      zdone_cn <= 12'(zdone_next);
      zbad_valid <= chains[epoch*65536+zdone_next].cut;
      zdone_next++;
    end

    // Descriptor-table reads
    dt_ack <= 1'b0;
    if (ak_rst_n && dt_req && !dt_ack && ready) begin
      if (dt_wait < 0) dt_wait = table_random.draw(4);
      if (dt_wait == 0) begin
        logic [63:0] d;
        bit corr;
        bit unc;
        tb_decode(dt_code[dt_idx], d, corr, unc);
        dt_ack <= 1'b1;
        dt_rdata <= d;
        dt_corr <= corr;
        dt_unc <= unc;
        dt_wait = -1;
      end else begin
        dt_wait--;
      end
    end

    // Other readers of the store
    for (int b = 0; b < NB; b++) begin
      if (zrd_req[b] && zrd_gnt[b]) zrd_req[b] <= 1'b0;
      else if (!zrd_req[b] && zrd_random.draw(100) < interfere_pct) begin
        zrd_req[b] <= 1'b1;
        zrd_addr[b*AW+:AW] <= AW'(zrd_random.draw(4096));
      end
    end

    // New accepts: from the test, then at random
    l1a_valid <= 1'b0;
    if (ak_rst_n) begin
      automatic int id = -1;
      if (cmd_q.size() > 0) begin
        id = cmd_q.pop_front();
      end else if (acc_rate > 0 && accept_random.draw(acc_rate) == 0) begin
        automatic int age = accept_random.draw(acc_age_max + 1);
        id = (cn_total - age) & 10'h3FF;
        if (burst_rate > 0 && accept_random.draw(burst_rate) == 0) begin
          automatic int n = 1 + accept_random.draw(6);
          for (int i = 0; i < n; i++) cmd_q.push_back((accept_random.draw(2) == 0) ? id
                                                      : ((cn_total - accept_random.draw(41)) & 10'h3FF));
        end
      end
      if (id >= 0) begin
        l1a_valid <= 1'b1;
        l1a_crossing <= 10'(id);
        pending_acc = 1;
        pending_id = 10'(id);
        accepts_sent++;
      end
    end
  end

  // The sweep ends after a fixed count, already decided when the count reaches 1
  function automatic bit ready_next();
    return ready || sweep_left == 0;
  endfunction

  // Reset the unit and the models around it
  task automatic do_reset(input int cycles_low, input bit accept_first);
    ak_rst_n <= 1'b0;
    l1a_valid <= 1'b0;
    repeat (cycles_low) @(posedge ak_clk);
    pending_acc = 0;
    judge_acc = 0;
    epoch++;
    rebuild();
    expq = {};
    beats = {};
    cmd_q = {};
    cn <= '0;
    cn_total = 0;
    strobe <= 1'b0;
    strobe_count = 0;
    ready <= 1'b0;
    sweep_left = AK_SWEEP_CYCLES;
    accept_number = 0;
    close_next = 0;
    zdone_next = 0;
    dt_wait = -1;
    in_resync = 0;
    model_fill = 0;
    accepts_sent = 0;
    accepts_counted = 0;
    lost_counted = 0;
    lost_logged = 0;
    lost_model = 0;
    log_drops = 0;
    lost_expect = {};
    ovf_run = 0;
    events_seen = 0;
    events_counted = 0;
    flag_seen = '{0, 0, 0};
    flag_counted = '{0, 0, 0};
    if (accept_first) cmd_q.push_back(0);
    @(negedge ak_clk);
    ak_rst_n <= 1'b1;
  endtask

  // Wait, at a falling edge, until a condition holds
  // Restart the crossing counter and the testbench's own counts at a strobe
  task automatic restart_counters();
    restart <= 1'b1;
    epoch++;
    cn <= '0;
    wr_cn <= '0;
    wr_total = 0;
    cn_total = 0;
    strobe_count = 0;
    close_next = 0;
    zdone_next = 0;
    accept_number = 0;
    @(negedge ak_clk);
    in_resync = 0;
  endtask

  task automatic wait_crossing(input int total);
    while (cn_total < total) @(negedge ak_clk);
  endtask

  task automatic drain(input int max_cycles);
    int waited = 0;
    while ((expq.size() > 0 || cmd_q.size() > 0 || pending_acc || judge_acc) && waited < max_cycles) begin
      @(negedge ak_clk);
      waited++;
    end
    if (expq.size() > 0) begin
      $display("[tb] reader state %0d, queue fill %0d, head kind %0d crossing %03h copied %0d, beats promised %0d, readout valid %0d",
               u_dut.u_reader.state_q, u_dut.u_queue.fill_q, u_dut.head_kind, u_dut.head_cn, u_dut.head_copied,
               u_dut.u_reader.used_q, ro_tvalid);
      $display("[tb] pos %0d need_link %0d link %0d issue %0d req %b rem %0d page %03h", u_dut.u_reader.pos_valid_q, u_dut.u_reader.pos_need_link_q, u_dut.u_reader.link_valid_q, u_dut.u_reader.issue_valid_q, l1_req, u_dut.u_reader.pos_rem_q, u_dut.u_reader.pos_page_q);
      fail($sformatf("%0d events still missing after %0d cycles", expq.size(), max_cycles));
    end
  endtask

  // Every chain that has expired was freed exactly once, and no page was lost
  task automatic check_frees();
    int owned = 0;
    int limit = cn_total - cfg_latency - 3;
    foreach (chains[k]) begin
      chain_c c = chains[k];
      if (!c.freed) owned += c.pages.size();
      if (c.count > 0 && !c.freed && c.n < limit && c.n < zdone_next)
        fail($sformatf("chain of crossing %0d was never freed (count %0d, expiry pointer %0d, crossing %0d)", c.n, c.count, u_dut.u_expiry.expiry_q, cn_total));
    end
    if (owned + pool.size() + retired_pages + unknown_pages != PAGES)
      fail($sformatf("page count broken: %0d owned, %0d free, %0d retired, %0d held by unknown chains", owned,
                     pool.size(), retired_pages, unknown_pages));
    $display("[tb] %0d frees (%0d quarantines, %0d of unknown chains), %0d pages retired, %0d held",
             frees, quarantines, unknown_quarantines, retired_pages, unknown_pages);
  endtask

  task automatic check_counters();
    repeat (4) @(negedge ak_clk);
    if (accepts_counted != accepts_sent)
      fail($sformatf("ACCEPTS counted %0d, %0d accepts sent", accepts_counted, accepts_sent));
    if (lost_counted != lost_model)
      fail($sformatf("ACCEPTS_LOST counted %0d, the model lost %0d accepts", lost_counted, lost_model));
    if (accepts_counted != events_counted + lost_counted)
      fail($sformatf("ACCEPTS %0d is not EVENTS %0d plus ACCEPTS_LOST %0d", accepts_counted, events_counted,
                     lost_counted));
    if (lost_logged + log_drops != lost_model || lost_expect.size() != 0 || log_expect.size() != 0)
      fail($sformatf("%0d lost accepts logged and %0d dropped, the model lost %0d", lost_logged, log_drops,
                     lost_model));
    if (events_counted != events_seen)
      fail($sformatf("EVENTS counted %0d, %0d events received", events_counted, events_seen));
    for (int f = 0; f < 3; f++) begin
      if (flag_counted[f] != flag_seen[f])
        fail($sformatf("FLAG_COUNT[%0d] counted %0d, %0d events carry it", 10 + f, flag_counted[f], flag_seen[f]));
    end
  endtask

  function automatic int id_of(input int total);
    return total & 10'h3FF;
  endfunction

  // Tests
  task automatic test_basic();
    int base = cn_total;
    wait_crossing(base + 10);
    $display("[tb] accepts for closed crossings");
    for (int i = 0; i < 20; i++) begin
      wait_crossing(cn_total + 1);
      cmd_q.push_back(id_of(cn_total - 2 - sequence_random.draw(29)));
    end
    $display("[tb] expired crossings");
    cmd_q.push_back(id_of(cn_total - 60));
    cmd_q.push_back(id_of(cn_total - 41));
    drain(20000);
    wait_crossing(cn_total + 50);
  endtask

  task automatic test_random(input int crossings, input int readiness);
    ready_pct = readiness;
    acc_rate = readiness < 90 ? 100 : 40;
    burst_rate = 20;
    acc_age_max = 1023;
    for (int k = 0; k < crossings / 500; k++) begin
      wait_crossing(cn_total + 500);
      $display("[tb] crossing %0d, %0d accepts, %0d events checked", cn_total, accepts_sent, events_seen);
    end
    acc_rate = 0;
    burst_rate = 0;
    drain(200000);
    wait_crossing(cn_total + cfg_latency + 8);
  endtask

  task automatic test_open();
    wait_crossing(cn_total + 20);
    $display("[tb] accepts wait at the head for an open crossing");
    close_hold = cn_total;
    wait_crossing(cn_total + 3);
    cmd_q.push_back(id_of(cn_total - 1));
    cmd_q.push_back(id_of(cn_total - 5));
    cmd_q.push_back(id_of(cn_total));
    repeat (200) @(negedge ak_clk);
    if (events_seen != 0) fail("an event left before its crossing closed");
    close_hold = 1 << 30;
    drain(20000);
    wait_crossing(cn_total + 50);
  endtask

  task automatic test_boundary();
    int n;
    wait_crossing(cn_total + 30);
    n = cn_total - 10;
    $display("[tb] crossing %0d: accepts every cycle around age %0d and its expiry", n, cfg_latency);
    wait_crossing(n + cfg_latency);
    while (strobe_count != period - 4) @(negedge ak_clk);
    for (int i = 0; i < 16; i++) begin
      cmd_q.push_back(id_of(n));
      @(negedge ak_clk);
    end
    cmd_q.push_back(id_of(n + 1));
    drain(20000);
    wait_crossing(cn_total + 20);
  endtask

  task automatic test_reuse();
    int n;
    wait_crossing(cn_total + 30);
    n = cn_total - 5;
    $display("[tb] two accepts for crossing %0d, readout stalled past the reuse of its table entry", n);
    ready_pct = 0;
    cmd_q.push_back(id_of(n - 2));
    cmd_q.push_back(id_of(n - 1));
    cmd_q.push_back(id_of(n));
    cmd_q.push_back(id_of(n));
    wait_crossing(n + 1024 + 20);
    if (dt_key[n%IDS] == epoch * 65536 + n) fail("table entry was not reused");
    $display("[tb] table entry reused, readout released");
    ready_pct = 90;
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 20);
  endtask

  task automatic test_overflow();
    wait_crossing(cn_total + 20);
    $display("[tb] 32 entries behind an open crossing, then 5 more accepts");
    close_hold = cn_total;
    wait_crossing(cn_total + 2);
    expect_overflow_model = 1;
    model_fill = 0;
    for (int i = 0; i < 24; i++) cmd_q.push_back(id_of(cn_total - (i % 3)));
    repeat (40) @(negedge ak_clk);
    if (l1_busy) fail("busy with 24 entries queued");
    cmd_q.push_back(id_of(cn_total - 4));
    repeat (10) @(negedge ak_clk);
    if (!l1_busy) fail("not busy with 25 entries queued");
    for (int i = 0; i < 7 + 5; i++) cmd_q.push_back(id_of(cn_total - 6));
    repeat (40) @(negedge ak_clk);
    if (events_seen != 0) fail("an event left before the head crossing closed");
    expect_overflow_model = 0;
    check_overflow_order();
    close_hold = 1 << 30;
    drain(40000);
    repeat (10) @(negedge ak_clk);
    if (l1_busy) fail("busy with an empty queue");
    cmd_q.push_back(id_of(cn_total - 3));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // The overflowed accepts come last, right behind the newest queued entry
  task automatic check_overflow_order();
    int over = 0;
    foreach (expq[i]) begin
      if (expq[i].kind == EV_OVERFLOW) over++;
      else if (over > 0) fail("overflow model put an entry behind an overflowed accept");
    end
    if (over != 5) fail($sformatf("overflow model expected 5 overflowed accepts, has %0d", over));
  endtask

  // With the readout stalled no trailer leaves, so every accept that gets an entry keeps it
  task automatic test_held();
    int thresh = 12;
    int issued = 0;
    int over = 0;
    wait_crossing(cn_total + 40);
    drain(20000);
    cfg_busy = 6'(thresh);
    ready_pct = 0;
    repeat (4) @(negedge ak_clk);
    expect_overflow_model = 1;
    model_fill = 0;

    // Step up to two past the threshold, expired accepts first to fill the readout FIFO
    $display("[tb] readout stalled, busy threshold %0d, accepts one at a time", thresh);
    for (int i = 0; i < thresh + 2; i++) begin
      cmd_q.push_back(id_of(cn_total - ((i < 6) ? 60 : 2 + i)));
      issued++;
      repeat (30) @(negedge ak_clk);
      if (model_fill != issued) fail($sformatf("model holds %0d entries after %0d accepts", model_fill, issued));
      if (l1_busy != (model_fill > thresh))
        fail($sformatf("busy is %0d with %0d entries held and threshold %0d", l1_busy, model_fill, thresh));
    end
    $display("[tb] busy follows the threshold up to %0d held entries", model_fill);

    // Fill past 32 back to back, every 8th accept not live
    $display("[tb] burst up to 40 accepts, then 8 more after a pause");
    while (issued < 40) begin
      cmd_q.push_back(id_of(cn_total - ((issued % 8 == 7) ? 60 : 2 + issued % 20)));
      issued++;
    end
    repeat (300) @(negedge ak_clk);
    for (int i = 0; i < 8; i++) cmd_q.push_back(id_of(cn_total - ((i % 8 == 7) ? 60 : 2 + i)));
    issued += 8;
    repeat (300) @(negedge ak_clk);
    expect_overflow_model = 0;

    // Check the model first, then the unit against it
    foreach (expq[i]) begin
      if (expq[i].kind == EV_OVERFLOW) over++;
      else if (over > 0) fail("model queued an accept behind an overflowed one");
    end
    if (over != issued - DEPTH) fail($sformatf("model overflowed %0d of %0d accepts", over, issued));
    if (events_seen != 0) fail("an event left with the readout stalled");
    if (!l1_busy) fail($sformatf("not busy with %0d entries held", model_fill));
    $display("[tb] %0d accepts, %0d overflowed, readout released", issued, over);
    ready_pct = 90;
    drain(40000);
    repeat (10) @(negedge ak_clk);
    if (l1_busy) fail("busy with every trailer sent");
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  task automatic test_ecc();
    int n;
    wait_crossing(cn_total + 20);
    n = close_next + 2;
    for (int i = 0; i < 4; i++) fixed_count[n+i] = 16;
    zdone_hold = n;
    while (close_next < n + 4) @(negedge ak_clk);
    $display("[tb] upsets: record of %0d, link of %0d, descriptor of %0d, single bit of %0d", n, n + 1, n + 2, n + 3);
    upset_record(n, 6, 2);
    upset_record(n + 1, 8, 2);
    upset_descriptor(n + 2);
    dt_log_cn = 12'(n + 2);
    dt_log_detail = 16'(id_of(n + 2));
    upset_record(n + 3, 2, 1);
    zdone_hold = 1 << 30;
    cmd_q.push_back(id_of(n));
    cmd_q.push_back(id_of(n + 1));
    cmd_q.push_back(id_of(n + 2));
    cmd_q.push_back(id_of(n + 3));
    cmd_q.push_back(id_of(n + 1));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
    if (quarantines != 2) fail($sformatf("%0d quarantines, expected 2", quarantines));

    // The uncorrectable descriptor quarantines a chain of unknown pages, the bad link a known one
    $display("[tb] %0d quarantine of an unknown chain holding %0d pages, %0d pages retired", unknown_quarantines,
             unknown_pages, retired_pages);
    if (unknown_quarantines != 1 || !chains[epoch*65536+n+2].unknown)
      fail($sformatf("crossing %0d with the uncorrectable descriptor not quarantined as an unknown chain", n + 2));
    if (unknown_pages != chains[epoch*65536+n+2].pages.size())
      fail($sformatf("%0d pages held by unknown chains, crossing %0d has %0d", unknown_pages, n + 2,
                     chains[epoch*65536+n+2].pages.size()));
    if (retired_pages != chains[epoch*65536+n+1].pages.size())
      fail($sformatf("%0d pages retired, the chain cut at its link has %0d", retired_pages,
                     chains[epoch*65536+n+1].pages.size()));
    check_retired_log(n + 1, chains[epoch*65536+n+1].pages[0]);
    check_retired_log(n + 2, id_of(n + 2));
    if (log_unc < 3 || log_corr < 1 || log_retired < 2)
      fail($sformatf("error log has %0d uncorrectable, %0d corrected, %0d retired entries", log_unc,
                     log_corr, log_retired));

    // Each descriptor and store read with an ECC result is counted and logged once, a
    // descriptor read with the crossing it was made for
    $display("[tb] %0d ECC results: %0d descriptor reads, %0d store reads, %0d log entries", ecc_results,
             dt_ecc_reads, store_ecc_reads, log_unc + log_corr);
    if (dt_ecc_reads == 0) fail("no descriptor read with an ECC result");
    if (ecc_results != dt_ecc_reads + store_ecc_reads)
      fail($sformatf("%0d ECC results counted for %0d descriptor and %0d store reads", ecc_results,
                     dt_ecc_reads, store_ecc_reads));
    if (log_unc + log_corr != ecc_results)
      fail($sformatf("%0d ECC log entries for %0d ECC results", log_unc + log_corr, ecc_results));
    if (dt_ecc_logs != dt_ecc_reads)
      fail($sformatf("%0d log entries name descriptor %0d and crossing %0d, %0d reads of it had an ECC result",
                     dt_ecc_logs, id_of(n + 2), n + 2, dt_ecc_reads));
  endtask

  // One retired-chain entry names the crossing, with the head page or the crossing id as detail
  task automatic check_retired_log(input int n, input int detail);
    int found = 0;
    foreach (retired_log_cn[i]) begin
      if (retired_log_cn[i] == n % 4096) begin
        found++;
        if (retired_log_detail[i] != detail)
          fail($sformatf("retired-chain entry of crossing %0d has detail %04h, expected %04h", n,
                         retired_log_detail[i], detail));
      end
    end
    if (found != 1) fail($sformatf("%0d retired-chain entries of crossing %0d, expected 1", found, n));
  endtask

  // Beyond the overflowed accepts that the newest entry answers, accepts get no event. They are
  // counted and logged instead.
  task automatic test_lost();
    int extra = 5;
    wait_crossing(cn_total + 20);
    drain(20000);
    $display("[tb] readout held off, head crossing open, %0d entries and %0d overflowed accepts", DEPTH,
             OVF_ANSWERED + extra);
    ready_pct = 0;
    close_hold = cn_total;
    wait_crossing(cn_total + 2);
    expect_overflow_model = 1;
    model_fill = 0;
    ovf_run = 0;
    cmd_q.push_back(id_of(cn_total - 1));
    for (int i = 1; i < DEPTH + OVF_ANSWERED + extra; i++) cmd_q.push_back(id_of(cn_total - 2 - i % 50));
    while (cmd_q.size() > 0 || pending_acc || judge_acc) @(negedge ak_clk);
    repeat (40) @(negedge ak_clk);
    expect_overflow_model = 0;

    // Check the model first, then the unit against it
    $display("[tb] %0d accepts: %0d lost by the model, %0d counted, %0d logged, %0d log drops", accepts_sent,
             lost_model, lost_counted, lost_logged, log_drops);
    if (lost_model != extra) fail($sformatf("model lost %0d accepts, expected %0d", lost_model, extra));
    if (lost_counted != extra) fail($sformatf("%0d lost accepts counted, expected %0d", lost_counted, extra));
    if (lost_logged != extra || log_drops != 0)
      fail($sformatf("%0d lost accepts logged and %0d dropped, expected %0d logged", lost_logged, log_drops, extra));
    if (events_seen != 0) fail("an event left with the readout held off");

    $display("[tb] head crossing closed, readout released");
    close_hold = 1 << 30;
    ready_pct = 90;
    drain(100000);

    // Events that leave meanwhile do not make room for more accepts without an entry
    $display("[tb] writer held at the lag limit, queue empty, readout running");
    cmd_q.push_back(id_of(cn_total - 3));
    drain(20000);
    wr_hold = cn_total;
    wr_hold_en = 1;
    wait_crossing(wr_hold + LAG_MAX + 4);
    for (int i = 0; i < OVF_ANSWERED + extra; i++) cmd_q.push_back(id_of(cn_total - 3 - i % 20));
    drain(100000);
    repeat (40) @(negedge ak_clk);
    $display("[tb] %0d lost by the model, %0d counted, %0d logged, %0d log drops", lost_model, lost_counted,
             lost_logged, log_drops);
    if (lost_model != 2 * extra || lost_counted != 2 * extra || lost_logged != 2 * extra || log_drops != 0)
      fail($sformatf("%0d lost accepts counted and %0d logged, expected %0d", lost_counted, lost_logged, 2 * extra));
    if (u_dut.u_queue.fill_q != 0) fail("an accept took an entry at the lag limit");
    wr_hold_en = 0;
    while (wr_cn != cn) @(negedge ak_clk);
    repeat (4) @(negedge ak_clk);
    cmd_q.push_back(id_of(cn_total - 3));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // Chains that no queued accept takes are marked expired, a handed-over chain is not
  task automatic test_mark();
    int n;
    int seen;
    wait_crossing(cn_total + 20);
    drain(20000);
    n = close_next + 2;
    for (int i = 0; i < 4; i++) begin
      fixed_count[n+i] = (i == 3) ? 14 : 8;
      expect_expire[epoch*65536+n+i] = (i == 2) ? 0 : 1;
    end
    while (close_next < n + 4) @(negedge ak_clk);

    // Fill the readout FIFO with one event, so the next entry waits at the head
    $display("[tb] readout stalled, event of crossing %0d fills the FIFO, crossing %0d queued behind it", n + 3, n + 2);
    ready_pct = 0;
    repeat (4) @(negedge ak_clk);
    cmd_q.push_back(id_of(n + 3));
    cmd_q.push_back(id_of(n + 2));
    seen = events_seen;

    // Let the expiry engine pass all four crossings
    wait_crossing(n + 3 + cfg_latency + 6);
    $display("[tb] expiry passed crossing %0d with the readout stalled", n + 3);
    if (events_seen != seen) fail("an event left with the readout stalled");
    if (u_dut.u_queue.fill_q != 1) fail($sformatf("queue holds %0d entries, expected 1", u_dut.u_queue.fill_q));
    for (int i = 0; i < 4; i++) begin
      chain_c c = chains[epoch*65536+n+i];
      if (c.freed != (i != 2))
        fail($sformatf("chain of crossing %0d freed %0d with the readout stalled, expected %0d", n + i,
                       c.freed, i != 2));
    end

    // Release the readout so the queued entry sends its event and frees the chain
    $display("[tb] readout released");
    ready_pct = 90;
    drain(20000);
    repeat (20) @(negedge ak_clk);
    if (!chains[epoch*65536+n+2].freed) fail($sformatf("chain of crossing %0d never freed", n + 2));
    if (marks_checked != 4) fail($sformatf("%0d of 4 frees checked for the expired mark", marks_checked));
    $display("[tb] %0d frees checked for the expired mark", marks_checked);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // A handed-over chain is marked expired in the table as the expiry engine passes it,
  // long before the entry that owns it frees it
  task automatic test_handover();
    int n;
    int seen;
    wait_crossing(cn_total + 20);
    drain(20000);
    n = close_next + 2;
    fixed_count[n] = 14;
    fixed_count[n+1] = 8;
    while (close_next < n + 2) @(negedge ak_clk);

    $display("[tb] readout stalled, event of crossing %0d fills the FIFO, crossing %0d queued behind it", n, n + 1);
    ready_pct = 0;
    repeat (4) @(negedge ak_clk);
    cmd_q.push_back(id_of(n));
    cmd_q.push_back(id_of(n + 1));
    seen = events_seen;
    wait_crossing(n + 1 + cfg_latency + 6);
    if (events_seen != seen) fail("an event left with the readout stalled");
    if (u_dut.u_queue.fill_q != 1 || !u_dut.u_queue.duty_q[0])
      fail($sformatf("queue holds %0d entries, head duty %0d, expected one entry that owns the chain",
                     u_dut.u_queue.fill_q, u_dut.u_queue.duty_q[0]));
    if (chains[epoch*65536+n+1].freed) fail($sformatf("handed-over chain of crossing %0d freed", n + 1));
    if (!chains[epoch*65536+n].freed) fail($sformatf("chain of crossing %0d not spliced", n));

    $display("[tb] expiry passed crossing %0d: read its table entry, %0d expired marks taken", n + 1, marks_taken);
    if (!desc_expired(n)) fail($sformatf("table entry of spliced crossing %0d does not answer expired", n));
    if (!desc_expired(n + 1))
      fail($sformatf("table entry of handed-over crossing %0d does not answer expired", n + 1));

    $display("[tb] readout released");
    ready_pct = 90;
    drain(20000);
    repeat (20) @(negedge ak_clk);
    if (!chains[epoch*65536+n+1].freed) fail($sformatf("chain of crossing %0d never freed", n + 1));
    if (!desc_expired(n + 1))
      fail($sformatf("table entry of crossing %0d does not answer expired after its free", n + 1));
    if (marks_taken != 1) fail($sformatf("%0d expired marks of count 0 taken, expected 1", marks_taken));
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // The readout stalls in the middle of a walk while the expiry engine passes the walked
  // crossing and about `ahead` crossings more, then the walk meets a bad link. With `again`
  // set, an accept of the crossing 4,096 later is queued and passed by the engine meanwhile.
  task automatic test_bad_stall(input int ahead, input bit again);
    int n;
    int passed;
    wait_crossing(cn_total + 20);
    drain(20000);
    n = close_next + 2;
    fixed_count[n] = 40;
    for (int i = 1; i <= 5; i++) fixed_count[n+i*1024] = 8;
    ready_pct = 0;

    // Upset the link of page 1 once the zone reader has finished the crossing
    while (zdone_next <= n) @(negedge ak_clk);
    upset_record(n, 4, 2);
    cmd_q.push_back(id_of(n));
    while (!(u_dut.u_reader.state_q == 3'd2 && u_dut.u_reader.ev_cn_q == 12'(n))) @(negedge ak_clk);
    $display("[tb] readout stalled in the walk of crossing %0d, bad link on page 1", n);

    // Queue an accept of the crossing 4,096 later, which the engine passes and copies
    if (again) begin
      wait_crossing(n + 4096 + 2);
      cmd_q.push_back(id_of(n + 4096));
      $display("[tb] accept of crossing %0d queued behind the stalled walk", n + 4096);
    end

    wait_crossing(n + ahead + cfg_latency + 2);
    passed = int'(u_dut.u_expiry.expiry_q - 12'(n)) + (again ? 4096 : 0);
    if (u_dut.u_reader.state_q != 3'd2 || !u_dut.head_copied)
      fail("the walk did not wait through the stall with its copy");
    if (again && !u_dut.u_queue.duty_q[1]) fail($sformatf("crossing %0d holds no copy", n + 4096));
    $display("[tb] engine %0d crossings past crossing %0d, readout released", passed, n);
    ready_pct = 90;
    drain(200000);

    // Only the walked chain is quarantined, also after the engine passes the next crossings
    // with its id
    wait_crossing(n + 4096 + cfg_latency + 10);
    if (!chains[epoch*65536+n].freed) fail($sformatf("chain of crossing %0d never freed", n));
    if (quarantines != 1) fail($sformatf("%0d quarantines, expected 1", quarantines));
    $display("[tb] one quarantine, of crossing %0d", n);
  endtask

  // The writer falls far behind the crossing counter with the zone reader stalled. Live
  // accepts wait for their crossings, and at the lag limit accepts take no entry.
  task automatic test_lag();
    int z;
    int seen;
    wait_crossing(cn_total + 20);
    drain(20000);
    close_gate = 1;

    $display("[tb] zone reader stalled at crossing %0d, the writer closes up to the table limit", zdone_next);
    z = zdone_next;
    zdone_hold = z;
    close_hold = z + 1000;
    while (cn_total < close_hold + 1 || wr_cn != cn) @(negedge ak_clk);
    wr_hold = cn_total;
    wr_hold_en = 1;
    $display("[tb] writer stalled at crossing %0d", wr_hold);

    wait_crossing(z + 2100);
    $display("[tb] crossing %0d: writer %0d and expiry engine %0d crossings behind, live and expired accepts",
             cn_total, cn_total - wr_hold, cn_total - z);
    seen = events_seen;
    cmd_q.push_back(id_of(cn_total - 5));
    cmd_q.push_back(id_of(cn_total - 1));
    cmd_q.push_back(id_of(cn_total - 60));
    repeat (300) @(negedge ak_clk);
    if (expq.size() != 3 || expq[0].kind != EV_LIVE || expq[1].kind != EV_LIVE || expq[2].kind != EV_EXPIRED)
      fail("model did not judge the accepts of age 5, 1 and 60 live, live and expired");
    if (events_seen != seen) fail("an accept was answered while its crossing was open");
    if (!l1_busy) fail($sformatf("not busy with the writer %0d crossings behind", cn_total - wr_hold));

    wait_crossing(wr_hold + LAG_MAX + 4);
    $display("[tb] crossing %0d: writer %0d crossings behind, at the lag limit, accepts take no entry",
             cn_total, cn_total - wr_hold);
    for (int i = 0; i < 4; i++) cmd_q.push_back(id_of(cn_total - 2 - 7 * i));
    repeat (300) @(negedge ak_clk);
    if (u_dut.u_queue.fill_q != 3) fail($sformatf("queue holds %0d entries, expected the 3 from before the limit",
                                                  u_dut.u_queue.fill_q));
    if (events_seen != seen) fail("an event left while the head crossing was open");

    $display("[tb] writer and zone reader released, the writer's crossing catches up one step per cycle");
    wr_hold_en = 0;
    close_hold = 1 << 30;
    zdone_hold = 1 << 30;
    drain(400000);
    while (12'(cn - expiry_cn) > 12'(cfg_latency + 8)) @(negedge ak_clk);
    $display("[tb] crossing %0d: the expiry engine has caught up", cn_total);
    repeat (20) @(negedge ak_clk);
    if (l1_busy) fail("busy after the writer caught up");

    $display("[tb] writer held again, lag limit with an empty queue");
    wr_hold = cn_total;
    wr_hold_en = 1;
    wait_crossing(wr_hold + LAG_MAX + 4);
    for (int i = 0; i < 3; i++) cmd_q.push_back(id_of(cn_total - 3 - i));
    drain(20000);
    if (u_dut.u_queue.fill_q != 0) fail("an accept took an entry at the lag limit");
    wr_hold_en = 0;
    while (wr_cn != cn) @(negedge ak_clk);
    repeat (4) @(negedge ak_clk);
    cmd_q.push_back(id_of(cn_total - 3));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // Hold the writer for a whole counter range, so that the 12-bit lag steps from all ones to
  // zero. Accepts arrive in every cycle around that step and busy is watched in every cycle.
  task automatic test_lag_range();
    int busy_low = 0;
    wait_crossing(cn_total + 20);
    drain(20000);
    while (wr_cn != cn) @(negedge ak_clk);
    wr_hold = cn_total;
    wr_hold_en = 1;
    $display("[tb] writer held at crossing %0d", wr_hold);

    // Watch busy from well past its level until the writer is released
    fork
      begin
        wait_crossing(wr_hold + LAG_BUSY + 4);
        while (wr_hold_en) begin
          if (!l1_busy) busy_low++;
          @(negedge ak_clk);
        end
      end
    join_none

    // Send one accept per cycle from a lag of 4,095 until the lag has been 4,096 for a while
    wait_crossing(wr_hold + 4095);
    $display("[tb] crossing %0d: lag 4,095, accepts in every cycle across the step to 4,096", cn_total);
    while (cn_total < wr_hold + 4097) begin
      cmd_q.push_back(id_of(cn_total - 3));
      @(negedge ak_clk);
    end
    drain(20000);
    if (u_dut.u_queue.fill_q != 0) fail("an accept took an entry with the writer 4,096 crossings behind");

    wait_crossing(cn_total + 20);
    $display("[tb] writer released at crossing %0d", cn_total);
    wr_hold_en = 0;
    if (busy_low != 0)
      fail($sformatf("busy was low in %0d cycles with the writer more than %0d crossings behind", busy_low, LAG_BUSY));
    while (wr_total != cn_total) @(negedge ak_clk);
    repeat (4) @(negedge ak_clk);
    if (l1_busy) fail("busy after the writer caught up");
    cmd_q.push_back(id_of(cn_total - 3));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // The expiry engine's crossing, told from the closes that it gates
  function automatic int engine_total();
    return close_next - int'(12'(12'(close_next) - expiry_cn));
  endfunction

  // Stall the zone reader until the engine is more than a counter range behind, then release it
  task automatic test_wrap();
    int z;
    int released;
    int behind;
    wait_crossing(cn_total + 20);
    drain(20000);
    close_gate = 1;
    max_records = 8;

    $display("[tb] zone reader stalled at crossing %0d, the writer closes up to the table limit", zdone_next);
    z = zdone_next;
    zdone_hold = z;
    wait_crossing(z + 3500);
    $display("[tb] crossing %0d: expiry engine %0d crossings behind, live and expired accepts", cn_total,
             cn_total - engine_total());
    cmd_q.push_back(id_of(cn_total - 10));
    cmd_q.push_back(id_of(cn_total - 2));
    cmd_q.push_back(id_of(cn_total - cfg_latency - 3));

    wait_crossing(z + 4096 + cfg_latency + 200);
    if (events_seen != 0) fail("an event left while its crossing was open");
    behind = cn_total - engine_total();
    $display("[tb] crossing %0d: expiry engine %0d crossings behind, zone reader released", cn_total, behind);
    if (behind != cn_total - z) fail($sformatf("expiry engine moved during the stall, %0d crossings behind", behind));
    zdone_hold = 1 << 30;
    released = cn_total;

    // Catch up within three counter ranges of crossings
    while (cn_total - engine_total() > cfg_latency + 8) begin
      @(negedge ak_clk);
      if (cn_total - released > 3 * 4096)
        fail($sformatf("expiry engine still %0d crossings behind, %0d crossings after the release",
                       cn_total - engine_total(), cn_total - released));
    end
    $display("[tb] crossing %0d: the expiry engine has caught up after %0d crossings", cn_total, cn_total - released);
    wait_crossing(cn_total + 20);
    behind = cn_total - engine_total();
    if (behind > cfg_latency + 8) fail($sformatf("expiry engine fell back to %0d crossings behind", behind));
    if (close_next < cn_total - 2) fail($sformatf("closes lag the counter by %0d crossings", cn_total - close_next));

    $display("[tb] live and expired accepts after the catch-up");
    cmd_q.push_back(id_of(cn_total - 3));
    cmd_q.push_back(id_of(cn_total - cfg_latency - 5));
    drain(40000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // Check busy against the writer lag of two cycles before, in every cycle while watched
  task automatic watch_busy();
    while (lag_watch) begin
      automatic int lag = cn_total - wr_total;
      if (lag >= LAG_BUSY + 2 && !l1_busy)
        fail($sformatf("busy low with the writer %0d crossings behind", lag));
      if (lag <= LAG_BUSY - 3 && u_dut.held_q + 2 <= cfg_busy && l1_busy)
        fail($sformatf("busy with the writer %0d crossings behind and %0d entries held", lag, u_dut.held_q));
      @(negedge ak_clk);
    end
  endtask

  // Send one accept once the writer lag has fallen to a level
  task automatic accept_at_lag(input int level, input int age);
    while (cn_total - wr_total > level) @(negedge ak_clk);
    cmd_q.push_back(id_of(cn_total - age));
  endtask

  // Hold the writer while the counter steps in every cycle, until the lag is past 17 counter
  // ranges, then release it with the counter stopped so that the lag falls by one per cycle.
  // Busy is checked in every cycle, and accepts on both sides of the limit on the way up and
  // down must take an entry exactly below it.
  task automatic test_lag_long();
    int peak = 17 * 4096 + 300;
    wait_crossing(cn_total + 20);
    drain(20000);
    close_gate = 1;
    max_records = 0;
    while (wr_cn != cn) @(negedge ak_clk);
    wr_hold = cn_total;
    wr_hold_en = 1;
    lag_follow = 1;
    close_hold = wr_hold;
    zdone_hold = wr_hold;
    lag_watch = 1;
    fork
      watch_busy();
    join_none
    $display("[tb] writer held at crossing %0d, the counter steps in every cycle", wr_hold);
    fast_count = 1;
    wait_crossing(wr_hold + 16 * 4096 + 64);
    $display("[tb] lag %0d, past 16 counter ranges", cn_total - wr_total);
    cmd_q.push_back(id_of(cn_total - 3));
    wait_crossing(wr_hold + peak);
    fast_count = 0;
    count_stop = 1;
    repeat (4) @(negedge ak_clk);
    $display("[tb] lag %0d, counter stopped and writer released", cn_total - wr_total);
    cmd_q.push_back(id_of(cn_total - 3));
    repeat (4) @(negedge ak_clk);
    wr_hold_en = 0;

    // Send accepts on both sides of the limit, expired ones below it so that none waits
    accept_at_lag(69000, 3);
    accept_at_lag(40000, 3);
    accept_at_lag(12000, 3);
    accept_at_lag(10000, 3);
    accept_at_lag(9000, 3);
    accept_at_lag(6000, 3);
    accept_at_lag(2500, 3);
    accept_at_lag(LAG_MAX + 10, 3);
    accept_at_lag(LAG_MAX - 10, cfg_latency + 5);
    accept_at_lag(1500, cfg_latency + 5);
    accept_at_lag(500, cfg_latency + 5);
    while (wr_total != cn_total) @(negedge ak_clk);
    $display("[tb] writer caught up at cycle %0d", cycle);
    drain(20000);
    repeat (4) @(negedge ak_clk);
    if (l1_busy) fail("busy after the writer caught up");
    lag_watch = 0;
    count_stop = 0;
    close_hold = 1 << 30;
    zdone_hold = 1 << 30;
    cmd_q.push_back(id_of(cn_total - cfg_latency - 5));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // Stall the zone reader while the counter steps in every cycle, until the expiry engine is
  // past 35 counter ranges behind, then release it with the counter stopped. The engine must
  // pass every crossing older than L, and live accepts are answered after it has.
  task automatic test_age_long();
    int z;
    int behind;
    int engine;
    int still = 0;
    wait_crossing(cn_total + 20);
    drain(20000);
    close_gate = 1;
    max_records = 2;
    z = zdone_next;
    zdone_hold = z;
    $display("[tb] zone reader stalled at crossing %0d, the counter steps in every cycle", z);
    fast_count = 1;
    wait_crossing(z + 35 * 4096 + 500);
    fast_count = 0;
    count_stop = 1;
    repeat (4) @(negedge ak_clk);
    behind = cn_total - engine_total();
    $display("[tb] crossing %0d: expiry engine %0d crossings behind, counter stopped, zone reader released",
             cn_total, behind);
    if (behind != cn_total - z) fail($sformatf("expiry engine moved during the stall, %0d crossings behind", behind));
    zdone_hold = 1 << 30;

    // Catch up with no pause of 20,000 cycles
    engine = engine_total();
    while (cn_total - engine_total() > cfg_latency + 8) begin
      @(negedge ak_clk);
      if (engine_total() != engine) begin
        engine = engine_total();
        still = 0;
        if ((cn_total - engine) % 16384 == 0)
          $display("[tb] cycle %0d: expiry engine %0d crossings behind", cycle, cn_total - engine);
      end else if (++still > 20000) begin
        fail($sformatf("expiry engine stopped %0d crossings behind a stopped counter with L = %0d",
                       cn_total - engine, cfg_latency));
      end
    end
    $display("[tb] cycle %0d: the expiry engine has caught up, %0d crossings behind", cycle,
             cn_total - engine_total());
    count_stop = 0;
    wait_crossing(cn_total + 4);
    $display("[tb] live and expired accepts after the catch-up");
    cmd_q.push_back(id_of(cn_total - 3));
    cmd_q.push_back(id_of(cn_total - cfg_latency - 5));
    drain(40000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // Start a resync with the writer more than a counter range behind. The count starts again
  // from the two crossing numbers in the first cycle of the resync, so accepts around its
  // start overflow before it and are answered as resync accepts from that cycle on.
  task automatic test_lag_resync();
    wait_crossing(cn_total + 20);
    drain(20000);
    max_records = 0;
    while (wr_cn != cn) @(negedge ak_clk);
    wr_hold = cn_total;
    wr_hold_en = 1;
    lag_follow = 1;
    close_hold = wr_hold;
    fast_count = 1;
    wait_crossing(wr_hold + 4096 + 500);
    fast_count = 0;
    repeat (4) @(negedge ak_clk);
    $display("[tb] lag %0d, accepts in every cycle around the start of a resync", cn_total - wr_total);
    for (int i = 0; i < 10; i++) cmd_q.push_back(id_of(cn_total - 3));
    repeat (5) @(negedge ak_clk);
    hold <= 1'b1;
    repeat (50) @(negedge ak_clk);
    $display("[tb] writer released in the resync");
    wr_hold_en = 0;
    while (!l1_idle || wr_total != cn_total) @(negedge ak_clk);
    drain(20000);
    $display("[tb] rebuild, then restart at a strobe");
    rebuild();
    close_hold = 1 << 30;
    hold <= 1'b0;
    repeat (20) @(negedge ak_clk);
    restart_counters();
    wait_crossing(cfg_latency + 20);
    $display("[tb] accepts after the restart");
    for (int i = 0; i < 5; i++) cmd_q.push_back(id_of(cn_total - 2 - i));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // Step the counter (1), the writer (2), both (3) or neither (0) at the next edge
  task automatic step_lag(input int pick);
    fast_count = pick == 1 || pick == 3;
    wr_hold_en = !(pick == 2 || pick == 3);
    @(negedge ak_clk);
    fast_count = 0;
    wr_hold_en = 1;
  endtask

  // Step the counter and the writer around an edge of a counter range, in any order from cycle
  // to cycle, so that the lag wraps up and down in consecutive cycles. The last two steps cross
  // the edge up and straight down again, then the writer alone brings the lag down by 2,200, so
  // the levels are also checked well below the edge after a wrap that was undone at once. Both
  // levels are checked in every cycle by the checker and by the busy watch.
  task automatic jitter_around(input int edge_lag, input int cycles);
    int ups = 0;
    int downs = 0;
    fast_count = 1;
    while (cn_total - wr_total < edge_lag - 3) @(negedge ak_clk);
    fast_count = 0;
    count_stop = 1;
    @(negedge ak_clk);
    for (int i = 0; i < cycles; i++) begin
      automatic int lag = cn_total - wr_total;
      automatic int pick = sequence_random.draw(4);
      if (lag <= edge_lag - 4) pick = 1;
      if (lag >= edge_lag + 3) pick = 2;
      step_lag(pick);
      if (lag == edge_lag - 1 && cn_total - wr_total == edge_lag) ups++;
      if (lag == edge_lag && cn_total - wr_total == edge_lag - 1) downs++;
    end
    while (cn_total - wr_total != edge_lag - 1) step_lag(cn_total - wr_total < edge_lag ? 1 : 2);
    step_lag(1);
    step_lag(2);
    fast_count = 0;
    wr_hold_en = 1;
    @(negedge ak_clk);
    $display("[tb] lag around %0d for %0d cycles: %0d steps up and %0d down across it, the last two in a row",
             edge_lag, cycles, ups, downs);
    if (ups < 20 || downs < 20) fail($sformatf("only %0d steps up and %0d down across a lag of %0d", ups, downs,
                                               edge_lag));
    wr_hold_en = 0;
    while (cn_total - wr_total > edge_lag - 2200) @(negedge ak_clk);
    wr_hold_en = 1;
    repeat (4) @(negedge ak_clk);
    $display("[tb] writer brought the lag down to %0d", cn_total - wr_total);
  endtask

  task automatic test_lag_jitter();
    wait_crossing(cn_total + 20);
    drain(20000);
    close_gate = 1;
    max_records = 0;
    while (wr_cn != cn) @(negedge ak_clk);
    wr_hold = cn_total;
    wr_hold_en = 1;
    lag_follow = 1;
    close_hold = wr_hold;
    zdone_hold = wr_hold;
    lag_watch = 1;
    fork
      watch_busy();
    join_none
    $display("[tb] writer held at crossing %0d", wr_hold);
    jitter_around(4096, 2000);
    jitter_around(2 * 4096, 2000);
    jitter_around(3 * 4096, 2000);

    // Let the writer down through the same edges one step at a time, the counter stopped
    $display("[tb] lag %0d, writer released with the counter stopped", cn_total - wr_total);
    wr_hold_en = 0;
    while (wr_total != cn_total) @(negedge ak_clk);
    repeat (4) @(negedge ak_clk);
    if (l1_busy) fail("busy after the writer caught up");
    lag_watch = 0;
    count_stop = 0;
    close_hold = 1 << 30;
    zdone_hold = 1 << 30;
    cmd_q.push_back(id_of(cn_total - cfg_latency - 5));
    drain(40000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  task automatic test_reset();
    wait_crossing(cn_total + 10);
    $display("[tb] reset in the middle of an event");
    ready_pct = 30;
    for (int i = 0; i < 6; i++) cmd_q.push_back(id_of(cn_total - 2 - i));
    while (!(ro_tvalid && !ro_tlast && events_seen >= 1)) @(negedge ak_clk);
    do_reset(3, 1'b1);
    $display("[tb] accept in the first cycle after reset, answered as resync");
    ready_pct = 90;
    drain(20000);
    while (!ready) @(negedge ak_clk);
    wait_crossing(cn_total + 400);
    for (int i = 0; i < 10; i++) cmd_q.push_back(id_of(cn_total - 3 - i));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  task automatic test_resync();
    wait_crossing(cn_total + 40);
    drain(20000);
    $display("[tb] queued accepts behind an open crossing, then a resync");
    close_hold = cn_total;
    wait_crossing(cn_total + 2);
    for (int i = 0; i < 5; i++) cmd_q.push_back(id_of(cn_total - 1 - i));
    repeat (20) @(negedge ak_clk);
    foreach (expq[i]) expq[i].kind = EV_RESYNC;
    hold <= 1'b1;
    repeat (3) @(negedge ak_clk);
    cmd_q.push_back(id_of(cn_total - 3));
    repeat (50) @(negedge ak_clk);
    while (!l1_idle) @(negedge ak_clk);
    drain(20000);
    $display("[tb] rebuild, then restart at a strobe");
    rebuild();
    close_hold = 1 << 30;
    hold <= 1'b0;
    repeat (20) @(negedge ak_clk);
    cmd_q.push_back(id_of(cn_total - 1));
    repeat (20) @(negedge ak_clk);
    drain(20000);
    restart_counters();
    wait_crossing(40);
    $display("[tb] accepts after the restart");
    for (int i = 0; i < 10; i++) cmd_q.push_back(id_of(cn_total - 2 - i));
    drain(20000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // Lost accepts that find the unit's own lost-accept entry still waiting behind the ECC
  // results of a walk are counted, and each entry not logged is reported as dropped
  task automatic test_lost_drop();
    int n;
    int m;
    wait_crossing(cn_total + 20);
    drain(20000);
    interfere_pct = 0;
    free_ready_pct = 100;
    ready_pct = 100;
    close_gate = 1;

    // Hold crossing m open so its accept waits at the head, with the upset walk of crossing n behind it
    n = close_next + 2;
    m = n + 1;
    fixed_count[n] = 14;
    close_hold = m;
    wait_crossing(m + 2);
    while (close_next < m) @(negedge ak_clk);
    for (int k = 0; k < 14; k++) upset_record(n, k, 1);
    cmd_q.push_back(id_of(m));
    cmd_q.push_back(id_of(n));
    repeat (10) @(negedge ak_clk);
    $display("[tb] crossing %0d open at the head, 14 upset records of crossing %0d behind it, writer held", m, n);
    wr_hold = cn_total;
    wr_hold_en = 1;
    wait_crossing(wr_hold + LAG_MAX + 4);

    // Answer 1,023 accepts without an entry, then lose one per cycle while the head closes and
    // the walk reports a corrected error in each record
    $display("[tb] lag limit: %0d accepts answered without an entry, then 300 lost ones", OVF_ANSWERED);
    for (int i = 0; i < OVF_ANSWERED; i++) cmd_q.push_back(id_of(cn_total - 3 - i % 20));
    while (cmd_q.size() > 0 || pending_acc || judge_acc) @(negedge ak_clk);
    repeat (4) @(negedge ak_clk);
    close_hold = 1 << 30;
    for (int i = 0; i < 300; i++) cmd_q.push_back(id_of(cn_total - 3 - i % 20));
    drain(100000);
    repeat (40) @(negedge ak_clk);
    $display("[tb] %0d lost by the model, %0d counted, %0d logged, %0d log drops, %0d store ECC results",
             lost_model, lost_counted, lost_logged, log_drops, store_ecc_reads);
    if (log_drops == 0) fail("no lost-accept entry was dropped, so the drop path was not reached");
    if (lost_model != 300 || lost_counted != lost_model)
      fail($sformatf("%0d lost accepts counted, the model lost %0d of 300", lost_counted, lost_model));
    if (lost_logged + log_drops != lost_model || log_expect.size() != 0)
      fail($sformatf("%0d lost accepts logged and %0d dropped, %0d entries still expected", lost_logged,
                     log_drops, log_expect.size()));

    wr_hold_en = 0;
    while (wr_cn != cn) @(negedge ak_clk);
    repeat (4) @(negedge ak_clk);
    cmd_q.push_back(id_of(cn_total - 3));
    drain(20000);
    while (12'(cn - expiry_cn) > 12'(cfg_latency + 8)) @(negedge ak_clk);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  // Fill every entry with the readout stalled, and count overflowed accepts on the newest
  task automatic stall_full(input int ahead);
    wait_crossing(cn_total + 40);
    drain(20000);
    $display("[tb] readout stalled, %0d entries held, %0d accepts counted on the newest", DEPTH, ahead);
    ready_pct = 0;
    close_hold = cn_total;
    wait_crossing(cn_total + 2);
    stall_seen = events_seen;
    expect_overflow_model = 1;
    model_fill = 0;
    for (int i = 0; i < DEPTH + ahead; i++) cmd_q.push_back(id_of(cn_total - 1 - i % 5));
    while (cmd_q.size() > 0 || pending_acc || judge_acc) @(negedge ak_clk);
    repeat (20) @(negedge ak_clk);
  endtask

  // Resync with the readout stalled. The finish step must wait while events owed from before
  // the resync cannot leave, and may end once they have left. Then fill every entry with the
  // readout stalled again before the restart, and count more accepts on the newest entry,
  // numbered from zero.
  task automatic restart_stalled(input int ahead, input int behind);
    int owed_before;
    int seen_before;
    int left;
    $display("[tb] resync with the readout stalled");
    foreach (expq[i]) if (expq[i].kind != EV_OVERFLOW) expq[i].kind = EV_RESYNC;
    owed_before = expq.size();
    seen_before = events_seen;
    close_hold = close_next;
    hold <= 1'b1;
    repeat (50) @(negedge ak_clk);
    while (zdone_next != close_next) @(negedge ak_clk);

    // Check that the finish step holds while the owed events cannot leave
    $display("[tb] %0d events owed from before the resync, finish step held for 400 cycles", owed_before);
    repeat (400) begin
      @(negedge ak_clk);
      if (l1_idle) fail($sformatf("idle with the readout stalled and %0d events owed", owed_before));
    end
    if (events_seen != seen_before) fail("an event left with the readout stalled");

    // Release the readout, then check that the owed events have gone at the idle. The 16
    // beats of the readout FIFO hold at most 8 empty events that have not reached the sink.
    ready_pct = 90;
    while (!l1_idle) @(negedge ak_clk);
    left = owed_before - (events_seen - seen_before);
    $display("[tb] idle with %0d of the %0d owed events not yet at the sink", left, owed_before);
    if (left > 8)
      fail($sformatf("idle with %0d events owed from before the resync still to leave", left));
    drain(20000);
    rebuild();

    // Fill every entry again between the idle and the restart
    $display("[tb] readout stalled before the restart, %0d entries held, %0d accepts counted on the newest",
             DEPTH, ahead);
    ready_pct = 0;
    stall_seen = events_seen;
    model_fill = 0;
    for (int i = 0; i < DEPTH + ahead; i++) cmd_q.push_back(id_of(cn_total - 1 - i % 5));
    while (cmd_q.size() > 0 || pending_acc || judge_acc) @(negedge ak_clk);
    repeat (20) @(negedge ak_clk);
    close_hold = 1 << 30;
    hold <= 1'b0;
    repeat (20) @(negedge ak_clk);
    restart_counters();
    wait_crossing(40);
    $display("[tb] restart, %0d accepts counted on the newest entry", behind);
    for (int i = 0; i < behind; i++) cmd_q.push_back(id_of(cn_total - 2 - i));
    while (cmd_q.size() > 0 || pending_acc || judge_acc) @(negedge ak_clk);
    repeat (20) @(negedge ak_clk);
  endtask

  // Release the readout and check every event in order
  task automatic release_stalled();
    expect_overflow_model = 0;
    if (events_seen != stall_seen) fail("an event left with the readout stalled");
    if (model_fill != DEPTH) fail($sformatf("model holds %0d entries, expected %0d", model_fill, DEPTH));
    $display("[tb] readout released");
    ready_pct = 90;
    drain(40000);
    wait_crossing(cn_total + cfg_latency + 10);
  endtask

  task automatic test_restart_count();
    stall_full(2);
    restart_stalled(2, 3);
    release_stalled();
    stall_full(0);
    restart_stalled(0, 2);
    release_stalled();
  endtask

  // Two resyncs with the readout stalled, each with accepts counted on the newest entry
  // before and after its restart. The second finish step waits until the count broken by
  // the first restart has gone.
  task automatic test_restart_twice();
    stall_full(1);
    restart_stalled(1, 2);
    restart_stalled(1, 2);
    release_stalled();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    $display("[tb] test %s", test_name);
    case (test_name)
      "boundary": cfg_latency = 10'd1000;
      "reuse": cfg_latency = 10'd100;
      "random", "stall": cfg_latency = 10'd1000;
      default: cfg_latency = 10'd40;
    endcase
    if (test_name == "boundary") max_records = 30;
    if (test_name == "reuse" || test_name == "reset") max_records = 40;
    if (test_name == "age_long") watchdog = 4_000_000;
    epoch = 0;
    rebuild();
    do_reset(4, 1'b0);
    @(negedge ak_clk);
    while (!ready) @(negedge ak_clk);
    $display("[tb] sweep done at cycle %0d", cycle);
    if (cfg_latency < 500) begin
      $display("[tb] letting the expiry engine pass the crossings of the sweep");
      wait_crossing(cn_total + 400);
    end
    case (test_name)
      "basic": test_basic();
      "random": test_random(3000, 90);
      "stall": test_random(1500, 50);
      "open": test_open();
      "boundary": test_boundary();
      "reuse": test_reuse();
      "overflow": test_overflow();
      "held": test_held();
      "ecc": test_ecc();
      "mark": test_mark();
      "handover": test_handover();
      "bad_stall": test_bad_stall(2500, 1'b0);
      "bad_stall_long": test_bad_stall(4300, 1'b1);
      "lag": test_lag();
      "lag_range": test_lag_range();
      "wrap": test_wrap();
      "lag_long": test_lag_long();
      "age_long": test_age_long();
      "lag_resync": test_lag_resync();
      "lag_jitter": test_lag_jitter();
      "lost": test_lost();
      "lost_drop": test_lost_drop();
      "restart_count": test_restart_count();
      "restart_twice": test_restart_twice();
      "reset": test_reset();
      "resync": test_resync();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    check_frees();
    check_counters();
    $display("[tb] %0d accepts, %0d events checked, %0d cycles", accepts_sent, events_seen, cycle);
    if (events_seen == 0) fail("no event was checked");
    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
