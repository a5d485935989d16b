// Trigger unit
module ak_l1 (
    ak_clk,
    ak_rst_n,
    ak_l1a_valid,
    ak_l1a_crossing,
    ak_cn,
    ak_strobe,
    ak_ready,
    ak_cfg_latency,
    ak_cfg_l1_busy,
    ak_resync_hold,
    ak_resync_restart,
    ak_wr_cn,
    ak_wr_closed_valid,
    ak_wr_closed_cn,
    ak_zrd_done_valid,
    ak_zrd_done_cn,
    ak_zrd_badlink_valid,
    ak_l1_dt_req,
    ak_l1_dt_idx,
    ak_l1_dt_ack,
    ak_l1_dt_rdata,
    ak_l1_dt_corr,
    ak_l1_dt_unc,
    ak_l1_free_valid,
    ak_l1_free_ready,
    ak_l1_free_head,
    ak_l1_free_tail,
    ak_l1_free_quarantine,
    ak_l1_free_expire,
    ak_l1_free_cn,
    ak_l1_free_count,
    ak_l1_expiry_cn,
    ak_l1_expiry_frozen,
    ak_l1_req,
    ak_l1_we,
    ak_l1_addr,
    ak_l1_wdata,
    ak_l1_gnt,
    ak_l1_rvalid,
    ak_l1_rdata,
    ak_l1_corr,
    ak_l1_unc,
    ak_l1_bank,
    ak_ro_tvalid,
    ak_ro_tready,
    ak_ro_tdata,
    ak_ro_tlast,
    ak_l1_busy,
    ak_l1_lag_limit,
    ak_l1_idle,
    ak_l1_cnt_accept,
    ak_l1_cnt_lost,
    ak_l1_cnt_event,
    ak_l1_cnt_flag,
    ak_l1_ecc_corr,
    ak_l1_ecc_unc,
    ak_l1_log_valid,
    ak_l1_log,
    ak_l1_log_drop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer QUEUE_DEPTH = AK_L1_QUEUE_DEPTH;
  parameter integer PAGES = AK_PAGES;
  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;
  parameter integer LATENCY_W = AK_LATENCY_W;
  parameter integer OUT_DEPTH = 16;
  parameter integer OVF_W = 10;
  parameter integer LAG_MAX = CN_W > 7 ? (1 << (CN_W - 1)) - 64 : 1 << (CN_W - 2);
  parameter integer LAG_W = 48;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer ADDR_W = PAGE_W;
  localparam integer CNHI_W = CN_W - CID_W;
  localparam integer AGE_W = CID_W > LATENCY_W ? CID_W : LATENCY_W;
  localparam [CN_W-1:0] LAG_LIMIT = LAG_MAX[CN_W-1:0];
  localparam [CN_W-1:0] LAG_BUSY = LAG_LIMIT >> 1;
  localparam integer WRAPS_W = LAG_W - CN_W;
  localparam integer FILL_W = $clog2(QUEUE_DEPTH + 1);
  localparam [FILL_W-1:0] HELD_FULL = QUEUE_DEPTH[FILL_W-1:0];
  localparam integer NUM_W = AK_EVT_NUM_W;
  localparam integer DFLAGS_W = AK_DESC_FLAGS_W;
  localparam integer BUSY_W = 6;
  localparam integer EVT_FLAGS = 3;
  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;

  localparam [1:0] KIND_LIVE = 2'd0;
  localparam [1:0] KIND_EXPIRED = 2'd1;
  localparam [1:0] KIND_RESYNC = 2'd2;
  localparam [1:0] STAT_UNC = 2'd1;
  localparam [AK_CAUSE_W-1:0] CAUSE_CORR = AK_FLAG_ECC_CORR[AK_CAUSE_W-1:0];
  localparam [AK_CAUSE_W-1:0] CAUSE_UNC = AK_FLAG_ECC_UNC[AK_CAUSE_W-1:0];
  localparam [AK_CAUSE_W-1:0] CAUSE_TRIG = AK_FLAG_TRIG_OVERFLOW[AK_CAUSE_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_l1a_valid;
  input wire [CID_W-1:0] ak_l1a_crossing;
  input wire [CN_W-1:0] ak_cn;
  input wire ak_strobe;
  input wire ak_ready;
  input wire [LATENCY_W-1:0] ak_cfg_latency;
  input wire [BUSY_W-1:0] ak_cfg_l1_busy;
  input wire ak_resync_hold;
  input wire ak_resync_restart;
  input wire [CN_W-1:0] ak_wr_cn;
  input wire ak_wr_closed_valid;
  input wire [CN_W-1:0] ak_wr_closed_cn;
  input wire ak_zrd_done_valid;
  input wire [CN_W-1:0] ak_zrd_done_cn;
  input wire ak_zrd_badlink_valid;
  output reg ak_l1_dt_req;
  output reg [CID_W-1:0] ak_l1_dt_idx;
  input wire ak_l1_dt_ack;
  input wire [AK_REC_W-1:0] ak_l1_dt_rdata;
  input wire ak_l1_dt_corr;
  input wire ak_l1_dt_unc;
  output reg ak_l1_free_valid;
  input wire ak_l1_free_ready;
  output reg [PAGE_W-1:0] ak_l1_free_head;
  output reg [PAGE_W-1:0] ak_l1_free_tail;
  output reg ak_l1_free_quarantine;
  output reg ak_l1_free_expire;
  output reg [CN_W-1:0] ak_l1_free_cn;
  output reg [AK_COUNT_W-1:0] ak_l1_free_count;
  output wire [CN_W-1:0] ak_l1_expiry_cn;
  output wire ak_l1_expiry_frozen;
  output wire [AK_BANKS-1:0] ak_l1_req;
  output wire [AK_BANKS-1:0] ak_l1_we;
  output wire [AK_BANKS*ADDR_W-1:0] ak_l1_addr;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_l1_wdata;
  input wire [AK_BANKS-1:0] ak_l1_gnt;
  input wire [AK_BANKS-1:0] ak_l1_rvalid;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_l1_rdata;
  input wire [AK_BANKS-1:0] ak_l1_corr;
  input wire [AK_BANKS-1:0] ak_l1_unc;
  output wire [AK_BANKS-1:0] ak_l1_bank;
  output wire ak_ro_tvalid;
  input wire ak_ro_tready;
  output wire [AK_AXIS_W-1:0] ak_ro_tdata;
  output wire ak_ro_tlast;
  output reg ak_l1_busy;
  output wire ak_l1_lag_limit;
  output wire ak_l1_idle;
  output reg ak_l1_cnt_accept;
  output reg ak_l1_cnt_lost;
  output wire ak_l1_cnt_event;
  output wire [EVT_FLAGS-1:0] ak_l1_cnt_flag;
  output reg ak_l1_ecc_corr;
  output reg ak_l1_ecc_unc;
  output reg ak_l1_log_valid;
  output reg [LOG_W-1:0] ak_l1_log;
  output reg ak_l1_log_drop;

  wire unused_inputs = ak_strobe;

  // Resync from the hold until the restart
  reg  resync_q;
  wire resync = ak_resync_hold || resync_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      resync_q <= 1'b0;
    end else begin
      resync_q <= (resync_q || ak_resync_hold) && !ak_resync_restart;
    end
  end

  // Compare the writer's lag behind the crossing counter with its limits. The lag moves by
  // at most one per cycle, so a step between all ones and zero is a wrap, and the wraps are
  // counted to LAG_W bits of lag. Both counters are set anew around a resync restart, so the
  // count starts again after it.
  wire [CN_W-1:0] lag = ak_cn - ak_wr_cn;
  reg restart_q;
  reg [CN_W-1:0] lag_q;
  reg lag_block_q;
  reg lag_busy_q;
  wire lag_clear = resync || restart_q;

  // Tell the step from the two low bits of the lag
  // ak_cn and ak_wr_cn arrive late in the cycle, so only the low bits of their difference feed
  // the wraps and the levels, and the levels are compared on the registered lag.
  wire [1:0] lag_low = lag[1:0];
  wire lag_up = lag_low == lag_q[1:0] + 2'd1;
  wire lag_down = lag_low == lag_q[1:0] - 2'd1;
  wire lag_q_ones = &lag_q;
  wire lag_q_zero = lag_q == {CN_W{1'b0}};
  wire lag_wrap_up = lag_q_ones && lag_up;
  wire lag_wrap_down = lag_q_zero && lag_down;

  // Count the wraps a cycle after they happen
  // The late wrap steps load only the step registers and the flag that lag_q stands for a lag
  // of a counter range or more, so the wide count stays off the path from the crossing inputs.
  // lag_wraps_q plus the step registers is the wrap count of lag_q.
  reg lag_up_q;
  reg lag_down_q;
  reg lag_wrapped_q;
  reg [WRAPS_W-1:0] lag_wraps_q;
  wire lag_wraps_any = lag_wraps_q != {WRAPS_W{1'b0}};
  wire lag_wraps_high = lag_wraps_q[WRAPS_W-1:2] != {(WRAPS_W - 2) {1'b0}};
  wire lag_wraps_many = lag_up_q ? lag_wraps_any :
      (lag_down_q ? lag_wraps_high || &lag_wraps_q[1:0] : lag_wraps_high || lag_wraps_q[1]);

  // Compare this cycle's lag with the levels from the registered lag and the step
  // Both counters restart at the same crossing, so the lag in the cycle after a restart is
  // taken as below the busy level, whatever step its low bits show.
  wire block_hold = lag_q >= LAG_LIMIT;
  wire block_up = lag_q >= LAG_LIMIT - 1'b1 && !lag_q_ones;
  wire block_down = lag_q > LAG_LIMIT || lag_q_zero;
  wire busy_hold = lag_q >= LAG_BUSY;
  wire busy_up = lag_q >= LAG_BUSY - 1'b1 && !lag_q_ones;
  wire busy_down = lag_q > LAG_BUSY || lag_q_zero;
  wire lag_over_limit = !restart_q && (lag_up ? block_up : (lag_down ? block_down : block_hold));
  wire lag_over_busy = !restart_q && (lag_up ? busy_up : (lag_down ? busy_down : busy_hold));

  // Hold the levels in the cycle that wraps the lag, and drop the wraps from the first cycle
  // of a resync, where the count starts again from the two crossing numbers
  wire lag_wrapped = (lag_wrapped_q || lag_wrap_up) && !lag_clear;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      lag_q <= {CN_W{1'b0}};
      restart_q <= 1'b0;
      lag_up_q <= 1'b0;
      lag_down_q <= 1'b0;
      lag_wrapped_q <= 1'b0;
      lag_wraps_q <= {WRAPS_W{1'b0}};
      lag_block_q <= 1'b0;
      lag_busy_q <= 1'b0;
    end else begin
      lag_q <= lag;
      restart_q <= ak_resync_restart;
      lag_up_q <= lag_wrap_up && !lag_clear;
      lag_down_q <= lag_wrap_down && lag_wrapped_q && !lag_clear;
      if (lag_clear) lag_wrapped_q <= 1'b0;
      else if (lag_wrap_up) lag_wrapped_q <= 1'b1;
      else if (lag_wrap_down) lag_wrapped_q <= lag_wraps_many;
      if (lag_clear) lag_wraps_q <= {WRAPS_W{1'b0}};
      else if (lag_up_q) lag_wraps_q <= lag_wraps_q + 1'b1;
      else if (lag_down_q) lag_wraps_q <= lag_wraps_q - 1'b1;
      lag_block_q <= lag_over_limit || lag_wrapped;
      lag_busy_q  <= lag_over_busy || lag_wrapped;
    end
  end

  // Lag limit for the translator's swap
  assign ak_l1_lag_limit = lag_block_q;

  // Register the accept port
  reg acc_valid_s1;
  reg [CID_W-1:0] acc_id_s1;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      acc_valid_s1 <= 1'b0;
      acc_id_s1 <= {CID_W{1'b0}};
    end else begin
      acc_valid_s1 <= ak_l1a_valid;
      acc_id_s1 <= ak_l1a_crossing;
    end
  end

  // Extend the id to the latest crossing not after the current one
  wire [CID_W-1:0] cn_low = ak_cn[CID_W-1:0];
  wire acc_wrap = acc_id_s1 > cn_low;
  wire [CNHI_W:0] acc_wrap_pad = {{CNHI_W{1'b0}}, acc_wrap};
  wire [CNHI_W-1:0] acc_hi = ak_cn[CN_W-1:CID_W] - acc_wrap_pad[CNHI_W-1:0];
  wire [CID_W-1:0] acc_age = cn_low - acc_id_s1;

  // Number every accept, and mark the first one numbered after a restart, where the
  // numbers of a run of overflowed accepts start again at zero
  reg [NUM_W-1:0] num_q;
  reg renum_q;
  wire [NUM_W-1:0] acc_num = ak_resync_restart ? {NUM_W{1'b0}} : num_q;
  wire acc_renum = ak_resync_restart || renum_q;

  reg acc_valid_s2;
  reg [CN_W-1:0] acc_cn_s2;
  reg [CID_W-1:0] acc_age_s2;
  reg acc_resync_s2;
  reg [NUM_W-1:0] acc_num_s2;
  reg acc_renum_s2;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      num_q <= {NUM_W{1'b0}};
      renum_q <= 1'b0;
      acc_valid_s2 <= 1'b0;
      acc_cn_s2 <= {CN_W{1'b0}};
      acc_age_s2 <= {CID_W{1'b0}};
      acc_resync_s2 <= 1'b0;
      acc_num_s2 <= {NUM_W{1'b0}};
      acc_renum_s2 <= 1'b0;
      ak_l1_cnt_accept <= 1'b0;
    end else begin
      num_q <= acc_num + {{(NUM_W - 1) {1'b0}}, acc_valid_s1};
      renum_q <= acc_renum && !acc_valid_s1;
      acc_valid_s2 <= acc_valid_s1;
      acc_cn_s2 <= {acc_hi, acc_id_s1};
      acc_age_s2 <= acc_age;
      acc_resync_s2 <= !ak_ready || resync;
      acc_num_s2 <= acc_num;
      acc_renum_s2 <= acc_renum;
      ak_l1_cnt_accept <= acc_valid_s1;
    end
  end

  // Queue, expiry engine and event reader
  reg [FILL_W-1:0] held_q;
  wire full = held_q == HELD_FULL;
  wire head_valid;
  wire [1:0] head_kind;
  wire [CN_W-1:0] head_cn;
  wire [NUM_W-1:0] head_num;
  wire [OVF_W-1:0] head_ovf;
  wire head_ovf_break;
  wire [OVF_W-1:0] head_ovf_split;
  wire head_copied;
  wire [1:0] head_stat;
  wire head_duty;
  wire head_quar;
  wire [PAGE_W-1:0] head_page;
  wire [PAGE_W-1:0] head_tail;
  wire [PAGE_W-1:0] head_prev;
  wire [AK_COUNT_W-1:0] head_count;
  wire [DFLAGS_W-1:0] head_flags;

  wire commit_valid;
  wire [CN_W-1:0] commit_cn;
  wire [1:0] commit_stat;
  wire [PAGE_W-1:0] commit_head;
  wire [PAGE_W-1:0] commit_tail;
  wire [PAGE_W-1:0] commit_prev;
  wire [AK_COUNT_W-1:0] commit_count;
  wire [DFLAGS_W-1:0] commit_flags;
  wire commit_quar;
  wire commit_found;
  wire commit_ok;
  wire cmd_valid;
  wire cmd_quar;
  wire mark_valid;
  wire [CN_W-1:0] expiry_cn;
  wire expiry_behind;
  wire expiry_idle;

  wire pop;
  wire started;
  wire started_event;
  wire trail;
  wire sent;
  wire reader_busy;
  wire retire_ok;
  wire bad_valid;
  wire [CN_W-1:0] bad_cn;

  wire x_dt_req;
  wire [CID_W-1:0] x_dt_idx;
  wire h_dt_req;
  wire [CID_W-1:0] h_dt_idx;
  reg dt_owner_q;
  reg dt_last_q;
  reg [CN_W-1:0] dt_cn_q;
  wire x_dt_ack = ak_l1_dt_ack && !dt_owner_q;
  wire h_dt_ack = ak_l1_dt_ack && dt_owner_q;

  wire ecc_valid;
  wire ecc_corr;
  wire [CN_W-1:0] ecc_cn;
  wire [DETAIL_W-1:0] ecc_detail;

  // Decide liveness in the expiry engine's stage, seeing this cycle's expiry. An accept is
  // at most 2^CID_W crossings old, so a span in the top 2^CID_W numbers is negative while the
  // engine is less than half a counter range behind. An engine further behind has passed no
  // accept's crossing.
  wire [CN_W-1:0] acc_span = acc_cn_s2 - expiry_cn;
  wire acc_passed = !expiry_behind && ((&acc_span[CN_W-1:CID_W]) || (commit_valid && acc_cn_s2 == commit_cn));
  wire [AGE_W+CID_W-1:0] acc_age_pad = {{AGE_W{1'b0}}, acc_age_s2};
  wire [AGE_W+LATENCY_W-1:0] latency_pad = {{AGE_W{1'b0}}, ak_cfg_latency};
  wire unused_pad = ^{acc_wrap_pad[CNHI_W], acc_age_pad[AGE_W+:CID_W], latency_pad[AGE_W+:LATENCY_W]};
  wire acc_live = acc_age_pad[AGE_W-1:0] <= latency_pad[AGE_W-1:0] && !acc_passed;
  wire [1:0] acc_kind = acc_resync_s2 ? KIND_RESYNC : (acc_live ? KIND_LIVE : KIND_EXPIRED);
  // Take no entry when every entry is held or the writer lags at its limit
  // The accept is counted on the newest queued entry, or with none left in the queue, on the
  // reader's pending overflow events. Held entries can all be with the reader while the only
  // queued one leaves, so a full queue needs the second case as well.
  wire [FILL_W-1:0] fill;
  wire queued = fill > 1 || (fill == 1 && !pop);
  wire no_entry = full || lag_block_q;
  wire push = acc_valid_s2 && !no_entry;

  // Lose an accept that finds 1,023 accepts answered without an entry since the last one that
  // took an entry. No overflow count can then pass its limit either.
  localparam [OVF_W-1:0] RUN_MAX = {OVF_W{1'b1}};
  reg [OVF_W-1:0] run_q;
  wire lost = acc_valid_s2 && no_entry && run_q == RUN_MAX;
  wire ovf_inc = acc_valid_s2 && no_entry && !lost && queued;
  wire ovf_add = acc_valid_s2 && no_entry && !lost && !queued;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      run_q <= {OVF_W{1'b0}};
    end else if (push) begin
      run_q <= {OVF_W{1'b0}};
    end else if (ovf_inc || ovf_add) begin
      run_q <= run_q + 1'b1;
    end
  end

  ak_l1_queue #(
      .DEPTH(QUEUE_DEPTH),
      .PAGES(PAGES),
      .CN_W (CN_W),
      .OVF_W(OVF_W)
  ) u_queue (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_push_valid(push),
      .ak_push_kind(acc_kind),
      .ak_push_cn(acc_cn_s2),
      .ak_push_num(acc_num_s2),
      .ak_ovf_inc(ovf_inc),
      .ak_ovf_renum(acc_renum_s2),
      .ak_pop(pop),
      .ak_resync(resync),
      .ak_head_started(started),
      .ak_commit_valid(commit_valid),
      .ak_commit_cn(commit_cn),
      .ak_commit_stat(commit_stat),
      .ak_commit_head(commit_head),
      .ak_commit_tail(commit_tail),
      .ak_commit_prev(commit_prev),
      .ak_commit_count(commit_count),
      .ak_commit_flags(commit_flags),
      .ak_commit_quar(commit_quar),
      .ak_commit_found(commit_found),
      .ak_bad_valid(bad_valid),
      .ak_fill(fill),
      .ak_head_valid(head_valid),
      .ak_head_kind(head_kind),
      .ak_head_cn(head_cn),
      .ak_head_num(head_num),
      .ak_head_ovf(head_ovf),
      .ak_head_ovf_break(head_ovf_break),
      .ak_head_ovf_split(head_ovf_split),
      .ak_head_copied(head_copied),
      .ak_head_stat(head_stat),
      .ak_head_duty(head_duty),
      .ak_head_quar(head_quar),
      .ak_head_page(head_page),
      .ak_head_tail(head_tail),
      .ak_head_prev(head_prev),
      .ak_head_count(head_count),
      .ak_head_flags(head_flags)
  );

  ak_l1_expiry #(
      .PAGES(PAGES),
      .CN_W(CN_W),
      .CID_W(CID_W),
      .LATENCY_W(LATENCY_W),
      .AGE_COUNT_W(LAG_W + 1)
  ) u_expiry (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(ak_cn),
      .ak_cfg_latency(ak_cfg_latency),
      .ak_resync(resync),
      .ak_restart(ak_resync_restart),
      .ak_zrd_done_valid(ak_zrd_done_valid),
      .ak_zrd_done_cn(ak_zrd_done_cn),
      .ak_zrd_badlink_valid(ak_zrd_badlink_valid),
      .ak_bad_valid(bad_valid),
      .ak_bad_cn(bad_cn),
      .ak_bad_passed(head_copied),
      .ak_dt_req(x_dt_req),
      .ak_dt_idx(x_dt_idx),
      .ak_dt_ack(x_dt_ack),
      .ak_dt_rdata(ak_l1_dt_rdata),
      .ak_dt_corr(ak_l1_dt_corr),
      .ak_dt_unc(ak_l1_dt_unc),
      .ak_commit_ok(commit_ok),
      .ak_commit_found(commit_found),
      .ak_commit_valid(commit_valid),
      .ak_commit_cn(commit_cn),
      .ak_commit_stat(commit_stat),
      .ak_commit_head(commit_head),
      .ak_commit_tail(commit_tail),
      .ak_commit_prev(commit_prev),
      .ak_commit_count(commit_count),
      .ak_commit_flags(commit_flags),
      .ak_commit_quar(commit_quar),
      .ak_cmd_valid(cmd_valid),
      .ak_cmd_quar(cmd_quar),
      .ak_mark_valid(mark_valid),
      .ak_expiry_cn(expiry_cn),
      .ak_behind(expiry_behind),
      .ak_idle(expiry_idle)
  );

  assign ak_l1_expiry_cn = expiry_cn;
  assign ak_l1_expiry_frozen = resync;

  // Crossings close in order. A live head without a copy has not been passed, so the writer
  // has closed at most 2^CID_W - 1 crossings after it, and any larger span means open.
  reg [CN_W-1:0] closed_q;
  wire [CN_W-1:0] closed_span = closed_q - head_cn;
  wire head_closed = closed_span[CN_W-1:CID_W] == {CNHI_W{1'b0}};
  wire unused_span = ^{acc_span[CID_W-1:0], closed_span[CID_W-1:0]};

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      closed_q <= {CN_W{1'b1}};
    end else if (ak_resync_restart) begin
      closed_q <= {CN_W{1'b1}};
    end else if (ak_wr_closed_valid) begin
      closed_q <= ak_wr_closed_cn;
    end
  end

  ak_l1_reader #(
      .PAGES(PAGES),
      .CN_W(CN_W),
      .CID_W(CID_W),
      .OVF_W(OVF_W),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_reader (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_head_valid(head_valid),
      .ak_head_kind(head_kind),
      .ak_head_cn(head_cn),
      .ak_head_num(head_num),
      .ak_head_ovf(head_ovf),
      .ak_head_ovf_break(head_ovf_break),
      .ak_head_ovf_split(head_ovf_split),
      .ak_ovf_add(ovf_add),
      .ak_ovf_add_num(acc_num_s2),
      .ak_ovf_add_renum(acc_renum_s2),
      .ak_head_copied(head_copied),
      .ak_head_stat(head_stat),
      .ak_head_tail(head_tail),
      .ak_head_prev(head_prev),
      .ak_head_count(head_count),
      .ak_head_flags(head_flags),
      .ak_closed(head_closed),
      .ak_retire_ok(retire_ok),
      .ak_pop(pop),
      .ak_started(started),
      .ak_started_event(started_event),
      .ak_trail(trail),
      .ak_sent(sent),
      .ak_busy(reader_busy),
      .ak_dt_req(h_dt_req),
      .ak_dt_idx(h_dt_idx),
      .ak_dt_ack(h_dt_ack),
      .ak_dt_rdata(ak_l1_dt_rdata),
      .ak_dt_corr(ak_l1_dt_corr),
      .ak_dt_unc(ak_l1_dt_unc),
      .ak_bad_valid(bad_valid),
      .ak_bad_cn(bad_cn),
      .ak_l1_req(ak_l1_req),
      .ak_l1_we(ak_l1_we),
      .ak_l1_addr(ak_l1_addr),
      .ak_l1_wdata(ak_l1_wdata),
      .ak_l1_gnt(ak_l1_gnt),
      .ak_l1_rvalid(ak_l1_rvalid),
      .ak_l1_rdata(ak_l1_rdata),
      .ak_l1_corr(ak_l1_corr),
      .ak_l1_unc(ak_l1_unc),
      .ak_l1_bank(ak_l1_bank),
      .ak_ro_tvalid(ak_ro_tvalid),
      .ak_ro_tready(ak_ro_tready),
      .ak_ro_tdata(ak_ro_tdata),
      .ak_ro_tlast(ak_ro_tlast),
      .ak_cnt_event(ak_l1_cnt_event),
      .ak_cnt_flag(ak_l1_cnt_flag),
      .ak_ecc_valid(ecc_valid),
      .ak_ecc_corr(ecc_corr),
      .ak_ecc_cn(ecc_cn),
      .ak_ecc_detail(ecc_detail)
  );

  // Share the descriptor-table port, alternating when both ask
  reg dtlog_valid_q;
  reg [LOG_W-1:0] dtlog_q;
  wire dt_grant = !ak_l1_dt_req && !dtlog_valid_q && (x_dt_req || h_dt_req);
  wire dt_pick_h = h_dt_req && (!x_dt_req || !dt_last_q);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_l1_dt_req <= 1'b0;
      ak_l1_dt_idx <= {CID_W{1'b0}};
      dt_owner_q <= 1'b0;
      dt_last_q <= 1'b0;
      dt_cn_q <= {CN_W{1'b0}};
    end else if (dt_grant) begin
      ak_l1_dt_req <= 1'b1;
      ak_l1_dt_idx <= dt_pick_h ? h_dt_idx : x_dt_idx;
      dt_owner_q <= dt_pick_h;
      dt_last_q <= dt_pick_h;
      dt_cn_q <= dt_pick_h ? head_cn : expiry_cn;
    end else if (ak_l1_dt_ack) begin
      ak_l1_dt_req <= 1'b0;
    end
  end

  // Free a chain for the expiry engine or for the retiring head, or only mark a handed-over
  // descriptor expired with a count of zero
  reg qlog_valid_q;
  reg [LOG_W-1:0] qlog_q;
  wire free_busy = ak_l1_free_valid || qlog_valid_q;
  wire duty_free = pop && head_duty && !resync;
  assign commit_ok = !free_busy && !(trail && head_duty);
  assign retire_ok = !head_duty || resync || !free_busy;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_l1_free_valid <= 1'b0;
      ak_l1_free_head <= {PAGE_W{1'b0}};
      ak_l1_free_tail <= {PAGE_W{1'b0}};
      ak_l1_free_quarantine <= 1'b0;
      ak_l1_free_expire <= 1'b0;
      ak_l1_free_cn <= {CN_W{1'b0}};
      ak_l1_free_count <= {AK_COUNT_W{1'b0}};
    end else if (cmd_valid) begin
      ak_l1_free_valid <= 1'b1;
      ak_l1_free_head <= commit_head;
      ak_l1_free_tail <= commit_tail;
      ak_l1_free_quarantine <= cmd_quar;
      ak_l1_free_expire <= 1'b1;
      ak_l1_free_cn <= commit_cn;
      ak_l1_free_count <= commit_count;
    end else if (mark_valid) begin
      ak_l1_free_valid <= 1'b1;
      ak_l1_free_head <= commit_head;
      ak_l1_free_tail <= commit_tail;
      ak_l1_free_quarantine <= 1'b0;
      ak_l1_free_expire <= 1'b1;
      ak_l1_free_cn <= commit_cn;
      ak_l1_free_count <= {AK_COUNT_W{1'b0}};
    end else if (duty_free) begin
      ak_l1_free_valid <= 1'b1;
      ak_l1_free_head <= head_page;
      ak_l1_free_tail <= head_tail;
      ak_l1_free_quarantine <= head_quar;
      ak_l1_free_expire <= 1'b0;
      ak_l1_free_cn <= head_cn;
      ak_l1_free_count <= head_count;
    end else if (ak_l1_free_ready) begin
      ak_l1_free_valid <= 1'b0;
    end
  end

  // Log descriptor ECC results, quarantines and lost accepts behind the walk's ECC results
  // A chain quarantined for an uncorrectable descriptor has no known head page, so its entry
  // names the crossing id instead.
  wire quarantine = (cmd_valid && cmd_quar) || (duty_free && head_quar);
  wire quarantine_unknown = cmd_valid && commit_stat == STAT_UNC;
  wire [PAGE_W-1:0] quarantine_head = cmd_valid ? commit_head : head_page;
  wire [CN_W-1:0] quarantine_cn = cmd_valid ? commit_cn : head_cn;
  wire [DETAIL_W-1:0] quarantine_detail = quarantine_unknown ?
      {{(DETAIL_W - CID_W) {1'b0}}, commit_cn[CID_W-1:0]} :
      {{(DETAIL_W - PAGE_W) {1'b0}}, quarantine_head};
  wire [AK_CN_W-1:0] dt_cn_log = dt_cn_q;
  wire [AK_CN_W-1:0] quarantine_cn_log = quarantine_cn;
  wire [AK_CN_W-1:0] ecc_cn_log = ecc_cn;
  wire [AK_CN_W-1:0] lost_cn_log = ak_cn;
  wire dt_ecc = ak_l1_dt_ack && (ak_l1_dt_corr || ak_l1_dt_unc);
  wire take_dtlog = !ecc_valid && dtlog_valid_q;
  wire take_qlog = !ecc_valid && !dtlog_valid_q && qlog_valid_q;
  reg lostlog_valid_q;
  reg [LOG_W-1:0] lostlog_q;
  wire take_lostlog = !ecc_valid && !dtlog_valid_q && !qlog_valid_q && lostlog_valid_q;
  wire lostlog_load = lost && (!lostlog_valid_q || take_lostlog);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      dtlog_valid_q <= 1'b0;
      dtlog_q <= {LOG_W{1'b0}};
      qlog_valid_q <= 1'b0;
      qlog_q <= {LOG_W{1'b0}};
      lostlog_valid_q <= 1'b0;
      lostlog_q <= {LOG_W{1'b0}};
      ak_l1_log_drop <= 1'b0;
      ak_l1_cnt_lost <= 1'b0;
      ak_l1_log_valid <= 1'b0;
      ak_l1_log <= {LOG_W{1'b0}};
      ak_l1_ecc_corr <= 1'b0;
      ak_l1_ecc_unc <= 1'b0;
    end else begin
      if (dt_ecc) begin
        dtlog_valid_q <= 1'b1;
        dtlog_q <= {
          {(DETAIL_W - CID_W) {1'b0}},
          ak_l1_dt_idx,
          AK_SRC_L1,
          ak_l1_dt_unc ? CAUSE_UNC : CAUSE_CORR,
          dt_cn_log
        };
      end else if (take_dtlog) begin
        dtlog_valid_q <= 1'b0;
      end
      if (quarantine) begin
        qlog_valid_q <= 1'b1;
        qlog_q <= {quarantine_detail, AK_SRC_L1, AK_CAUSE_RETIRED, quarantine_cn_log};
      end else if (take_qlog) begin
        qlog_valid_q <= 1'b0;
      end

      // Hold one lost accept, and report a further one that finds it still waiting
      if (lostlog_load) begin
        lostlog_valid_q <= 1'b1;
        lostlog_q <= {
          {(DETAIL_W - CID_W) {1'b0}}, acc_cn_s2[CID_W-1:0], AK_SRC_L1, CAUSE_TRIG, lost_cn_log
        };
      end else if (take_lostlog) begin
        lostlog_valid_q <= 1'b0;
      end
      ak_l1_log_drop <= lost && !lostlog_load;
      ak_l1_cnt_lost <= lost;

      ak_l1_log_valid <= ecc_valid || dtlog_valid_q || qlog_valid_q || lostlog_valid_q;
      ak_l1_ecc_corr <= ecc_valid ? ecc_corr : (take_dtlog && dtlog_q[AK_CN_W+:AK_CAUSE_W] == CAUSE_CORR);
      ak_l1_ecc_unc <= ecc_valid ? !ecc_corr : (take_dtlog && dtlog_q[AK_CN_W+:AK_CAUSE_W] == CAUSE_UNC);
      if (ecc_valid) begin
        ak_l1_log <= {ecc_detail, AK_SRC_L1, ecc_corr ? CAUSE_CORR : CAUSE_UNC, ecc_cn_log};
      end else if (take_dtlog) begin
        ak_l1_log <= dtlog_q;
      end else if (take_qlog) begin
        ak_l1_log <= qlog_q;
      end else if (take_lostlog) begin
        ak_l1_log <= lostlog_q;
      end
    end
  end

  // Count entries held from their push until their trailers leave
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      held_q <= {FILL_W{1'b0}};
    end else begin
      held_q <= held_q + {{(FILL_W - 1) {1'b0}}, push} - {{(FILL_W - 1) {1'b0}}, sent};
    end
  end

  // Busy above the threshold or from half the lag limit, idle once nothing owns a read or a free
  localparam integer CMP_W = FILL_W > BUSY_W ? FILL_W : BUSY_W;
  wire [CMP_W-1:0] held_wide = held_q;
  wire [CMP_W-1:0] busy_wide = ak_cfg_l1_busy;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_l1_busy <= 1'b0;
    end else begin
      ak_l1_busy <= held_wide > busy_wide || lag_busy_q;
    end
  end

  // Count events owed and not yet started, and keep the count that stood when the resync
  // began. Events start in accept order, so the kept count reaches zero once every accept
  // judged before the resync has its event started. Accepts that keep arriving during the
  // resync therefore never hold the rebuild, and a count of overflowed accepts that was open
  // before the resync carries no break into the next restart. The count is kept from
  // resync_q, which the restart clears, so a resync that starts right after a restart still
  // takes its own count.
  localparam integer OWED_W = $clog2((QUEUE_DEPTH + 1) * (1 << OVF_W) + 1);
  reg [OWED_W-1:0] owed_q;
  reg [OWED_W-1:0] owed_old_q;
  wire owed_add = acc_valid_s2 && !lost;
  wire owed_sub = started_event;
  wire [OWED_W-1:0] owed_next = owed_q + {{(OWED_W - 1) {1'b0}}, owed_add}
      - {{(OWED_W - 1) {1'b0}}, owed_sub};

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      owed_q <= {OWED_W{1'b0}};
      owed_old_q <= {OWED_W{1'b0}};
    end else begin
      owed_q <= owed_next;
      if (!resync_q) owed_old_q <= owed_next;
      else if (owed_sub && owed_old_q != {OWED_W{1'b0}}) owed_old_q <= owed_old_q - 1'b1;
    end
  end

  wire owed_old_none = owed_old_q == {OWED_W{1'b0}};

  assign ak_l1_idle = resync_q && owed_old_none && !reader_busy && !ak_l1_free_valid && !ak_l1_dt_req
      && expiry_idle;

endmodule
