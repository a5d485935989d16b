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
    ak_ecc_corr_evt,
    ak_ecc_unc_evt,
    ak_discard_evt,
    ak_masked_evt,
    ak_link_evt,
    ak_log_valid,
    ak_log,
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

  localparam integer LOG_W = 38;
  localparam integer LOG_QUEUES = LOG_PORTS + 1;
  localparam integer SWEEP_UNITS = 4;
  localparam integer TBL_OWNERS = 4;
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam integer TBL_DATA_W = 64;
  localparam integer GLOBAL_COUNTERS = 24;
  localparam integer LINK_TOTAL = AK_LINKS * 8;
  localparam integer CFG_REGS = 12;
  localparam integer IRQ_W = 6;
  localparam integer USED_W = 13;
  localparam integer CNT_INC_W = AK_CNT_INC_W;

  // Table owners, in the order of the table ports
  localparam integer OWNER_XLT = 0;
  localparam integer OWNER_MASK = 1;
  localparam integer OWNER_HMAP = 2;
  localparam integer OWNER_DESC = 3;

  // Table sizes
  localparam [TBL_IDX_W-1:0] XLT_ENTRIES = 24'd2048;
  localparam [TBL_IDX_W-1:0] PIXEL_WORDS = 24'd8192;
  localparam [TBL_IDX_W-1:0] DESC_ENTRIES = 24'd1024;
  localparam [TBL_IDX_W-1:0] INDEX_ONE = 24'd1;

  // Value checks
  localparam [AK_LATENCY_W-1:0] LATENCY_MAX = AK_LATENCY_MAX[AK_LATENCY_W-1:0];
  localparam [AK_WINDOW_W-1:0] WINDOW_MAX = AK_WINDOW_MAX[AK_WINDOW_W-1:0];
  localparam [AK_LATENCY_W-1:0] WINDOW_GAP = 10'd2;
  localparam [15:0] SCRUB_INTERVAL_MIN = 16'd8;
  localparam [15:0] MON_PERIOD_REFUSED = 16'd1;

  // Entry fields of the error log
  localparam integer LOG_CAUSE_LSB = AK_CN_W;
  localparam integer LOG_SOURCE_LSB = LOG_CAUSE_LSB + AK_CAUSE_W;
  localparam integer LOG_DETAIL_LSB = LOG_SOURCE_LSB + AK_SRC_W;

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
  output reg [31:0] ak_prdata_o;
  output reg ak_pready_o;
  output reg ak_pslverr_o;
  output wire ak_irq_o;
  output wire ak_busy_o;
  input wire ak_bx_strobe_i;
  input wire ak_bx_mark_i;
  output wire ak_strobe;
  output wire [AK_CN_W-1:0] ak_cn;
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
  input wire [AK_ECC_SOURCES-1:0] ak_ecc_corr_evt;
  input wire [AK_ECC_SOURCES-1:0] ak_ecc_unc_evt;
  input wire [AK_LINKS-1:0] ak_discard_evt;
  input wire [AK_LINKS*AK_MASKED_W-1:0] ak_masked_evt;
  input wire [LINK_TOTAL-1:0] ak_link_evt;
  input wire [LOG_PORTS-1:0] ak_log_valid;
  input wire [LOG_PORTS*LOG_W-1:0] ak_log;
  output wire [TBL_OWNERS-1:0] ak_tbl_req;
  output wire ak_tbl_we;
  output wire [TBL_SEL_W-1:0] ak_tbl_sel;
  output wire [TBL_IDX_W-1:0] ak_tbl_idx;
  output wire [TBL_DATA_W-1:0] ak_tbl_wdata;
  input wire [TBL_OWNERS-1:0] ak_tbl_ack;
  input wire [TBL_OWNERS*TBL_DATA_W-1:0] ak_tbl_rdata;
  input wire [TBL_OWNERS-1:0] ak_tbl_corr;
  input wire [TBL_OWNERS-1:0] ak_tbl_unc;

  // Transfer state
  reg busy_q;
  reg write_q;
  reg [15:0] addr_q;
  reg [31:0] wdata_q;
  reg pop_q;
  reg tbl_wait_q;
  reg tbl_write_q;
  reg [TBL_OWNERS-1:0] tbl_owner_q;

  // Table access registers
  reg [TBL_SEL_W-1:0] tbl_table_q;
  reg [TBL_IDX_W-1:0] tbl_index_q;
  reg [31:0] tbl_wdata_lo_q;
  reg [31:0] tbl_wdata_hi_q;
  reg [31:0] tbl_rdata_hi_q;
  reg [1:0] tbl_status_q;

  // Status registers
  reg [IRQ_W-1:0] irq_status_q;
  reg [USED_W-1:0] store_peak_q;
  reg tmr_evt_q;
  reg [15:0] tmr_addr_q;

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

  // Decode the address
  wire [15:0] addr = ak_paddr_i;
  wire [31:0] wd = ak_pwdata_i;
  wire aligned = (addr[1:0] == 2'b00);
  wire flag_region = aligned && (addr[15:6] == 10'h004) && (addr[5:2] <= 4'd12);
  wire tail_region = aligned && (addr[15:6] == 10'h005) && (addr[5:2] <= 4'd10);
  wire link_region = aligned && (addr[15:9] == 7'h01);
  wire [4:0] global_idx = tail_region ? (5'd13 + {1'b0, addr[5:2]}) : {1'b0, addr[5:2]};

  // Check the table index of TBL_ADDR
  reg [TBL_IDX_W-1:0] tbl_limit;
  always @(*) begin
    case (tbl_table_q)
      AK_TBL_XLT_SHADOW, AK_TBL_XLT_ACTIVE: tbl_limit = XLT_ENTRIES;
      AK_TBL_MASK, AK_TBL_HMAP: tbl_limit = PIXEL_WORDS;
      AK_TBL_DESC: tbl_limit = DESC_ENTRIES;
      default: tbl_limit = {TBL_IDX_W{1'b0}};
    endcase
  end

  wire tbl_index_ok = (tbl_index_q < tbl_limit);
  wire tbl_writable = (tbl_table_q == AK_TBL_XLT_SHADOW) || (tbl_table_q == AK_TBL_MASK);

  reg [TBL_OWNERS-1:0] tbl_owner;
  always @(*) begin
    tbl_owner = {TBL_OWNERS{1'b0}};
    case (tbl_table_q)
      AK_TBL_XLT_SHADOW, AK_TBL_XLT_ACTIVE: tbl_owner[OWNER_XLT] = 1'b1;
      AK_TBL_MASK: tbl_owner[OWNER_MASK] = 1'b1;
      AK_TBL_HMAP: tbl_owner[OWNER_HMAP] = 1'b1;
      default: tbl_owner[OWNER_DESC] = 1'b1;
    endcase
  end

  // Read data and write rules of each register
  reg mapped;
  reg writable;
  reg value_ok;
  reg [31:0] read_data;
  always @(*) begin
    mapped = 1'b1;
    writable = 1'b0;
    value_ok = 1'b1;
    read_data = 32'h0000_0000;
    case (addr)
      AK_REG_ID: read_data = AK_ID_VALUE;
      AK_REG_VERSION: read_data = AK_VERSION_VALUE;
      AK_REG_CTRL: begin
        writable = 1'b1;
        value_ok = (wd[31:4] == 28'd0) && !(wd[AK_CTRL_SWAP] && swap_pending);
        read_data[1:0] = {swap_pending, resync_busy};
      end
      AK_REG_STATUS: begin
        read_data[AK_STATUS_READY] = ak_ready;
        read_data[AK_STATUS_RESYNC_BUSY] = resync_busy;
        read_data[AK_STATUS_SWAP_PENDING] = swap_pending;
        read_data[AK_STATUS_BUSY] = ak_busy_o;
        read_data[AK_STATUS_MRG_BUSY] = ak_mrg_busy;
        read_data[AK_STATUS_L1_BUSY] = ak_l1_busy;
        read_data[AK_STATUS_ERRLOG_NONEMPTY] = (log_fill != 6'd0);
        read_data[AK_STATUS_RETIRED] = (ak_retired != {USED_W{1'b0}});
        read_data[AK_STATUS_RESYNC_WAIT_MARK] = resync_wait_mark;
      end
      AK_REG_LINK_ENABLE: begin
        writable = 1'b1;
        value_ok = (wd[31:16] == 16'd0);
        read_data[15:0] = ak_cfg_link_enable;
      end
      AK_REG_LINK_FORMAT: begin
        writable = 1'b1;
        value_ok = (wd[31:16] == 16'd0);
        read_data[15:0] = ak_cfg_link_format;
      end
      AK_REG_HIT_MODE: begin
        writable = 1'b1;
        value_ok = (wd[31:16] == 16'd0);
        read_data[15:0] = ak_cfg_hit_mode;
      end
      AK_REG_WINDOW: begin
        writable = 1'b1;
        value_ok = (wd[31:5] == 27'd0) && (wd[4:0] != 5'd0) && (wd[4:0] <= WINDOW_MAX) &&
            (ak_cfg_latency >= {5'd0, wd[4:0]} + WINDOW_GAP);
        read_data[4:0] = ak_cfg_window;
      end
      AK_REG_LATENCY: begin
        writable = 1'b1;
        value_ok = (wd[31:10] == 22'd0) && (wd[9:0] <= LATENCY_MAX) &&
            (wd[9:0] >= {5'd0, ak_cfg_window} + WINDOW_GAP);
        read_data[9:0] = ak_cfg_latency;
      end
      AK_REG_MRG_BUSY_THRESH: begin
        writable = 1'b1;
        value_ok = (wd[31:7] == 25'd0);
        read_data[6:0] = ak_cfg_mrg_busy;
      end
      AK_REG_L1_BUSY_THRESH: begin
        writable = 1'b1;
        value_ok = (wd[31:6] == 26'd0);
        read_data[5:0] = ak_cfg_l1_busy;
      end
      AK_REG_STARVE_LIMIT: begin
        writable = 1'b1;
        value_ok = (wd[31:8] == 24'd0) && (wd[7:0] != 8'd0);
        read_data[7:0] = ak_cfg_starve;
      end
      AK_REG_MON_PERIOD: begin
        writable = 1'b1;
        value_ok = (wd[31:16] == 16'd0) && (wd[15:0] != MON_PERIOD_REFUSED);
        read_data[15:0] = ak_cfg_mon_period;
      end
      AK_REG_SCRUB: begin
        writable  = 1'b1;
        value_ok  = (wd[15:1] == 15'd0) && (wd[31:16] >= SCRUB_INTERVAL_MIN);
        read_data = {ak_cfg_scrub_interval, 15'd0, ak_cfg_scrub_enable};
      end
      AK_REG_XLT_SWAP_CN: begin
        writable = 1'b1;
        value_ok = (wd[31:12] == 20'd0);
        read_data[11:0] = ak_swap_cn;
      end
      AK_REG_CROSSING: read_data[11:0] = ak_cn;
      AK_REG_IRQ_STATUS: begin
        writable = 1'b1;
        value_ok = (wd[31:IRQ_W] == 26'd0);
        read_data[IRQ_W-1:0] = irq_status_q;
      end
      AK_REG_IRQ_ENABLE: begin
        writable = 1'b1;
        value_ok = (wd[31:IRQ_W] == 26'd0);
        read_data[IRQ_W-1:0] = irq_enable;
      end
      AK_REG_ERRLOG0: begin
        read_data[31] = (log_fill != 6'd0);
        read_data[30:26] = log_head[LOG_CAUSE_LSB+:AK_CAUSE_W];
        read_data[25:21] = log_head[LOG_SOURCE_LSB+:AK_SRC_W];
        read_data[11:0] = log_head[AK_CN_W-1:0];
      end
      AK_REG_ERRLOG1: read_data[15:0] = log_head[LOG_DETAIL_LSB+:16];
      AK_REG_ERRLOG_STATUS: read_data = {log_lost, 10'd0, log_fill};
      AK_REG_STORE_USED: read_data[USED_W-1:0] = ak_store_used;
      AK_REG_STORE_PEAK: begin
        writable = 1'b1;
        read_data[USED_W-1:0] = store_peak_q;
      end
      AK_REG_RETIRED: read_data[USED_W-1:0] = ak_retired;
      AK_REG_TMR_ERRORS: read_data[15:0] = tmr_errors;
      AK_REG_HMAP_STATUS: read_data = {hmap_swaps, 15'd0, ak_hmap_idle};
      AK_REG_TBL_ADDR: begin
        writable  = 1'b1;
        value_ok  = (wd[31:28] <= {1'b0, AK_TBL_DESC}) && (wd[27:24] == 4'd0);
        read_data = {1'b0, tbl_table_q, 4'd0, tbl_index_q};
      end
      AK_REG_TBL_WDATA_LO: begin
        writable  = 1'b1;
        read_data = tbl_wdata_lo_q;
      end
      AK_REG_TBL_WDATA_HI: begin
        writable  = 1'b1;
        value_ok  = tbl_writable && tbl_index_ok;
        read_data = tbl_wdata_hi_q;
      end
      AK_REG_TBL_RDATA_LO: value_ok = tbl_index_ok;
      AK_REG_TBL_RDATA_HI: read_data = tbl_rdata_hi_q;
      AK_REG_TBL_STATUS: read_data[1:0] = tbl_status_q;
      default: begin
        mapped = flag_region || tail_region || link_region;
        read_data = link_region ? link_rdata : (flag_region || tail_region) ? global_rdata : 32'd0;
      end
    endcase
  end

  // Refuse bad transfers
  wire strobe_ok = (ak_pstrb_i == 4'hF);
  wire write_error = !mapped || !writable || !strobe_ok || !value_ok;
  wire read_error = !mapped || ((addr == AK_REG_TBL_RDATA_LO) && !value_ok);
  wire access_error = ak_pwrite_i ? write_error : read_error;
  wire table_write = ak_pwrite_i && (addr == AK_REG_TBL_WDATA_HI) && !write_error;
  wire table_read = !ak_pwrite_i && (addr == AK_REG_TBL_RDATA_LO) && !read_error;
  wire table_done = tbl_wait_q && ((ak_tbl_ack & tbl_owner_q) != {TBL_OWNERS{1'b0}});

  // Pick the data of the owner that answered
  reg [TBL_DATA_W-1:0] tbl_rdata;
  reg tbl_corr;
  reg tbl_unc;
  integer owner;
  always @(*) begin
    tbl_rdata = {TBL_DATA_W{1'b0}};
    tbl_corr  = 1'b0;
    tbl_unc   = 1'b0;
    for (owner = 0; owner < TBL_OWNERS; owner = owner + 1) begin
      if (tbl_owner_q[owner]) begin
        tbl_rdata = ak_tbl_rdata[owner*TBL_DATA_W+:TBL_DATA_W];
        tbl_corr  = ak_tbl_corr[owner];
        tbl_unc   = ak_tbl_unc[owner];
      end
    end
  end

  // Take a transfer, answer it in the next cycle or at the table acknowledge
  wire capture = ak_psel_i && !busy_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      busy_q <= 1'b0;
      write_q <= 1'b0;
      addr_q <= 16'h0000;
      wdata_q <= 32'h0000_0000;
      pop_q <= 1'b0;
      tbl_wait_q <= 1'b0;
      tbl_write_q <= 1'b0;
      tbl_owner_q <= {TBL_OWNERS{1'b0}};
      ak_pready_o <= 1'b0;
      ak_pslverr_o <= 1'b0;
      ak_prdata_o <= 32'h0000_0000;
      tbl_rdata_hi_q <= 32'h0000_0000;
      tbl_status_q <= 2'b00;
    end else if (ak_pready_o) begin
      busy_q <= 1'b0;
      ak_pready_o <= 1'b0;
      ak_pslverr_o <= 1'b0;
      ak_prdata_o <= 32'h0000_0000;
    end else if (tbl_wait_q) begin
      if (table_done) begin
        tbl_wait_q  <= 1'b0;
        ak_pready_o <= 1'b1;
        if (!tbl_write_q) begin
          ak_prdata_o <= tbl_rdata[31:0];
          tbl_rdata_hi_q <= tbl_rdata[63:32];
          tbl_status_q <= {tbl_unc, tbl_corr};
        end
      end
    end else if (capture) begin
      busy_q  <= 1'b1;
      write_q <= ak_pwrite_i;
      addr_q  <= addr;
      wdata_q <= wd;
      pop_q   <= !ak_pwrite_i && (addr == AK_REG_ERRLOG1) && (log_fill != 6'd0);
      if (table_write || table_read) begin
        tbl_wait_q  <= 1'b1;
        tbl_write_q <= ak_pwrite_i;
        tbl_owner_q <= tbl_owner;
      end else begin
        ak_pready_o  <= 1'b1;
        ak_pslverr_o <= access_error;
        ak_prdata_o  <= (ak_pwrite_i || access_error) ? 32'h0000_0000 : read_data;
      end
    end
  end

  // Hold table requests until the sweep is done
  assign ak_tbl_req = tbl_owner_q & {TBL_OWNERS{tbl_wait_q && ak_ready}};
  assign ak_tbl_we = tbl_write_q;
  assign ak_tbl_sel = tbl_table_q;
  assign ak_tbl_idx = tbl_index_q;
  assign ak_tbl_wdata = {wdata_q, tbl_wdata_lo_q};

  // Apply a completed transfer
  wire commit = ak_pready_o && !ak_pslverr_o;
  wire write_commit = commit && write_q;
  wire read_commit = commit && !write_q;
  wire ctrl_commit = write_commit && (addr_q == AK_REG_CTRL);
  wire resync_start = ctrl_commit && wdata_q[AK_CTRL_RESYNC];
  wire swap_start = ctrl_commit && wdata_q[AK_CTRL_SWAP];
  wire errlog_clear = ctrl_commit && wdata_q[AK_CTRL_ERRLOG_CLEAR];
  wire counter_clear = ctrl_commit && wdata_q[AK_CTRL_COUNTER_CLEAR];
  wire log_pop = read_commit && pop_q;
  wire index_step = (write_commit && (addr_q == AK_REG_TBL_WDATA_HI)) ||
      (read_commit && (addr_q == AK_REG_TBL_RDATA_HI));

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
      tbl_table_q <= {TBL_SEL_W{1'b0}};
      tbl_index_q <= {TBL_IDX_W{1'b0}};
      tbl_wdata_lo_q <= 32'h0000_0000;
      tbl_wdata_hi_q <= 32'h0000_0000;
      ak_swap_req <= 1'b0;
    end else begin
      ak_swap_req <= swap_start;
      if (write_commit && (addr_q == AK_REG_TBL_ADDR)) begin
        tbl_table_q <= wdata_q[30:28];
        tbl_index_q <= wdata_q[TBL_IDX_W-1:0];
      end else if (index_step) begin
        tbl_index_q <= tbl_index_q + INDEX_ONE;
      end
      if (write_commit && (addr_q == AK_REG_TBL_WDATA_LO)) begin
        tbl_wdata_lo_q <= wdata_q;
      end
      if (write_commit && (addr_q == AK_REG_TBL_WDATA_HI)) begin
        tbl_wdata_hi_q <= wdata_q;
      end
    end
  end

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
    end else begin
      ak_ready <= ak_ready || (&ak_sweep_done);
      if ((write_commit && (addr_q == AK_REG_STORE_PEAK)) || (ak_store_used > store_peak_q)) begin
        store_peak_q <= ak_store_used;
      end
      tmr_evt_q <= cfg_mismatch || state_mismatch || cn_mismatch;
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
      .ak_resync_hold(ak_resync_hold),
      .ak_resync_close(ak_resync_close),
      .ak_resync_rebuild(ak_resync_rebuild),
      .ak_resync_restart(ak_resync_restart),
      .ak_busy(resync_busy),
      .ak_wait_mark(resync_wait_mark),
      .ak_state_mismatch(state_mismatch),
      .ak_cn_mismatch(cn_mismatch)
  );

  // Sum the events of counters with several sources
  wire [CNT_INC_W-1:0] ecc_corr_inc;
  wire [CNT_INC_W-1:0] ecc_unc_inc;
  wire [CNT_INC_W-1:0] discard_inc;
  wire [CNT_INC_W-1:0] masked_inc;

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
    cnt_inc[AK_CNT_ECC_CORR*CNT_INC_W+:CNT_INC_W] = ecc_corr_inc;
    cnt_inc[AK_CNT_ECC_UNC*CNT_INC_W+:CNT_INC_W] = ecc_unc_inc;
    cnt_inc[AK_CNT_SWEEP_DISCARDS*CNT_INC_W+:CNT_INC_W] = discard_inc;
    cnt_inc[AK_CNT_MASKED*CNT_INC_W+:CNT_INC_W] = masked_inc;
  end

  ak_csr_cnt u_cnt (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_clear(counter_clear),
      .ak_cnt_inc(cnt_inc),
      .ak_link_evt(ak_link_evt),
      .ak_tmr_evt(tmr_evt_q),
      .ak_swap_evt(ak_hmap_swap_evt),
      .ak_global_idx(global_idx),
      .ak_link_idx(addr[8:2]),
      .ak_global_rdata(global_rdata),
      .ak_link_rdata(link_rdata),
      .ak_tmr_errors(tmr_errors),
      .ak_hmap_swaps(hmap_swaps),
      .ak_saturate(counter_saturate)
  );

  // Own TMR reports enter the log behind the unit ports
  wire [LOG_W-1:0] tmr_entry = {tmr_addr_q, AK_SRC_CSR, AK_CAUSE_TMR, ak_cn};

  ak_csr_errlog #(
      .PORTS(LOG_QUEUES)
  ) u_errlog (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_clear(errlog_clear),
      .ak_push_valid({tmr_evt_q, ak_log_valid}),
      .ak_push_entry({tmr_entry, ak_log}),
      .ak_pop(log_pop),
      .ak_head(log_head),
      .ak_fill(log_fill),
      .ak_lost(log_lost),
      .ak_log_evt(log_evt)
  );

endmodule
