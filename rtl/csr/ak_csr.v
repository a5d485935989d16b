// Control unit
module ak_csr (
    ak_clk,
    ak_rst_n,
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
    ak_irq_o,
    ak_busy_o,
    ak_bx_strobe_i,
    ak_bx_mark_i,
    ak_strobe,
    ak_cn,
    ak_cn_next,
    ak_ready,
    ak_sweep_done,
    ak_cfg_link_enable,
    ak_cfg_link_format,
    ak_cfg_hit_mode,
    ak_cfg_window,
    ak_cfg_latency,
    ak_cfg_mrg_busy,
    ak_cfg_l1_busy,
    ak_cfg_starve,
    ak_cfg_mon_period,
    ak_cfg_scrub_enable,
    ak_cfg_scrub_interval,
    ak_swap_req,
    ak_swap_cn,
    ak_swap_done,
    ak_resync_hold,
    ak_resync_close,
    ak_resync_rebuild,
    ak_resync_restart,
    ak_resync_hold_next,
    ak_resync_close_next,
    ak_resync_rebuild_next,
    ak_resync_finish_next,
    ak_front_idle,
    ak_wr_idle,
    ak_zrd_idle,
    ak_l1_idle,
    ak_rebuild_done,
    ak_mrg_busy,
    ak_l1_busy,
    ak_store_used,
    ak_retired,
    ak_retired_evt,
    ak_hmap_idle,
    ak_hmap_swap_evt,
    ak_cnt_evt,
    ak_late_evt,
    ak_ecc_corr_evt,
    ak_ecc_unc_evt,
    ak_discard_evt,
    ak_masked_evt,
    ak_link_evt,
    ak_log_valid,
    ak_log,
    ak_log_drop,
    ak_l1_log_drop,
    ak_tbl_req,
    ak_tbl_we,
    ak_tbl_sel,
    ak_tbl_idx,
    ak_tbl_wdata,
    ak_tbl_ack,
    ak_tbl_rdata,
    ak_tbl_corr,
    ak_tbl_unc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_csr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LOG_PORTS = 24;
  // Writer port of ak_log, behind the links, the mask, the hit map and the translator
  parameter integer LOG_WR_PORT = AK_LINKS + 3;
  // Width of each per-link counter
  parameter integer LINK_COUNT_W = 32;

  localparam integer LOG_W = 38;
  localparam integer LOG_QUEUES = LOG_PORTS + 1;
  localparam integer SWEEP_UNITS = 4;
  localparam integer TBL_OWNERS = 4;
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam integer TBL_DATA_W = 64;
  localparam integer GLOBAL_COUNTERS = AK_GLOBAL_COUNTERS;
  localparam integer LINK_TOTAL = AK_LINKS * 8;
  localparam integer CFG_REGS = 12;
  localparam integer IRQ_W = 6;
  localparam integer USED_W = 13;
  localparam integer CNT_INC_W = AK_CNT_INC_W;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_psel_i;
  // The access phase always follows the setup phase, so PENABLE carries nothing new
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ak_penable_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ak_pwrite_i;
  input wire [15:0] ak_paddr_i;
  input wire [31:0] ak_pwdata_i;
  input wire [3:0] ak_pstrb_i;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] ak_pprot_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [31:0] ak_prdata_o;
  output wire ak_pready_o;
  output wire ak_pslverr_o;
  output wire ak_irq_o;
  output wire ak_busy_o;
  input wire ak_bx_strobe_i;
  input wire ak_bx_mark_i;
  output wire ak_strobe;
  output wire [AK_CN_W-1:0] ak_cn;
  output wire [AK_CN_W-1:0] ak_cn_next;
  output reg ak_ready;
  input wire [SWEEP_UNITS-1:0] ak_sweep_done;
  output wire [AK_LINKS-1:0] ak_cfg_link_enable;
  output wire [AK_LINKS-1:0] ak_cfg_link_format;
  output wire [AK_LINKS-1:0] ak_cfg_hit_mode;
  output wire [AK_WINDOW_W-1:0] ak_cfg_window;
  output wire [AK_LATENCY_W-1:0] ak_cfg_latency;
  output wire [6:0] ak_cfg_mrg_busy;
  output wire [5:0] ak_cfg_l1_busy;
  output wire [7:0] ak_cfg_starve;
  output wire [15:0] ak_cfg_mon_period;
  output wire ak_cfg_scrub_enable;
  output wire [15:0] ak_cfg_scrub_interval;
  output reg ak_swap_req;
  output wire [AK_CN_W-1:0] ak_swap_cn;
  input wire ak_swap_done;
  output wire ak_resync_hold;
  output wire ak_resync_close;
  output wire ak_resync_rebuild;
  output wire ak_resync_restart;
  output wire ak_resync_hold_next;
  output wire ak_resync_close_next;
  output wire ak_resync_rebuild_next;
  output wire ak_resync_finish_next;
  input wire ak_front_idle;
  input wire ak_wr_idle;
  input wire ak_zrd_idle;
  input wire ak_l1_idle;
  input wire ak_rebuild_done;
  input wire ak_mrg_busy;
  input wire ak_l1_busy;
  input wire [USED_W-1:0] ak_store_used;
  input wire [USED_W-1:0] ak_retired;
  input wire ak_retired_evt;
  input wire ak_hmap_idle;
  input wire ak_hmap_swap_evt;
  input wire [GLOBAL_COUNTERS-1:0] ak_cnt_evt;
  input wire ak_late_evt;
  input wire [AK_ECC_SOURCES-1:0] ak_ecc_corr_evt;
  input wire [AK_ECC_SOURCES-1:0] ak_ecc_unc_evt;
  input wire [AK_LINKS-1:0] ak_discard_evt;
  input wire [AK_LINKS*AK_MASKED_W-1:0] ak_masked_evt;
  input wire [LINK_TOTAL-1:0] ak_link_evt;
  input wire [LOG_PORTS-1:0] ak_log_valid;
  input wire [LOG_PORTS*LOG_W-1:0] ak_log;
  input wire [AK_WR_LOG_DROP_W-1:0] ak_log_drop;
  input wire ak_l1_log_drop;
  output wire [TBL_OWNERS-1:0] ak_tbl_req;
  output wire ak_tbl_we;
  output wire [TBL_SEL_W-1:0] ak_tbl_sel;
  output wire [TBL_IDX_W-1:0] ak_tbl_idx;
  output wire [TBL_DATA_W-1:0] ak_tbl_wdata;
  input wire [TBL_OWNERS-1:0] ak_tbl_ack;
  input wire [TBL_OWNERS*TBL_DATA_W-1:0] ak_tbl_rdata;
  input wire [TBL_OWNERS-1:0] ak_tbl_corr;
  input wire [TBL_OWNERS-1:0] ak_tbl_unc;

  // Status registers
  reg [IRQ_W-1:0] irq_status_q;
  reg [USED_W-1:0] store_peak_q;
  reg tmr_evt_q;
  reg [15:0] tmr_addr_q;
  reg retired_seen_q;

  wire [IRQ_W-1:0] irq_enable;
  wire swap_pending;
  wire resync_busy;
  wire resync_wait_mark;
  wire cfg_mismatch;
  wire [15:0] cfg_mismatch_addr;
  wire state_mismatch;
  wire cn_mismatch;
  wire [31:0] global_rdata;
  wire [31:0] link_rdata;
  wire [15:0] tmr_errors;
  wire [15:0] hmap_swaps;
  wire counter_saturate;
  wire [LOG_W-1:0] log_head;
  wire [5:0] log_fill;
  wire [15:0] log_lost;
  wire log_evt;

  // Apply a completed transfer
  wire write_commit;
  wire [15:0] addr_q;
  wire [31:0] wdata_q;
  wire log_pop;
  wire [4:0] global_idx;
  wire ctrl_commit = write_commit && (addr_q == AK_REG_CTRL);
  wire resync_start = ctrl_commit && wdata_q[AK_CTRL_RESYNC];
  wire swap_start = ctrl_commit && wdata_q[AK_CTRL_SWAP];
  wire errlog_clear = ctrl_commit && wdata_q[AK_CTRL_ERRLOG_CLEAR];
  wire counter_clear = ctrl_commit && wdata_q[AK_CTRL_COUNTER_CLEAR];

  wire [CFG_REGS-1:0] cfg_write;
  assign cfg_write[0]  = write_commit && (addr_q == AK_REG_LINK_ENABLE);
  assign cfg_write[1]  = write_commit && (addr_q == AK_REG_LINK_FORMAT);
  assign cfg_write[2]  = write_commit && (addr_q == AK_REG_HIT_MODE);
  assign cfg_write[3]  = write_commit && (addr_q == AK_REG_WINDOW);
  assign cfg_write[4]  = write_commit && (addr_q == AK_REG_LATENCY);
  assign cfg_write[5]  = write_commit && (addr_q == AK_REG_MRG_BUSY_THRESH);
  assign cfg_write[6]  = write_commit && (addr_q == AK_REG_L1_BUSY_THRESH);
  assign cfg_write[7]  = write_commit && (addr_q == AK_REG_STARVE_LIMIT);
  assign cfg_write[8]  = write_commit && (addr_q == AK_REG_MON_PERIOD);
  assign cfg_write[9]  = write_commit && (addr_q == AK_REG_SCRUB);
  assign cfg_write[10] = write_commit && (addr_q == AK_REG_XLT_SWAP_CN);
  assign cfg_write[11] = write_commit && (addr_q == AK_REG_IRQ_ENABLE);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_swap_req <= 1'b0;
    end else begin
      ak_swap_req <= swap_start;
    end
  end

  ak_csr_apb u_apb (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_psel_i(ak_psel_i),
      .ak_pwrite_i(ak_pwrite_i),
      .ak_paddr_i(ak_paddr_i),
      .ak_pwdata_i(ak_pwdata_i),
      .ak_pstrb_i(ak_pstrb_i),
      .ak_prdata_o(ak_prdata_o),
      .ak_pready_o(ak_pready_o),
      .ak_pslverr_o(ak_pslverr_o),
      .ak_ready(ak_ready),
      .ak_busy(ak_busy_o),
      .ak_mrg_busy(ak_mrg_busy),
      .ak_l1_busy(ak_l1_busy),
      .ak_resync_busy(resync_busy),
      .ak_wait_mark(resync_wait_mark),
      .ak_swap_pending(swap_pending),
      .ak_cn(ak_cn),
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
      .ak_cfg_swap_cn(ak_swap_cn),
      .ak_cfg_irq_enable(irq_enable),
      .ak_irq_status(irq_status_q),
      .ak_store_used(ak_store_used),
      .ak_store_peak(store_peak_q),
      .ak_retired(ak_retired),
      .ak_retired_seen(retired_seen_q),
      .ak_tmr_errors(tmr_errors),
      .ak_hmap_idle(ak_hmap_idle),
      .ak_hmap_swaps(hmap_swaps),
      .ak_log_head(log_head),
      .ak_log_fill(log_fill),
      .ak_log_lost(log_lost),
      .ak_global_idx(global_idx),
      .ak_global_rdata(global_rdata),
      .ak_link_rdata(link_rdata),
      .ak_write_commit(write_commit),
      .ak_addr_q(addr_q),
      .ak_wdata_q(wdata_q),
      .ak_log_pop(log_pop),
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

  // Interrupts, a set winning over a clear
  wire [IRQ_W-1:0] irq_clear = (write_commit && (addr_q == AK_REG_IRQ_STATUS)) ?
      wdata_q[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_set;
  assign irq_set[AK_IRQ_ERRLOG] = log_evt;
  assign irq_set[AK_IRQ_COUNTER] = counter_saturate;
  assign irq_set[AK_IRQ_RETIRED] = ak_retired_evt;
  assign irq_set[AK_IRQ_RESYNC_DONE] = ak_resync_restart;
  assign irq_set[AK_IRQ_SWAP_DONE] = ak_swap_done;
  assign irq_set[AK_IRQ_TMR] = tmr_evt_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign ak_irq_o  = ((irq_status_q & irq_enable) != {IRQ_W{1'b0}});

  // Trigger busy, high in reset because the sweep has not run
  assign ak_busy_o = !ak_ready || resync_busy || ak_mrg_busy || ak_l1_busy;

  // Sweep, peak and TMR reports
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_ready <= 1'b0;
      store_peak_q <= {USED_W{1'b0}};
      tmr_evt_q <= 1'b0;
      tmr_addr_q <= 16'h0000;
      retired_seen_q <= 1'b0;
    end else begin
      ak_ready <= ak_ready || (&ak_sweep_done);
      if ((write_commit && (addr_q == AK_REG_STORE_PEAK)) || (ak_store_used > store_peak_q)) begin
        store_peak_q <= ak_store_used;
      end
      tmr_evt_q <= cfg_mismatch || state_mismatch || cn_mismatch;

      // Keep STATUS.RETIRED set by a quarantine that adds no page, until the rebuild has run
      retired_seen_q <= (retired_seen_q && !(ak_resync_rebuild && ak_rebuild_done)) || ak_retired_evt;
      tmr_addr_q <= cfg_mismatch ? cfg_mismatch_addr : state_mismatch ? AK_REG_STATUS :
          AK_REG_CROSSING;
    end
  end

  ak_csr_cfg u_cfg (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_write(cfg_write),
      .ak_wdata(wdata_q),
      .ak_swap_start(swap_start),
      .ak_swap_done(ak_swap_done),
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
      .ak_cfg_swap_cn(ak_swap_cn),
      .ak_cfg_irq_enable(irq_enable),
      .ak_swap_pending(swap_pending),
      .ak_mismatch(cfg_mismatch),
      .ak_mismatch_addr(cfg_mismatch_addr)
  );

  ak_csr_resync u_resync (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_bx_strobe_i(ak_bx_strobe_i),
      .ak_bx_mark_i(ak_bx_mark_i),
      .ak_start(resync_start),
      .ak_front_idle(ak_front_idle),
      .ak_wr_idle(ak_wr_idle),
      .ak_zrd_idle(ak_zrd_idle),
      .ak_l1_idle(ak_l1_idle),
      .ak_rebuild_done(ak_rebuild_done),
      .ak_strobe(ak_strobe),
      .ak_cn(ak_cn),
      .ak_cn_next(ak_cn_next),
      .ak_resync_hold(ak_resync_hold),
      .ak_resync_close(ak_resync_close),
      .ak_resync_rebuild(ak_resync_rebuild),
      .ak_resync_restart(ak_resync_restart),
      .ak_hold_next(ak_resync_hold_next),
      .ak_close_next(ak_resync_close_next),
      .ak_rebuild_next(ak_resync_rebuild_next),
      .ak_finish_next(ak_resync_finish_next),
      .ak_busy(resync_busy),
      .ak_wait_mark(resync_wait_mark),
      .ak_state_mismatch(state_mismatch),
      .ak_cn_mismatch(cn_mismatch)
  );

  // Sum the events of counters with several sources
  // LATE_HITS counts the writer's late hits and the merger's drops at its head age limit.
  localparam integer CNT_LATE = 13;
  wire [CNT_INC_W-1:0] late_inc;
  wire [CNT_INC_W-1:0] ecc_corr_inc;
  wire [CNT_INC_W-1:0] ecc_unc_inc;
  wire [CNT_INC_W-1:0] discard_inc;
  wire [CNT_INC_W-1:0] masked_inc;

  ak_csr_sum #(
      .COUNT(2),
      .IN_W (1),
      .OUT_W(CNT_INC_W)
  ) u_late_sum (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in({ak_cnt_evt[CNT_LATE], ak_late_evt}),
      .ak_sum(late_inc)
  );

  ak_csr_sum #(
      .COUNT(AK_ECC_SOURCES + 1),
      .IN_W (1),
      .OUT_W(CNT_INC_W)
  ) u_ecc_corr_sum (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in({ak_cnt_evt[AK_CNT_ECC_CORR], ak_ecc_corr_evt}),
      .ak_sum(ecc_corr_inc)
  );

  ak_csr_sum #(
      .COUNT(AK_ECC_SOURCES + 1),
      .IN_W (1),
      .OUT_W(CNT_INC_W)
  ) u_ecc_unc_sum (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in({ak_cnt_evt[AK_CNT_ECC_UNC], ak_ecc_unc_evt}),
      .ak_sum(ecc_unc_inc)
  );

  ak_csr_sum #(
      .COUNT(AK_LINKS + 1),
      .IN_W (1),
      .OUT_W(CNT_INC_W)
  ) u_discard_sum (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in({ak_cnt_evt[AK_CNT_SWEEP_DISCARDS], ak_discard_evt}),
      .ak_sum(discard_inc)
  );

  ak_csr_sum #(
      .COUNT(AK_LINKS + 1),
      .IN_W (AK_MASKED_W),
      .OUT_W(CNT_INC_W)
  ) u_masked_sum (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in({{(AK_MASKED_W - 1) {1'b0}}, ak_cnt_evt[AK_CNT_MASKED], ak_masked_evt}),
      .ak_sum(masked_inc)
  );

  // Widen the single events, the sums in their place
  reg [GLOBAL_COUNTERS*CNT_INC_W-1:0] cnt_inc;
  integer counter;
  always @(*) begin
    for (counter = 0; counter < GLOBAL_COUNTERS; counter = counter + 1) begin
      cnt_inc[counter*CNT_INC_W+:CNT_INC_W] = {{(CNT_INC_W - 1) {1'b0}}, ak_cnt_evt[counter]};
    end
    cnt_inc[CNT_LATE*CNT_INC_W+:CNT_INC_W] = late_inc;
    cnt_inc[AK_CNT_ECC_CORR*CNT_INC_W+:CNT_INC_W] = ecc_corr_inc;
    cnt_inc[AK_CNT_ECC_UNC*CNT_INC_W+:CNT_INC_W] = ecc_unc_inc;
    cnt_inc[AK_CNT_SWEEP_DISCARDS*CNT_INC_W+:CNT_INC_W] = discard_inc;
    cnt_inc[AK_CNT_MASKED*CNT_INC_W+:CNT_INC_W] = masked_inc;
  end

  ak_csr_cnt #(
      .LINK_COUNT_W(LINK_COUNT_W)
  ) u_cnt (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_clear(counter_clear),
      .ak_cnt_inc(cnt_inc),
      .ak_link_evt(ak_link_evt),
      .ak_tmr_evt(tmr_evt_q),
      .ak_swap_evt(ak_hmap_swap_evt),
      .ak_global_idx(global_idx),
      .ak_link_idx(ak_paddr_i[8:2]),
      .ak_global_rdata(global_rdata),
      .ak_link_rdata(link_rdata),
      .ak_tmr_errors(tmr_errors),
      .ak_hmap_swaps(hmap_swaps),
      .ak_saturate(counter_saturate)
  );

  // Own TMR reports enter the log behind the unit ports
  wire [LOG_W-1:0] tmr_entry = {tmr_addr_q, AK_SRC_CSR, AK_CAUSE_TMR, ak_cn};

  // Add the trigger unit's own drops to the writer's
  localparam integer DROP_IN_W = AK_WR_LOG_DROP_W + 1;
  wire [DROP_IN_W-1:0] log_drop = {1'b0, ak_log_drop} + {{AK_WR_LOG_DROP_W{1'b0}}, ak_l1_log_drop};

  ak_csr_errlog #(
      .PORTS(LOG_QUEUES),
      .FIRST_PORT(LOG_WR_PORT),
      .DROP_IN_W(DROP_IN_W)
  ) u_errlog (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_clear(errlog_clear),
      .ak_push_valid({tmr_evt_q, ak_log_valid}),
      .ak_push_entry({tmr_entry, ak_log}),
      .ak_drop(log_drop),
      .ak_pop(log_pop),
      .ak_head(log_head),
      .ak_fill(log_fill),
      .ak_lost(log_lost),
      .ak_log_evt(log_evt)
  );

endmodule
