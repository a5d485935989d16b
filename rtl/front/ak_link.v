// Ackee-PDC link front end
module ak_link (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_link_data,
    ak_link_valid,
    ak_cfg_enable,
    ak_cfg_format,
    ak_cfg_group,
    ak_ready,
    ak_resync_hold,
    ak_resync_restart,
    ak_mask_req,
    ak_mask_addr,
    ak_mask_gnt,
    ak_mask_rvalid,
    ak_mask_rdata,
    ak_mask_corr,
    ak_mask_unc,
    ak_mask_flush,
    ak_lb_valid,
    ak_lb_ready,
    ak_lb_data,
    ak_rx_fill,
    ak_rx_locked,
    ak_link_evt,
    ak_discard_evt,
    ak_masked_evt,
    ak_log_valid,
    ak_log,
    ak_link_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_front_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LINK = 0;

  localparam integer FILL_W = 7;
  localparam integer LOG_W = 38;
  localparam integer MASKED_W = 3;
  localparam integer LINK_COUNTERS = 8;

  // Counter offsets in the link's counter block
  localparam integer LCNT_WORDS = 0;
  localparam integer LCNT_FRAMES = 1;
  localparam integer LCNT_CRC = 2;
  localparam integer LCNT_ALIGN = 3;
  localparam integer LCNT_OVERFLOW = 4;
  localparam integer LCNT_LONG = 5;
  localparam integer LCNT_MALFORMED = 6;
  localparam integer LCNT_TIMESTAMP = 7;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire [AK_WORD_W-1:0] ak_link_data;
  input wire ak_link_valid;
  input wire ak_cfg_enable;
  input wire ak_cfg_format;
  input wire ak_cfg_group;
  input wire ak_ready;
  input wire ak_resync_hold;
  input wire ak_resync_restart;
  output wire ak_mask_req;
  output wire [AK_MASK_PORT_ADDR_W-1:0] ak_mask_addr;
  input wire ak_mask_gnt;
  input wire ak_mask_rvalid;
  input wire [AK_MASK_WORD_W-1:0] ak_mask_rdata;
  input wire ak_mask_corr;
  input wire ak_mask_unc;
  input wire ak_mask_flush;
  output wire ak_lb_valid;
  input wire ak_lb_ready;
  output wire [AK_LBEAT_W-1:0] ak_lb_data;
  output wire [FILL_W-1:0] ak_rx_fill;
  output wire ak_rx_locked;
  output wire [LINK_COUNTERS-1:0] ak_link_evt;
  output wire ak_discard_evt;
  output wire [MASKED_W-1:0] ak_masked_evt;
  output wire ak_log_valid;
  output wire [LOG_W-1:0] ak_log;
  output wire ak_link_idle;

  // Receiver to parser
  wire ak_rx_valid;
  wire ak_rx_ready;
  wire [AK_RXW_W-1:0] ak_rx_word;
  wire [AK_CN_W-1:0] ak_rx_cn;
  wire ak_lrx_word_evt;
  wire ak_lrx_frame_evt;
  wire ak_lrx_crc_evt;
  wire ak_lrx_align_evt;
  wire ak_lrx_overflow_evt;
  wire ak_lrx_long_evt;
  wire ak_lrx_idle;

  // Parser to clusterizer
  wire ak_prs_valid;
  wire ak_prs_ready;
  wire [AK_PITEM_W-1:0] ak_prs_data;
  wire ak_prs_malformed_evt;
  wire ak_prs_ts_evt;
  wire ak_prs_idle;
  wire ak_clu_idle;

  // Receiver
  ak_lrx #(
      .LINK(LINK)
  ) u_lrx (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_link_data(ak_link_data),
      .ak_link_valid(ak_link_valid),
      .ak_cfg_enable(ak_cfg_enable),
      .ak_ready(ak_ready),
      .ak_resync_hold(ak_resync_hold),
      .ak_rx_valid(ak_rx_valid),
      .ak_rx_ready(ak_rx_ready),
      .ak_rx_word(ak_rx_word),
      .ak_rx_cn(ak_rx_cn),
      .ak_rx_fill(ak_rx_fill),
      .ak_rx_locked(ak_rx_locked),
      .ak_lrx_word_evt(ak_lrx_word_evt),
      .ak_lrx_frame_evt(ak_lrx_frame_evt),
      .ak_lrx_crc_evt(ak_lrx_crc_evt),
      .ak_lrx_align_evt(ak_lrx_align_evt),
      .ak_lrx_overflow_evt(ak_lrx_overflow_evt),
      .ak_lrx_long_evt(ak_lrx_long_evt),
      .ak_lrx_discard_evt(ak_discard_evt),
      .ak_cn(ak_cn),
      .ak_lrx_log_valid(ak_log_valid),
      .ak_lrx_log(ak_log),
      .ak_lrx_idle(ak_lrx_idle)
  );

  // Parser
  ak_prs u_prs (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(ak_cn),
      .ak_cfg_enable(ak_cfg_enable),
      .ak_cfg_format(ak_cfg_format),
      .ak_cfg_group(ak_cfg_group),
      .ak_resync_restart(ak_resync_restart),
      .ak_resync_hold(ak_resync_hold),
      .ak_rx_valid(ak_rx_valid),
      .ak_rx_ready(ak_rx_ready),
      .ak_rx_word(ak_rx_word),
      .ak_rx_cn(ak_rx_cn),
      .ak_prs_valid(ak_prs_valid),
      .ak_prs_ready(ak_prs_ready),
      .ak_prs_data(ak_prs_data),
      .ak_prs_malformed_evt(ak_prs_malformed_evt),
      .ak_prs_ts_evt(ak_prs_ts_evt),
      .ak_prs_idle(ak_prs_idle)
  );

  // Clusterizer
  ak_clu #(
      .LINK(LINK)
  ) u_clu (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_resync_hold(ak_resync_hold),
      .ak_prs_valid(ak_prs_valid),
      .ak_prs_ready(ak_prs_ready),
      .ak_prs_data(ak_prs_data),
      .ak_mask_req(ak_mask_req),
      .ak_mask_addr(ak_mask_addr),
      .ak_mask_gnt(ak_mask_gnt),
      .ak_mask_rvalid(ak_mask_rvalid),
      .ak_mask_rdata(ak_mask_rdata),
      .ak_mask_corr(ak_mask_corr),
      .ak_mask_unc(ak_mask_unc),
      .ak_mask_flush(ak_mask_flush),
      .ak_lb_valid(ak_lb_valid),
      .ak_lb_ready(ak_lb_ready),
      .ak_lb_data(ak_lb_data),
      .ak_clu_masked_evt(ak_masked_evt),
      .ak_clu_idle(ak_clu_idle)
  );

  // Collect the link counters
  assign ak_link_evt[LCNT_WORDS] = ak_lrx_word_evt;
  assign ak_link_evt[LCNT_FRAMES] = ak_lrx_frame_evt;
  assign ak_link_evt[LCNT_CRC] = ak_lrx_crc_evt;
  assign ak_link_evt[LCNT_ALIGN] = ak_lrx_align_evt;
  assign ak_link_evt[LCNT_OVERFLOW] = ak_lrx_overflow_evt;
  assign ak_link_evt[LCNT_LONG] = ak_lrx_long_evt;
  assign ak_link_evt[LCNT_MALFORMED] = ak_prs_malformed_evt;
  assign ak_link_evt[LCNT_TIMESTAMP] = ak_prs_ts_evt;

  // Idle when all three units are
  assign ak_link_idle = ak_lrx_idle && ak_prs_idle && ak_clu_idle;

endmodule
