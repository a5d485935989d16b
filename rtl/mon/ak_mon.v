// Pixel monitor
module ak_mon (
    ak_clk,
    ak_rst_n,
    ak_strobe,
    ak_cn,
    ak_cfg_scrub_enable,
    ak_cfg_scrub_interval,
    ak_cfg_mon_period,
    ak_mask_req,
    ak_mask_addr,
    ak_mask_gnt,
    ak_mask_rvalid,
    ak_mask_rdata,
    ak_mask_corr,
    ak_mask_unc,
    ak_mask_flush,
    ak_mrg_valid,
    ak_mrg_ready,
    ak_mrg_clu_valid,
    ak_mrg_clu,
    ak_tbl_req,
    ak_tbl_we,
    ak_tbl_sel,
    ak_tbl_idx,
    ak_tbl_wdata,
    ak_tbl_ack,
    ak_tbl_rdata,
    ak_tbl_corr,
    ak_tbl_unc,
    ak_mask_ready,
    ak_mask_corr_evt,
    ak_mask_unc_evt,
    ak_mask_log_valid,
    ak_mask_log,
    ak_hmap_idle,
    ak_hmap_swap_evt,
    ak_hmap_drop_evt,
    ak_hmap_log_valid,
    ak_hmap_log
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_csr_regs.vh"
  `include "ak_front_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Chips held by the hit map, a power of two from 8 to 64
  parameter integer HMAP_CHIPS = 1 << AK_DEV_W;

  localparam integer PORTS = AK_LINKS;
  localparam integer ADDR_W = AK_MASK_PORT_ADDR_W;
  localparam integer DATA_W = AK_MASK_WORD_W;
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam integer TBL_DATA_W = 64;
  localparam integer LOG_W = 38;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_strobe;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire ak_cfg_scrub_enable;
  input wire [15:0] ak_cfg_scrub_interval;
  input wire [15:0] ak_cfg_mon_period;
  input wire [PORTS-1:0] ak_mask_req;
  input wire [PORTS*ADDR_W-1:0] ak_mask_addr;
  output wire [PORTS-1:0] ak_mask_gnt;
  output wire [PORTS-1:0] ak_mask_rvalid;
  output wire [PORTS*DATA_W-1:0] ak_mask_rdata;
  output wire [PORTS-1:0] ak_mask_corr;
  output wire [PORTS-1:0] ak_mask_unc;
  output wire ak_mask_flush;
  input wire ak_mrg_valid;
  input wire ak_mrg_ready;
  input wire ak_mrg_clu_valid;
  input wire [AK_CLU_W-1:0] ak_mrg_clu;
  input wire ak_tbl_req;
  input wire ak_tbl_we;
  input wire [TBL_SEL_W-1:0] ak_tbl_sel;
  input wire [TBL_IDX_W-1:0] ak_tbl_idx;
  input wire [TBL_DATA_W-1:0] ak_tbl_wdata;
  output wire ak_tbl_ack;
  output wire [TBL_DATA_W-1:0] ak_tbl_rdata;
  output wire ak_tbl_corr;
  output wire ak_tbl_unc;
  output wire ak_mask_ready;
  output wire [AK_BANKS-1:0] ak_mask_corr_evt;
  output wire [AK_BANKS-1:0] ak_mask_unc_evt;
  output wire ak_mask_log_valid;
  output wire [LOG_W-1:0] ak_mask_log;
  output wire ak_hmap_idle;
  output wire ak_hmap_swap_evt;
  output wire ak_hmap_drop_evt;
  output wire ak_hmap_log_valid;
  output wire [LOG_W-1:0] ak_hmap_log;

  wire mask_tbl_ack;
  wire [TBL_DATA_W-1:0] mask_tbl_rdata;
  wire mask_tbl_corr;
  wire mask_tbl_unc;
  wire hmap_tbl_ack;
  wire [TBL_DATA_W-1:0] hmap_tbl_rdata;
  wire hmap_tbl_corr;
  wire hmap_tbl_unc;

  // Steer the table port by table number
  wire hmap_sel = (ak_tbl_sel == AK_TBL_HMAP);
  wire mask_tbl_req = ak_tbl_req && !hmap_sel;
  wire hmap_tbl_req = ak_tbl_req && hmap_sel;

  assign ak_tbl_ack   = hmap_sel ? hmap_tbl_ack : mask_tbl_ack;
  assign ak_tbl_rdata = hmap_sel ? hmap_tbl_rdata : mask_tbl_rdata;
  assign ak_tbl_corr  = hmap_sel ? hmap_tbl_corr : mask_tbl_corr;
  assign ak_tbl_unc   = hmap_sel ? hmap_tbl_unc : mask_tbl_unc;

  ak_mon_mask u_mask (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(ak_cn),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_mask_req(ak_mask_req),
      .ak_mask_addr(ak_mask_addr),
      .ak_mask_gnt(ak_mask_gnt),
      .ak_mask_rvalid(ak_mask_rvalid),
      .ak_mask_rdata(ak_mask_rdata),
      .ak_mask_corr(ak_mask_corr),
      .ak_mask_unc(ak_mask_unc),
      .ak_mask_flush(ak_mask_flush),
      .ak_tbl_req(mask_tbl_req),
      .ak_tbl_we(ak_tbl_we),
      .ak_tbl_sel(ak_tbl_sel),
      .ak_tbl_idx(ak_tbl_idx),
      .ak_tbl_wdata(ak_tbl_wdata),
      .ak_tbl_ack(mask_tbl_ack),
      .ak_tbl_rdata(mask_tbl_rdata),
      .ak_tbl_corr(mask_tbl_corr),
      .ak_tbl_unc(mask_tbl_unc),
      .ak_mask_ready(ak_mask_ready),
      .ak_mask_corr_evt(ak_mask_corr_evt),
      .ak_mask_unc_evt(ak_mask_unc_evt),
      .ak_mask_log_valid(ak_mask_log_valid),
      .ak_mask_log(ak_mask_log)
  );

  ak_mon_hmap #(
      .CHIPS(HMAP_CHIPS)
  ) u_hmap (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_strobe(ak_strobe),
      .ak_cfg_mon_period(ak_cfg_mon_period),
      .ak_mrg_valid(ak_mrg_valid),
      .ak_mrg_ready(ak_mrg_ready),
      .ak_mrg_clu_valid(ak_mrg_clu_valid),
      .ak_mrg_clu(ak_mrg_clu),
      .ak_tbl_req(hmap_tbl_req),
      .ak_tbl_we(ak_tbl_we),
      .ak_tbl_sel(ak_tbl_sel),
      .ak_tbl_idx(ak_tbl_idx),
      .ak_tbl_wdata(ak_tbl_wdata),
      .ak_tbl_ack(hmap_tbl_ack),
      .ak_tbl_rdata(hmap_tbl_rdata),
      .ak_tbl_corr(hmap_tbl_corr),
      .ak_tbl_unc(hmap_tbl_unc),
      .ak_hmap_idle(ak_hmap_idle),
      .ak_hmap_swap_evt(ak_hmap_swap_evt),
      .ak_hmap_drop_evt(ak_hmap_drop_evt),
      .ak_hmap_log_valid(ak_hmap_log_valid),
      .ak_hmap_log(ak_hmap_log)
  );

endmodule
