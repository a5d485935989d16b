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
    ak_wr_log
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Total pages of the store
  parameter integer PAGES = AK_PAGES;
  // Crossing number and descriptor index widths
  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer IDX_W = PAGE_W - AK_BANK_W;
  localparam integer ADDR_W = PAGE_W;
  localparam integer USED_W = PAGE_W + 1;
  localparam integer ENTRY_W = (CN_W < 5) ? CN_W : 5;
  localparam integer ENTRIES = 1 << ENTRY_W;
  localparam integer CNHI_W = 2;
  localparam integer FLAGS_W = AK_DESC_FLAGS_W;
  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam integer BEAT_W = 1 + AK_HIT_W + 1 + AK_CN_W + AK_LINKS + 1 + AK_CN_W + 1 + AK_TOK_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam [AK_CAUSE_W-1:0] CAUSE_INCOMPLETE = AK_FLAG_INCOMPLETE[AK_CAUSE_W-1:0];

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
  output wire ak_wr_ecc_corr;
  output wire ak_wr_ecc_unc;
  output wire ak_wr_irq_retired;
  output reg ak_wr_log_valid;
  output reg [LOG_W-1:0] ak_wr_log;

  genvar g;
  integer i;

  // Input slice
  wire beat_valid;
  wire beat_ready;
  wire [BEAT_W-1:0] beat;

  ak_pipe_reg #(
      .WIDTH(BEAT_W)
  ) u_in (
      .clk(ak_clk),
      .rst_n(ak_rst_n),
      .in_valid(ak_com_valid),
      .in_ready(ak_com_ready),
      .in_data({
        ak_com_hit_valid,
        ak_com_hit,
        ak_com_tick_valid,
        ak_com_tick_cn,
        ak_com_tick_mask,
        ak_com_prog_valid,
        ak_com_prog_cn,
        ak_com_tok_valid,
        ak_com_tok
      }),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat)
  );

  wire beat_hit_valid;
  wire [AK_HIT_W-1:0] beat_hit;
  wire beat_tick_valid;
  wire [AK_CN_W-1:0] beat_tick_full;
  wire [AK_LINKS-1:0] beat_tick_mask;
  wire beat_prog_valid;
  wire [AK_CN_W-1:0] beat_prog_full;
  wire beat_tok_valid;
  wire [AK_TOK_W-1:0] beat_tok;
  assign {beat_hit_valid, beat_hit, beat_tick_valid, beat_tick_full, beat_tick_mask,
          beat_prog_valid, beat_prog_full, beat_tok_valid, beat_tok} = beat;
  wire [CN_W-1:0] beat_tick_cn = beat_tick_full[CN_W-1:0];
  wire [CN_W-1:0] beat_prog_cn = beat_prog_full[CN_W-1:0];

  // Crossing state and pointer cache
  reg [CN_W-1:0] cur_q;
  reg [CN_W-1:0] prog_q;
  reg [CN_W-1:0] close_cn_q;
  reg resync_q;
  reg [ENTRIES-1:0] open_q;
  reg [ENTRIES-1:0] accept_q;
  reg [CN_W-1:0] entry_cn_q[0:ENTRIES-1];
  reg [PAGE_W-1:0] head_q[0:ENTRIES-1];
  reg [PAGE_W-1:0] tail_q[0:ENTRIES-1];
  reg [PAGE_W-1:0] before_q[0:ENTRIES-1];
  reg [AK_COUNT_W-1:0] count_q[0:ENTRIES-1];
  reg [FLAGS_W-1:0] flags_q[0:ENTRIES-1];
  reg [AK_LINKS-1:0] mask_q[0:ENTRIES-1];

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

  // Token stage
  reg tok_valid_q;
  reg [AK_TOK_W-1:0] tok_q;

  // Close stage
  reg close_valid_q;
  reg close_write_q;
  reg [CN_W-1:0] close_cn_s2_q;
  reg [AK_REC_W-1:0] close_desc_q;
  reg [AK_LINKS-1:0] close_mask_q;

  // Units
  wire free_ready;
  wire free_idle;
  wire pick_valid;
  wire [PAGE_W-1:0] pick_page;
  wire store_full;
  wire free_port_ready;
  wire free_ecc_corr;
  wire free_ecc_unc;
  wire free_log_valid;
  wire [LOG_W-1:0] free_log;
  wire desc_ready_init;
  wire desc_idle;
  wire close_room;
  wire late_ready;
  wire exp_ready;
  wire desc_ecc_corr;
  wire desc_ecc_unc;
  wire desc_log_valid;
  wire [LOG_W-1:0] desc_log;
  wire [AK_BANKS-1:0] qfull;
  wire [AK_BANKS-1:0] qempty;
  wire [AK_BANKS-1:0] qmatch;
  reg [AK_BANKS-1:0] busy_q;


  // Judge the window in stream order, so a hit behind the latest-close tick is late
  wire [ENTRY_W-1:0] beat_entry = beat_hit[ENTRY_W-1:0];
  wire beat_on_time = accept_q[beat_entry] && entry_cn_q[beat_entry] == beat_hit[CN_W-1:0];
  wire [ENTRY_W-1:0] s1_entry = s1_hit_q[ENTRY_W-1:0];
  wire [CN_W-1:0] s1_cn = s1_hit_q[CN_W-1:0];
  wire s1_late = s1_valid_q && s1_late_q;
  wire s1_closing = open_q[s1_entry] && entry_cn_q[s1_entry] == s1_cn;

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
  wire bypass = s2_store && s2_entry == s1_entry;
  wire [PAGE_W-1:0] s1_head = bypass ? new_head : head_q[s1_entry];
  wire [PAGE_W-1:0] s1_tail = bypass ? s2_page : tail_q[s1_entry];
  wire [PAGE_W-1:0] s1_before = bypass ? s2_link : before_q[s1_entry];
  wire [AK_COUNT_W-1:0] s1_count = bypass ? new_count : count_q[s1_entry];

  // Window in crossing-number width
  wire [CN_W+AK_WINDOW_W-1:0] window_wide = {{CN_W{1'b0}}, ak_cfg_window};
  wire [CN_W-1:0] window = window_wide[CN_W-1:0];
  wire unused_window = ^window_wide[CN_W+AK_WINDOW_W-1:CN_W];

  // Take a beat when its hit can enter s1 and its tick finds the entry free
  wire [ENTRY_W-1:0] tick_entry = beat_tick_cn[ENTRY_W-1:0];
  wire tick_blocked = beat_tick_valid && open_q[tick_entry];
  assign beat_ready = (!beat_hit_valid || s1_free) && !tick_blocked && !ak_resync_restart;
  wire beat_take = beat_valid && beat_ready;
  wire [CN_W-1:0] latest_cn = beat_tick_cn - window - 1'b1;
  wire [ENTRY_W-1:0] latest_entry = latest_cn[ENTRY_W-1:0];
  wire tick_take = beat_take && beat_tick_valid;

  // Flag the open crossings that a token names
  wire [CN_W-1:0] tok_first = tok_q[AK_TOK_FIRST_LSB+:CN_W];
  wire [CN_W-1:0] tok_last = tok_q[AK_TOK_LAST_LSB+:CN_W];
  wire [FLAGS_W-1:0] tok_flags = tok_q[AK_TOK_CAUSE_LSB+:FLAGS_W];
  wire [AK_LINK_W-1:0] tok_link = tok_q[AK_TOK_LINK_LSB+:AK_LINK_W];
  wire unused_tok = ^tok_q[AK_TOK_CAUSE_LSB+FLAGS_W+:AK_FLAGS_W-FLAGS_W];
  wire [CN_W-1:0] tok_span = tok_last - tok_first;
  wire [CN_W-1:0] tok_before_open = close_cn_q - tok_first;
  wire tok_closed = tok_valid_q && tok_before_open != {CN_W{1'b0}} && !tok_before_open[CN_W-1];
  reg [ENTRIES-1:0] tok_hit;
  reg [CN_W-1:0] tok_offset;
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      tok_offset = entry_cn_q[i] - tok_first;
      tok_hit[i] = tok_valid_q && open_q[i] && tok_offset <= tok_span;
    end
  end
  reg [AK_CAUSE_W-1:0] tok_cause;
  always @(*) begin
    tok_cause = {AK_CAUSE_W{1'b0}};
    for (i = FLAGS_W - 1; i >= 0; i = i - 1) begin
      if (tok_flags[i]) tok_cause = i[AK_CAUSE_W-1:0];
    end
  end

  // Collect flags from tokens, the hit in s2 and late hits of closing crossings
  wire [FLAGS_W-1:0] s2_flags = (s2_drop ? (1 << AK_FLAG_FULL) : {FLAGS_W{1'b0}})
      | (s2_hit_q[AK_HIT_CORR_BIT] ? (1 << AK_FLAG_ECC_CORR) : {FLAGS_W{1'b0}})
      | (s2_hit_q[AK_HIT_UNC_BIT] ? (1 << AK_FLAG_ECC_UNC) : {FLAGS_W{1'b0}});
  wire late_flag = s1_late && s1_move && s1_closing;
  reg [FLAGS_W-1:0] flag_set[0:ENTRIES-1];
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      flag_set[i] = tok_hit[i] ? tok_flags : {FLAGS_W{1'b0}};
      if (s2_done && s2_entry == i[ENTRY_W-1:0]) flag_set[i] = flag_set[i] | s2_flags;
      if (late_flag && s1_entry == i[ENTRY_W-1:0]) begin
        flag_set[i] = flag_set[i] | (1 << AK_FLAG_LATE);
      end
    end
  end

  // Close the oldest open crossing once it is due and every write is granted
  wire [ENTRY_W-1:0] close_entry = close_cn_q[ENTRY_W-1:0];
  wire [CN_W-1:0] close_age = cur_q - close_cn_q;
  wire [CN_W-1:0] prog_age = cur_q - prog_q;
  wire close_open = open_q[close_entry] && entry_cn_q[close_entry] == close_cn_q;
  wire close_due = prog_age <= close_age || close_age > window || resync_q;
  wire close_pending = (s1_valid_q && s1_entry == close_entry)
      || (s2_valid_q && s2_entry == close_entry) || (|qmatch) || tok_valid_q;
  wire close_arm = close_open && accept_q[close_entry] && close_due;
  wire close_go = close_open && !accept_q[close_entry] && !close_pending && close_room
      && !ak_resync_restart;
  wire [AK_COUNT_W-1:0] close_count = count_q[close_entry];
  wire close_empty = close_count == {AK_COUNT_W{1'b0}};
  wire [FLAGS_W-1:0] close_flags = flags_q[close_entry]
      | ((mask_q[close_entry] != {AK_LINKS{1'b0}}) ? (1 << AK_FLAG_INCOMPLETE) : {FLAGS_W{1'b0}});
  wire [CNHI_W-1:0] close_hi = close_cn_q[CID_W+:CNHI_W];
  wire [AK_REC_W-1:0] close_desc;
  assign close_desc[AK_DESC_HEAD_LSB+:AK_PAGE_W] = close_empty ? {AK_PAGE_W{1'b0}} :
      head_q[close_entry];
  assign close_desc[AK_DESC_TAIL_LSB+:AK_PAGE_W] = close_empty ? {AK_PAGE_W{1'b0}} :
      tail_q[close_entry];
  assign close_desc[AK_DESC_PREV_LSB+:AK_PAGE_W] = close_empty ? {AK_PAGE_W{1'b0}} :
      before_q[close_entry];
  assign close_desc[AK_DESC_COUNT_LSB+:AK_COUNT_W] = close_count;
  assign close_desc[AK_DESC_FLAGS_LSB+:FLAGS_W] = close_flags;
  assign close_desc[AK_DESC_EXPIRED_BIT] = 1'b0;
  assign close_desc[AK_DESC_CNHI_LSB+:CNHI_W] = close_hi;
  assign close_desc[AK_DESC_VALID_BIT] = 1'b1;

  // Advance crossings, open and close entries, and update the cache
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      cur_q <= {CN_W{1'b0}};
      prog_q <= {CN_W{1'b1}};
      close_cn_q <= {CN_W{1'b0}};
      resync_q <= 1'b0;
      open_q <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
      accept_q <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        entry_cn_q[i] <= {CN_W{1'b0}};
        count_q[i] <= {AK_COUNT_W{1'b0}};
        flags_q[i] <= {FLAGS_W{1'b0}};
        mask_q[i] <= {AK_LINKS{1'b0}};
      end
    end else begin
      // Record the progress
      if (beat_take && beat_prog_valid) prog_q <= beat_prog_cn;

      // Set flags and write back the count
      for (i = 0; i < ENTRIES; i = i + 1) flags_q[i] <= flags_q[i] | flag_set[i];
      if (s2_store) count_q[s2_entry] <= new_count;

      // Stop taking hits of a due crossing, then close it
      if (close_arm) accept_q[close_entry] <= 1'b0;
      if (close_go) begin
        open_q[close_entry] <= 1'b0;
        close_cn_q <= close_cn_q + 1'b1;
      end

      // Open the ticked crossing and note the mask of the crossing it closes at the latest
      if (tick_take) begin
        cur_q <= beat_tick_cn;
        open_q[tick_entry] <= 1'b1;
        accept_q[tick_entry] <= !resync_q;
        entry_cn_q[tick_entry] <= beat_tick_cn;
        count_q[tick_entry] <= {AK_COUNT_W{1'b0}};
        flags_q[tick_entry] <= {FLAGS_W{1'b0}};
        mask_q[tick_entry] <= {AK_LINKS{1'b0}};
        if (open_q[latest_entry] && entry_cn_q[latest_entry] == latest_cn) begin
          mask_q[latest_entry]   <= beat_tick_mask;
          accept_q[latest_entry] <= 1'b0;
        end
      end

      // Close everything at a resync, and restart at crossing 0
      if (ak_resync_close) begin
        resync_q <= 1'b1;
        accept_q <= {ENTRIES{1'b0}};
      end
      if (ak_resync_restart) begin
        resync_q <= 1'b0;
        cur_q <= {CN_W{1'b0}};
        prog_q <= {CN_W{1'b1}};
        close_cn_q <= {CN_W{1'b0}};
        open_q <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
        accept_q <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
        entry_cn_q[0] <= {CN_W{1'b0}};
        count_q[0] <= {AK_COUNT_W{1'b0}};
        flags_q[0] <= {FLAGS_W{1'b0}};
        mask_q[0] <= {AK_LINKS{1'b0}};
      end
    end
  end

  // Keep the chain pointers
  always @(posedge ak_clk) begin
    if (s2_store) begin
      head_q[s2_entry]   <= new_head;
      tail_q[s2_entry]   <= s2_page;
      before_q[s2_entry] <= s2_link;
    end
  end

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
      tok_valid_q <= 1'b0;
      tok_q <= {AK_TOK_W{1'b0}};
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
      tok_valid_q <= beat_take && beat_tok_valid;
      if (beat_take && beat_tok_valid) tok_q <= beat_tok;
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
          .ak_empty(qempty[g]),
          .ak_req(ak_wrq_req[g]),
          .ak_addr(ak_wrq_addr[g*ADDR_W+:ADDR_W]),
          .ak_wdata(ak_wrq_wdata[g*AK_REC_W+:AK_REC_W]),
          .ak_gnt(ak_wrq_gnt[g]),
          .ak_match_entry(close_entry),
          .ak_match(qmatch[g])
      );
    end
  endgenerate

  assign ak_wrq_we = {AK_BANKS{1'b1}};
  wire unused_wrq = ^{ak_wrq_rvalid, ak_wrq_rdata, ak_wrq_corr, ak_wrq_unc};

  // Free-list manager
  wire free_fire_ok = !ak_l1_free_expire || exp_ready;

  ak_wr_free #(
      .PAGES(PAGES),
      .CN_W (CN_W)
  ) u_free (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(cur_q),
      .ak_rebuild(ak_resync_rebuild),
      .ak_rebuild_done(ak_rebuild_done),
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
      .ak_qfull(qfull),
      .ak_busy(busy_q),
      .ak_pick_valid(pick_valid),
      .ak_pick_page(pick_page),
      .ak_take(s2_valid_q && s2_need_page && pick_valid),
      .ak_store_full(store_full),
      .ak_free_valid(ak_l1_free_valid && free_fire_ok),
      .ak_free_ready(free_port_ready),
      .ak_free_head(ak_l1_free_head),
      .ak_free_tail(ak_l1_free_tail),
      .ak_free_quarantine(ak_l1_free_quarantine),
      .ak_free_count(ak_l1_free_count),
      .ak_peak_reset(ak_store_peak_reset),
      .ak_used(ak_store_used),
      .ak_peak(ak_store_peak),
      .ak_retired(ak_store_retired),
      .ak_ecc_corr(free_ecc_corr),
      .ak_ecc_unc(free_ecc_unc),
      .ak_irq_retired(ak_wr_irq_retired),
      .ak_log_valid(free_log_valid),
      .ak_log(free_log)
  );

  assign ak_l1_free_ready = free_port_ready && free_fire_ok;

  // Descriptor table
  ak_wr_desc #(
      .CN_W (CN_W),
      .CID_W(CID_W)
  ) u_desc (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(cur_q),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_rebuild(ak_resync_rebuild),
      .ak_ready(desc_ready_init),
      .ak_idle(desc_idle),
      .ak_close_valid(close_valid_q),
      .ak_close_write(close_write_q),
      .ak_close_cn(close_cn_s2_q),
      .ak_close_desc(close_desc_q),
      .ak_close_room(close_room),
      .ak_desc_valid(ak_desc_valid),
      .ak_desc_ready(ak_desc_ready),
      .ak_desc(ak_desc),
      .ak_desc_cn(ak_desc_cn),
      .ak_late_valid(s1_late && !s1_closing),
      .ak_late_ready(late_ready),
      .ak_late_cn(s1_cn),
      .ak_exp_valid(ak_l1_free_valid && ak_l1_free_expire && free_port_ready),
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

  assign ak_wr_ecc_corr = free_ecc_corr || desc_ecc_corr;
  assign ak_wr_ecc_unc = free_ecc_unc || desc_ecc_unc;
  assign ak_wr_cn = cur_q;
  assign ak_wr_idle = !beat_valid && !s1_valid_q && !s2_valid_q && !tok_valid_q && (&qempty)
      && !(|open_q) && !close_valid_q && desc_idle && free_idle;

  // Pending log entries of the close and of tokens on closed crossings
  reg log_close_q;
  reg [LOG_W-1:0] log_close_data_q;
  reg log_tok_q;
  reg [LOG_W-1:0] log_tok_data_q;
  reg log_free_q;
  reg [LOG_W-1:0] log_free_data_q;
  reg log_desc_q;
  reg [LOG_W-1:0] log_desc_data_q;
  wire [AK_CN_W-1:0] log_close_cn = close_cn_s2_q;
  wire [AK_CN_W-1:0] log_tok_cn = tok_first;
  wire [AK_SRC_W-1:0] log_tok_src = {1'b0, tok_link};

  // Register the close, count, and send one log entry per cycle
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      close_valid_q <= 1'b0;
      close_write_q <= 1'b0;
      close_cn_s2_q <= {CN_W{1'b0}};
      close_desc_q <= {AK_REC_W{1'b0}};
      close_mask_q <= {AK_LINKS{1'b0}};
      ak_wr_ready <= 1'b0;
      ak_wr_closed_valid <= 1'b0;
      ak_wr_closed_cn <= {CN_W{1'b0}};
      ak_wr_cnt_clusters <= 1'b0;
      ak_wr_cnt_closed <= 1'b0;
      ak_wr_cnt_late <= 1'b0;
      ak_wr_cnt_full <= 1'b0;
      ak_wr_cnt_flags <= {FLAGS_W{1'b0}};
      log_close_q <= 1'b0;
      log_close_data_q <= {LOG_W{1'b0}};
      log_tok_q <= 1'b0;
      log_tok_data_q <= {LOG_W{1'b0}};
      log_free_q <= 1'b0;
      log_free_data_q <= {LOG_W{1'b0}};
      log_desc_q <= 1'b0;
      log_desc_data_q <= {LOG_W{1'b0}};
      ak_wr_log_valid <= 1'b0;
      ak_wr_log <= {LOG_W{1'b0}};
    end else begin
      close_valid_q <= close_go;
      if (close_go) begin
        close_write_q <= !resync_q || !close_empty;
        close_cn_s2_q <= close_cn_q;
        close_desc_q  <= close_desc;
        close_mask_q  <= mask_q[close_entry];
      end
      if (free_ready && desc_ready_init) ak_wr_ready <= 1'b1;
      ak_wr_closed_valid <= close_valid_q;
      if (close_valid_q) ak_wr_closed_cn <= close_cn_s2_q;
      ak_wr_cnt_clusters <= s2_store;
      ak_wr_cnt_closed <= close_valid_q;
      ak_wr_cnt_late <= s1_late && s1_move;
      ak_wr_cnt_full <= s2_drop && s2_done;
      ak_wr_cnt_flags <= close_valid_q ? close_desc_q[AK_DESC_FLAGS_LSB+:FLAGS_W] : {FLAGS_W{1'b0}};

      // Collect entries
      if (close_valid_q && close_mask_q != {AK_LINKS{1'b0}}) begin
        log_close_q <= 1'b1;
        log_close_data_q <= {close_mask_q, AK_SRC_WR, CAUSE_INCOMPLETE, log_close_cn};
      end
      if (tok_closed) begin
        log_tok_q <= 1'b1;
        log_tok_data_q <= {{DETAIL_W{1'b0}}, log_tok_src, tok_cause, log_tok_cn};
      end
      if (free_log_valid) begin
        log_free_q <= 1'b1;
        log_free_data_q <= free_log;
      end
      if (desc_log_valid) begin
        log_desc_q <= 1'b1;
        log_desc_data_q <= desc_log;
      end

      // Send the first pending entry
      ak_wr_log_valid <= log_close_q || log_tok_q || log_free_q || log_desc_q;
      if (log_close_q) begin
        ak_wr_log <= log_close_data_q;
        if (!(close_valid_q && close_mask_q != {AK_LINKS{1'b0}})) log_close_q <= 1'b0;
      end else if (log_tok_q) begin
        ak_wr_log <= log_tok_data_q;
        if (!tok_closed) log_tok_q <= 1'b0;
      end else if (log_free_q) begin
        ak_wr_log <= log_free_data_q;
        if (!free_log_valid) log_free_q <= 1'b0;
      end else if (log_desc_q) begin
        ak_wr_log <= log_desc_data_q;
        if (!desc_log_valid) log_desc_q <= 1'b0;
      end
    end
  end

endmodule
