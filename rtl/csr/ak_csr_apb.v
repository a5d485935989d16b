// Register access
module ak_csr_apb (
    ak_clk,
    ak_rst_n,
    ak_psel_i,
    ak_pwrite_i,
    ak_paddr_i,
    ak_pwdata_i,
    ak_pstrb_i,
    ak_prdata_o,
    ak_pready_o,
    ak_pslverr_o,
    ak_ready,
    ak_busy,
    ak_mrg_busy,
    ak_l1_busy,
    ak_resync_busy,
    ak_wait_mark,
    ak_swap_pending,
    ak_cn,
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
    ak_cfg_swap_cn,
    ak_cfg_irq_enable,
    ak_irq_status,
    ak_store_used,
    ak_store_peak,
    ak_retired,
    ak_retired_seen,
    ak_tmr_errors,
    ak_hmap_idle,
    ak_hmap_swaps,
    ak_log_head,
    ak_log_fill,
    ak_log_lost,
    ak_global_idx,
    ak_global_rdata,
    ak_link_rdata,
    ak_write_commit,
    ak_addr_q,
    ak_wdata_q,
    ak_log_pop,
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

  localparam integer LOG_W = 38;
  localparam integer TBL_OWNERS = 4;
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam integer TBL_DATA_W = 64;
  localparam integer IRQ_W = 6;
  localparam integer USED_W = 13;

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
  input wire ak_pwrite_i;
  input wire [15:0] ak_paddr_i;
  input wire [31:0] ak_pwdata_i;
  input wire [3:0] ak_pstrb_i;
  output reg [31:0] ak_prdata_o;
  output reg ak_pready_o;
  output reg ak_pslverr_o;
  input wire ak_ready;
  input wire ak_busy;
  input wire ak_mrg_busy;
  input wire ak_l1_busy;
  input wire ak_resync_busy;
  input wire ak_wait_mark;
  input wire ak_swap_pending;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire [AK_LINKS-1:0] ak_cfg_link_enable;
  input wire [AK_LINKS-1:0] ak_cfg_link_format;
  input wire [AK_LINKS-1:0] ak_cfg_hit_mode;
  input wire [AK_WINDOW_W-1:0] ak_cfg_window;
  input wire [AK_LATENCY_W-1:0] ak_cfg_latency;
  input wire [6:0] ak_cfg_mrg_busy;
  input wire [5:0] ak_cfg_l1_busy;
  input wire [7:0] ak_cfg_starve;
  input wire [15:0] ak_cfg_mon_period;
  input wire ak_cfg_scrub_enable;
  input wire [15:0] ak_cfg_scrub_interval;
  input wire [AK_CN_W-1:0] ak_cfg_swap_cn;
  input wire [IRQ_W-1:0] ak_cfg_irq_enable;
  input wire [IRQ_W-1:0] ak_irq_status;
  input wire [USED_W-1:0] ak_store_used;
  input wire [USED_W-1:0] ak_store_peak;
  input wire [USED_W-1:0] ak_retired;
  input wire ak_retired_seen;
  input wire [15:0] ak_tmr_errors;
  input wire ak_hmap_idle;
  input wire [15:0] ak_hmap_swaps;
  input wire [LOG_W-1:0] ak_log_head;
  input wire [5:0] ak_log_fill;
  input wire [15:0] ak_log_lost;
  output wire [4:0] ak_global_idx;
  input wire [31:0] ak_global_rdata;
  input wire [31:0] ak_link_rdata;
  output wire ak_write_commit;
  output wire [15:0] ak_addr_q;
  output wire [31:0] ak_wdata_q;
  output wire ak_log_pop;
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

  // Decode the address
  wire [15:0] addr = ak_paddr_i;
  wire [31:0] wd = ak_pwdata_i;
  wire aligned = (addr[1:0] == 2'b00);
  wire flag_region = aligned && (addr[15:6] == 10'h004) && (addr[5:2] <= 4'd12);
  wire tail_region = aligned && (addr[15:6] == 10'h005) && (addr[5:2] <= 4'd11);
  wire link_region = aligned && (addr[15:9] == 7'h01);
  assign ak_global_idx = tail_region ? (5'd13 + {1'b0, addr[5:2]}) : {1'b0, addr[5:2]};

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
  wire tbl_writable = (tbl_table_q == AK_TBL_MASK) ||
      ((tbl_table_q == AK_TBL_XLT_SHADOW) && !ak_swap_pending);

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
        value_ok = (wd[31:4] == 28'd0) && !(wd[AK_CTRL_SWAP] && ak_swap_pending);
        read_data[1:0] = {ak_swap_pending, ak_resync_busy};
      end
      AK_REG_STATUS: begin
        read_data[AK_STATUS_READY] = ak_ready;
        read_data[AK_STATUS_RESYNC_BUSY] = ak_resync_busy;
        read_data[AK_STATUS_SWAP_PENDING] = ak_swap_pending;
        read_data[AK_STATUS_BUSY] = ak_busy;
        read_data[AK_STATUS_MRG_BUSY] = ak_mrg_busy;
        read_data[AK_STATUS_L1_BUSY] = ak_l1_busy;
        read_data[AK_STATUS_ERRLOG_NONEMPTY] = (ak_log_fill != 6'd0);
        read_data[AK_STATUS_RETIRED] = (ak_retired != {USED_W{1'b0}}) || ak_retired_seen;
        read_data[AK_STATUS_RESYNC_WAIT_MARK] = ak_wait_mark;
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
        read_data[11:0] = ak_cfg_swap_cn;
      end
      AK_REG_CROSSING: read_data[11:0] = ak_cn;
      AK_REG_IRQ_STATUS: begin
        writable = 1'b1;
        value_ok = (wd[31:IRQ_W] == 26'd0);
        read_data[IRQ_W-1:0] = ak_irq_status;
      end
      AK_REG_IRQ_ENABLE: begin
        writable = 1'b1;
        value_ok = (wd[31:IRQ_W] == 26'd0);
        read_data[IRQ_W-1:0] = ak_cfg_irq_enable;
      end
      AK_REG_ERRLOG0: begin
        read_data[31] = (ak_log_fill != 6'd0);
        read_data[30:26] = ak_log_head[LOG_CAUSE_LSB+:AK_CAUSE_W];
        read_data[25:21] = ak_log_head[LOG_SOURCE_LSB+:AK_SRC_W];
        read_data[11:0] = ak_log_head[AK_CN_W-1:0];
      end
      AK_REG_ERRLOG1: read_data[15:0] = ak_log_head[LOG_DETAIL_LSB+:16];
      AK_REG_ERRLOG_STATUS: read_data = {ak_log_lost, 10'd0, ak_log_fill};
      AK_REG_STORE_USED: read_data[USED_W-1:0] = ak_store_used;
      AK_REG_STORE_PEAK: begin
        writable = 1'b1;
        read_data[USED_W-1:0] = ak_store_peak;
      end
      AK_REG_RETIRED: read_data[USED_W-1:0] = ak_retired;
      AK_REG_TMR_ERRORS: read_data[15:0] = ak_tmr_errors;
      AK_REG_HMAP_STATUS: read_data = {ak_hmap_swaps, 15'd0, ak_hmap_idle};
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
        read_data = link_region ? ak_link_rdata : (flag_region || tail_region) ? ak_global_rdata : 32'd0;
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
      pop_q   <= !ak_pwrite_i && (addr == AK_REG_ERRLOG1) && (ak_log_fill != 6'd0);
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
  wire index_step = (write_commit && (addr_q == AK_REG_TBL_WDATA_HI)) ||
      (read_commit && (addr_q == AK_REG_TBL_RDATA_HI));

  assign ak_write_commit = write_commit;
  assign ak_addr_q = addr_q;
  assign ak_wdata_q = wdata_q;
  assign ak_log_pop = read_commit && pop_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tbl_table_q <= {TBL_SEL_W{1'b0}};
      tbl_index_q <= {TBL_IDX_W{1'b0}};
      tbl_wdata_lo_q <= 32'h0000_0000;
      tbl_wdata_hi_q <= 32'h0000_0000;
    end else begin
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

endmodule
