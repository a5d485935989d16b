// Store subsystem testbench
module tb_store_harness #(
    parameter int L1_QUEUE_DEPTH = 32
);

  `include "ak_pdc_defs.vh"

  localparam int PAGES = 8;
  localparam int CN_W = 10;
  localparam int CID_W = 8;
  localparam int CNS = 1 << CN_W;
  localparam int IDS = 1 << CID_W;
  localparam int ZONES = AK_ZONES;
  // A link's 8-bit time stamp names crossings of age 0 to 255 only
  localparam int STALE_AGE = 256;
  // Each built free list keeps its last page
  localparam int PAGES_USABLE = PAGES - PAGES / 4;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  always #5 ak_clk = ~ak_clk;

  // Test settings
  string test = "random";
  int period = 12;
  int window = 1;
  int latency = 3;
  int traffic_cycles = 200_000;
  int hits_min = 0;
  int hits_max = 6;
  real hit_rate = 0.9;
  real lag_p = 0.05;
  real stray_p = 0.01;
  real tok_p = 0.02;
  real acc_p = 0.02;
  real acc_burst_p = 0.0;
  real zone_ready_p = 0.9;
  real ro_ready_p = 0.9;
  real zone_stall_p = 0.0;
  real ro_stall_p = 0.0;
  int stall_min = 200;
  int stall_max = 2000;
  int min_full = 0;
  int min_late = 1;
  int min_overflow = 0;
  int min_live = 50;
  real min_full_share = 0.0;
  int min_close_waits = 0;
  int stall_zones_max = ZONES;

  // Ports of the harness
  logic bx_strobe = 1'b0;
  logic com_valid = 1'b0;
  wire com_ready;
  logic com_hit_valid = 1'b0;
  logic [AK_HIT_W-1:0] com_hit = '0;
  logic com_tick_valid = 1'b0;
  logic [11:0] com_tick_cn = '0;
  logic [15:0] com_tick_mask = '0;
  logic com_prog_valid = 1'b0;
  logic [11:0] com_prog_cn = '0;
  logic com_tok_valid = 1'b0;
  logic [AK_TOK_W-1:0] com_tok = '0;
  logic l1a_valid = 1'b0;
  logic [CID_W-1:0] l1a_crossing = '0;
  wire [ZONES-1:0] zone_tvalid;
  logic [ZONES-1:0] zone_tready = '1;
  wire [ZONES*64-1:0] zone_tdata;
  wire [ZONES-1:0] zone_tlast;
  wire ro_tvalid;
  logic ro_tready = 1'b1;
  wire [63:0] ro_tdata;
  wire ro_tlast;
  wire ready;
  wire [CN_W-1:0] cn;
  wire [$clog2(PAGES):0] store_used;
  wire [$clog2(PAGES):0] store_retired;
  logic resync_hold = 1'b0;
  logic resync_close = 1'b0;
  wire [2:0] unit_idle;
  logic [4:0] cfg_window;
  logic [9:0] cfg_latency;

  ak_store_harness #(
      .PAGES(PAGES),
      .CN_W (CN_W),
      .CID_W(CID_W),
      .L1_QUEUE_DEPTH(L1_QUEUE_DEPTH)
  ) dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_bx_strobe(bx_strobe),
      .ak_cfg_window(cfg_window),
      .ak_cfg_latency(cfg_latency),
      .ak_cfg_starve(AK_DEFAULT_STARVE),
      .ak_cfg_l1_busy(AK_DEFAULT_L1_BUSY),
      .ak_cfg_scrub_enable(1'b1),
      .ak_cfg_scrub_interval(AK_DEFAULT_SCRUB_INTERVAL),
      .ak_com_valid(com_valid),
      .ak_com_ready(com_ready),
      .ak_com_hit_valid(com_hit_valid),
      .ak_com_hit(com_hit),
      .ak_com_tick_valid(com_tick_valid),
      .ak_com_tick_cn(com_tick_cn),
      .ak_com_tick_mask(com_tick_mask),
      .ak_com_prog_valid(com_prog_valid),
      .ak_com_prog_cn(com_prog_cn),
      .ak_com_tok_valid(com_tok_valid),
      .ak_com_tok(com_tok),
      .ak_l1a_valid(l1a_valid),
      .ak_l1a_crossing(l1a_crossing),
      .ak_zone_tvalid(zone_tvalid),
      .ak_zone_tready(zone_tready),
      .ak_zone_tdata(zone_tdata),
      .ak_zone_tlast(zone_tlast),
      .ak_ro_tvalid(ro_tvalid),
      .ak_ro_tready(ro_tready),
      .ak_ro_tdata(ro_tdata),
      .ak_ro_tlast(ro_tlast),
      .ak_ready(ready),
      .ak_cn(cn),
      .ak_store_used(store_used),
      .ak_store_retired(store_retired),
      .ak_resync_hold(resync_hold),
      .ak_resync_close(resync_close),
      .ak_unit_idle(unit_idle)
  );

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic bit chance(real p);
    return $urandom_range(0, 999_999) < int'(p * 1_000_000.0);
  endfunction

  function automatic int cn_of(int k);
    return ((k % CNS) + CNS) % CNS;
  endfunction

  // Crossings by absolute number

  typedef struct {
    bit ticked;
    bit cut;
    bit closed;
    bit lagged;
    int pending;
    int late;
    logic [51:0] ontime[$];
  } xing_t;

  xing_t x[int];

  function automatic void ensure(int k);
    if (!x.exists(k)) begin
      xing_t n;
      n.ticked = 0;
      n.cut = 0;
      n.closed = 0;
      n.lagged = 0;
      n.pending = 0;
      n.late = 0;
      x[k] = n;
    end
  endfunction

  int cycle = 0;
  int cur_k = 0;
  logic [CN_W-1:0] last_cn = '0;
  bit traffic = 1'b0;
  bit accepts_on = 1'b0;
  bit hits_on = 1'b0;

  // Statistics
  longint n_hits = 0;
  longint n_ontime = 0;
  longint n_late = 0;
  longint n_stray = 0;
  longint n_desc = 0;
  longint n_full = 0;
  longint n_incomplete = 0;
  longint n_accepts = 0;
  longint n_events = 0;
  longint n_live = 0;
  longint n_live_records = 0;
  longint n_expired = 0;
  longint n_overflow = 0;
  longint n_resync = 0;
  longint n_markers = 0;
  longint n_zone_records = 0;
  longint n_stale = 0;
  int max_used = 0;
  int max_lag = 0;
  int max_queue_age = 0;
  longint n_full_cycles = 0;
  longint n_zone_blocked = 0;
  longint n_stream_stalled = 0;
  longint n_ro_blocked = 0;
  longint n_close_blocked = 0;
  longint n_frees = 0;
  bit zone_stalled = 1'b0;

  // Stream generator: hits of crossing k follow tick k + 1, then progress, then the cut tick

  typedef struct {
    int k;
    logic [AK_HIT_W-1:0] hit;
    int hold;
  } hit_t;

  hit_t hitq[$];
  int tick_due[$];
  int tick_at[$];
  int sent_tick = 0;
  int sent_prog = -1;
  int strobe_next = 0;

  function automatic logic [AK_HIT_W-1:0] make_hit(int k);
    logic [AK_HIT_W-1:0] h;
    h = {$urandom, $urandom, $urandom};
    h[AK_HIT_CN_LSB+:12] = 12'(cn_of(k));
    h[AK_HIT_CORR_BIT] = 1'b0;
    h[AK_HIT_UNC_BIT] = 1'b0;
    return h;
  endfunction

  // Model the writer's stream-order window for one beat
  function automatic void model_hit(int k, logic [AK_HIT_W-1:0] h, bit stray);
    ensure(k);
    n_hits++;
    if (stray) n_stray++;
    if (x[k].ticked && !x[k].cut && !x[k].closed) begin
      x[k].ontime.push_back(h[63:12]);
      n_ontime++;
    end else begin
      x[k].late++;
      n_late++;
    end
  endfunction

  function automatic void model_tick(int k);
    ensure(k);
    x[k].ticked = 1'b1;
    if (x.exists(k - window - 1)) x[k-window-1].cut = 1'b1;
  endfunction

  // Build the next beat when the previous one has moved
  task automatic next_beat();
    com_valid <= 1'b0;
    com_hit_valid <= 1'b0;
    com_tick_valid <= 1'b0;
    com_prog_valid <= 1'b0;
    com_tok_valid <= 1'b0;
    if (!traffic) return;
    begin
      bit any;
      bit hv;
      bit pv;
      bit tv;
      bit kv;
      int hk;
      int pk;
      int tk;
      logic [AK_HIT_W-1:0] h;
      logic [15:0] mask;
      logic [AK_TOK_W-1:0] tok;
      any = 0;
      hv = 0;
      pv = 0;
      tv = 0;
      kv = 0;
      hk = 0;
      h = '0;

      // Drop hits older than a time stamp can name
      while (hitq.size() > 0 && cur_k - hitq[0].k >= STALE_AGE) begin
        x[hitq[0].k].pending--;
        void'(hitq.pop_front());
        n_stale++;
      end
      if (hitq.size() > 0 && cur_k - hitq[0].k > max_queue_age) max_queue_age = cur_k - hitq[0].k;

      // Cluster: a stray hit for a closed crossing, or the oldest hit that may go
      if (hits_on && chance(stray_p) && cur_k > 2) begin
        int k;
        k = cur_k - $urandom_range(2, 12);
        if (x.exists(k) && x[k].closed) begin
          hv = 1;
          hk = k;
          h = make_hit(k);
          model_hit(k, h, 1'b1);
        end
      end
      if (!hv && chance(hit_rate)) begin
        foreach (hitq[i]) begin
          if (!hv && hitq[i].hold <= sent_tick) begin
            hv = 1;
            hk = hitq[i].k;
            h = hitq[i].hit;
            x[hk].pending--;
            model_hit(hk, h, 1'b0);
            hitq.delete(i);
          end
        end
      end

      // Token on an open crossing
      if (chance(tok_p) && sent_tick > 0) begin
        int k;
        k = sent_tick - $urandom_range(0, window);
        if (k > sent_prog && x.exists(k) && x[k].ticked && !x[k].cut && !x[k].closed) begin
          kv = 1;
          tok = '0;
          tok[AK_TOK_FIRST_LSB+:12] = 12'(cn_of(k));
          tok[AK_TOK_LAST_LSB+:12] = 12'(cn_of(k));
          tok[AK_TOK_CAUSE_LSB+:16] = 16'(1 << $urandom_range(0, 4));
          tok[AK_TOK_LINK_LSB+:4] = 4'($urandom);
        end
      end

      // Progress once every hit of the next crossing has gone and its frame has ended
      if (sent_prog + 1 < sent_tick) begin
        pk = sent_prog + 1;
        ensure(pk);
        if (x[pk].pending == 0) begin
          pv = 1;
          sent_prog = pk;
        end
      end

      // Tick when its strobe has been seen, with the links that have not reached the cut
      if (tick_due.size() > 0 && tick_at[0] <= cycle) begin
        tv = 1;
        tk = tick_due.pop_front();
        void'(tick_at.pop_front());
        mask = (sent_prog < tk - window - 1) ? 16'($urandom_range(1, 16'hFFFF)) : 16'h0;
        sent_tick = tk;
        model_tick(tk);
        // Release the hits of the crossing whose frame starts now
        if (tk >= 1 && hits_on) begin
          int n;
          int hold;
          n = $urandom_range(hits_min, hits_max);
          ensure(tk - 1);
          hold = 0;
          if (chance(lag_p)) begin
            hold = tk - 1 + window + 1 + $urandom_range(0, 2);
            x[tk-1].lagged = 1'b1;
          end
          for (int i = 0; i < n; i++) begin
            hit_t e;
            e.k = tk - 1;
            e.hit = make_hit(tk - 1);
            e.hold = (hold > 0 && (i == 0 || chance(0.5))) ? hold : 0;
            hitq.push_back(e);
            x[tk-1].pending++;
          end
        end
      end

      any = hv || pv || tv || kv;
      if (any) begin
        com_valid <= 1'b1;
        com_hit_valid <= hv;
        com_hit <= h;
        com_tok_valid <= kv;
        com_tok <= kv ? tok : '0;
        com_prog_valid <= pv;
        com_prog_cn <= 12'(cn_of(pk));
        com_tick_valid <= tv;
        com_tick_cn <= 12'(cn_of(tk));
        com_tick_mask <= tv ? mask : 16'h0;
      end
    end
  endtask

  always @(posedge ak_clk) begin
    if (ak_rst_n) begin
      if (!com_valid || com_ready) next_beat();
    end
  end

  // Strobes, crossing count and tick schedule
  always @(posedge ak_clk) begin
    cycle <= cycle + 1;
    bx_strobe <= 1'b0;
    if (traffic && cycle >= strobe_next) begin
      bx_strobe <= 1'b1;
      strobe_next <= cycle + period;
    end
    if (ak_rst_n && cn != last_cn) begin
      cur_k = cur_k + 1;
      last_cn <= cn;
      if (cn != CN_W'(cn_of(cur_k))) fail($sformatf("crossing counter %0d, expected %0d", cn, cn_of(cur_k)));
      tick_due.push_back(cur_k);
      tick_at.push_back(cycle + $urandom_range(1, 8));
    end
  end

  // Closed crossings, descriptors and pages in use

  typedef struct {
    int k;
    int count;
    logic [9:0] flags;
    logic resync;
  } desc_t;

  desc_t descs[$];
  int desc_base = 0;
  int close_k = 0;
  int desc_k = 0;

  always @(posedge ak_clk) begin
    if (ak_rst_n) begin
      if (dut.ak_wr_closed_valid) begin
        ensure(close_k);
        if (dut.ak_wr_closed_cn != CN_W'(cn_of(close_k)))
          fail($sformatf("crossing %0d closed, expected %0d", dut.ak_wr_closed_cn, cn_of(close_k)));
        x[close_k].closed = 1'b1;
        close_k++;
      end
      if (dut.ak_desc_valid && dut.ak_desc_ready) begin
        desc_t d;
        d.k = desc_k;
        d.count = int'(dut.ak_desc[AK_DESC_COUNT_LSB+:AK_COUNT_W]);
        d.flags = dut.ak_desc[AK_DESC_FLAGS_LSB+:10];
        d.resync = dut.ak_desc_resync;
        if (d.resync && !resync_close) fail($sformatf("crossing %0d closed with the resync flag outside a resync", desc_k));
        if (dut.ak_desc_cn != CN_W'(cn_of(desc_k)))
          fail($sformatf("descriptor for crossing %0d, expected %0d", dut.ak_desc_cn, cn_of(desc_k)));
        ensure(desc_k);
        if (d.count > x[desc_k].ontime.size())
          fail($sformatf("crossing %0d: %0d records stored, %0d hits on time", desc_k, d.count,
                         x[desc_k].ontime.size()));
        if (d.count < x[desc_k].ontime.size() && !d.flags[AK_FLAG_FULL])
          fail($sformatf("crossing %0d: %0d records stored of %0d on time, not flagged full", desc_k,
                         d.count, x[desc_k].ontime.size()));
        if (d.flags[AK_FLAG_FULL]) n_full++;
        if (d.flags[AK_FLAG_INCOMPLETE]) n_incomplete++;
        descs.push_back(d);
        desc_k++;
        n_desc++;
      end
      if (int'(store_used) > max_used) max_used = int'(store_used);
    end
  end

  // Zone outputs: each zone's records and end marker against the crossing's on-time hits

  logic [34:0] zone_got[ZONES][$];
  int zone_next[ZONES];

  function automatic logic [34:0] zone_key_of_hit(logic [51:0] r);
    // r holds hit bits 63:12
    return {r[14:0], r[29:15], r[30], r[34:31], r[51]};
  endfunction

  function automatic bit in_zone(logic [51:0] r, int z);
    int zone;
    zone = int'(r[33:31]);
    return zone == z || (r[34] && ((zone + 1) % ZONES) == z);
  endfunction

  // True when every element of a (sorted) is in b (sorted), as multisets
  function automatic bit subset35(logic [34:0] a[$], logic [34:0] b[$]);
    int j;
    j = 0;
    foreach (a[i]) begin
      while (j < b.size() && b[j] < a[i]) j++;
      if (j >= b.size() || b[j] != a[i]) return 0;
      j++;
    end
    return 1;
  endfunction

  function automatic bit subset52(logic [51:0] a[$], logic [51:0] b[$]);
    int j;
    j = 0;
    foreach (a[i]) begin
      while (j < b.size() && b[j] < a[i]) j++;
      if (j >= b.size() || b[j] != a[i]) return 0;
      j++;
    end
    return 1;
  endfunction

  task automatic zone_end(int z, logic [63:0] beat);
    desc_t d;
    logic [34:0] want[$];
    logic [34:0] got[$];
    int idx;
    idx = zone_next[z] - desc_base;
    if (idx < 0 || idx >= descs.size()) fail($sformatf("zone %0d: end marker %h without a descriptor", z, beat));
    d = descs[idx];
    if (beat[AK_ZBEAT_CID_LSB+:10] != 10'(cn_of(d.k)))
      fail($sformatf("zone %0d: end marker for crossing %0d, expected %0d", z, beat[AK_ZBEAT_CID_LSB+:10],
                     cn_of(d.k)));
    if (int'(beat[AK_ZEND_COUNT_LSB+:14]) != zone_got[z].size())
      fail($sformatf("zone %0d crossing %0d: end marker counts %0d, %0d records sent", z, d.k,
                     beat[AK_ZEND_COUNT_LSB+:14], zone_got[z].size()));
    if (beat[AK_ZEND_FLAGS_LSB+:16] != 16'({d.resync, 2'b00, d.flags}))
      fail($sformatf("zone %0d crossing %0d: end flags %h, descriptor %h, resync %0d", z, d.k,
                     beat[AK_ZEND_FLAGS_LSB+:16], d.flags, d.resync));
    foreach (x[d.k].ontime[i]) if (in_zone(x[d.k].ontime[i], z)) want.push_back(zone_key_of_hit(x[d.k].ontime[i]));
    got = zone_got[z];
    want.sort();
    got.sort();
    if (!subset35(got, want)) fail($sformatf("zone %0d crossing %0d: a record was not sent on time", z, d.k));
    if (d.count == x[d.k].ontime.size() && got.size() != want.size())
      fail($sformatf("zone %0d crossing %0d: %0d records, %0d expected", z, d.k, got.size(), want.size()));
    zone_got[z].delete();
    zone_next[z]++;
    n_markers++;
  endtask

  always @(posedge ak_clk) begin
    if (ak_rst_n) begin
      for (int z = 0; z < ZONES; z++) begin
        if (zone_tvalid[z] && zone_tready[z]) begin
          logic [63:0] beat;
          beat = zone_tdata[z*64+:64];
          if (beat[63:62] == AK_ZBEAT_RECORD && !zone_tlast[z]) begin
            if (beat[AK_ZREC_CORR_BIT] || beat[AK_ZREC_UNC_BIT] || beat[13:0] != 0)
              fail($sformatf("zone %0d: record %h carries ECC flags or stray bits", z, beat));
            zone_got[z].push_back({beat[AK_ZREC_X_LSB+:15], beat[AK_ZREC_Y_LSB+:15], beat[AK_ZREC_Z_BIT],
                                   beat[AK_ZREC_ZONE_LSB+:4], beat[AK_ZREC_CUT_BIT]});
            n_zone_records++;
          end else if (beat[63:62] == AK_ZBEAT_END && zone_tlast[z]) begin
            zone_end(z, beat);
          end else begin
            fail($sformatf("zone %0d: beat %h with TLAST %0d", z, beat, zone_tlast[z]));
          end
        end
      end
      // Drop descriptors that every zone has passed
      while (descs.size() > 0) begin
        bit done;
        done = 1;
        for (int z = 0; z < ZONES; z++) if (zone_next[z] <= desc_base) done = 0;
        if (!done) break;
        void'(descs.pop_front());
        desc_base++;
      end
    end
  end

  // Accepts and events

  typedef struct {
    int num;
    logic [CID_W-1:0] id;
    int k_a;
    int k_b;
    bit must_live;
    bit sweep;
    int k_now;
    int k_closed;
  } acc_t;

  acc_t accq[$];
  int acc_num = 0;
  logic [63:0] evt[$];

  function automatic int extend(logic [CID_W-1:0] id, int k);
    int base;
    base = k - ((k % IDS + IDS) % IDS) + int'(id);
    if (base > k) base -= IDS;
    return base;
  endfunction

  function automatic logic [31:0] crc32(logic [63:0] beats[$], int n);
    logic [31:0] c;
    c = AK_CRC32_INIT;
    for (int i = 0; i < n; i++) begin
      for (int b = 63; b >= 0; b--) begin
        bit fb;
        fb = c[31] ^ beats[i][b];
        c = {c[30:0], 1'b0};
        if (fb) c ^= 32'h04C1_1DB7;
      end
    end
    return c ^ AK_CRC32_XOROUT;
  endfunction

  task automatic check_event();
    acc_t a;
    logic [63:0] head;
    logic [63:0] trail;
    logic [15:0] flags;
    logic [15:0] tflags;
    int count;
    int sent;
    if (accq.size() == 0) fail("event without an accept");
    a = accq.pop_front();
    head = evt[0];
    trail = evt[evt.size()-1];
    n_events++;
    if (head[63:60] != AK_EVT_HEAD_MAGIC || trail[63:62] != AK_EVT_TRAIL_MAGIC)
      fail($sformatf("event %0d: header %h or trailer %h malformed", a.num, head, trail));
    if (head[AK_EVT_NUM_LSB+:8] != 8'(a.num))
      fail($sformatf("event number %0d, expected %0d", head[AK_EVT_NUM_LSB+:8], 8'(a.num)));
    flags = head[AK_EVT_FLAGS_LSB+:16];
    tflags = trail[AK_EVT_TFLAGS_LSB+:16];
    count = int'(head[AK_EVT_COUNT_LSB+:14]);
    sent = int'(trail[AK_EVT_TCOUNT_LSB+:14]);
    if (evt.size() != sent + 2) fail($sformatf("event %0d: %0d beats, trailer counts %0d", a.num, evt.size(), sent));
    if (trail[31:0] != crc32(evt, evt.size() - 1)) fail($sformatf("event %0d: CRC mismatch", a.num));
    if ((tflags & flags) != flags) fail($sformatf("event %0d: final flags %h drop header flags %h", a.num, tflags, flags));
    if (tflags[AK_FLAG_TRIG_OVERFLOW]) begin
      n_overflow++;
      if (count != 0 || sent != 0 || head[AK_EVT_CID_LSB+:10] != 10'({CID_W{1'b1}}))
        fail($sformatf("event %0d: overflow event %h not empty or not id all ones", a.num, head));
      return;
    end
    if (head[AK_EVT_CID_LSB+:10] != 10'(a.id))
      fail($sformatf("event %0d: crossing id %0d, accept named %0d", a.num, head[AK_EVT_CID_LSB+:10], a.id));
    if (tflags[AK_FLAG_RESYNC]) begin
      n_resync++;
      if (!a.sweep || count != 0 || sent != 0) fail($sformatf("event %0d: resync event outside the sweep", a.num));
      return;
    end
    if (tflags[AK_FLAG_EXPIRED]) begin
      n_expired++;
      if (a.must_live)
        fail($sformatf("event %0d: crossing %0d expired at age below L (accepted in crossing %0d, closed through %0d)",
                       a.num, a.k_a, a.k_now, a.k_closed));
      if (count != 0 || sent != 0) fail($sformatf("event %0d: expired event with %0d records", a.num, sent));
      return;
    end
    if (sent != count) fail($sformatf("event %0d: %0d records sent of %0d", a.num, sent, count));
    begin
      logic [51:0] got[$];
      bit ok;
      for (int i = 1; i <= sent; i++) begin
        got.push_back(evt[i][63:12]);
        if (evt[i][11:0] != 0) fail($sformatf("event %0d: record beat %h with flags", a.num, evt[i]));
      end
      got.sort();
      ok = 0;
      for (int c = 0; c < 2; c++) begin
        int k;
        logic [51:0] want[$];
        k = (c == 0) ? a.k_a : a.k_b;
        if (!ok && x.exists(k)) begin
          want = x[k].ontime;
          want.sort();
          if (count <= want.size() && (count == want.size() || flags[AK_FLAG_FULL]) && subset52(got, want))
            ok = 1;
        end
      end
      if (!ok) fail($sformatf("event %0d: %0d records do not match crossing %0d", a.num, sent, a.k_a));
    end
    n_live++;
    n_live_records += sent;
  endtask

  always @(posedge ak_clk) begin
    if (ak_rst_n) begin
      if (ro_tvalid && ro_tready) begin
        evt.push_back(ro_tdata);
        if (ro_tlast) begin
          check_event();
          evt.delete();
        end
      end
    end
  end

  // Accept generator, mostly ages 0 to L + 2
  always @(posedge ak_clk) begin
    l1a_valid <= 1'b0;
    if (ak_rst_n && accepts_on && (chance(acc_p) || chance(acc_burst_p))) begin
      acc_t a;
      int age;
      age = chance(0.1) ? $urandom_range(0, IDS - 1) : $urandom_range(0, latency + 2);
      a.num = acc_num;
      a.k_a = extend(CID_W'(cur_k - age), cur_k);
      a.k_b = extend(CID_W'(cur_k - age), cur_k + 1);
      a.id = CID_W'(cur_k - age);
      a.sweep = !ready;
      a.k_now = cur_k;
      a.k_closed = close_k - 1;
      a.must_live = ready && !dut.ak_strobe && !bx_strobe && a.k_a >= 0 && cur_k - a.k_a < latency;
      accq.push_back(a);
      acc_num++;
      n_accepts++;
      l1a_valid <= 1'b1;
      l1a_crossing <= a.id;
    end
  end

  // Sink readiness with long stalls
  int zone_stall[ZONES];
  int ro_stall = 0;
  bit sinks_free = 1'b0;
  always @(posedge ak_clk) begin
    int stalled;
    stalled = 0;
    for (int z = 0; z < ZONES; z++) if (zone_stall[z] > 0) stalled++;
    for (int z = 0; z < ZONES; z++) begin
      if (zone_stall[z] > 0) zone_stall[z]--;
      else if (!sinks_free && stalled < stall_zones_max && chance(zone_stall_p)) begin
        zone_stall[z] = $urandom_range(stall_min, stall_max);
        stalled++;
      end
      zone_tready[z] <= sinks_free || (zone_stall[z] == 0 && chance(zone_ready_p));
    end
    zone_stalled <= stalled > 0;
    if (ro_stall > 0) ro_stall--;
    else if (!sinks_free && chance(ro_stall_p)) ro_stall = $urandom_range(stall_min, stall_max);
    ro_tready <= sinks_free || (ro_stall == 0 && chance(ro_ready_p));
  end

  // Stream lag, zone blocking and store-full cycles
  always @(posedge ak_clk) begin
    if (ak_rst_n && traffic) begin
      if (cur_k - sent_tick > max_lag) max_lag = cur_k - sent_tick;
      if (cur_k - sent_tick >= STALE_AGE)
        fail($sformatf("ticks %0d crossings behind the counter, the stream fell behind", cur_k - sent_tick));
      if (com_valid && !com_ready) n_stream_stalled++;
      if (zone_stalled) n_zone_blocked++;
      if (ro_stall > 0) n_ro_blocked++;
      if (com_valid && !com_ready && dut.ak_desc_valid && !dut.ak_desc_ready) n_close_blocked++;
      if (int'(store_used) >= PAGES_USABLE) n_full_cycles++;
      if (dut.ak_l1_free_valid && dut.ak_l1_free_ready && dut.ak_l1_free_count != 0) n_frees++;
    end
  end

  // Run

  // Raise the resync levels in the order of the block's sequencer, after the drain, and wait
  // for the idle outputs that it waits on. Each unit must report idle only at its own level.
  task automatic resync_idle();
    int waited;
    if (unit_idle != 3'b000) fail($sformatf("idle outputs %b before any resync level", unit_idle));
    resync_hold <= 1'b1;
    repeat (AK_RESYNC_SETTLE) @(posedge ak_clk);
    if (unit_idle[1:0] != 2'b00) fail($sformatf("writer or zone reader idle (%b) before the close level", unit_idle));
    resync_close <= 1'b1;
    waited = 0;
    while (unit_idle != 3'b111 && waited < 1000) begin
      @(posedge ak_clk);
      waited++;
    end
    if (unit_idle != 3'b111) fail($sformatf("idle outputs %b 1,000 cycles after the resync levels", unit_idle));
    $display("[harness] resync levels: writer, zone reader and trigger unit idle %0d cycles after the close, %0d crossings closed",
             waited, close_k);

    // Check that the crossings closed by the resync reached every zone
    repeat (4) @(posedge ak_clk);
    for (int z = 0; z < ZONES; z++)
      if (zone_next[z] != close_k)
        fail($sformatf("zone %0d sent %0d end markers for %0d closed crossings after the resync close", z,
                       zone_next[z], close_k));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    case (test)
      "random": begin
      end
      "stall": begin
        window = 2;
        latency = 6;
        period = 20;
        hits_max = 5;
        zone_stall_p = 0.00004;
        ro_stall_p = 0.001;
        acc_p = 0.03;
        acc_burst_p = 0.01;
        min_overflow = 1;
        min_close_waits = 1;
      end
      "full": begin
        window = 2;
        latency = 20;
        period = 8;
        hits_min = 2;
        hits_max = 10;
        acc_p = 0.03;
        min_full = 5;
        min_full_share = 0.5;
      end
      "full_paced": begin
        window = 2;
        latency = 8;
        period = 16;
        hits_min = 4;
        hits_max = 14;
        acc_p = 0.03;
        min_full = 5;
      end
      "overflow": begin
        latency = 4;
        ro_stall_p = 0.001;
        acc_p = 0.03;
        acc_burst_p = 0.01;
        min_overflow = 1;
      end
      "window": begin
        window = 30;
        latency = 34;
        period = 8;
        hits_max = 2;
        lag_p = 0.1;
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    void'($value$plusargs("cycles=%d", traffic_cycles));
    void'($value$plusargs("hits_min=%d", hits_min));
    void'($value$plusargs("hits_max=%d", hits_max));
    void'($value$plusargs("zone_stall_p=%f", zone_stall_p));
    void'($value$plusargs("stall_zones=%d", stall_zones_max));
    void'($value$plusargs("ro_stall_p=%f", ro_stall_p));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("latency=%d", latency));
    cfg_window = 5'(window);
    cfg_latency = 10'(latency);
    $display("[harness] test %s seed %0d: PAGES %0d, %0d crossing numbers, %0d descriptors, W %0d, L %0d, period %0d",
             test, seed, PAGES, CNS, IDS, window, latency, period);

    // Crossing 0 is open from the release edge
    ensure(0);
    x[0].ticked = 1'b1;
    repeat (5) @(posedge ak_clk);
    ak_rst_n <= 1'b1;

    // A few accepts during the sweep get resync events
    accepts_on = 1'b1;
    wait (ready);
    $display("[harness] sweep done at cycle %0d", cycle);
    @(posedge ak_clk);
    traffic = 1'b1;
    hits_on = 1'b1;
    for (int c = 0; c < traffic_cycles; c += 10_000) begin
      repeat (10_000) @(posedge ak_clk);
      $display("[harness] cycle %0d: crossing %0d, ticked %0d, %0d closed, %0d hits (%0d late, %0d queued), %0d events, %0d markers",
               cycle, cur_k, sent_tick, close_k, n_hits, n_late, hitq.size(), n_events, n_markers);
    end

    // Drain: no hits or accepts, sinks ready, until every crossing with records has expired
    hits_on = 1'b0;
    accepts_on = 1'b0;
    sinks_free = 1'b1;
    repeat ((latency + window + 8) * period + 4000) @(posedge ak_clk);
    traffic = 1'b0;
    repeat (200) @(posedge ak_clk);

    $display("[harness] %0d hits: %0d on time, %0d late (%0d stray)", n_hits, n_ontime, n_late, n_stray);
    $display("[harness] %0d crossings closed, %0d full, %0d incomplete, %0d zone markers, %0d zone records",
             close_k, n_full, n_incomplete, n_markers, n_zone_records);
    $display("[harness] %0d accepts, %0d events: %0d live (%0d records), %0d expired, %0d overflow, %0d resync",
             n_accepts, n_events, n_live, n_live_records, n_expired, n_overflow, n_resync);
    $display("[harness] peak pages in use %0d of %0d, %0d cycles with all %0d usable pages in use, longest event wait %0d ready cycles, smallest margin to its bound %0d",
             max_used, PAGES, n_full_cycles, PAGES_USABLE, dut.u_ak_store_harness_sva.bound_max_q,
             dut.u_ak_store_harness_sva.margin_min_q);
    $display("[harness] stream stalled %0d cycles (%0d with a descriptor waiting for the zone reader), zone stalls %0d cycles, readout stalls %0d cycles",
             n_stream_stalled, n_close_blocked, n_zone_blocked, n_ro_blocked);
    $display("[harness] %0d chains freed during traffic, ticks up to %0d crossings behind the counter", n_frees, max_lag);
    $display("[harness] oldest queued hit %0d crossings behind the counter, %0d dropped at age %0d", max_queue_age,
             n_stale, STALE_AGE);

    if (n_stale != 0)
      fail($sformatf("%0d hits reached age %0d in the queue and were dropped, the stream fell behind", n_stale,
                     STALE_AGE));
    if (accq.size() != 0) fail($sformatf("%0d accepts never answered", accq.size()));
    for (int z = 0; z < ZONES; z++)
      if (zone_next[z] != close_k)
        fail($sformatf("zone %0d sent %0d end markers for %0d closed crossings", z, zone_next[z], close_k));
    if (desc_k != close_k) fail($sformatf("%0d descriptors for %0d closes", desc_k, close_k));
    if (store_used != 0) fail($sformatf("%0d pages still in use after the drain", store_used));
    if (store_retired != 0) fail($sformatf("%0d pages retired without an upset", store_retired));
    if (n_late < min_late) fail("no late hit was sent");
    if (n_full < min_full) fail($sformatf("only %0d crossings flagged full", n_full));
    if (real'(n_full_cycles) < min_full_share * real'(traffic_cycles))
      fail($sformatf("all usable pages in use in only %0d of %0d cycles", n_full_cycles, traffic_cycles));
    if (n_close_blocked < min_close_waits) fail("the writer never waited for the zone reader");
    if (n_overflow < min_overflow) fail("no trigger overflow");
    if (n_live < min_live) fail($sformatf("only %0d live events", n_live));
    resync_idle();
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(64'd50_000_000);
    fail("watchdog");
  end

endmodule
