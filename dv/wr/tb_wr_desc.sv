// Descriptor table testbench
module tb_wr_desc;

  import ak_tb_pkg::ak_tb_random;
  import ak_tb_pkg::print_random;

  `include "ak_pdc_defs.vh"
  `include "ak_secded.vh"
  `include "tb_store_lib.svh"

  localparam int DEPTH = AK_DESC_DEPTH;
  localparam int LOG_W = 16 + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam int LATENCY = AK_DT_READ_LATENCY;
  localparam int WAIT_MAX = AK_DT_WAIT_MAX;
  localparam int SCRUB_GRANT_MAX = AK_DT_SCRUB_GRANT_MAX;
  localparam int CLOSE_FORCE = AK_DT_CLOSE_FORCE;
  localparam int CLOSE_HOLD_MAX = AK_DT_CLOSE_HOLD_MAX;
  localparam longint WATCHDOG = 2_000_000;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  always #5 ak_clk = ~ak_clk;

  // Inputs
  logic [11:0] cn = '0;
  logic scrub_enable = 1'b1;
  logic [15:0] scrub_interval = 16'd16;
  logic rebuild = 1'b0;
  logic close_valid = 1'b0;
  logic close_write = 1'b0;
  logic close_resync = 1'b0;
  logic [11:0] close_cn = '0;
  logic [63:0] close_desc = '0;
  logic desc_ready = 1'b1;
  logic late_valid = 1'b0;
  logic [11:0] late_cn = '0;
  logic exp_valid = 1'b0;
  logic [11:0] exp_cn = '0;
  logic dt_req = 1'b0;
  logic dt_we = 1'b0;
  logic [9:0] dt_idx = '0;
  logic [63:0] dt_wdata = '0;
  logic tbl_req = 1'b0;
  logic [23:0] tbl_idx = '0;

  // Outputs
  wire ready;
  wire idle;
  wire close_room;
  wire desc_valid;
  wire [63:0] desc;
  wire [11:0] desc_cn;
  wire desc_resync;
  wire late_ready;
  wire exp_ready;
  wire dt_ack;
  wire [63:0] dt_rdata;
  wire dt_corr;
  wire dt_unc;
  wire tbl_ack;
  wire [63:0] tbl_rdata;
  wire tbl_corr;
  wire tbl_unc;
  wire ecc_corr;
  wire ecc_unc;
  wire log_valid;
  wire [LOG_W-1:0] log_entry;

  ak_wr_desc dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(cn),
      .ak_cfg_scrub_enable(scrub_enable),
      .ak_cfg_scrub_interval(scrub_interval),
      .ak_rebuild(rebuild),
      .ak_ready(ready),
      .ak_idle(idle),
      .ak_close_valid(close_valid),
      .ak_close_write(close_write),
      .ak_close_resync(close_resync),
      .ak_close_cn(close_cn),
      .ak_close_desc(close_desc),
      .ak_close_room(close_room),
      .ak_desc_valid(desc_valid),
      .ak_desc_ready(desc_ready),
      .ak_desc(desc),
      .ak_desc_cn(desc_cn),
      .ak_desc_resync(desc_resync),
      .ak_late_valid(late_valid),
      .ak_late_ready(late_ready),
      .ak_late_cn(late_cn),
      .ak_exp_valid(exp_valid),
      .ak_exp_ready(exp_ready),
      .ak_exp_cn(exp_cn),
      .ak_l1_dt_req(dt_req),
      .ak_l1_dt_we(dt_we),
      .ak_l1_dt_idx(dt_idx),
      .ak_l1_dt_wdata(dt_wdata),
      .ak_l1_dt_ack(dt_ack),
      .ak_l1_dt_rdata(dt_rdata),
      .ak_l1_dt_corr(dt_corr),
      .ak_l1_dt_unc(dt_unc),
      .ak_tbl_req(tbl_req),
      .ak_tbl_we(1'b0),
      .ak_tbl_sel(3'd4),
      .ak_tbl_idx(tbl_idx),
      .ak_tbl_wdata(64'h0),
      .ak_tbl_ack(tbl_ack),
      .ak_tbl_rdata(tbl_rdata),
      .ak_tbl_corr(tbl_corr),
      .ak_tbl_unc(tbl_unc),
      .ak_ecc_corr(ecc_corr),
      .ak_ecc_unc(ecc_unc),
      .ak_log_valid(log_valid),
      .ak_log(log_entry)
  );

  // Test knobs
  string test;
  int cycles = 40000;
  real p_close = 0.1;
  real p_close_nowrite = 0.05;
  real p_late = 0.2;
  real p_exp = 0.2;
  real p_l1 = 0.2;
  real p_l1_write = 0.0;
  real p_apb = 0.1;
  real p_names = 0.8;
  real p_upset = 0.0;
  real p_double = 0.2;
  real p_desc_ready = 0.9;
  int hot_base = 0;
  int hot_span = 64;
  int burst_max = 0;
  bit scrub_attack = 1'b0;
  bit close_chase = 1'b0;
  bit mark_race = 1'b0;
  int rebuild_at = -1;
  bit rebuild_rmw = 1'b0;
  bit close_hold_check = 1'b0;
  bit late_alternate = 1'b0;

  // Model of the table: the stored code of every entry, updated at each grant
  logic [71:0] model[DEPTH];

  typedef struct {
    int due;
    int addr;
    logic [71:0] code;
    bit scrub;
    int granted;
  } wb_t;
  wb_t wbs[$];

  typedef struct {
    int due;
    logic [63:0] data;
    bit corr;
    bit unc;
  } ret_t;
  ret_t dt_expect[$];
  ret_t tbl_expect[$];

  typedef struct {
    int granted;
    int addr;
    bit unc;
    int cn;
    bit cn_now;
  } report_t;
  report_t reports[$];

  typedef struct {
    logic [11:0] cn;
    logic [63:0] desc;
    logic resync;
  } close_t;
  close_t stream[$];

  typedef struct {
    logic [11:0] cn;
    int made;
  } req_t;
  req_t late_pending[$];
  req_t exp_pending[$];

  // Bookkeeping
  int cycle = 0;
  int sweep_cycles = 0;
  bit sweeping = 1'b1;
  int dt_made = -1;
  bit dt_sent = 1'b0;
  logic [9:0] dt_addr_q;
  bit dt_we_q;
  int tbl_made = -1;
  bit tbl_sent = 1'b0;
  int last_scrub = -1;
  int scrub_next = 0;
  int scrub_passes = 0;
  int scrub_pass_start = -1;
  int scrub_pass_worst = 0;
  int scrub_gap_worst = 0;
  int burst_left = 0;
  int cn_hist[4];
  int chase_addr = -1;
  int chase_at = -1;
  bit rmw_granted = 1'b0;

  // Close hold: a close the writer is ready to make, and the cycles it has been held back
  bit close_wanted = 1'b0;
  int close_held = 0;
  int close_held_worst = 0;
  int close_held_long = 0;
  logic [11:0] closed_cn[2];
  bit late_flip = 1'b0;

  // Handshakes sampled before the clock edge
  bit s_late_take;
  bit s_exp_take;
  bit s_dt_ack;
  bit s_tbl_ack;
  bit s_room;

  // Waits by requester: trigger unit, APB, late flag, expiry mark
  int wait_worst[4];
  int grants[5];
  int since[4][4];
  int port_use[6];

  // Coverage of the cases the tests are for
  int n_forward = 0;
  int n_same_rmw = 0;
  int n_scrub_drop = 0;
  int n_scrub_wb = 0;
  int n_corr = 0;
  int n_unc = 0;
  int n_close_after_rmw[5];
  int n_rmw_dropped = 0;
  int n_flushed = 0;
  int n_mark_race_before = 0;
  int n_mark_race_after = 0;
  int n_burst_closes = 0;
  int n_long_burst = 0;

  // Recent port history for coverage: kind and address per cycle
  int hist_kind[8];
  int hist_addr[8];
  bit hist_mod[8];

  // Random sources, one for each requester, the descriptor ready, the upsets and the close timing
  ak_tb_random late_random = new("late");
  ak_tb_random expiry_random = new("expiry");
  ak_tb_random l1_random = new("l1");
  ak_tb_random apb_random = new("apb");
  ak_tb_random close_random = new("close");
  ak_tb_random ready_random = new("desc.ready");
  ak_tb_random upset_random = new("upsets");

  function automatic bit chance(ak_tb_random source, real p);
    return real'(source.draw(1000000)) < p * 1_000_000.0;
  endfunction

  function automatic logic [63:0] decode_word(logic [71:0] code, output bit corr, output bit unc);
    logic [63:0] w;
    bit c;
    bit u;
    tb_decode(code, w, c, u);
    corr = c;
    unc = u;
    return w;
  endfunction

  function automatic bit pending_wb(int a);
    foreach (wbs[i]) if (wbs[i].addr == a) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int hot_entry(ak_tb_random source);
    return (hot_base + source.draw(hot_span)) % DEPTH;
  endfunction

  // A crossing for entry a that names its descriptor with chance p_names
  function automatic logic [11:0] crossing_for(ak_tb_random source, int a);
    logic [63:0] w;
    bit c;
    bit u;
    w = decode_word(model[a], c, u);
    if (chance(source, p_names)) return {w[AK_DESC_CNHI_LSB+:2], 10'(a)};
    return {2'(source.draw(4)), 10'(a)};
  endfunction

  // Apply the sweep's invalidation and a write to the model, and drop write-backs it overtakes
  task automatic model_write(int a, logic [71:0] code, bit by_writeback);
    model[a] = code;
    for (int i = wbs.size() - 1; i >= 0; i--) begin
      if (wbs[i].addr == a && wbs[i].due > cycle && (!by_writeback || wbs[i].scrub)) begin
        if (wbs[i].scrub) n_scrub_drop++;
        else n_rmw_dropped++;
        wbs.delete(i);
      end
    end
  endtask

  // Read-modify-write of a late flag or an expiry mark, at its grant
  task automatic model_rmw(int a, logic [11:0] op_cn, bit expire);
    logic [63:0] w;
    bit corr;
    bit unc;
    w = decode_word(model[a], corr, unc);
    if (corr || unc) reports.push_back('{cycle, a, unc, int'(op_cn), 1'b0});
    if (!unc && w[AK_DESC_VALID_BIT] && w[AK_DESC_CNHI_LSB+:2] == op_cn[11:10]) begin
      if (expire) w[AK_DESC_EXPIRED_BIT] = 1'b1;
      else w[AK_DESC_FLAGS_LSB+AK_FLAG_LATE] = 1'b1;
      model[a] = tb_encode(w);
      wbs.push_back('{cycle + LATENCY, a, model[a], 1'b0, cycle});
      hist_mod[0] = 1'b1;
    end
  endtask

  // Check one cycle of the port against the model
  task automatic check_cycle();
    int uses;
    int a;
    bit g_l1;
    bit g_apb;
    bit g_late;
    bit g_exp;
    bit g_scrub;
    bit p_close;
    bit p_sweep;
    bit p_wb;
    logic [63:0] w;
    bit corr;
    bit unc;

    g_l1 = dut.grant_l1;
    g_apb = dut.grant_apb;
    g_late = dut.grant_late;
    g_exp = dut.grant_exp;
    g_scrub = dut.grant_scrub;
    p_close = dut.port_close;
    p_sweep = dut.port_sweep;
    p_wb = dut.port_wb;
    uses = g_l1 + g_apb + g_late + g_exp + g_scrub + p_close + p_sweep + p_wb;
    a = int'(dut.u_ram.ak_addr);
    for (int i = 7; i > 0; i--) begin
      hist_kind[i] = hist_kind[i-1];
      hist_addr[i] = hist_addr[i-1];
      hist_mod[i]  = hist_mod[i-1];
    end
    hist_kind[0] = 0;
    hist_addr[0] = a;
    hist_mod[0]  = 1'b0;

    // Take one access per cycle, and a close in the cycle it arrives
    if (uses > 1) tb_fail($sformatf("cycle %0d: %0d accesses granted in one cycle", cycle, uses));
    if (close_valid && close_write && !p_close)
      tb_fail($sformatf("cycle %0d: close of crossing %0d not written in its cycle", cycle, close_cn));
    if (dut.u_ram.ak_en != (uses == 1))
      tb_fail($sformatf("cycle %0d: RAM enable %b with %0d grants", cycle, dut.u_ram.ak_en, uses));
    if (uses == 1 && dut.u_ram.ak_we != (p_close || p_sweep || p_wb || (g_l1 && dt_we)))
      tb_fail($sformatf("cycle %0d: RAM write enable %b", cycle, dut.u_ram.ak_we));

    // Write-backs fall exactly LATENCY cycles after their read, and only those the model expects
    for (int i = 0; i < wbs.size(); i++) begin
      if (wbs[i].due < cycle) tb_fail($sformatf("cycle %0d: write-back of entry %0d due in %0d is missing",
                                                cycle, wbs[i].addr, wbs[i].due));
    end
    if (p_wb) begin
      int found;
      found = -1;
      foreach (wbs[i]) if (wbs[i].due == cycle) found = i;
      if (found < 0) tb_fail($sformatf("cycle %0d: write-back of entry %0d not expected", cycle, a));
      if (wbs[found].addr != a || dut.u_ram.ak_wdata !== wbs[found].code)
        tb_fail($sformatf("cycle %0d: write-back of entry %0d data %h, expected entry %0d data %h", cycle, a,
                          dut.u_ram.ak_wdata, wbs[found].addr, wbs[found].code));
      if (wbs[found].scrub) n_scrub_wb++;
      wbs.delete(found);
      model_write(a, model[a], 1'b1);
      hist_kind[0] = 6;
      port_use[5]++;
    end else begin
      foreach (wbs[i]) if (wbs[i].due == cycle)
        tb_fail($sformatf("cycle %0d: write-back of entry %0d missing", cycle, wbs[i].addr));
    end

    if (p_close) begin
      if (a != int'(close_cn[9:0]) || dut.u_ram.ak_wdata !== tb_encode(close_desc))
        tb_fail($sformatf("cycle %0d: close wrote entry %0d data %h", cycle, a, dut.u_ram.ak_wdata));
      model_write(a, tb_encode(close_desc), 1'b0);
      for (int k = 1; k <= 4; k++)
        if ((hist_kind[k] == 3 || hist_kind[k] == 4) && hist_mod[k] && hist_addr[k] == a) n_close_after_rmw[k]++;
      hist_kind[0] = 7;
      port_use[4]++;
    end
    if (p_sweep) begin
      if (dut.u_ram.ak_wdata !== tb_encode(64'h0))
        tb_fail($sformatf("cycle %0d: sweep wrote %h", cycle, dut.u_ram.ak_wdata));
      model_write(a, tb_encode(64'h0), 1'b0);
    end

    // Reads of each requester
    if (g_l1) begin
      if (!dt_req || dt_sent) tb_fail($sformatf("cycle %0d: trigger-unit grant without a request", cycle));
      if (a != int'(dt_idx)) tb_fail($sformatf("cycle %0d: trigger-unit read of %0d, asked %0d", cycle, a, dt_idx));
      if (dt_we) begin
        model_write(a, tb_encode(dt_wdata), 1'b0);
        dt_expect.push_back('{cycle + LATENCY, 64'h0, 1'b0, 1'b0});
      end else begin
        w = decode_word(model[a], corr, unc);
        dt_expect.push_back('{cycle + LATENCY, w, corr, unc});
        if (mark_race && exp_pending.size() > 0 && exp_pending[0].cn[9:0] == a[9:0]) n_mark_race_before++;
        if (mark_race && w[AK_DESC_EXPIRED_BIT]) n_mark_race_after++;
      end
      dt_sent = 1'b1;
      note_wait(0, cycle - dt_made);
      hist_kind[0] = 1;
      port_use[0]++;
    end
    if (g_apb) begin
      if (!tbl_req || tbl_sent) tb_fail($sformatf("cycle %0d: APB grant without a request", cycle));
      if (a != int'(tbl_idx[9:0])) tb_fail($sformatf("cycle %0d: APB read of %0d, asked %0d", cycle, a, tbl_idx));
      w = decode_word(model[a], corr, unc);
      tbl_expect.push_back('{cycle + LATENCY, w, corr, unc});
      if (corr || unc) reports.push_back('{cycle, a, unc, 0, 1'b1});
      tbl_sent = 1'b1;
      note_wait(1, cycle - tbl_made);
      hist_kind[0] = 2;
      port_use[1]++;
    end
    if (g_late) begin
      if (late_pending.size() == 0) tb_fail($sformatf("cycle %0d: late-flag grant without a request", cycle));
      if (a != int'(late_pending[0].cn[9:0])) tb_fail($sformatf("cycle %0d: late-flag read of %0d", cycle, a));
      note_wait(2, cycle - late_pending[0].made);
      model_rmw(a, late_pending[0].cn, 1'b0);
      void'(late_pending.pop_front());
      hist_kind[0] = 3;
      port_use[2]++;
    end
    rmw_granted = g_late || g_exp;
    if (g_exp) begin
      if (exp_pending.size() == 0) tb_fail($sformatf("cycle %0d: expiry grant without a request", cycle));
      if (a != int'(exp_pending[0].cn[9:0])) tb_fail($sformatf("cycle %0d: expiry read of %0d", cycle, a));
      note_wait(3, cycle - exp_pending[0].made);
      model_rmw(a, exp_pending[0].cn, 1'b1);
      void'(exp_pending.pop_front());
      hist_kind[0] = 4;
      port_use[3]++;
    end
    if (g_scrub) begin
      if (a != scrub_next) tb_fail($sformatf("cycle %0d: scrub read of %0d, expected %0d", cycle, a, scrub_next));
      if (last_scrub >= 0 && cycle - last_scrub < int'(scrub_interval))
        tb_fail($sformatf("cycle %0d: scrub read %0d cycles after the previous one, interval %0d", cycle,
                          cycle - last_scrub, scrub_interval));
      if (last_scrub >= 0 && cycle - last_scrub > scrub_gap_worst) scrub_gap_worst = cycle - last_scrub;
      if (a == 0) begin
        if (scrub_pass_start >= 0) begin
          scrub_passes++;
          if (cycle - scrub_pass_start > scrub_pass_worst) scrub_pass_worst = cycle - scrub_pass_start;
          $display("[tb] cycle %0d: scrub pass of %0d cycles", cycle, cycle - scrub_pass_start);
        end
        scrub_pass_start = cycle;
      end
      w = decode_word(model[a], corr, unc);
      if (corr || unc) reports.push_back('{cycle, a, unc, 0, 1'b1});
      if (corr && !unc) begin
        model[a] = tb_encode(w);
        wbs.push_back('{cycle + LATENCY, a, model[a], 1'b1, cycle});
        hist_mod[0] = 1'b1;
      end
      last_scrub = cycle;
      scrub_next = (a + 1) % DEPTH;
      hist_kind[0] = 5;
    end

    // Forwarding coverage: a read of an entry modified one or two cycles earlier
    if (hist_kind[0] >= 1 && hist_kind[0] <= 5) begin
      for (int k = 1; k <= 2; k++) begin
        if (hist_kind[k] >= 3 && hist_kind[k] <= 5 && hist_mod[k] && hist_addr[k] == a) begin
          n_forward++;
          if (hist_kind[0] >= 3 && hist_kind[0] <= 4 && hist_kind[k] <= 4) n_same_rmw++;
        end
      end
    end

    // A read issues in every cycle the port is free
    if (uses == 0 && !sweeping && !rebuild) begin
      if ((dt_req && !dt_sent) || (tbl_req && !tbl_sent) || late_pending.size() > 0 || exp_pending.size() > 0)
        tb_fail($sformatf("cycle %0d: port idle while a read waits", cycle));
    end

    // The scrubber is never held past its bound
    if (scrub_enable && !sweeping && last_scrub >= 0 && cycle - last_scrub > scrub_bound())
      tb_fail($sformatf("cycle %0d: no scrub read for %0d cycles", cycle, cycle - last_scrub));

    // Turns: no requester is granted twice while another waits
    begin
      bit [3:0] g;
      bit [3:0] waiting;
      g = {g_exp, g_late, g_apb, g_l1};
      waiting = {exp_pending.size() > 0, late_pending.size() > 0, tbl_req && !tbl_sent, dt_req && !dt_sent};
      for (int r = 0; r < 4; r++) begin
        for (int o = 0; o < 4; o++) begin
          if (!waiting[r] || g[r]) since[r][o] = 0;
          else if (g[o]) begin
            since[r][o]++;
            if (since[r][o] > 1)
              tb_fail($sformatf("cycle %0d: requester %0d granted twice while requester %0d waited", cycle, o, r));
          end
        end
      end
    end
  endtask

  // Longest gap between scrub reads: the interval, at least one cycle, and the grant bound
  function automatic int scrub_bound();
    return (scrub_interval == 16'd0 ? 1 : int'(scrub_interval)) + SCRUB_GRANT_MAX;
  endfunction

  task automatic note_wait(int r, int waited);
    if (waited > wait_worst[r]) wait_worst[r] = waited;
    grants[r]++;
    if (waited > WAIT_MAX)
      tb_fail($sformatf("cycle %0d: requester %0d granted %0d cycles after its request, bound %0d", cycle, r,
                        waited, WAIT_MAX));
  endtask

  // Returned words, reports and the close stream
  task automatic check_outputs();
    if (dt_ack) begin
      if (dt_expect.size() == 0 || dt_expect[0].due != cycle)
        tb_fail($sformatf("cycle %0d: trigger-unit ack not %0d cycles after a grant", cycle, LATENCY));
      if (!dt_we_q && (dt_rdata !== dt_expect[0].data || dt_corr !== dt_expect[0].corr
          || dt_unc !== dt_expect[0].unc))
        tb_fail($sformatf("cycle %0d: trigger-unit read of %0d returned %h %b%b, expected %h %b%b", cycle,
                          dt_addr_q, dt_rdata, dt_corr, dt_unc, dt_expect[0].data, dt_expect[0].corr,
                          dt_expect[0].unc));
      void'(dt_expect.pop_front());
    end else if (dt_expect.size() > 0 && dt_expect[0].due <= cycle) begin
      tb_fail($sformatf("cycle %0d: trigger-unit word not returned %0d cycles after its grant", cycle, LATENCY));
    end
    if (tbl_ack) begin
      if (tbl_expect.size() == 0 || tbl_expect[0].due != cycle)
        tb_fail($sformatf("cycle %0d: APB ack not %0d cycles after a grant", cycle, LATENCY));
      if (tbl_rdata !== tbl_expect[0].data || tbl_corr !== tbl_expect[0].corr || tbl_unc !== tbl_expect[0].unc)
        tb_fail($sformatf("cycle %0d: APB read of %0d returned %h %b%b, expected %h %b%b", cycle, tbl_idx,
                          tbl_rdata, tbl_corr, tbl_unc, tbl_expect[0].data, tbl_expect[0].corr,
                          tbl_expect[0].unc));
      void'(tbl_expect.pop_front());
    end else if (tbl_expect.size() > 0 && tbl_expect[0].due <= cycle) begin
      tb_fail($sformatf("cycle %0d: APB word not returned %0d cycles after its grant", cycle, LATENCY));
    end

    if (log_valid) begin
      report_t r;
      logic [15:0] detail;
      logic [4:0] source;
      logic [4:0] cause;
      logic [11:0] log_cn;
      {detail, source, cause, log_cn} = log_entry;
      if (reports.size() == 0) tb_fail($sformatf("cycle %0d: ECC report %h not expected", cycle, log_entry));
      r = reports.pop_front();
      if (detail != 16'(r.addr) || source != AK_SRC_WR
          || cause != (r.unc ? AK_FLAG_ECC_UNC[4:0] : AK_FLAG_ECC_CORR[4:0])
          || (!r.cn_now && log_cn != 12'(r.cn))
          || cycle - r.granted != LATENCY
          || (r.cn_now && log_cn != cn && log_cn != 12'(cn_hist[0])))
        tb_fail($sformatf("cycle %0d: ECC report %h, expected entry %0d unc %b crossing %0d", cycle, log_entry,
                          r.addr, r.unc, r.cn_now ? int'(cn) : r.cn));
      if (ecc_corr != !r.unc || ecc_unc != r.unc)
        tb_fail($sformatf("cycle %0d: ECC pulses %b%b with the report", cycle, ecc_corr, ecc_unc));
      if (r.unc) n_unc++;
      else n_corr++;
    end else begin
      if (ecc_corr || ecc_unc) tb_fail($sformatf("cycle %0d: ECC pulse without a report", cycle));
      if (reports.size() > 0 && cycle - reports[0].granted > LATENCY + 2)
        tb_fail($sformatf("cycle %0d: ECC report of entry %0d granted in %0d missing", cycle, reports[0].addr,
                          reports[0].granted));
    end

    if (desc_valid && desc_ready) begin
      close_t c;
      if (stream.size() == 0) tb_fail($sformatf("cycle %0d: descriptor out without a close", cycle));
      c = stream.pop_front();
      if (desc !== c.desc || desc_cn !== c.cn || desc_resync !== c.resync)
        tb_fail($sformatf("cycle %0d: descriptor of crossing %0d out of order", cycle, desc_cn));
    end
  endtask

  // Drive the requesters for the next cycle
  task automatic drive(bit active);
    // Late flags: hold until taken, merge a repeat of the pending crossing
    if (s_late_take) begin
      if (late_pending.size() == 0 || late_pending[$].cn != late_cn) late_pending.push_back('{late_cn, cycle});
      late_valid = 1'b0;
    end
    if (!late_valid && active && !sweeping && chance(late_random, p_late)) begin
      late_valid = 1'b1;
      late_cn = crossing_for(late_random, hot_entry(late_random));

      // Alternate between the two crossings closed last, so that no flag merges with the one before
      if (late_alternate) begin
        late_cn = closed_cn[late_flip];
        late_flip = !late_flip;
      end
    end

    if (s_exp_take) begin
      exp_pending.push_back('{exp_cn, cycle});
      exp_valid = 1'b0;
    end
    if (!exp_valid && active && !sweeping && chance(expiry_random, p_exp)) begin
      exp_valid = 1'b1;
      exp_cn = crossing_for(expiry_random, hot_entry(expiry_random));
    end

    // Trigger unit and APB: request held until the ack, then one cycle low
    if (s_dt_ack) begin
      dt_req  = 1'b0;
      dt_sent = 1'b0;
    end else if (!dt_req && active && !sweeping && chance(l1_random, p_l1)) begin
      logic [62:0] upper;
      dt_req = 1'b1;
      dt_we = chance(l1_random, p_l1_write);
      dt_idx = 10'(hot_entry(l1_random));
      upper = 63'(l1_random.next());
      dt_wdata = {1'b1, upper << 20 ^ 63'(l1_random.next())};
      dt_made = cycle;
      dt_addr_q = dt_idx;
      dt_we_q = dt_we;
    end
    if (s_tbl_ack) begin
      tbl_req  = 1'b0;
      tbl_sent = 1'b0;
    end else if (!tbl_req && active && !sweeping && chance(apb_random, p_apb)) begin
      tbl_req = 1'b1;
      tbl_idx = 24'(hot_entry(apb_random));
      tbl_made = cycle;
    end

    // Closes, in bursts when asked
    close_valid = 1'b0;
    close_write = 1'b0;
    close_resync = 1'b0;
    if (close_hold_check) begin
      // Make a close the writer is ready for as soon as it has room, and time its hold
      if (close_wanted && !sweeping) begin
        if (s_room) begin
          close_wanted = 1'b0;
          close_held = 0;
          make_close(close_random.draw(DEPTH));
        end else begin
          close_held++;
          if (close_held > close_held_worst) close_held_worst = close_held;
          if (close_held == CLOSE_FORCE) close_held_long++;
        end
      end else if (active && !sweeping && chance(close_random, p_close)) begin
        close_wanted = 1'b1;
      end
    end else if (s_room && active && !sweeping) begin
      bit go;
      go = chance(close_random, p_close);
      if (close_chase) go = chase_at >= 0 && cycle >= chase_at;
      if (burst_max > 0) begin
        if (burst_left == 0 && chance(close_random, p_close)) begin
          burst_left = 1 + close_random.draw(burst_max);
          if (burst_left >= 4) n_long_burst++;
        end
        go = burst_left > 0;
        if (go) burst_left--;
      end
      if (go) begin
        chase_at = -1;
        make_close(close_chase ? chase_addr : hot_entry(close_random));
      end
    end
    if (close_valid && close_write) n_burst_closes++;

    desc_ready = chance(ready_random, p_desc_ready);
  endtask

  // Close a crossing of entry a in the next cycle
  task automatic make_close(int a);
    logic [9:0] head;
    logic [13:0] count;
    close_valid = 1'b1;
    close_write = !chance(close_random, p_close_nowrite);
    close_resync = chance(close_random, 0.05);
    close_cn = {2'(close_random.draw(4)), 10'(a)};
    head = 10'(close_random.next());
    count = 14'(close_random.next());
    close_desc = {1'b1, close_cn[11:10], 1'b0, head, count, 36'(close_random.next64())};
    stream.push_back('{close_cn, close_desc, close_resync});
    if (close_write) begin
      closed_cn[1] = closed_cn[0];
      closed_cn[0] = close_cn;
    end
  endtask

  // Flip one or two bits of an entry with no write-back in flight
  task automatic upset(int a, bit two);
    int b0;
    int b1;
    if (pending_wb(a)) return;
    b0 = upset_random.draw(72);
    b1 = (b0 + 1 + upset_random.draw(71)) % 72;
    dut.u_ram.mem[a][b0] = ~dut.u_ram.mem[a][b0];
    model[a][b0] = ~model[a][b0];
    if (two) begin
      dut.u_ram.mem[a][b1] = ~dut.u_ram.mem[a][b1];
      model[a][b1] = ~model[a][b1];
    end
  endtask

  // One clock: check the cycle in its middle, then drive the next one
  task automatic step(bit active);
    @(negedge ak_clk);
    sweeping = !ready;
    if (sweeping) sweep_cycles++;
    check_cycle();
    check_outputs();
    s_late_take = late_valid && late_ready;
    s_exp_take = exp_valid && exp_ready;
    s_dt_ack = dt_ack;
    s_tbl_ack = tbl_ack;
    s_room = close_room;

    // Follow a modification with a close of its entry 1 to 3 cycles after the read
    if (close_chase && rmw_granted && chase_at < 0) begin
      chase_addr = int'(dut.u_ram.ak_addr);
      chase_at = cycle + 1 + close_random.draw(3);
    end

    @(posedge ak_clk);
    #1;
    cycle++;
    cn_hist[1] = cn_hist[0];
    cn_hist[0] = cn;
    if (cycle % 37 == 0) cn = cn + 1'b1;
    rebuild = 1'b0;
    drive(active);
    if (active && chance(upset_random, p_upset) && !sweeping) begin
      int entry = hot_entry(upset_random);
      upset(entry, chance(upset_random, p_double));
    end

    // Upset the entries just ahead of the scrubber, and aim the traffic at it
    if (scrub_attack && active) begin
      if (!sweeping && chance(upset_random, 0.2)) upset((scrub_next + upset_random.draw(3)) % DEPTH, 1'b0);
      hot_base = (scrub_next + DEPTH - 1) % DEPTH;
      hot_span = 4;
    end

    if (cycle > WATCHDOG) tb_fail("watchdog");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    case (test)
      "basic": begin
        cycles = 60000;
        rebuild_at = 30000;
      end
      "full": begin
        cycles = 40000;
        p_close = 1.0;
        p_late = 1.0;
        p_exp = 1.0;
        p_l1 = 1.0;
        p_apb = 1.0;
        p_l1_write = 0.02;
        hot_base = 100;
        hot_span = 4;
        scrub_interval = 16'd0;
      end
      "same": begin
        cycles = 30000;
        p_close = 0.05;
        p_late = 0.9;
        p_exp = 0.9;
        p_l1 = 0.7;
        p_apb = 0.7;
        hot_base = 517;
        hot_span = 1;
        p_names = 0.9;
      end
      "burst": begin
        cycles = 40000;
        p_close = 0.15;
        burst_max = 10;
        p_late = 1.0;
        p_exp = 1.0;
        p_l1 = 1.0;
        p_apb = 1.0;
        hot_span = 8;
        scrub_interval = 16'd0;
      end
      "scrub": begin
        cycles = 60000;
        scrub_interval = 16'd8;
        scrub_attack = 1'b1;
        p_close = 0.3;
        p_late = 0.3;
        p_exp = 0.3;
        p_l1 = 0.3;
        p_apb = 0.2;
      end
      "scrub_starve": begin
        cycles = 60000;
        scrub_interval = 16'd8;
        p_close = 0.6;
        p_late = 1.0;
        p_exp = 1.0;
        p_l1 = 0.5;
        p_apb = 0.5;
        hot_span = 16;
      end
      "upset": begin
        cycles = 60000;
        p_upset = 0.02;
        p_double = 0.25;
        p_close = 0.05;
        hot_span = 32;
      end
      "close_rmw": begin
        cycles = 40000;
        close_chase = 1'b1;
        p_close = 0.0;
        p_late = 0.5;
        p_exp = 0.5;
        p_names = 1.0;
        hot_base = 0;
        hot_span = 4;
      end
      "rebuild": begin
        cycles = 30000;
        rebuild_at = 2000;
        rebuild_rmw = 1'b1;
        p_late = 0.8;
        p_exp = 0.8;
        p_close = 0.3;
        p_names = 0.9;
        hot_span = 8;
      end
      "mark_race": begin
        cycles = 30000;
        mark_race = 1'b1;
        p_late = 0.0;
        p_exp = 0.3;
        p_l1 = 1.0;
        p_apb = 0.5;
        p_close = 0.1;
        p_names = 1.0;
        hot_span = 2;
      end
      "close_starve": begin
        cycles = 40000;
        close_hold_check = 1'b1;
        late_alternate = 1'b1;
        p_close = 0.5;
        p_close_nowrite = 0.0;
        p_late = 1.0;
        p_exp = 0.0;
        p_l1 = 0.0;
        p_apb = 0.0;
        p_desc_ready = 1.0;
      end
      default: tb_fail($sformatf("unknown test %s", test));
    endcase
    $display("[tb] test %s, %0d cycles, scrub interval %0d", test, cycles, scrub_interval);

    // Reset, then wait for the sweep
    for (int i = 0; i < 8; i++) begin
      hist_kind[i] = 0;
      hist_addr[i] = -1;
      hist_mod[i]  = 1'b0;
    end
    for (int r = 0; r < 4; r++) for (int o = 0; o < 4; o++) since[r][o] = 0;
    for (int i = 0; i < DEPTH; i++) model[i] = 'x;
    closed_cn[0] = '0;
    closed_cn[1] = 12'd1;
    repeat (3) @(posedge ak_clk);
    #1 ak_rst_n = 1'b1;
    while (!ready) step(1'b0);
    sweep_cycles = 0;
    foreach (model[i]) if (model[i] !== tb_encode(64'h0)) tb_fail($sformatf("entry %0d not swept", i));
    $display("[tb] cycle %0d: sweep done", cycle);

    while (cycle < cycles) begin
      step(1'b1);

      // Rebuild with read-modify-writes in flight, or from idle
      if (cycle == rebuild_at || (rebuild_rmw && cycle > rebuild_at && cycle % 5000 == 0)) begin
        int dropped;
        if (!rebuild_rmw) begin
          while (!idle || late_valid || exp_valid || dt_req || tbl_req) step(1'b0);
        end else begin
          do step(1'b1); while (!rmw_granted);
        end

        // Write-backs due after the rebuild and flags still waiting for the table are dropped
        dropped = 0;
        for (int i = wbs.size() - 1; i >= 0; i--) begin
          if (wbs[i].due > cycle) begin
            wbs.delete(i);
            dropped++;
          end
        end
        n_flushed += dropped;
        rebuild = 1'b1;
        $display("[tb] cycle %0d: rebuild with %0d write-backs in flight", cycle, dropped);
        late_pending.delete();
        exp_pending.delete();
        late_valid = 1'b0;
        exp_valid = 1'b0;
        step(1'b0);
        while (!ready) step(1'b0);
        if (s_late_take) late_pending.delete();
        if (s_exp_take) exp_pending.delete();
        sweep_cycles = 0;
        last_scrub = -1;
        scrub_pass_start = -1;
        if (dt_req && !dt_sent) dt_made = cycle;
        if (tbl_req && !tbl_sent) tbl_made = cycle;
        foreach (model[i]) if (model[i] !== tb_encode(64'h0)) tb_fail($sformatf("entry %0d not swept", i));
        $display("[tb] cycle %0d: rebuild sweep done", cycle);
      end

      if (cycle % 10000 == 0)
        $display("[tb] cycle %0d: grants %0d/%0d/%0d/%0d, worst waits %0d/%0d/%0d/%0d, forwards %0d, scrub %0d",
                 cycle, port_use[0], port_use[1], port_use[2], port_use[3], wait_worst[0], wait_worst[1],
                 wait_worst[2], wait_worst[3], n_forward, scrub_passes);
    end

    // Drain with the scrubber stopped, then compare every word of the table
    late_valid = 1'b0;
    exp_valid = 1'b0;
    scrub_enable = 1'b0;
    repeat (40) step(1'b0);
    while (!idle || dt_req || tbl_req || late_pending.size() > 0 || exp_pending.size() > 0) step(1'b0);
    repeat (8) step(1'b0);
    if (wbs.size() > 0 || reports.size() > 0 || stream.size() > 0)
      tb_fail($sformatf("%0d write-backs, %0d reports and %0d descriptors left over", wbs.size(), reports.size(),
                        stream.size()));
    for (int i = 0; i < DEPTH; i++) begin
      if (dut.u_ram.mem[i] !== model[i])
        tb_fail($sformatf("entry %0d is %h, model %h", i, dut.u_ram.mem[i], model[i]));
    end
    $display("[tb] table matches the model in all %0d entries", DEPTH);

    $display("[tb] grants: trigger unit %0d, APB %0d, late %0d, expiry %0d, close %0d, write-back %0d",
             port_use[0], port_use[1], port_use[2], port_use[3], port_use[4], port_use[5]);
    $display("[tb] worst waits: trigger unit %0d, APB %0d, late %0d, expiry %0d (bound %0d)", wait_worst[0],
             wait_worst[1], wait_worst[2], wait_worst[3], WAIT_MAX);
    $display("[tb] forwards %0d (read-modify-write after read-modify-write %0d), ECC reports %0d corrected %0d uncorrectable",
             n_forward, n_same_rmw, n_corr, n_unc);
    $display("[tb] scrub: %0d write-backs, %0d dropped, worst gap %0d (bound %0d), %0d passes, worst pass %0d",
             n_scrub_wb, n_scrub_drop, scrub_gap_worst, scrub_bound(), scrub_passes,
             scrub_pass_worst);
    if (close_hold_check)
      $display("[tb] close hold: worst %0d cycles in a row (bound %0d), %0d holds of %0d cycles or more",
               close_held_worst, CLOSE_HOLD_MAX, close_held_long, CLOSE_FORCE);
    $display("[tb] modifications dropped by a later write %0d (close 1, 2, 3, 4 cycles after the read: %0d %0d %0d %0d)",
             n_rmw_dropped, n_close_after_rmw[1], n_close_after_rmw[2], n_close_after_rmw[3], n_close_after_rmw[4]);

    // No close is held back past the bound
    if (close_held_worst > CLOSE_HOLD_MAX)
      tb_fail($sformatf("a close was held back for %0d cycles in a row, bound %0d", close_held_worst,
                        CLOSE_HOLD_MAX));

    // Each test must have reached the case it is for
    case (test)
      "full": begin
        if (n_same_rmw < 100) tb_fail($sformatf("only %0d back-to-back modifications of one entry", n_same_rmw));
        if (wait_worst[0] < 6) tb_fail("the trigger unit never waited long");
      end
      "same": if (n_same_rmw < 500) tb_fail($sformatf("only %0d back-to-back modifications", n_same_rmw));
      "burst": begin
        if (n_long_burst < 50) tb_fail($sformatf("only %0d bursts of four or more closes", n_long_burst));
      end
      "scrub": begin
        if (n_scrub_drop < 10) tb_fail($sformatf("only %0d scrub write-backs dropped", n_scrub_drop));
        if (n_scrub_wb < 10) tb_fail($sformatf("only %0d scrub write-backs", n_scrub_wb));
      end
      "scrub_starve": if (scrub_gap_worst < int'(scrub_interval) + 4) tb_fail("the scrubber never waited");
      "upset": if (n_corr < 50 || n_unc < 10) tb_fail("too few ECC results");
      "close_rmw": begin
        if (n_close_after_rmw[1] < 20 || n_close_after_rmw[2] < 20 || n_close_after_rmw[4] < 20)
          tb_fail("closes did not meet read-modify-writes in flight");
      end
      "rebuild": if (n_flushed < 3) tb_fail("no write-back in flight at a rebuild");
      "mark_race": if (n_mark_race_before < 20 || n_mark_race_after < 20) tb_fail("reads did not meet marks");
      "close_starve": begin
        if (close_held_long < 100)
          tb_fail($sformatf("only %0d closes held back for %0d cycles or more", close_held_long, CLOSE_FORCE));
        if (port_use[2] < cycles / 4) tb_fail($sformatf("only %0d late flags granted", port_use[2]));
      end
      default: begin
      end
    endcase
    if (scrub_passes == 0 && cycles > 40 * DEPTH) tb_fail("no scrub pass completed");

    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
