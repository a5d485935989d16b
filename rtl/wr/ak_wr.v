// Store writer
module ak_wr (
    ak_clk,
    ak_rst_n,
    ak_cfg_window,
    ak_cfg_scrub_enable,
    ak_cfg_scrub_interval,
    ak_com_valid,
    ak_com_ready,
    ak_com_hit_valid,
    ak_com_hit,
    ak_com_tick_valid,
    ak_com_tick_cn,
    ak_com_tick_mask,
    ak_com_tick_restart,
    ak_com_prog_valid,
    ak_com_prog_cn,
    ak_com_tok_valid,
    ak_com_tok,
    ak_zrd_bank,
    ak_l1_bank,
    ak_wrq_req,
    ak_wrq_we,
    ak_wrq_addr,
    ak_wrq_wdata,
    ak_wrq_gnt,
    ak_wrq_rvalid,
    ak_wrq_rdata,
    ak_wrq_corr,
    ak_wrq_unc,
    ak_fl_req,
    ak_fl_we,
    ak_fl_addr,
    ak_fl_wdata,
    ak_fl_gnt,
    ak_fl_rvalid,
    ak_fl_rdata,
    ak_fl_corr,
    ak_fl_unc,
    ak_desc_valid,
    ak_desc_ready,
    ak_desc,
    ak_desc_cn,
    ak_desc_resync,
    ak_l1_dt_req,
    ak_l1_dt_we,
    ak_l1_dt_idx,
    ak_l1_dt_wdata,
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
    ak_tbl_req,
    ak_tbl_we,
    ak_tbl_sel,
    ak_tbl_idx,
    ak_tbl_wdata,
    ak_tbl_ack,
    ak_tbl_rdata,
    ak_tbl_corr,
    ak_tbl_unc,
    ak_resync_close,
    ak_resync_rebuild,
    ak_resync_restart,
    ak_rebuild_done,
    ak_wr_idle,
    ak_wr_ready,
    ak_wr_cn,
    ak_wr_closed_valid,
    ak_wr_closed_cn,
    ak_store_peak_reset,
    ak_store_used,
    ak_store_peak,
    ak_store_retired,
    ak_wr_cnt_clusters,
    ak_wr_cnt_closed,
    ak_wr_cnt_late,
    ak_wr_cnt_full,
    ak_wr_cnt_flags,
    ak_wr_ecc_corr,
    ak_wr_ecc_unc,
    ak_wr_irq_retired,
    ak_wr_log_valid,
    ak_wr_log,
    ak_wr_log_drop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Total pages of the store
  parameter integer PAGES = AK_PAGES;
  // Crossing number and descriptor index widths
  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;
  // Open-crossing cache entries, as an index width
  parameter integer ENTRY_W = (CN_W < 5) ? CN_W : 5;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer IDX_W = PAGE_W - AK_BANK_W;
  localparam integer ADDR_W = PAGE_W;
  localparam integer USED_W = PAGE_W + 1;
  localparam integer FLAGS_W = AK_DESC_FLAGS_W;
  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam integer BEAT_W = 1 + AK_HIT_W + 1 + AK_CN_W + AK_LINKS + 1 + 1 + AK_CN_W + 1 + AK_TOK_W;
  localparam integer QUEUE_DEPTH = 4;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_WINDOW_W-1:0] ak_cfg_window;
  input wire ak_cfg_scrub_enable;
  input wire [15:0] ak_cfg_scrub_interval;
  input wire ak_com_valid;
  output wire ak_com_ready;
  input wire ak_com_hit_valid;
  input wire [AK_HIT_W-1:0] ak_com_hit;
  input wire ak_com_tick_valid;
  input wire [AK_CN_W-1:0] ak_com_tick_cn;
  input wire [AK_LINKS-1:0] ak_com_tick_mask;
  input wire ak_com_tick_restart;
  input wire ak_com_prog_valid;
  input wire [AK_CN_W-1:0] ak_com_prog_cn;
  input wire ak_com_tok_valid;
  input wire [AK_TOK_W-1:0] ak_com_tok;
  input wire [AK_BANKS-1:0] ak_zrd_bank;
  input wire [AK_BANKS-1:0] ak_l1_bank;
  output wire [AK_BANKS-1:0] ak_wrq_req;
  output wire [AK_BANKS-1:0] ak_wrq_we;
  output wire [AK_BANKS*ADDR_W-1:0] ak_wrq_addr;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_wrq_wdata;
  input wire [AK_BANKS-1:0] ak_wrq_gnt;
  input wire [AK_BANKS-1:0] ak_wrq_rvalid;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_wrq_rdata;
  input wire [AK_BANKS-1:0] ak_wrq_corr;
  input wire [AK_BANKS-1:0] ak_wrq_unc;
  output wire [AK_BANKS-1:0] ak_fl_req;
  output wire [AK_BANKS-1:0] ak_fl_we;
  output wire [AK_BANKS*ADDR_W-1:0] ak_fl_addr;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_fl_wdata;
  input wire [AK_BANKS-1:0] ak_fl_gnt;
  input wire [AK_BANKS-1:0] ak_fl_rvalid;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_fl_rdata;
  input wire [AK_BANKS-1:0] ak_fl_corr;
  input wire [AK_BANKS-1:0] ak_fl_unc;
  output wire ak_desc_valid;
  input wire ak_desc_ready;
  output wire [AK_REC_W-1:0] ak_desc;
  output wire [CN_W-1:0] ak_desc_cn;
  output wire ak_desc_resync;
  input wire ak_l1_dt_req;
  input wire ak_l1_dt_we;
  input wire [CID_W-1:0] ak_l1_dt_idx;
  input wire [AK_REC_W-1:0] ak_l1_dt_wdata;
  output wire ak_l1_dt_ack;
  output wire [AK_REC_W-1:0] ak_l1_dt_rdata;
  output wire ak_l1_dt_corr;
  output wire ak_l1_dt_unc;
  input wire ak_l1_free_valid;
  output wire ak_l1_free_ready;
  input wire [PAGE_W-1:0] ak_l1_free_head;
  input wire [PAGE_W-1:0] ak_l1_free_tail;
  input wire ak_l1_free_quarantine;
  input wire ak_l1_free_expire;
  input wire [CN_W-1:0] ak_l1_free_cn;
  input wire [AK_COUNT_W-1:0] ak_l1_free_count;
  input wire [CN_W-1:0] ak_l1_expiry_cn;
  input wire ak_l1_expiry_frozen;
  input wire ak_tbl_req;
  input wire ak_tbl_we;
  input wire [2:0] ak_tbl_sel;
  input wire [23:0] ak_tbl_idx;
  input wire [AK_REC_W-1:0] ak_tbl_wdata;
  output wire ak_tbl_ack;
  output wire [AK_REC_W-1:0] ak_tbl_rdata;
  output wire ak_tbl_corr;
  output wire ak_tbl_unc;
  input wire ak_resync_close;
  input wire ak_resync_rebuild;
  input wire ak_resync_restart;
  output wire ak_rebuild_done;
  output wire ak_wr_idle;
  output reg ak_wr_ready;
  output wire [CN_W-1:0] ak_wr_cn;
  output reg ak_wr_closed_valid;
  output reg [CN_W-1:0] ak_wr_closed_cn;
  input wire ak_store_peak_reset;
  output wire [USED_W-1:0] ak_store_used;
  output wire [USED_W-1:0] ak_store_peak;
  output wire [USED_W-1:0] ak_store_retired;
  output reg ak_wr_cnt_clusters;
  output reg ak_wr_cnt_closed;
  output reg ak_wr_cnt_late;
  output reg ak_wr_cnt_full;
  output reg [FLAGS_W-1:0] ak_wr_cnt_flags;
  output wire [AK_WR_ECC_W-1:0] ak_wr_ecc_corr;
  output wire [AK_WR_ECC_W-1:0] ak_wr_ecc_unc;
  output wire ak_wr_irq_retired;
  output wire ak_wr_log_valid;
  output wire [LOG_W-1:0] ak_wr_log;
  output wire [AK_WR_LOG_DROP_W-1:0] ak_wr_log_drop;

  genvar g;

  // Input slice
  wire beat_valid;
  wire beat_ready;
  wire [BEAT_W-1:0] beat;

  ak_pipe_reg #(
      .WIDTH(BEAT_W)
  ) u_in (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(ak_com_valid),
      .ak_in_ready(ak_com_ready),
      .ak_in_data({
        ak_com_hit_valid,
        ak_com_hit,
        ak_com_tick_valid,
        ak_com_tick_cn,
        ak_com_tick_mask,
        ak_com_tick_restart,
        ak_com_prog_valid,
        ak_com_prog_cn,
        ak_com_tok_valid,
        ak_com_tok
      }),
      .ak_out_valid(beat_valid),
      .ak_out_ready(beat_ready),
      .ak_out_data(beat)
  );

  wire beat_hit_valid;
  wire [AK_HIT_W-1:0] beat_hit;
  wire beat_tick_valid;
  wire [AK_CN_W-1:0] beat_tick_full;
  wire [AK_LINKS-1:0] beat_tick_mask;
  wire beat_tick_restart;
  wire beat_prog_valid;
  wire [AK_CN_W-1:0] beat_prog_full;
  wire beat_tok_valid;
  wire [AK_TOK_W-1:0] beat_tok;
  assign {beat_hit_valid, beat_hit, beat_tick_valid, beat_tick_full, beat_tick_mask,
          beat_tick_restart, beat_prog_valid, beat_prog_full, beat_tok_valid, beat_tok} = beat;
  wire [CN_W-1:0] beat_tick_cn = beat_tick_full[CN_W-1:0];
  wire [CN_W-1:0] beat_prog_cn = beat_prog_full[CN_W-1:0];

  // Hit pipeline: s1 checks the window and reads the cache, s2 writes the record
  reg s1_valid_q;
  reg s1_late_q;
  reg [AK_HIT_W-1:0] s1_hit_q;
  reg s2_valid_q;
  reg [AK_HIT_W-1:0] s2_hit_q;
  reg [PAGE_W-1:0] s2_head_q;
  reg [PAGE_W-1:0] s2_tail_q;
  reg [PAGE_W-1:0] s2_before_q;
  reg [AK_COUNT_W-1:0] s2_count_q;

  // Units
  wire free_ready;
  wire free_idle;
  wire pick_valid;
  wire [PAGE_W-1:0] pick_page;
  wire store_full;
  wire free_port_ready;
  wire [AK_FREE_LISTS-1:0] free_ecc_corr;
  wire [AK_FREE_LISTS-1:0] free_ecc_unc;
  wire free_log_valid;
  wire free_log_ready;
  wire [LOG_W-1:0] free_log;
  wire desc_ready_init;
  wire desc_idle;
  wire free_rebuilt;
  reg free_rebuilt_q;
  wire close_room;
  wire close_pass_room;
  wire late_ready;
  wire exp_ready;
  wire desc_ecc_corr;
  wire desc_ecc_unc;
  wire desc_log_valid;
  wire [LOG_W-1:0] desc_log;
  wire [AK_BANKS-1:0] qfull;
  wire [AK_BANKS-1:0] qroom;
  wire [AK_BANKS-1:0] qempty;
  wire [AK_BANKS-1:0] qmatch;
  wire [AK_BANKS-1:0] queue_req;
  wire [AK_BANKS-1:0] pop_first;
  reg [AK_BANKS-1:0] wrq_held_q;
  reg [AK_BANKS-1:0] busy_q;


  // Judge the window in stream order, so a hit behind the latest-close tick is late
  wire beat_on_time;
  wire [ENTRY_W-1:0] s1_entry = s1_hit_q[ENTRY_W-1:0];
  wire [CN_W-1:0] s1_cn = s1_hit_q[CN_W-1:0];
  wire s1_late = s1_valid_q && s1_late_q;
  wire s1_closing;

  // Take a page when the tail is full or absent
  wire [ENTRY_W-1:0] s2_entry = s2_hit_q[ENTRY_W-1:0];
  wire s2_need_page = s2_count_q[AK_SLOT_W-1:0] == {AK_SLOT_W{1'b0}};
  wire s2_first = s2_count_q == {AK_COUNT_W{1'b0}};
  wire s2_drop = s2_need_page && !pick_valid && store_full;
  wire s2_done = s2_valid_q && (s2_need_page ? (pick_valid || store_full) :
      !qfull[s2_tail_q[PAGE_W-1-:AK_BANK_W]]);
  wire s2_store = s2_done && !s2_drop;
  wire [PAGE_W-1:0] s2_page = s2_need_page ? pick_page : s2_tail_q;
  wire [PAGE_W-1:0] s2_link = s2_need_page ? (s2_first ? pick_page : s2_tail_q) : s2_before_q;
  wire [PAGE_W-1:0] new_head = s2_first ? pick_page : s2_head_q;
  wire [AK_COUNT_W-1:0] new_count = s2_count_q + 1'b1;
  wire [AK_BANK_W-1:0] s2_bank = s2_page[PAGE_W-1-:AK_BANK_W];
  wire [ADDR_W-1:0] s2_addr = {s2_page[IDX_W-1:0], s2_count_q[AK_SLOT_W-1:0]};
  wire [AK_PAGE_W+PAGE_W-1:0] s2_link_wide = {{AK_PAGE_W{1'b0}}, s2_link};
  wire [AK_REC_W-1:0] s2_record = {
    s2_hit_q[AK_HIT_CUT_BIT:AK_HIT_X_LSB], s2_link_wide[AK_PAGE_W-1:0]
  };
  wire unused_link = ^s2_link_wide[AK_PAGE_W+PAGE_W-1:AK_PAGE_W];

  wire s2_free = !s2_valid_q || s2_done;
  wire s1_move = s1_valid_q && (s1_late ? (late_ready || s1_closing) : s2_free);
  wire s1_free = !s1_valid_q || s1_move;

  // Read the cache for s1, bypassing the write-back of s2
  wire [PAGE_W-1:0] cache_head;
  wire [PAGE_W-1:0] cache_tail;
  wire [PAGE_W-1:0] cache_before;
  wire [AK_COUNT_W-1:0] cache_count;
  wire bypass = s2_store && s2_entry == s1_entry;
  wire [PAGE_W-1:0] s1_head = bypass ? new_head : cache_head;
  wire [PAGE_W-1:0] s1_tail = bypass ? s2_page : cache_tail;
  wire [PAGE_W-1:0] s1_before = bypass ? s2_link : cache_before;
  wire [AK_COUNT_W-1:0] s1_count = bypass ? new_count : cache_count;

  // Take a beat when its hit can enter s1 and its tick finds the entry free
  wire tick_blocked;
  assign beat_ready = (!beat_hit_valid || s1_free) && !tick_blocked && !ak_resync_restart;
  wire beat_take = beat_valid && beat_ready;

  // Flags of the hit in s2 and of late hits of closing crossings
  wire [FLAGS_W-1:0] s2_flags = (s2_drop ? (1 << AK_FLAG_FULL) : {FLAGS_W{1'b0}})
      | (s2_hit_q[AK_HIT_CORR_BIT] ? (1 << AK_FLAG_ECC_CORR) : {FLAGS_W{1'b0}})
      | (s2_hit_q[AK_HIT_UNC_BIT] ? (1 << AK_FLAG_ECC_UNC) : {FLAGS_W{1'b0}});
  wire late_flag = s1_late && s1_move && s1_closing;

  // Pointer cache and close
  wire [ENTRY_W-1:0] close_entry;
  wire close_pending = (s1_valid_q && s1_entry == close_entry)
      || (s2_valid_q && s2_entry == close_entry) || (|qmatch);
  wire [CN_W-1:0] cur_cn;
  wire cache_idle;
  wire close_valid;
  wire close_write;
  wire close_resync;
  wire close_old;
  wire [CN_W-1:0] close_cn;
  wire [AK_REC_W-1:0] close_desc;
  wire [AK_LINKS-1:0] close_mask;
  wire tok_closed;
  wire [LOG_W-1:0] tok_log;

  ak_wr_cache #(
      .PAGE_W (PAGE_W),
      .CN_W   (CN_W),
      .CID_W  (CID_W),
      .ENTRY_W(ENTRY_W)
  ) u_cache (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cfg_window(ak_cfg_window),
      .ak_beat_take(beat_take),
      .ak_tick_valid(beat_tick_valid),
      .ak_tick_cn(beat_tick_cn),
      .ak_tick_mask(beat_tick_mask),
      .ak_tick_restart(beat_tick_restart),
      .ak_prog_valid(beat_prog_valid),
      .ak_prog_cn(beat_prog_cn),
      .ak_tok_valid(beat_tok_valid),
      .ak_tok(beat_tok),
      .ak_tick_blocked(tick_blocked),
      .ak_lookup_cn(beat_hit[CN_W-1:0]),
      .ak_lookup_on_time(beat_on_time),
      .ak_s1_cn(s1_cn),
      .ak_s1_closing(s1_closing),
      .ak_s1_head(cache_head),
      .ak_s1_tail(cache_tail),
      .ak_s1_before(cache_before),
      .ak_s1_count(cache_count),
      .ak_late_flag(late_flag),
      .ak_s2_done(s2_done),
      .ak_s2_store(s2_store),
      .ak_s2_entry(s2_entry),
      .ak_s2_flags(s2_flags),
      .ak_s2_head(new_head),
      .ak_s2_page(s2_page),
      .ak_s2_link(s2_link),
      .ak_s2_count(new_count),
      .ak_close_entry(close_entry),
      .ak_close_pending(close_pending),
      .ak_close_room(close_room),
      .ak_close_pass_room(close_pass_room),
      .ak_expiry_cn(ak_l1_expiry_cn),
      .ak_expiry_frozen(ak_l1_expiry_frozen),
      .ak_resync_close(ak_resync_close),
      .ak_resync_restart(ak_resync_restart),
      .ak_cur_cn(cur_cn),
      .ak_idle(cache_idle),
      .ak_close_valid(close_valid),
      .ak_close_write(close_write),
      .ak_close_resync(close_resync),
      .ak_close_old(close_old),
      .ak_close_cn(close_cn),
      .ak_close_desc(close_desc),
      .ak_close_mask(close_mask),
      .ak_tok_closed(tok_closed),
      .ak_tok_log(tok_log)
  );

  // Step the hit pipeline
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      s1_valid_q <= 1'b0;
      s1_late_q <= 1'b0;
      s1_hit_q <= {AK_HIT_W{1'b0}};
      s2_valid_q <= 1'b0;
      s2_hit_q <= {AK_HIT_W{1'b0}};
      s2_head_q <= {PAGE_W{1'b0}};
      s2_tail_q <= {PAGE_W{1'b0}};
      s2_before_q <= {PAGE_W{1'b0}};
      s2_count_q <= {AK_COUNT_W{1'b0}};
      busy_q <= {AK_BANKS{1'b0}};
    end else begin
      busy_q <= ak_zrd_bank | ak_l1_bank;
      if (s1_free) begin
        s1_valid_q <= beat_take && beat_hit_valid;
        if (beat_take && beat_hit_valid) begin
          s1_hit_q  <= beat_hit;
          s1_late_q <= !beat_on_time;
        end
      end
      if (s2_free) begin
        s2_valid_q <= s1_move && !s1_late;
        if (s1_move && !s1_late) begin
          s2_hit_q <= s1_hit_q;
          s2_head_q <= s1_head;
          s2_tail_q <= s1_tail;
          s2_before_q <= s1_before;
          s2_count_q <= s1_count;
        end
      end
    end
  end

  // Record queues, one per bank
  generate
    for (g = 0; g < AK_BANKS; g = g + 1) begin : g_queue
      ak_wr_queue #(
          .ADDR_W (ADDR_W),
          .ENTRY_W(ENTRY_W),
          .DEPTH  (QUEUE_DEPTH)
      ) u_queue (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_push(s2_store && s2_bank == g),
          .ak_push_addr(s2_addr),
          .ak_push_data(s2_record),
          .ak_push_entry(s2_entry),
          .ak_full(qfull[g]),
          .ak_room(qroom[g]),
          .ak_empty(qempty[g]),
          .ak_req(queue_req[g]),
          .ak_addr(ak_wrq_addr[g*ADDR_W+:ADDR_W]),
          .ak_wdata(ak_wrq_wdata[g*AK_REC_W+:AK_REC_W]),
          .ak_gnt(ak_wrq_gnt[g]),
          .ak_match_entry(close_entry),
          .ak_match(qmatch[g])
      );
    end
  endgenerate

  // Hold back a record write behind a waiting pop, unless the store has already seen it
  assign ak_wrq_req = queue_req & (wrq_held_q | ~pop_first);
  assign ak_wrq_we  = {AK_BANKS{1'b1}};

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) wrq_held_q <= {AK_BANKS{1'b0}};
    else wrq_held_q <= ak_wrq_req & ~ak_wrq_gnt;
  end
  wire unused_wrq = ^{ak_wrq_rvalid, ak_wrq_rdata, ak_wrq_corr, ak_wrq_unc};

  // Free-list manager. A command of count zero only marks its descriptor expired, unless it
  // quarantines a chain whose descriptor was uncorrectable.
  wire free_mark = ak_l1_free_count == {AK_COUNT_W{1'b0}} && !ak_l1_free_quarantine;
  wire free_fire_ok = !ak_l1_free_expire || exp_ready;

  ak_wr_free #(
      .PAGES(PAGES),
      .CN_W (CN_W),
      .CID_W(CID_W)
  ) u_free (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(cur_cn),
      .ak_rebuild(ak_resync_rebuild),
      .ak_rebuild_done(free_rebuilt),
      .ak_ready(free_ready),
      .ak_idle(free_idle),
      .ak_fl_req(ak_fl_req),
      .ak_fl_we(ak_fl_we),
      .ak_fl_addr(ak_fl_addr),
      .ak_fl_wdata(ak_fl_wdata),
      .ak_fl_gnt(ak_fl_gnt),
      .ak_fl_rvalid(ak_fl_rvalid),
      .ak_fl_rdata(ak_fl_rdata),
      .ak_fl_corr(ak_fl_corr),
      .ak_fl_unc(ak_fl_unc),
      .ak_qroom(qroom),
      .ak_busy(busy_q),
      .ak_pick_valid(pick_valid),
      .ak_pick_page(pick_page),
      .ak_take(s2_valid_q && s2_need_page && pick_valid),
      .ak_store_full(store_full),
      .ak_free_valid(ak_l1_free_valid && !free_mark),
      .ak_free_ready(free_port_ready),
      .ak_free_hold(!free_fire_ok),
      .ak_free_head(ak_l1_free_head),
      .ak_free_tail(ak_l1_free_tail),
      .ak_free_quarantine(ak_l1_free_quarantine),
      .ak_free_count(ak_l1_free_count),
      .ak_free_cn(ak_l1_free_cn),
      .ak_pop_first(pop_first),
      .ak_peak_reset(ak_store_peak_reset),
      .ak_used(ak_store_used),
      .ak_peak(ak_store_peak),
      .ak_retired(ak_store_retired),
      .ak_ecc_corr(free_ecc_corr),
      .ak_ecc_unc(free_ecc_unc),
      .ak_irq_retired(ak_wr_irq_retired),
      .ak_log_valid(free_log_valid),
      .ak_log_ready(free_log_ready),
      .ak_log(free_log)
  );

  assign ak_l1_free_ready = free_mark ? exp_ready : free_port_ready && free_fire_ok;

  // Report the rebuild done once the lists are rebuilt, the descriptor sweep has ended and every
  // crossing ticked so far has closed, and hold it until the restart
  reg  rebuild_done_q;
  wire caught_up = cache_idle && !(beat_valid && beat_tick_valid);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      free_rebuilt_q <= 1'b0;
      rebuild_done_q <= 1'b0;
    end else if (ak_resync_restart) begin
      free_rebuilt_q <= 1'b0;
      rebuild_done_q <= 1'b0;
    end else begin
      if (free_rebuilt) free_rebuilt_q <= 1'b1;
      if (free_rebuilt_q && desc_ready_init && caught_up) rebuild_done_q <= 1'b1;
    end
  end

  assign ak_rebuild_done = rebuild_done_q;

  // Late crossings on their way to the descriptor table
  wire late_idle;
  wire late_out_valid;
  wire late_out_ready;
  wire [CN_W-1:0] late_out_cn;

  ak_wr_late #(
      .CN_W(CN_W)
  ) u_late (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(cur_cn),
      .ak_rebuild(ak_resync_rebuild),
      .ak_idle(late_idle),
      .ak_in_valid(s1_late && !s1_closing),
      .ak_in_ready(late_ready),
      .ak_in_cn(s1_cn),
      .ak_out_valid(late_out_valid),
      .ak_out_ready(late_out_ready),
      .ak_out_cn(late_out_cn)
  );

  // Descriptor table
  ak_wr_desc #(
      .CN_W (CN_W),
      .CID_W(CID_W)
  ) u_desc (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(cur_cn),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_rebuild(ak_resync_rebuild),
      .ak_ready(desc_ready_init),
      .ak_idle(desc_idle),
      .ak_close_valid(close_valid),
      .ak_close_write(close_write),
      .ak_close_resync(close_resync),
      .ak_close_cn(close_cn),
      .ak_close_desc(close_desc),
      .ak_close_room(close_room),
      .ak_close_pass_room(close_pass_room),
      .ak_desc_valid(ak_desc_valid),
      .ak_desc_ready(ak_desc_ready),
      .ak_desc(ak_desc),
      .ak_desc_cn(ak_desc_cn),
      .ak_desc_resync(ak_desc_resync),
      .ak_late_valid(late_out_valid),
      .ak_late_ready(late_out_ready),
      .ak_late_cn(late_out_cn),
      .ak_exp_valid(ak_l1_free_valid && ak_l1_free_expire && (free_mark || free_port_ready)),
      .ak_exp_ready(exp_ready),
      .ak_exp_cn(ak_l1_free_cn),
      .ak_l1_dt_req(ak_l1_dt_req),
      .ak_l1_dt_we(ak_l1_dt_we),
      .ak_l1_dt_idx(ak_l1_dt_idx),
      .ak_l1_dt_wdata(ak_l1_dt_wdata),
      .ak_l1_dt_ack(ak_l1_dt_ack),
      .ak_l1_dt_rdata(ak_l1_dt_rdata),
      .ak_l1_dt_corr(ak_l1_dt_corr),
      .ak_l1_dt_unc(ak_l1_dt_unc),
      .ak_tbl_req(ak_tbl_req),
      .ak_tbl_we(ak_tbl_we),
      .ak_tbl_sel(ak_tbl_sel),
      .ak_tbl_idx(ak_tbl_idx),
      .ak_tbl_wdata(ak_tbl_wdata),
      .ak_tbl_ack(ak_tbl_ack),
      .ak_tbl_rdata(ak_tbl_rdata),
      .ak_tbl_corr(ak_tbl_corr),
      .ak_tbl_unc(ak_tbl_unc),
      .ak_ecc_corr(desc_ecc_corr),
      .ak_ecc_unc(desc_ecc_unc),
      .ak_log_valid(desc_log_valid),
      .ak_log(desc_log)
  );

  // Give each free list and the descriptor table its own result bit, so that results of one
  // cycle all count
  assign ak_wr_ecc_corr = {desc_ecc_corr, free_ecc_corr};
  assign ak_wr_ecc_unc = {desc_ecc_unc, free_ecc_unc};
  assign ak_wr_cn = cur_cn;
  assign ak_wr_idle = cache_idle && !beat_valid && !s1_valid_q && !s2_valid_q && (&qempty)
      && desc_idle && free_idle && late_idle;

  // Log port
  ak_wr_log u_log (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_close_valid(close_valid),
      .ak_close_cn(close_cn),
      .ak_close_mask(close_mask),
      .ak_desc_valid(desc_log_valid),
      .ak_desc_log(desc_log),
      .ak_tok_valid(tok_closed),
      .ak_tok_log(tok_log),
      .ak_free_valid(free_log_valid),
      .ak_free_ready(free_log_ready),
      .ak_free_log(free_log),
      .ak_log_valid(ak_wr_log_valid),
      .ak_log(ak_wr_log),
      .ak_log_drop(ak_wr_log_drop)
  );

  // Register the close and count
  // A close of the old crossing range is not reported to the trigger unit once its closed
  // pointer has restarted. That includes a close registered in the cycle of the restart pulse.
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_wr_ready <= 1'b0;
      ak_wr_closed_valid <= 1'b0;
      ak_wr_closed_cn <= {CN_W{1'b0}};
      ak_wr_cnt_clusters <= 1'b0;
      ak_wr_cnt_closed <= 1'b0;
      ak_wr_cnt_late <= 1'b0;
      ak_wr_cnt_full <= 1'b0;
      ak_wr_cnt_flags <= {FLAGS_W{1'b0}};
    end else begin
      if (free_ready && desc_ready_init) ak_wr_ready <= 1'b1;
      ak_wr_closed_valid <= close_valid && !close_old && !ak_resync_restart;
      if (close_valid) ak_wr_closed_cn <= close_cn;
      ak_wr_cnt_clusters <= s2_store;
      ak_wr_cnt_closed <= close_valid;
      ak_wr_cnt_late <= s1_late && s1_move;
      ak_wr_cnt_full <= s2_drop && s2_done;
      ak_wr_cnt_flags <= close_valid ? close_desc[AK_DESC_FLAGS_LSB+:FLAGS_W] : {FLAGS_W{1'b0}};
    end
  end

endmodule
