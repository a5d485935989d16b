// Ackee-PDC top level
module ak_pdc (
    ak_clk,
    ak_rst_n,
    ak_link_data_i,
    ak_link_valid_i,
    ak_bx_strobe_i,
    ak_bx_mark_i,
    ak_l1a_valid_i,
    ak_l1a_crossing_i,
    ak_busy_o,
    ak_zone_tvalid_o,
    ak_zone_tready_i,
    ak_zone_tdata_o,
    ak_zone_tlast_o,
    ak_ro_tvalid_o,
    ak_ro_tready_i,
    ak_ro_tdata_o,
    ak_ro_tlast_o,
    ak_psel_i,
    ak_penable_i,
    ak_pwrite_i,
    ak_paddr_i,
    ak_pwdata_i,
    ak_pstrb_i,
    ak_pprot_i,
    ak_prdata_o,
    ak_pready_o,
    ak_pslverr_o,
    ak_irq_o
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_front_defs.vh"
  `include "ak_csr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FILL_W = 7;
  localparam integer LOG_W = 38;
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam integer TBL_DATA_W = 64;
  localparam integer TBL_OWNERS = 4;
  localparam integer OWNER_XLT = 0;
  localparam integer OWNER_MASK = 1;
  localparam integer OWNER_HMAP = 2;
  localparam integer OWNER_DESC = 3;
  localparam integer SWEEP_UNITS = 4;
  localparam integer GLOBAL_COUNTERS = AK_GLOBAL_COUNTERS;
  localparam integer LINK_COUNTERS = 8;
  localparam integer LINK_TOTAL = AK_LINKS * LINK_COUNTERS;
  localparam integer LOG_PORTS = 7 + AK_LINKS;
  localparam integer USED_W = 13;
  localparam integer MASKED_W = 3;
  localparam integer ADDR_W = AK_BANK_ADDR_W;
  localparam integer OPEN_W = 12;
  localparam [31:0] OPEN_LAST = AK_SWEEP_CYCLES - 2;
  localparam [OPEN_W-1:0] OPEN_DONE = OPEN_LAST[OPEN_W-1:0];
  localparam integer EVENT_FLAGS = 3;

  // Reset trees, one per unit instance and one for the top's own registers
  localparam integer RESET_TOP = 0;
  localparam integer RESET_CSR = 1;
  localparam integer RESET_MON = 2;
  localparam integer RESET_MRG = 3;
  localparam integer RESET_XLT = 4;
  localparam integer RESET_COM = 5;
  localparam integer RESET_WR = 6;
  localparam integer RESET_STO = 7;
  localparam integer RESET_ZRD = 8;
  localparam integer RESET_L1 = 9;
  localparam integer RESET_LINK = 10;
  localparam integer RESET_COPIES = RESET_LINK + AK_LINKS;

  // Head age limit of the merger (interface reference, Long stalls)
  localparam integer HEAD_AGE_MAX = 1984;

  // Counter positions in the event vector of the control unit
  localparam integer CNT_FLAG = 0;
  localparam integer CNT_LATE = 13;
  localparam integer CNT_FULL = 14;
  localparam integer CNT_ECC_CORR = 15;
  localparam integer CNT_ECC_UNC = 16;
  localparam integer CNT_ACCEPTS = 17;
  localparam integer CNT_EVENTS = 18;
  localparam integer CNT_HMAP_DROPS = 19;
  localparam integer CNT_SWEEP_DISCARDS = 20;
  localparam integer CNT_MASKED = 21;
  localparam integer CNT_CLUSTERS = 22;
  localparam integer CNT_CLOSED = 23;
  localparam integer CNT_ACCEPTS_LOST = AK_CNT_ACCEPTS_LOST;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_LINKS*AK_WORD_W-1:0] ak_link_data_i;
  input wire [AK_LINKS-1:0] ak_link_valid_i;
  input wire ak_bx_strobe_i;
  input wire ak_bx_mark_i;
  input wire ak_l1a_valid_i;
  input wire [AK_CID_W-1:0] ak_l1a_crossing_i;
  output wire ak_busy_o;
  output wire [AK_ZONES-1:0] ak_zone_tvalid_o;
  input wire [AK_ZONES-1:0] ak_zone_tready_i;
  output wire [AK_ZONES*AK_AXIS_W-1:0] ak_zone_tdata_o;
  output wire [AK_ZONES-1:0] ak_zone_tlast_o;
  output wire ak_ro_tvalid_o;
  input wire ak_ro_tready_i;
  output wire [AK_AXIS_W-1:0] ak_ro_tdata_o;
  output wire ak_ro_tlast_o;
  input wire ak_psel_i;
  input wire ak_penable_i;
  input wire ak_pwrite_i;
  input wire [15:0] ak_paddr_i;
  input wire [31:0] ak_pwdata_i;
  input wire [3:0] ak_pstrb_i;
  input wire [2:0] ak_pprot_i;
  output wire [31:0] ak_prdata_o;
  output wire ak_pready_o;
  output wire ak_pslverr_o;
  output wire ak_irq_o;

  // Internal reset
  wire [RESET_COPIES-1:0] ak_unit_rst_n;
  wire ak_core_rst_n;

  // Shared inputs
  wire ak_strobe;
  wire [AK_CN_W-1:0] ak_cn_next;
  wire ak_ready;
  reg ak_link_open;
  wire [SWEEP_UNITS-1:0] ak_sweep_done;
  wire [AK_LINKS-1:0] ak_cfg_link_enable;
  wire [AK_LINKS-1:0] ak_cfg_link_format;
  wire [AK_LINKS-1:0] ak_cfg_hit_mode;
  wire [AK_WINDOW_W-1:0] ak_cfg_window;
  wire [AK_LATENCY_W-1:0] ak_cfg_latency;
  wire [FILL_W-1:0] ak_cfg_mrg_busy;
  wire [5:0] ak_cfg_l1_busy;
  wire [7:0] ak_cfg_starve;
  wire [15:0] ak_cfg_mon_period;
  wire ak_cfg_scrub_enable;
  wire [15:0] ak_cfg_scrub_interval;

  // Swap and resync control
  wire ak_swap_req;
  wire [AK_CN_W-1:0] ak_swap_cn;
  wire ak_swap_done;
  wire ak_resync_hold_next;
  wire ak_resync_close_next;
  wire ak_resync_rebuild_next;
  wire ak_resync_finish_next;
  wire ak_resync_restart;
  wire ak_front_idle;
  wire ak_wr_idle;
  wire ak_zrd_idle;
  wire ak_l1_idle;
  wire ak_rebuild_done;
  wire ak_mrg_busy;
  wire ak_l1_busy;
  wire ak_l1_lag_limit;

  wire ak_xlt_idle;
  wire ak_com_idle;

  // Link front ends
  wire [AK_LINKS*FILL_W-1:0] ak_rx_fill;
  wire [AK_LINKS-1:0] ak_lrx_discard_evt;
  wire [AK_LINKS-1:0] ak_lrx_log_valid;
  wire [AK_LINKS*LOG_W-1:0] ak_lrx_log;
  wire [AK_LINKS-1:0] ak_link_idle;

  // Mask lookups and link beats
  wire [AK_LINKS-1:0] ak_mask_req;
  wire [AK_LINKS*AK_MASK_PORT_ADDR_W-1:0] ak_mask_addr;
  wire [AK_LINKS-1:0] ak_mask_gnt;
  wire [AK_LINKS-1:0] ak_mask_rvalid;
  wire [AK_LINKS*AK_MASK_WORD_W-1:0] ak_mask_rdata;
  wire [AK_LINKS-1:0] ak_mask_corr;
  wire [AK_LINKS-1:0] ak_mask_unc;
  wire ak_mask_flush;
  wire [AK_LINKS-1:0] ak_lb_valid;
  wire [AK_LINKS-1:0] ak_lb_ready;
  wire [AK_LINKS*AK_LBEAT_W-1:0] ak_lb_data;
  wire [AK_LINKS*MASKED_W-1:0] ak_clu_masked_evt;

  // Merger stream
  wire ak_mrg_valid;
  wire ak_mrg_ready;
  wire ak_mrg_clu_valid;
  wire [AK_CLU_W-1:0] ak_mrg_clu;
  wire ak_mrg_tick_valid;
  wire [AK_CN_W-1:0] ak_mrg_tick_cn;
  wire [AK_LINKS-1:0] ak_mrg_tick_mask;
  wire ak_mrg_tick_restart;
  wire ak_mrg_prog_valid;
  wire [AK_CN_W-1:0] ak_mrg_prog_cn;
  wire ak_mrg_tok_valid;
  wire [AK_TOK_W-1:0] ak_mrg_tok;
  wire ak_mrg_idle;
  wire ak_mrg_drop;

  // Translator stream
  wire ak_xlt_valid;
  wire ak_xlt_ready;
  wire ak_xlt_clu_valid;
  wire [AK_CLU_W-1:0] ak_xlt_clu;
  wire [TBL_DATA_W-1:0] ak_xlt_entry;
  wire [AK_ZONE_W-1:0] ak_xlt_zone;
  wire ak_xlt_tick_valid;
  wire [AK_CN_W-1:0] ak_xlt_tick_cn;
  wire [AK_LINKS-1:0] ak_xlt_tick_mask;
  wire ak_xlt_tick_restart;
  wire ak_xlt_prog_valid;
  wire [AK_CN_W-1:0] ak_xlt_prog_cn;
  wire ak_xlt_tok_valid;
  wire [AK_TOK_W-1:0] ak_xlt_tok;
  wire ak_xlt_sweep_done;
  wire ak_xlt_ecc_corr;
  wire ak_xlt_ecc_unc;
  wire ak_xlt_log_valid;
  wire [LOG_W-1:0] ak_xlt_log;

  // Centroid stream
  wire ak_com_valid;
  wire ak_com_ready;
  wire ak_com_hit_valid;
  wire [AK_HIT_W-1:0] ak_com_hit;
  wire ak_com_tick_valid;
  wire [AK_CN_W-1:0] ak_com_tick_cn;
  wire [AK_LINKS-1:0] ak_com_tick_mask;
  wire ak_com_tick_restart;
  wire ak_com_prog_valid;
  wire [AK_CN_W-1:0] ak_com_prog_cn;
  wire ak_com_tok_valid;
  wire [AK_TOK_W-1:0] ak_com_tok;

  // Store requester ports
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
  wire ak_sto_ecc_corr;
  wire ak_sto_ecc_unc;
  wire ak_sto_log_valid;
  wire [LOG_W-1:0] ak_sto_log;

  // Writer
  wire ak_desc_valid;
  wire ak_desc_ready;
  wire [AK_REC_W-1:0] ak_desc;
  wire [AK_CN_W-1:0] ak_desc_cn;
  wire ak_desc_resync;
  wire [AK_BANKS-1:0] ak_zrd_bank;
  wire [AK_BANKS-1:0] ak_l1_bank;
  wire ak_l1_dt_req;
  wire ak_l1_dt_we;
  wire [AK_CID_W-1:0] ak_l1_dt_idx;
  wire [AK_REC_W-1:0] ak_l1_dt_wdata;
  wire ak_l1_dt_ack;
  wire [AK_REC_W-1:0] ak_l1_dt_rdata;
  wire ak_l1_dt_corr;
  wire ak_l1_dt_unc;
  wire ak_l1_free_valid;
  wire ak_l1_free_ready;
  wire [AK_PAGE_W-1:0] ak_l1_free_head;
  wire [AK_PAGE_W-1:0] ak_l1_free_tail;
  wire ak_l1_free_quarantine;
  wire ak_l1_free_expire;
  wire [AK_CN_W-1:0] ak_l1_free_cn;
  wire [AK_COUNT_W-1:0] ak_l1_free_count;
  wire [AK_CN_W-1:0] ak_l1_expiry_cn;
  wire ak_l1_expiry_frozen;
  wire ak_wr_ready;
  wire [AK_CN_W-1:0] ak_wr_cn;
  wire ak_wr_closed_valid;
  wire [AK_CN_W-1:0] ak_wr_closed_cn;
  wire ak_store_peak_reset;
  wire [USED_W-1:0] ak_store_used;
  wire [USED_W-1:0] ak_store_retired;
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

  // Zone reader
  wire ak_zrd_done_valid;
  wire [AK_CN_W-1:0] ak_zrd_done_cn;
  wire ak_zrd_badlink_valid;
  wire ak_zrd_ecc_corr;
  wire ak_zrd_ecc_unc;
  wire ak_zrd_log_valid;
  wire [LOG_W-1:0] ak_zrd_log;

  // Monitor
  wire ak_mask_ready;
  wire [AK_BANKS-1:0] ak_mask_corr_evt;
  wire [AK_BANKS-1:0] ak_mask_unc_evt;
  wire ak_mask_log_valid;
  wire [LOG_W-1:0] ak_mask_log;
  wire ak_hmap_idle;
  wire ak_hmap_swap_evt;
  wire ak_hmap_drop_evt;
  wire ak_hmap_log_valid;
  wire [LOG_W-1:0] ak_hmap_log;
  wire ak_mon_tbl_ack;
  wire [TBL_DATA_W-1:0] ak_mon_tbl_rdata;
  wire ak_mon_tbl_corr;
  wire ak_mon_tbl_unc;

  // Trigger unit counters and log
  wire ak_l1_cnt_accept;
  wire ak_l1_cnt_lost;
  wire ak_l1_log_drop;
  wire ak_l1_cnt_event;
  wire [EVENT_FLAGS-1:0] ak_l1_cnt_flag;
  wire ak_l1_ecc_corr;
  wire ak_l1_ecc_unc;
  wire ak_l1_log_valid;
  wire [LOG_W-1:0] ak_l1_log;

  // Table port of the control unit
  wire [TBL_OWNERS-1:0] ak_tbl_req;
  wire ak_tbl_we;
  wire [TBL_SEL_W-1:0] ak_tbl_sel;
  wire [TBL_IDX_W-1:0] ak_tbl_idx;
  wire [TBL_DATA_W-1:0] ak_tbl_wdata;
  wire [TBL_OWNERS-1:0] ak_tbl_ack;
  wire [TBL_OWNERS*TBL_DATA_W-1:0] ak_tbl_rdata;
  wire [TBL_OWNERS-1:0] ak_tbl_corr;
  wire [TBL_OWNERS-1:0] ak_tbl_unc;

  // Counter events and error-log entries
  wire [GLOBAL_COUNTERS-1:0] ak_cnt_evt;
  wire [AK_ECC_SOURCES-1:0] ak_ecc_corr_evt;
  wire [AK_ECC_SOURCES-1:0] ak_ecc_unc_evt;
  wire [LINK_TOTAL-1:0] ak_link_evt;
  wire [LOG_PORTS-1:0] ak_log_valid;
  wire [LOG_PORTS*LOG_W-1:0] ak_log;

  // Outputs that nothing in the block reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AK_LINKS-1:0] ak_rx_locked;
  wire ak_swap_pending;
  wire [USED_W-1:0] ak_store_peak;
  wire [AK_CN_W-1:0] ak_cn;
  wire ak_resync_hold;
  wire ak_resync_close;
  wire ak_resync_rebuild;
  /* verilator lint_on UNUSEDSIGNAL */

  // Copies of the crossing and the resync levels
  // Each consumer group reads its own copy, loaded with the next value of the voted register in
  // the control unit, so a copy changes in the same cycle as the voted value and no voter drives
  // the logic of more than one unit. The keep stops synthesis from merging the copies.
  (* keep *) reg [AK_CN_W-1:0] mon_cn_q;
  (* keep *) reg [AK_CN_W-1:0] mrg_cn_q;
  (* keep *) reg [AK_CN_W-1:0] xlt_cn_q;
  (* keep *) reg [AK_CN_W-1:0] sto_cn_q;
  (* keep *) reg [AK_CN_W-1:0] l1_cn_q;
  (* keep *) reg mrg_hold_q;
  (* keep *) reg xlt_hold_q;
  (* keep *) reg com_hold_q;
  (* keep *) reg l1_hold_q;
  (* keep *) reg wr_close_q;
  (* keep *) reg wr_rebuild_q;
  (* keep *) reg zrd_close_q;
  (* keep *) reg zrd_finish_q;
  wire [AK_LINKS*AK_CN_W-1:0] link_cn;
  wire [AK_LINKS-1:0] link_hold;

  (* keep *) always @(posedge ak_clk or negedge ak_core_rst_n) begin
    if (!ak_core_rst_n) begin
      mon_cn_q <= {AK_CN_W{1'b0}};
      mrg_cn_q <= {AK_CN_W{1'b0}};
      xlt_cn_q <= {AK_CN_W{1'b0}};
      sto_cn_q <= {AK_CN_W{1'b0}};
      l1_cn_q <= {AK_CN_W{1'b0}};
      mrg_hold_q <= 1'b0;
      xlt_hold_q <= 1'b0;
      com_hold_q <= 1'b0;
      l1_hold_q <= 1'b0;
      wr_close_q <= 1'b0;
      wr_rebuild_q <= 1'b0;
      zrd_close_q <= 1'b0;
      zrd_finish_q <= 1'b0;
    end else begin
      mon_cn_q <= ak_cn_next;
      mrg_cn_q <= ak_cn_next;
      xlt_cn_q <= ak_cn_next;
      sto_cn_q <= ak_cn_next;
      l1_cn_q <= ak_cn_next;
      mrg_hold_q <= ak_resync_hold_next;
      xlt_hold_q <= ak_resync_hold_next;
      com_hold_q <= ak_resync_hold_next;
      l1_hold_q <= ak_resync_hold_next;
      wr_close_q <= ak_resync_close_next;
      wr_rebuild_q <= ak_resync_rebuild_next;
      zrd_close_q <= ak_resync_close_next;
      zrd_finish_q <= ak_resync_finish_next;
    end
  end

  genvar copy;
  generate
    for (copy = 0; copy < AK_LINKS; copy = copy + 1) begin : g_link_copy
      (* keep *) reg [AK_CN_W-1:0] cn_q;
      (* keep *) reg hold_q;

      (* keep *) always @(posedge ak_clk or negedge ak_core_rst_n) begin
        if (!ak_core_rst_n) begin
          cn_q <= {AK_CN_W{1'b0}};
          hold_q <= 1'b0;
        end else begin
          cn_q <= ak_cn_next;
          hold_q <= ak_resync_hold_next;
        end
      end

      assign link_cn[copy*AK_CN_W+:AK_CN_W] = cn_q;
      assign link_hold[copy] = hold_q;
    end
  endgenerate

  // Synchronize the reset release
  ak_rst_sync #(
      .COPIES(RESET_COPIES)
  ) u_rst_sync (
      .ak_clk(ak_clk),
      .ak_rst_async_n(ak_rst_n),
      .ak_rst_n(ak_unit_rst_n)
  );

  assign ak_core_rst_n = ak_unit_rst_n[RESET_TOP];

  // Control unit
  ak_csr #(
      .LOG_PORTS(LOG_PORTS)
  ) u_csr (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_CSR]),
      .ak_psel_i(ak_psel_i),
      .ak_penable_i(ak_penable_i),
      .ak_pwrite_i(ak_pwrite_i),
      .ak_paddr_i(ak_paddr_i),
      .ak_pwdata_i(ak_pwdata_i),
      .ak_pstrb_i(ak_pstrb_i),
      .ak_pprot_i(ak_pprot_i),
      .ak_prdata_o(ak_prdata_o),
      .ak_pready_o(ak_pready_o),
      .ak_pslverr_o(ak_pslverr_o),
      .ak_irq_o(ak_irq_o),
      .ak_busy_o(ak_busy_o),
      .ak_bx_strobe_i(ak_bx_strobe_i),
      .ak_bx_mark_i(ak_bx_mark_i),
      .ak_strobe(ak_strobe),
      .ak_cn(ak_cn),
      .ak_cn_next(ak_cn_next),
      .ak_ready(ak_ready),
      .ak_sweep_done(ak_sweep_done),
      .ak_cfg_link_enable(ak_cfg_link_enable),
      .ak_cfg_link_format(ak_cfg_link_format),
      .ak_cfg_hit_mode(ak_cfg_hit_mode),
      .ak_cfg_window(ak_cfg_window),
      .ak_cfg_latency(ak_cfg_latency),
      .ak_cfg_mrg_busy(ak_cfg_mrg_busy),
      .ak_cfg_l1_busy(ak_cfg_l1_busy),
      .ak_cfg_starve(ak_cfg_starve),
      .ak_cfg_mon_period(ak_cfg_mon_period),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_swap_req(ak_swap_req),
      .ak_swap_cn(ak_swap_cn),
      .ak_swap_done(ak_swap_done),
      .ak_resync_hold(ak_resync_hold),
      .ak_resync_close(ak_resync_close),
      .ak_resync_rebuild(ak_resync_rebuild),
      .ak_resync_restart(ak_resync_restart),
      .ak_resync_hold_next(ak_resync_hold_next),
      .ak_resync_close_next(ak_resync_close_next),
      .ak_resync_rebuild_next(ak_resync_rebuild_next),
      .ak_resync_finish_next(ak_resync_finish_next),
      .ak_front_idle(ak_front_idle),
      .ak_wr_idle(ak_wr_idle),
      .ak_zrd_idle(ak_zrd_idle),
      .ak_l1_idle(ak_l1_idle),
      .ak_rebuild_done(ak_rebuild_done),
      .ak_mrg_busy(ak_mrg_busy),
      .ak_l1_busy(ak_l1_busy),
      .ak_store_used(ak_store_used),
      .ak_retired(ak_store_retired),
      .ak_retired_evt(ak_wr_irq_retired),
      .ak_hmap_idle(ak_hmap_idle),
      .ak_hmap_swap_evt(ak_hmap_swap_evt),
      .ak_cnt_evt(ak_cnt_evt),
      .ak_late_evt(ak_mrg_drop),
      .ak_ecc_corr_evt(ak_ecc_corr_evt),
      .ak_ecc_unc_evt(ak_ecc_unc_evt),
      .ak_discard_evt(ak_lrx_discard_evt),
      .ak_masked_evt(ak_clu_masked_evt),
      .ak_link_evt(ak_link_evt),
      .ak_log_valid(ak_log_valid),
      .ak_log(ak_log),
      .ak_log_drop(ak_wr_log_drop),
      .ak_l1_log_drop(ak_l1_log_drop),
      .ak_tbl_req(ak_tbl_req),
      .ak_tbl_we(ak_tbl_we),
      .ak_tbl_sel(ak_tbl_sel),
      .ak_tbl_idx(ak_tbl_idx),
      .ak_tbl_wdata(ak_tbl_wdata),
      .ak_tbl_ack(ak_tbl_ack),
      .ak_tbl_rdata(ak_tbl_rdata),
      .ak_tbl_corr(ak_tbl_corr),
      .ak_tbl_unc(ak_tbl_unc)
  );

  // Link front ends
  genvar link;
  generate
    for (link = 0; link < AK_LINKS; link = link + 1) begin : u_front
      ak_link #(
          .LINK(link)
      ) u_link (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_unit_rst_n[RESET_LINK+link]),
          .ak_cn(link_cn[link*AK_CN_W+:AK_CN_W]),
          .ak_link_data(ak_link_data_i[link*AK_WORD_W+:AK_WORD_W]),
          .ak_link_valid(ak_link_valid_i[link]),
          .ak_cfg_enable(ak_cfg_link_enable[link]),
          .ak_cfg_format(ak_cfg_link_format[link]),
          .ak_cfg_group(ak_cfg_hit_mode[link]),
          .ak_ready(ak_link_open),
          .ak_resync_hold(link_hold[link]),
          .ak_resync_restart(ak_resync_restart),
          .ak_mask_req(ak_mask_req[link]),
          .ak_mask_addr(ak_mask_addr[link*AK_MASK_PORT_ADDR_W+:AK_MASK_PORT_ADDR_W]),
          .ak_mask_gnt(ak_mask_gnt[link]),
          .ak_mask_rvalid(ak_mask_rvalid[link]),
          .ak_mask_rdata(ak_mask_rdata[link*AK_MASK_WORD_W+:AK_MASK_WORD_W]),
          .ak_mask_corr(ak_mask_corr[link]),
          .ak_mask_unc(ak_mask_unc[link]),
          .ak_mask_flush(ak_mask_flush),
          .ak_lb_valid(ak_lb_valid[link]),
          .ak_lb_ready(ak_lb_ready[link]),
          .ak_lb_data(ak_lb_data[link*AK_LBEAT_W+:AK_LBEAT_W]),
          .ak_rx_fill(ak_rx_fill[link*FILL_W+:FILL_W]),
          .ak_rx_locked(ak_rx_locked[link]),
          .ak_link_evt(ak_link_evt[link*LINK_COUNTERS+:LINK_COUNTERS]),
          .ak_discard_evt(ak_lrx_discard_evt[link]),
          .ak_masked_evt(ak_clu_masked_evt[link*MASKED_W+:MASKED_W]),
          .ak_log_valid(ak_lrx_log_valid[link]),
          .ak_log(ak_lrx_log[link*LOG_W+:LOG_W]),
          .ak_link_idle(ak_link_idle[link])
      );
    end
  endgenerate

  // Noisy-pixel mask and hit map
  ak_mon u_mon (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_MON]),
      .ak_strobe(ak_strobe),
      .ak_cn(mon_cn_q),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_cfg_mon_period(ak_cfg_mon_period),
      .ak_mask_req(ak_mask_req),
      .ak_mask_addr(ak_mask_addr),
      .ak_mask_gnt(ak_mask_gnt),
      .ak_mask_rvalid(ak_mask_rvalid),
      .ak_mask_rdata(ak_mask_rdata),
      .ak_mask_corr(ak_mask_corr),
      .ak_mask_unc(ak_mask_unc),
      .ak_mask_flush(ak_mask_flush),
      .ak_mrg_valid(ak_mrg_valid),
      .ak_mrg_ready(ak_mrg_ready),
      .ak_mrg_clu_valid(ak_mrg_clu_valid),
      .ak_mrg_clu(ak_mrg_clu),
      .ak_tbl_req(ak_tbl_req[OWNER_MASK] || ak_tbl_req[OWNER_HMAP]),
      .ak_tbl_we(ak_tbl_we),
      .ak_tbl_sel(ak_tbl_sel),
      .ak_tbl_idx(ak_tbl_idx),
      .ak_tbl_wdata(ak_tbl_wdata),
      .ak_tbl_ack(ak_mon_tbl_ack),
      .ak_tbl_rdata(ak_mon_tbl_rdata),
      .ak_tbl_corr(ak_mon_tbl_corr),
      .ak_tbl_unc(ak_mon_tbl_unc),
      .ak_mask_ready(ak_mask_ready),
      .ak_mask_corr_evt(ak_mask_corr_evt),
      .ak_mask_unc_evt(ak_mask_unc_evt),
      .ak_mask_log_valid(ak_mask_log_valid),
      .ak_mask_log(ak_mask_log),
      .ak_hmap_idle(ak_hmap_idle),
      .ak_hmap_swap_evt(ak_hmap_swap_evt),
      .ak_hmap_drop_evt(ak_hmap_drop_evt),
      .ak_hmap_log_valid(ak_hmap_log_valid),
      .ak_hmap_log(ak_hmap_log)
  );

  // Merger
  ak_mrg #(
      .HEAD_AGE_MAX(HEAD_AGE_MAX)
  ) u_mrg (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_MRG]),
      .ak_lb_valid(ak_lb_valid),
      .ak_lb_ready(ak_lb_ready),
      .ak_lb_data(ak_lb_data),
      .ak_strobe(ak_strobe),
      .ak_cn(mrg_cn_q),
      .ak_cfg_window(ak_cfg_window),
      .ak_cfg_link_enable(ak_cfg_link_enable),
      .ak_resync_restart(ak_resync_restart),
      .ak_resync_hold(mrg_hold_q),
      .ak_rx_fill(ak_rx_fill),
      .ak_cfg_mrg_busy(ak_cfg_mrg_busy),
      .ak_mrg_busy(ak_mrg_busy),
      .ak_mrg_valid(ak_mrg_valid),
      .ak_mrg_ready(ak_mrg_ready),
      .ak_mrg_clu_valid(ak_mrg_clu_valid),
      .ak_mrg_clu(ak_mrg_clu),
      .ak_mrg_tick_valid(ak_mrg_tick_valid),
      .ak_mrg_tick_cn(ak_mrg_tick_cn),
      .ak_mrg_tick_mask(ak_mrg_tick_mask),
      .ak_mrg_tick_restart(ak_mrg_tick_restart),
      .ak_mrg_prog_valid(ak_mrg_prog_valid),
      .ak_mrg_prog_cn(ak_mrg_prog_cn),
      .ak_mrg_tok_valid(ak_mrg_tok_valid),
      .ak_mrg_tok(ak_mrg_tok),
      .ak_mrg_drop(ak_mrg_drop),
      .ak_mrg_idle(ak_mrg_idle)
  );

  // Translator
  ak_xlt u_xlt (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_XLT]),
      .ak_cn(xlt_cn_q),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_resync_hold(xlt_hold_q),
      .ak_mrg_valid(ak_mrg_valid),
      .ak_mrg_ready(ak_mrg_ready),
      .ak_mrg_clu_valid(ak_mrg_clu_valid),
      .ak_mrg_clu(ak_mrg_clu),
      .ak_mrg_tick_valid(ak_mrg_tick_valid),
      .ak_mrg_tick_cn(ak_mrg_tick_cn),
      .ak_mrg_tick_mask(ak_mrg_tick_mask),
      .ak_mrg_tick_restart(ak_mrg_tick_restart),
      .ak_mrg_prog_valid(ak_mrg_prog_valid),
      .ak_mrg_prog_cn(ak_mrg_prog_cn),
      .ak_mrg_tok_valid(ak_mrg_tok_valid),
      .ak_mrg_tok(ak_mrg_tok),
      .ak_xlt_valid(ak_xlt_valid),
      .ak_xlt_ready(ak_xlt_ready),
      .ak_xlt_clu_valid(ak_xlt_clu_valid),
      .ak_xlt_clu(ak_xlt_clu),
      .ak_xlt_entry(ak_xlt_entry),
      .ak_xlt_zone(ak_xlt_zone),
      .ak_xlt_tick_valid(ak_xlt_tick_valid),
      .ak_xlt_tick_cn(ak_xlt_tick_cn),
      .ak_xlt_tick_mask(ak_xlt_tick_mask),
      .ak_xlt_tick_restart(ak_xlt_tick_restart),
      .ak_xlt_prog_valid(ak_xlt_prog_valid),
      .ak_xlt_prog_cn(ak_xlt_prog_cn),
      .ak_xlt_tok_valid(ak_xlt_tok_valid),
      .ak_xlt_tok(ak_xlt_tok),
      .ak_swap_req(ak_swap_req),
      .ak_swap_cn(ak_swap_cn),
      .ak_swap_pending(ak_swap_pending),
      .ak_swap_done(ak_swap_done),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_lag_limit(ak_l1_lag_limit),
      .ak_tbl_req(ak_tbl_req[OWNER_XLT]),
      .ak_tbl_we(ak_tbl_we),
      .ak_tbl_sel(ak_tbl_sel),
      .ak_tbl_idx(ak_tbl_idx),
      .ak_tbl_wdata(ak_tbl_wdata),
      .ak_tbl_ack(ak_tbl_ack[OWNER_XLT]),
      .ak_tbl_rdata(ak_tbl_rdata[OWNER_XLT*TBL_DATA_W+:TBL_DATA_W]),
      .ak_tbl_corr(ak_tbl_corr[OWNER_XLT]),
      .ak_tbl_unc(ak_tbl_unc[OWNER_XLT]),
      .ak_xlt_sweep_done(ak_xlt_sweep_done),
      .ak_xlt_ecc_corr(ak_xlt_ecc_corr),
      .ak_xlt_ecc_unc(ak_xlt_ecc_unc),
      .ak_xlt_log_valid(ak_xlt_log_valid),
      .ak_xlt_log(ak_xlt_log),
      .ak_xlt_idle(ak_xlt_idle)
  );

  // Centroid
  ak_com u_com (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_COM]),
      .ak_resync_hold(com_hold_q),
      .ak_xlt_valid(ak_xlt_valid),
      .ak_xlt_ready(ak_xlt_ready),
      .ak_xlt_clu_valid(ak_xlt_clu_valid),
      .ak_xlt_clu(ak_xlt_clu),
      .ak_xlt_entry(ak_xlt_entry),
      .ak_xlt_zone(ak_xlt_zone),
      .ak_xlt_tick_valid(ak_xlt_tick_valid),
      .ak_xlt_tick_cn(ak_xlt_tick_cn),
      .ak_xlt_tick_mask(ak_xlt_tick_mask),
      .ak_xlt_tick_restart(ak_xlt_tick_restart),
      .ak_xlt_prog_valid(ak_xlt_prog_valid),
      .ak_xlt_prog_cn(ak_xlt_prog_cn),
      .ak_xlt_tok_valid(ak_xlt_tok_valid),
      .ak_xlt_tok(ak_xlt_tok),
      .ak_com_valid(ak_com_valid),
      .ak_com_ready(ak_com_ready),
      .ak_com_hit_valid(ak_com_hit_valid),
      .ak_com_hit(ak_com_hit),
      .ak_com_tick_valid(ak_com_tick_valid),
      .ak_com_tick_cn(ak_com_tick_cn),
      .ak_com_tick_mask(ak_com_tick_mask),
      .ak_com_tick_restart(ak_com_tick_restart),
      .ak_com_prog_valid(ak_com_prog_valid),
      .ak_com_prog_cn(ak_com_prog_cn),
      .ak_com_tok_valid(ak_com_tok_valid),
      .ak_com_tok(ak_com_tok),
      .ak_com_idle(ak_com_idle)
  );

  // Store writer
  ak_wr u_wr (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_WR]),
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
      .ak_com_tick_restart(ak_com_tick_restart),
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
      .ak_l1_dt_we(ak_l1_dt_we),
      .ak_l1_dt_idx(ak_l1_dt_idx),
      .ak_l1_dt_wdata(ak_l1_dt_wdata),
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
      .ak_tbl_req(ak_tbl_req[OWNER_DESC]),
      .ak_tbl_we(ak_tbl_we),
      .ak_tbl_sel(ak_tbl_sel),
      .ak_tbl_idx(ak_tbl_idx),
      .ak_tbl_wdata(ak_tbl_wdata),
      .ak_tbl_ack(ak_tbl_ack[OWNER_DESC]),
      .ak_tbl_rdata(ak_tbl_rdata[OWNER_DESC*TBL_DATA_W+:TBL_DATA_W]),
      .ak_tbl_corr(ak_tbl_corr[OWNER_DESC]),
      .ak_tbl_unc(ak_tbl_unc[OWNER_DESC]),
      .ak_resync_close(wr_close_q),
      .ak_resync_rebuild(wr_rebuild_q),
      .ak_resync_restart(ak_resync_restart),
      .ak_rebuild_done(ak_rebuild_done),
      .ak_wr_idle(ak_wr_idle),
      .ak_wr_ready(ak_wr_ready),
      .ak_wr_cn(ak_wr_cn),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_store_peak_reset(ak_store_peak_reset),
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
  ak_sto u_sto (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_STO]),
      .ak_cn(sto_cn_q),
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

  // Zone reader
  ak_zrd u_zrd (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_ZRD]),
      .ak_desc_valid(ak_desc_valid),
      .ak_desc_ready(ak_desc_ready),
      .ak_desc(ak_desc),
      .ak_desc_cn(ak_desc_cn),
      .ak_desc_resync(ak_desc_resync),
      .ak_zrd_req(ak_zrd_req),
      .ak_zrd_we(ak_zrd_we),
      .ak_zrd_addr(ak_zrd_addr),
      .ak_zrd_wdata(ak_zrd_wdata),
      .ak_zrd_gnt(ak_zrd_gnt),
      .ak_zrd_rvalid(ak_zrd_rvalid),
      .ak_zrd_rdata(ak_zrd_rdata),
      .ak_zrd_corr(ak_zrd_corr),
      .ak_zrd_unc(ak_zrd_unc),
      .ak_zone_tvalid(ak_zone_tvalid_o),
      .ak_zone_tready(ak_zone_tready_i),
      .ak_zone_tdata(ak_zone_tdata_o),
      .ak_zone_tlast(ak_zone_tlast_o),
      .ak_zrd_bank(ak_zrd_bank),
      .ak_zrd_done_valid(ak_zrd_done_valid),
      .ak_zrd_done_cn(ak_zrd_done_cn),
      .ak_zrd_badlink_valid(ak_zrd_badlink_valid),
      .ak_zrd_ecc_corr(ak_zrd_ecc_corr),
      .ak_zrd_ecc_unc(ak_zrd_ecc_unc),
      .ak_zrd_log_valid(ak_zrd_log_valid),
      .ak_zrd_log(ak_zrd_log),
      .ak_resync_close(zrd_close_q),
      .ak_resync_finish(zrd_finish_q),
      .ak_zrd_idle(ak_zrd_idle)
  );

  // Trigger unit
  ak_l1 u_l1 (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_unit_rst_n[RESET_L1]),
      .ak_l1a_valid(ak_l1a_valid_i),
      .ak_l1a_crossing(ak_l1a_crossing_i),
      .ak_cn(l1_cn_q),
      .ak_strobe(ak_strobe),
      .ak_ready(ak_ready),
      .ak_cfg_latency(ak_cfg_latency),
      .ak_cfg_l1_busy(ak_cfg_l1_busy),
      .ak_resync_hold(l1_hold_q),
      .ak_resync_restart(ak_resync_restart),
      .ak_wr_cn(ak_wr_cn),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_zrd_done_valid(ak_zrd_done_valid),
      .ak_zrd_done_cn(ak_zrd_done_cn),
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
      .ak_ro_tvalid(ak_ro_tvalid_o),
      .ak_ro_tready(ak_ro_tready_i),
      .ak_ro_tdata(ak_ro_tdata_o),
      .ak_ro_tlast(ak_ro_tlast_o),
      .ak_l1_busy(ak_l1_busy),
      .ak_l1_lag_limit(ak_l1_lag_limit),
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

  // The trigger unit only reads descriptors
  assign ak_l1_dt_we = 1'b0;
  assign ak_l1_dt_wdata = {AK_REC_W{1'b0}};

  // Return the table ports, the monitor answering for the mask and the hit map
  assign ak_tbl_ack[OWNER_MASK] = ak_mon_tbl_ack;
  assign ak_tbl_ack[OWNER_HMAP] = ak_mon_tbl_ack;
  assign ak_tbl_rdata[OWNER_MASK*TBL_DATA_W+:TBL_DATA_W] = ak_mon_tbl_rdata;
  assign ak_tbl_rdata[OWNER_HMAP*TBL_DATA_W+:TBL_DATA_W] = ak_mon_tbl_rdata;
  assign ak_tbl_corr[OWNER_MASK] = ak_mon_tbl_corr;
  assign ak_tbl_corr[OWNER_HMAP] = ak_mon_tbl_corr;
  assign ak_tbl_unc[OWNER_MASK] = ak_mon_tbl_unc;
  assign ak_tbl_unc[OWNER_HMAP] = ak_mon_tbl_unc;

  // Open the links at the edge AK_SWEEP_CYCLES after the release edge
  // The receivers take this count instead of ak_ready, which follows the
  // store sweep a few cycles later.
  reg [OPEN_W-1:0] open_count_q;

  always @(posedge ak_clk or negedge ak_core_rst_n) begin
    if (!ak_core_rst_n) begin
      open_count_q <= {OPEN_W{1'b0}};
      ak_link_open <= 1'b0;
    end else if (!ak_link_open) begin
      open_count_q <= open_count_q + 1'b1;
      ak_link_open <= open_count_q == OPEN_DONE;
    end
  end

  // Report the sweeps per table owner; the hit map holds no protected memory
  assign ak_sweep_done[OWNER_XLT] = ak_xlt_sweep_done;
  assign ak_sweep_done[OWNER_MASK] = ak_mask_ready;
  assign ak_sweep_done[OWNER_HMAP] = 1'b1;
  assign ak_sweep_done[OWNER_DESC] = ak_wr_ready;

  // The control unit keeps STORE_PEAK itself
  assign ak_store_peak_reset = 1'b0;

  // Front end drain, from the units' own idle states
  assign ak_front_idle = mrg_hold_q && (&ak_link_idle) && ak_mrg_idle && ak_xlt_idle &&
      ak_com_idle;

  // Collect the global counters, the control unit adding up several sources
  assign ak_cnt_evt[CNT_FLAG+:AK_DESC_FLAGS_W] = ak_wr_cnt_flags;
  assign ak_cnt_evt[CNT_FLAG+AK_FLAG_TRIG_OVERFLOW+:EVENT_FLAGS] = ak_l1_cnt_flag;
  assign ak_cnt_evt[CNT_LATE] = ak_wr_cnt_late;
  assign ak_cnt_evt[CNT_FULL] = ak_wr_cnt_full;
  assign ak_cnt_evt[CNT_ECC_CORR] = 1'b0;
  assign ak_cnt_evt[CNT_ECC_UNC] = 1'b0;
  assign ak_cnt_evt[CNT_ACCEPTS] = ak_l1_cnt_accept;
  assign ak_cnt_evt[CNT_EVENTS] = ak_l1_cnt_event;
  assign ak_cnt_evt[CNT_HMAP_DROPS] = ak_hmap_drop_evt;
  assign ak_cnt_evt[CNT_SWEEP_DISCARDS] = 1'b0;
  assign ak_cnt_evt[CNT_MASKED] = 1'b0;
  assign ak_ecc_corr_evt = {
    ak_mask_corr_evt,
    ak_l1_ecc_corr,
    ak_zrd_ecc_corr,
    ak_sto_ecc_corr,
    ak_wr_ecc_corr,
    ak_xlt_ecc_corr
  };
  assign ak_ecc_unc_evt = {
    ak_mask_unc_evt, ak_l1_ecc_unc, ak_zrd_ecc_unc, ak_sto_ecc_unc, ak_wr_ecc_unc, ak_xlt_ecc_unc
  };
  assign ak_cnt_evt[CNT_CLUSTERS] = ak_wr_cnt_clusters;
  assign ak_cnt_evt[CNT_CLOSED] = ak_wr_cnt_closed;
  assign ak_cnt_evt[CNT_ACCEPTS_LOST] = ak_l1_cnt_lost;

  // Collect the error-log entries
  assign ak_log_valid = {
    ak_l1_log_valid,
    ak_zrd_log_valid,
    ak_sto_log_valid,
    ak_wr_log_valid,
    ak_xlt_log_valid,
    ak_hmap_log_valid,
    ak_mask_log_valid,
    ak_lrx_log_valid
  };
  assign ak_log = {
    ak_l1_log, ak_zrd_log, ak_sto_log, ak_wr_log, ak_xlt_log, ak_hmap_log, ak_mask_log, ak_lrx_log
  };

endmodule
