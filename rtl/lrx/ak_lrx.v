// Ackee-PDC link receiver
module ak_lrx (
    ak_clk,
    ak_rst_n,
    ak_link_data,
    ak_link_valid,
    ak_cfg_enable,
    ak_ready,
    ak_resync_hold,
    ak_rx_valid,
    ak_rx_ready,
    ak_rx_word,
    ak_rx_cn,
    ak_rx_fill,
    ak_rx_locked,
    ak_lrx_word_evt,
    ak_lrx_frame_evt,
    ak_lrx_crc_evt,
    ak_lrx_align_evt,
    ak_lrx_overflow_evt,
    ak_lrx_long_evt,
    ak_lrx_discard_evt,
    ak_cn,
    ak_lrx_log_valid,
    ak_lrx_log,
    ak_lrx_idle
);
  // Waive the shared localparams that this module does not use
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PAIR_W = 2 * AK_WORD_W;
  localparam integer OFFSET_W = 5;
  localparam integer CAUSE_W = AK_RXERR_LONG + 1;
  localparam integer FILL_W = 7;
  localparam integer LOG_W = 38;
  localparam integer DETAIL_W = 16;

  parameter integer LINK = 0;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_WORD_W-1:0] ak_link_data;
  input wire ak_link_valid;
  input wire ak_cfg_enable;
  input wire ak_ready;
  input wire ak_resync_hold;
  output wire ak_rx_valid;
  input wire ak_rx_ready;
  output wire [AK_RXW_W-1:0] ak_rx_word;
  output wire [AK_CN_W-1:0] ak_rx_cn;
  output wire [FILL_W-1:0] ak_rx_fill;
  output wire ak_rx_locked;
  output reg ak_lrx_word_evt;
  output wire ak_lrx_frame_evt;
  output wire ak_lrx_crc_evt;
  output wire ak_lrx_align_evt;
  output wire ak_lrx_overflow_evt;
  output wire ak_lrx_long_evt;
  output reg ak_lrx_discard_evt;
  input wire [AK_CN_W-1:0] ak_cn;
  output wire ak_lrx_log_valid;
  output wire [LOG_W-1:0] ak_lrx_log;
  output wire ak_lrx_idle;

  wire word_accept;
  wire valid_s3;
  wire [PAIR_W-1:0] pair_s3;
  wire found_s3;
  wire [OFFSET_W-1:0] offset_s3;
  wire write_s5;
  wire commit_s5;
  wire drop_s5;
  wire start_s5;
  wire [CAUSE_W-1:0] cause_s5;
  wire [AK_WORD_W-1:0] word_s5;

  // Take link words only once the sweep is done
  assign word_accept = ak_link_valid && ak_cfg_enable && ak_ready;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_lrx_word_evt    <= 1'b0;
      ak_lrx_discard_evt <= 1'b0;
    end else begin
      ak_lrx_word_evt    <= word_accept;
      ak_lrx_discard_evt <= ak_link_valid && ak_cfg_enable && !ak_ready;
    end
  end

  // Log a frame too long
  assign ak_lrx_log_valid = ak_lrx_long_evt;
  assign ak_lrx_log = {{DETAIL_W{1'b0}}, LINK[AK_SRC_W-1:0], AK_CAUSE_LONG, ak_cn};

  ak_lrx_align u_align (
      .ak_clk       (ak_clk),
      .ak_rst_n     (ak_rst_n),
      .ak_enable    (ak_cfg_enable),
      .ak_word      (ak_link_data),
      .ak_word_valid(word_accept),
      .ak_valid_s3  (valid_s3),
      .ak_pair_s3   (pair_s3),
      .ak_found_s3  (found_s3),
      .ak_offset_s3 (offset_s3)
  );

  ak_lrx_frame u_frame (
      .ak_clk      (ak_clk),
      .ak_rst_n    (ak_rst_n),
      .ak_enable   (ak_cfg_enable),
      .ak_valid_s3 (valid_s3),
      .ak_pair_s3  (pair_s3),
      .ak_found_s3 (found_s3),
      .ak_offset_s3(offset_s3),
      .ak_write_s5 (write_s5),
      .ak_commit_s5(commit_s5),
      .ak_drop_s5  (drop_s5),
      .ak_start_s5 (start_s5),
      .ak_cause_s5 (cause_s5),
      .ak_word_s5  (word_s5),
      .ak_locked   (ak_rx_locked),
      .ak_frame_evt(ak_lrx_frame_evt),
      .ak_crc_evt  (ak_lrx_crc_evt),
      .ak_align_evt(ak_lrx_align_evt),
      .ak_long_evt (ak_lrx_long_evt)
  );

  ak_lrx_fifo u_fifo (
      .ak_clk         (ak_clk),
      .ak_rst_n       (ak_rst_n),
      .ak_enable      (ak_cfg_enable),
      .ak_resync_hold (ak_resync_hold),
      .ak_cn          (ak_cn),
      .ak_write_s5    (write_s5),
      .ak_commit_s5   (commit_s5),
      .ak_drop_s5     (drop_s5),
      .ak_start_s5    (start_s5),
      .ak_cause_s5    (cause_s5),
      .ak_word_s5     (word_s5),
      .ak_rx_valid    (ak_rx_valid),
      .ak_rx_ready    (ak_rx_ready),
      .ak_rx_word     (ak_rx_word),
      .ak_rx_cn       (ak_rx_cn),
      .ak_rx_fill     (ak_rx_fill),
      .ak_overflow_evt(ak_lrx_overflow_evt),
      .ak_idle        (ak_lrx_idle)
  );

endmodule
