// Store subsystem harness
module ak_store_harness (
    ak_clk,
    ak_rst_n,
    ak_bx_strobe,
    ak_cfg_window,
    ak_cfg_latency,
    ak_cfg_starve,
    ak_cfg_l1_busy,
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
    ak_l1a_valid,
    ak_l1a_crossing,
    ak_zone_tvalid,
    ak_zone_tready,
    ak_zone_tdata,
    ak_zone_tlast,
    ak_ro_tvalid,
    ak_ro_tready,
    ak_ro_tdata,
    ak_ro_tlast,
    ak_ready,
    ak_cn,
    ak_store_used,
    ak_store_retired,
    ak_resync_hold,
    ak_resync_close,
    ak_unit_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer PAGES = AK_PAGES;
  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;
  parameter integer LATENCY_W = AK_LATENCY_W;
  parameter integer L1_QUEUE_DEPTH = AK_L1_QUEUE_DEPTH;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer ADDR_W = PAGE_W;
  localparam integer USED_W = PAGE_W + 1;
  localparam integer LOG_W = 16 + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam integer CN_PAD_W = AK_CN_W - CN_W;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_bx_strobe;
  input wire [AK_WINDOW_W-1:0] ak_cfg_window;
  input wire [LATENCY_W-1:0] ak_cfg_latency;
  input wire [7:0] ak_cfg_starve;
  input wire [5:0] ak_cfg_l1_busy;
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
  input wire ak_l1a_valid;
  input wire [CID_W-1:0] ak_l1a_crossing;
  output wire [AK_ZONES-1:0] ak_zone_tvalid;
  input wire [AK_ZONES-1:0] ak_zone_tready;
  output wire [AK_ZONES*AK_AXIS_W-1:0] ak_zone_tdata;
  output wire [AK_ZONES-1:0] ak_zone_tlast;
  output wire ak_ro_tvalid;
  input wire ak_ro_tready;
  output wire [AK_AXIS_W-1:0] ak_ro_tdata;
  output wire ak_ro_tlast;
  output reg ak_ready;
  output reg [CN_W-1:0] ak_cn;
  output wire [USED_W-1:0] ak_store_used;
  output wire [USED_W-1:0] ak_store_retired;
  input wire ak_resync_hold;
  input wire ak_resync_close;
  output wire [2:0] ak_unit_idle;

  // Shared inputs that ak_csr drives in the block
  reg  ak_strobe;
  wire ak_wr_ready;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_strobe <= 1'b0;
      ak_cn <= {CN_W{1'b0}};
      ak_ready <= 1'b0;
    end else begin
      ak_strobe <= ak_bx_strobe;
      ak_cn <= ak_cn + {{(CN_W - 1) {1'b0}}, ak_strobe};
      ak_ready <= ak_ready || ak_wr_ready;
    end
  end

  wire [AK_CN_W-1:0] ak_cn_full = {{CN_PAD_W{1'b0}}, ak_cn};

  // Store ports
  wire [AK_BANKS-1:0] ak_zrd_req;
  wire [AK_BANKS-1:0] ak_zrd_we;
  wire [AK_BANKS*ADDR_W-1:0] ak_zrd_addr;
  wire [AK_BANKS*AK_REC_W-1:0] ak_zrd_wdata;
  wire [AK_BANKS-1:0] ak_zrd_gnt;
  wire [AK_BANKS-1:0] ak_zrd_rvalid;
  wire [AK_BANKS*AK_REC_W-1:0] ak_zrd_rdata;
  wire [AK_BANKS-1:0] ak_zrd_corr;
  wire [AK_BANKS-1:0] ak_zrd_unc;
  wire [AK_BANKS-1:0] ak_wrq_req;
  wire [AK_BANKS-1:0] ak_wrq_we;
  wire [AK_BANKS*ADDR_W-1:0] ak_wrq_addr;
  wire [AK_BANKS*AK_REC_W-1:0] ak_wrq_wdata;
  wire [AK_BANKS-1:0] ak_wrq_gnt;
  wire [AK_BANKS-1:0] ak_wrq_rvalid;
  wire [AK_BANKS*AK_REC_W-1:0] ak_wrq_rdata;
  wire [AK_BANKS-1:0] ak_wrq_corr;
  wire [AK_BANKS-1:0] ak_wrq_unc;
  wire [AK_BANKS-1:0] ak_fl_req;
  wire [AK_BANKS-1:0] ak_fl_we;
  wire [AK_BANKS*ADDR_W-1:0] ak_fl_addr;
  wire [AK_BANKS*AK_REC_W-1:0] ak_fl_wdata;
  wire [AK_BANKS-1:0] ak_fl_gnt;
  wire [AK_BANKS-1:0] ak_fl_rvalid;
  wire [AK_BANKS*AK_REC_W-1:0] ak_fl_rdata;
  wire [AK_BANKS-1:0] ak_fl_corr;
  wire [AK_BANKS-1:0] ak_fl_unc;
  wire [AK_BANKS-1:0] ak_l1_req;
  wire [AK_BANKS-1:0] ak_l1_we;
  wire [AK_BANKS*ADDR_W-1:0] ak_l1_addr;
  wire [AK_BANKS*AK_REC_W-1:0] ak_l1_wdata;
  wire [AK_BANKS-1:0] ak_l1_gnt;
  wire [AK_BANKS-1:0] ak_l1_rvalid;
  wire [AK_BANKS*AK_REC_W-1:0] ak_l1_rdata;
  wire [AK_BANKS-1:0] ak_l1_corr;
  wire [AK_BANKS-1:0] ak_l1_unc;

  // Writer, zone reader and trigger unit
  wire [AK_BANKS-1:0] ak_zrd_bank;
  wire [AK_BANKS-1:0] ak_l1_bank;
  wire ak_desc_valid;
  wire ak_desc_ready;
  wire [AK_REC_W-1:0] ak_desc;
  wire [CN_W-1:0] ak_desc_cn;
  wire ak_zrd_done_valid;
  wire [AK_CN_W-1:0] ak_zrd_done_cn;
  wire ak_zrd_badlink_valid;
  wire [CN_W-1:0] ak_wr_cn;
  wire ak_wr_closed_valid;
  wire [CN_W-1:0] ak_wr_closed_cn;
  wire ak_l1_dt_req;
  wire [CID_W-1:0] ak_l1_dt_idx;
  wire ak_l1_dt_ack;
  wire [AK_REC_W-1:0] ak_l1_dt_rdata;
  wire ak_l1_dt_corr;
  wire ak_l1_dt_unc;
  wire ak_l1_free_valid;
  wire ak_l1_free_ready;
  wire [PAGE_W-1:0] ak_l1_free_head;
  wire [PAGE_W-1:0] ak_l1_free_tail;
  wire ak_l1_free_quarantine;
  wire ak_l1_free_expire;
  wire [CN_W-1:0] ak_l1_free_cn;
  wire [AK_COUNT_W-1:0] ak_l1_free_count;
  wire [CN_W-1:0] ak_l1_expiry_cn;
  wire ak_l1_expiry_frozen;
  wire ak_desc_resync;

  // Outputs that only the checkers and counters read
  wire ak_tbl_ack;
  wire [AK_REC_W-1:0] ak_tbl_rdata;
  wire ak_tbl_corr;
  wire ak_tbl_unc;
  wire ak_rebuild_done;
  wire ak_wr_idle;
  wire [USED_W-1:0] ak_store_peak;
  wire ak_wr_cnt_clusters;
  wire ak_wr_cnt_closed;
  wire ak_wr_cnt_late;
  wire ak_wr_cnt_full;
  wire [AK_DESC_FLAGS_W-1:0] ak_wr_cnt_flags;
  wire [AK_WR_ECC_W-1:0] ak_wr_ecc_corr;
  wire [AK_WR_ECC_W-1:0] ak_wr_ecc_unc;
  wire ak_wr_irq_retired;
  wire ak_wr_log_valid;
  wire [LOG_W-1:0] ak_wr_log;
  wire [AK_WR_LOG_DROP_W-1:0] ak_wr_log_drop;
  wire ak_sto_ecc_corr;
  wire ak_sto_ecc_unc;
  wire ak_sto_log_valid;
  wire [LOG_W-1:0] ak_sto_log;
  wire ak_zrd_ecc_corr;
  wire ak_zrd_ecc_unc;
  wire ak_zrd_log_valid;
  wire [LOG_W-1:0] ak_zrd_log;
  wire ak_l1_busy;
  wire ak_l1_idle;
  wire ak_zrd_idle;
  wire ak_l1_cnt_accept;
  wire ak_l1_cnt_lost;
  wire ak_l1_log_drop;
  wire ak_l1_cnt_event;
  wire [2:0] ak_l1_cnt_flag;
  wire ak_l1_ecc_corr;
  wire ak_l1_ecc_unc;
  wire ak_l1_log_valid;
  wire [LOG_W-1:0] ak_l1_log;

  // Store writer
  ak_wr #(
      .PAGES(PAGES),
      .CN_W (CN_W),
      .CID_W(CID_W)
  ) u_wr (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cfg_window(ak_cfg_window),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_com_valid(ak_com_valid),
      .ak_com_ready(ak_com_ready),
      .ak_com_hit_valid(ak_com_hit_valid),
      .ak_com_hit(ak_com_hit),
      .ak_com_tick_valid(ak_com_tick_valid),
      .ak_com_tick_cn(ak_com_tick_cn),
      .ak_com_tick_mask(ak_com_tick_mask),
      .ak_com_tick_restart(1'b0),
      .ak_com_prog_valid(ak_com_prog_valid),
      .ak_com_prog_cn(ak_com_prog_cn),
      .ak_com_tok_valid(ak_com_tok_valid),
      .ak_com_tok(ak_com_tok),
      .ak_zrd_bank(ak_zrd_bank),
      .ak_l1_bank(ak_l1_bank),
      .ak_wrq_req(ak_wrq_req),
      .ak_wrq_we(ak_wrq_we),
      .ak_wrq_addr(ak_wrq_addr),
      .ak_wrq_wdata(ak_wrq_wdata),
      .ak_wrq_gnt(ak_wrq_gnt),
      .ak_wrq_rvalid(ak_wrq_rvalid),
      .ak_wrq_rdata(ak_wrq_rdata),
      .ak_wrq_corr(ak_wrq_corr),
      .ak_wrq_unc(ak_wrq_unc),
      .ak_fl_req(ak_fl_req),
      .ak_fl_we(ak_fl_we),
      .ak_fl_addr(ak_fl_addr),
      .ak_fl_wdata(ak_fl_wdata),
      .ak_fl_gnt(ak_fl_gnt),
      .ak_fl_rvalid(ak_fl_rvalid),
      .ak_fl_rdata(ak_fl_rdata),
      .ak_fl_corr(ak_fl_corr),
      .ak_fl_unc(ak_fl_unc),
      .ak_desc_valid(ak_desc_valid),
      .ak_desc_ready(ak_desc_ready),
      .ak_desc(ak_desc),
      .ak_desc_cn(ak_desc_cn),
      .ak_desc_resync(ak_desc_resync),
      .ak_l1_dt_req(ak_l1_dt_req),
      .ak_l1_dt_we(1'b0),
      .ak_l1_dt_idx(ak_l1_dt_idx),
      .ak_l1_dt_wdata({AK_REC_W{1'b0}}),
      .ak_l1_dt_ack(ak_l1_dt_ack),
      .ak_l1_dt_rdata(ak_l1_dt_rdata),
      .ak_l1_dt_corr(ak_l1_dt_corr),
      .ak_l1_dt_unc(ak_l1_dt_unc),
      .ak_l1_free_valid(ak_l1_free_valid),
      .ak_l1_free_ready(ak_l1_free_ready),
      .ak_l1_free_head(ak_l1_free_head),
      .ak_l1_free_tail(ak_l1_free_tail),
      .ak_l1_free_quarantine(ak_l1_free_quarantine),
      .ak_l1_free_expire(ak_l1_free_expire),
      .ak_l1_free_cn(ak_l1_free_cn),
      .ak_l1_free_count(ak_l1_free_count),
      .ak_l1_expiry_cn(ak_l1_expiry_cn),
      .ak_l1_expiry_frozen(ak_l1_expiry_frozen),
      .ak_tbl_req(1'b0),
      .ak_tbl_we(1'b0),
      .ak_tbl_sel(3'd0),
      .ak_tbl_idx(24'd0),
      .ak_tbl_wdata({AK_REC_W{1'b0}}),
      .ak_tbl_ack(ak_tbl_ack),
      .ak_tbl_rdata(ak_tbl_rdata),
      .ak_tbl_corr(ak_tbl_corr),
      .ak_tbl_unc(ak_tbl_unc),
      .ak_resync_close(ak_resync_close),
      .ak_resync_rebuild(1'b0),
      .ak_resync_restart(1'b0),
      .ak_rebuild_done(ak_rebuild_done),
      .ak_wr_idle(ak_wr_idle),
      .ak_wr_ready(ak_wr_ready),
      .ak_wr_cn(ak_wr_cn),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_store_peak_reset(1'b0),
      .ak_store_used(ak_store_used),
      .ak_store_peak(ak_store_peak),
      .ak_store_retired(ak_store_retired),
      .ak_wr_cnt_clusters(ak_wr_cnt_clusters),
      .ak_wr_cnt_closed(ak_wr_cnt_closed),
      .ak_wr_cnt_late(ak_wr_cnt_late),
      .ak_wr_cnt_full(ak_wr_cnt_full),
      .ak_wr_cnt_flags(ak_wr_cnt_flags),
      .ak_wr_ecc_corr(ak_wr_ecc_corr),
      .ak_wr_ecc_unc(ak_wr_ecc_unc),
      .ak_wr_irq_retired(ak_wr_irq_retired),
      .ak_wr_log_valid(ak_wr_log_valid),
      .ak_wr_log(ak_wr_log),
      .ak_wr_log_drop(ak_wr_log_drop)
  );

  // Event store
  ak_sto #(
      .PAGES(PAGES)
  ) u_sto (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(ak_cn_full),
      .ak_cfg_starve(ak_cfg_starve),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_zrd_req(ak_zrd_req),
      .ak_zrd_we(ak_zrd_we),
      .ak_zrd_addr(ak_zrd_addr),
      .ak_zrd_wdata(ak_zrd_wdata),
      .ak_zrd_gnt(ak_zrd_gnt),
      .ak_zrd_rvalid(ak_zrd_rvalid),
      .ak_zrd_rdata(ak_zrd_rdata),
      .ak_zrd_corr(ak_zrd_corr),
      .ak_zrd_unc(ak_zrd_unc),
      .ak_wrq_req(ak_wrq_req),
      .ak_wrq_we(ak_wrq_we),
      .ak_wrq_addr(ak_wrq_addr),
      .ak_wrq_wdata(ak_wrq_wdata),
      .ak_wrq_gnt(ak_wrq_gnt),
      .ak_wrq_rvalid(ak_wrq_rvalid),
      .ak_wrq_rdata(ak_wrq_rdata),
      .ak_wrq_corr(ak_wrq_corr),
      .ak_wrq_unc(ak_wrq_unc),
      .ak_fl_req(ak_fl_req),
      .ak_fl_we(ak_fl_we),
      .ak_fl_addr(ak_fl_addr),
      .ak_fl_wdata(ak_fl_wdata),
      .ak_fl_gnt(ak_fl_gnt),
      .ak_fl_rvalid(ak_fl_rvalid),
      .ak_fl_rdata(ak_fl_rdata),
      .ak_fl_corr(ak_fl_corr),
      .ak_fl_unc(ak_fl_unc),
      .ak_l1_req(ak_l1_req),
      .ak_l1_we(ak_l1_we),
      .ak_l1_addr(ak_l1_addr),
      .ak_l1_wdata(ak_l1_wdata),
      .ak_l1_gnt(ak_l1_gnt),
      .ak_l1_rvalid(ak_l1_rvalid),
      .ak_l1_rdata(ak_l1_rdata),
      .ak_l1_corr(ak_l1_corr),
      .ak_l1_unc(ak_l1_unc),
      .ak_sto_ecc_corr(ak_sto_ecc_corr),
      .ak_sto_ecc_unc(ak_sto_ecc_unc),
      .ak_sto_log_valid(ak_sto_log_valid),
      .ak_sto_log(ak_sto_log)
  );

  // Raise the step 4 level once the writer is idle under the close level, as the sequencer does
  reg resync_finish_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      resync_finish_q <= 1'b0;
    end else begin
      resync_finish_q <= ak_resync_close && (resync_finish_q || ak_wr_idle);
    end
  end

  // Zone reader, which carries full-width crossing numbers
  wire [AK_CN_W-1:0] ak_desc_cn_full = {{CN_PAD_W{1'b0}}, ak_desc_cn};

  ak_zrd #(
      .PAGES(PAGES)
  ) u_zrd (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_desc_valid(ak_desc_valid),
      .ak_desc_ready(ak_desc_ready),
      .ak_desc(ak_desc),
      .ak_desc_cn(ak_desc_cn_full),
      .ak_desc_resync(ak_desc_resync),
      .ak_resync_close(ak_resync_close),
      .ak_resync_finish(resync_finish_q),
      .ak_zrd_req(ak_zrd_req),
      .ak_zrd_we(ak_zrd_we),
      .ak_zrd_addr(ak_zrd_addr),
      .ak_zrd_wdata(ak_zrd_wdata),
      .ak_zrd_gnt(ak_zrd_gnt),
      .ak_zrd_rvalid(ak_zrd_rvalid),
      .ak_zrd_rdata(ak_zrd_rdata),
      .ak_zrd_corr(ak_zrd_corr),
      .ak_zrd_unc(ak_zrd_unc),
      .ak_zone_tvalid(ak_zone_tvalid),
      .ak_zone_tready(ak_zone_tready),
      .ak_zone_tdata(ak_zone_tdata),
      .ak_zone_tlast(ak_zone_tlast),
      .ak_zrd_bank(ak_zrd_bank),
      .ak_zrd_done_valid(ak_zrd_done_valid),
      .ak_zrd_done_cn(ak_zrd_done_cn),
      .ak_zrd_badlink_valid(ak_zrd_badlink_valid),
      .ak_zrd_ecc_corr(ak_zrd_ecc_corr),
      .ak_zrd_ecc_unc(ak_zrd_ecc_unc),
      .ak_zrd_log_valid(ak_zrd_log_valid),
      .ak_zrd_log(ak_zrd_log),
      .ak_zrd_idle(ak_zrd_idle)
  );

  // Trigger unit
  ak_l1 #(
      .QUEUE_DEPTH(L1_QUEUE_DEPTH),
      .PAGES(PAGES),
      .CN_W(CN_W),
      .CID_W(CID_W),
      .LATENCY_W(LATENCY_W)
  ) u_l1 (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_l1a_valid(ak_l1a_valid),
      .ak_l1a_crossing(ak_l1a_crossing),
      .ak_cn(ak_cn),
      .ak_strobe(ak_strobe),
      .ak_ready(ak_ready),
      .ak_cfg_latency(ak_cfg_latency),
      .ak_cfg_l1_busy(ak_cfg_l1_busy),
      .ak_resync_hold(ak_resync_hold),
      .ak_resync_restart(1'b0),
      .ak_wr_cn(ak_wr_cn),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_zrd_done_valid(ak_zrd_done_valid),
      .ak_zrd_done_cn(ak_zrd_done_cn[CN_W-1:0]),
      .ak_zrd_badlink_valid(ak_zrd_badlink_valid),
      .ak_l1_dt_req(ak_l1_dt_req),
      .ak_l1_dt_idx(ak_l1_dt_idx),
      .ak_l1_dt_ack(ak_l1_dt_ack),
      .ak_l1_dt_rdata(ak_l1_dt_rdata),
      .ak_l1_dt_corr(ak_l1_dt_corr),
      .ak_l1_dt_unc(ak_l1_dt_unc),
      .ak_l1_free_valid(ak_l1_free_valid),
      .ak_l1_free_ready(ak_l1_free_ready),
      .ak_l1_free_head(ak_l1_free_head),
      .ak_l1_free_tail(ak_l1_free_tail),
      .ak_l1_free_quarantine(ak_l1_free_quarantine),
      .ak_l1_free_expire(ak_l1_free_expire),
      .ak_l1_free_cn(ak_l1_free_cn),
      .ak_l1_free_count(ak_l1_free_count),
      .ak_l1_expiry_cn(ak_l1_expiry_cn),
      .ak_l1_expiry_frozen(ak_l1_expiry_frozen),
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
      .ak_l1_busy(ak_l1_busy),
      .ak_l1_idle(ak_l1_idle),
      .ak_l1_cnt_accept(ak_l1_cnt_accept),
      .ak_l1_cnt_lost(ak_l1_cnt_lost),
      .ak_l1_cnt_event(ak_l1_cnt_event),
      .ak_l1_cnt_flag(ak_l1_cnt_flag),
      .ak_l1_ecc_corr(ak_l1_ecc_corr),
      .ak_l1_ecc_unc(ak_l1_ecc_unc),
      .ak_l1_log_valid(ak_l1_log_valid),
      .ak_l1_log(ak_l1_log),
      .ak_l1_log_drop(ak_l1_log_drop)
  );

  // Report the idle outputs that the resync sequencer waits for
  assign ak_unit_idle = {ak_l1_idle, ak_zrd_idle, ak_wr_idle};

endmodule
