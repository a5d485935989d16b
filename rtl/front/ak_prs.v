// Link frame parser
module ak_prs (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_cfg_enable,
    ak_cfg_format,
    ak_cfg_group,
    ak_resync_restart,
    ak_resync_hold,
    ak_rx_valid,
    ak_rx_ready,
    ak_rx_word,
    ak_rx_cn,
    ak_prs_valid,
    ak_prs_ready,
    ak_prs_data,
    ak_prs_malformed_evt,
    ak_prs_ts_evt,
    ak_prs_idle
);

  // Keep the shared definitions that this unit does not use quiet
  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_front_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Fixed TD word awaiting its group
  localparam [1:0] TD_NONE = 2'd0;
  localparam [1:0] TD_GOOD = 2'd1;
  localparam [1:0] TD_BAD = 2'd2;

  // Marker items, in the order they are sent
  localparam integer SLOTS = 4;
  localparam [SLOTS-1:0] SLOT_MALFORMED = 4'b0001;
  localparam [SLOTS-1:0] SLOT_TS_M = 4'b0010;
  localparam [SLOTS-1:0] SLOT_E = 4'b0100;
  localparam [SLOTS-1:0] SLOT_END = 4'b1000;

  localparam [AK_CN_W-1:0] CN_ONE = 1;
  localparam [AK_FLAGS_W-1:0] NO_CAUSE = {AK_FLAGS_W{1'b0}};
  localparam [AK_FLAGS_W-1:0] CAUSE_CRC = NO_CAUSE | (16'd1 << AK_FLAG_CRC);
  localparam [AK_FLAGS_W-1:0] CAUSE_ALIGN = NO_CAUSE | (16'd1 << AK_FLAG_ALIGN);
  localparam [AK_FLAGS_W-1:0] CAUSE_OVERFLOW = NO_CAUSE | (16'd1 << AK_FLAG_OVERFLOW);
  localparam [AK_FLAGS_W-1:0] CAUSE_MALFORMED = NO_CAUSE | (16'd1 << AK_FLAG_MALFORMED);
  localparam [AK_FLAGS_W-1:0] CAUSE_TIMESTAMP = NO_CAUSE | (16'd1 << AK_FLAG_TIMESTAMP);
  localparam [AK_CN_W-1:0] AGE_VALID_MAX = AK_AGE_MAX[AK_CN_W-1:0];
  localparam [AK_CN_W-1:0] AGE_WINDOW = AGE_VALID_MAX;
  localparam integer RX_W = AK_CN_W + AK_RXW_W;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire ak_cfg_enable;
  input wire ak_cfg_format;
  input wire ak_cfg_group;
  input wire ak_resync_restart;
  input wire ak_resync_hold;
  input wire ak_rx_valid;
  output wire ak_rx_ready;
  input wire [AK_RXW_W-1:0] ak_rx_word;
  input wire [AK_CN_W-1:0] ak_rx_cn;
  output wire ak_prs_valid;
  input wire ak_prs_ready;
  output wire [AK_PITEM_W-1:0] ak_prs_data;
  output reg ak_prs_malformed_evt;
  output reg ak_prs_ts_evt;
  output wire ak_prs_idle;

  // Build a token item
  function [AK_PITEM_W-1:0] token_item;
    input [1:0] token_type;
    input [AK_CN_W-1:0] first;
    input [AK_CN_W-1:0] last;
    input [AK_FLAGS_W-1:0] cause;
    begin
      token_item = {AK_PITEM_W{1'b0}};
      token_item[AK_PITEM_TYPE_LSB+:2] = token_type;
      token_item[AK_TOK_FIRST_LSB+:AK_CN_W] = first;
      token_item[AK_TOK_LAST_LSB+:AK_CN_W] = last;
      token_item[AK_TOK_CAUSE_LSB+:AK_FLAGS_W] = cause;
    end
  endfunction

  wire rx_valid_s1;
  wire [AK_RXW_W-1:0] rx_word_s1;
  wire [AK_CN_W-1:0] rx_cn_s1;
  wire rx_take_s1;

  wire out_free;
  reg [AK_PITEM_W-1:0] out_item;

  reg adopt_q;
  reg [AK_CN_W-1:0] expect_q;
  reg pending_q;
  reg [AK_FLAGS_W-1:0] pending_cause_q;
  reg stale_q;

  reg ctx_valid_q;
  reg [AK_CN_W-1:0] ctx_cn_q;
  reg [AK_DEV_W-1:0] ctx_dev_q;
  reg drop_q;
  reg [1:0] td_q;
  reg [AK_CN_W-1:0] td_cn_q;
  reg [AK_DEV_W-1:0] td_dev_q;

  reg [SLOTS-1:0] mq_valid_q;
  reg [AK_CN_W-1:0] mq_expect_q;
  reg [AK_CN_W-1:0] mq_marker_q;
  reg [AK_FLAGS_W-1:0] mq_cause_q;
  reg mq_slip_q;
  reg mq_restart_q;

  // Register the receiver stream
  ak_pipe_reg #(
      .WIDTH(RX_W)
  ) u_in (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(ak_rx_valid),
      .ak_in_ready(ak_rx_ready),
      .ak_in_data({ak_rx_cn, ak_rx_word}),
      .ak_out_valid(rx_valid_s1),
      .ak_out_ready(rx_take_s1),
      .ak_out_data({rx_cn_s1, rx_word_s1})
  );

  // Decode the word
  wire [AK_WORD_W-1:0] word_s1 = rx_word_s1[AK_WORD_W-1:0];
  wire token_s1 = rx_word_s1[AK_RXW_TOKEN_BIT];
  wire [AK_KIND_W-1:0] kind_s1 = word_s1[31:28];
  wire fixed_hit_s1 = word_s1[31];
  wire is_ctx_s1 = (kind_s1 == AK_KIND_CTX);
  wire is_marker_s1 = (kind_s1 == AK_KIND_MARK);
  wire is_chit_s1 = (kind_s1 == AK_KIND_CHIT);
  wire is_cgrp_s1 = (kind_s1 == AK_KIND_CGRP);
  wire is_ftd_s1 = (kind_s1 == AK_KIND_FTD);

  wire marker_zero_bad_s1 = (word_s1[27:24] != 4'd0);
  wire ctx_zero_bad_s1 = (word_s1[AK_CTX_DEV_LSB-1:0] != 14'd0);
  wire chit_zero_bad_s1 = (word_s1[AK_CHIT_PH_LSB-1:0] != 11'd0);
  wire cgrp_zero_bad_s1 = word_s1[AK_CGRP_GRP_LSB-1];

  // Extend the time stamp to the latest crossing not after the word's arrival
  wire [AK_TS_W-1:0] ts_s1 = fixed_hit_s1 ? word_s1[AK_FHIT_TS_LSB+:AK_TS_W] :
      is_marker_s1 ? word_s1[AK_MARK_TS_LSB+:AK_TS_W] : word_s1[AK_CTX_TS_LSB+:AK_TS_W];
  wire ts_wrap_s1 = (ts_s1 > rx_cn_s1[AK_TS_W-1:0]);
  wire [AK_CN_W-1:0] ts_cn_s1 = {
    rx_cn_s1[AK_CN_W-1:AK_TS_W] - {{(AK_CN_W - AK_TS_W - 1) {1'b0}}, ts_wrap_s1}, ts_s1
  };

  // Mark e stale once it lies half the crossing range behind
  wire [AK_CN_W-1:0] expect_age = ak_cn - expect_q;
  wire expect_stale = expect_age[AK_CN_W-1];

  // Keep the mark for the rest of the pending state. The age of e wraps again after 4,096
  // crossings, and a loss just short of a multiple of that would otherwise look like a slip.
  wire stale_seen = stale_q || (pending_q && expect_stale);

  // Assemble the pixel hit or group
  reg [AK_CN_W-1:0] hit_cn_s1;
  reg [AK_DEV_W-1:0] hit_dev_s1;
  reg [AK_COL_W-1:0] hit_col_s1;
  reg [AK_ROW_W-1:0] hit_row_s1;
  reg [AK_PHS_W-1:0] hit_ph_s1;
  integer slot;

  always @(*) begin
    hit_ph_s1 = {AK_PHS_W{1'b0}};
    if (fixed_hit_s1) begin
      hit_cn_s1 = ts_cn_s1;
      hit_dev_s1 = word_s1[AK_FHIT_DEV_LSB+:AK_DEV_W];
      hit_col_s1 = word_s1[AK_FHIT_COL_LSB+:AK_COL_W];
      hit_row_s1 = word_s1[AK_FHIT_ROW_LSB+:AK_ROW_W];
      hit_ph_s1[AK_PH_W-1:0] = word_s1[AK_FHIT_PH_LSB+:AK_PH_W];
    end else begin
      hit_cn_s1  = ak_cfg_format ? ctx_cn_q : td_cn_q;
      hit_dev_s1 = ak_cfg_format ? ctx_dev_q : td_dev_q;
      hit_col_s1 = word_s1[AK_CHIT_COL_LSB+:AK_COL_W];
      if (is_cgrp_s1) begin
        hit_row_s1 = {word_s1[AK_CGRP_GRP_LSB+:AK_GRP_W], 2'b00};
        // Put row 4g in slot 0; the word carries it in the top nibble
        for (slot = 0; slot < AK_NPH; slot = slot + 1) begin
          hit_ph_s1[slot*AK_PH_W+:AK_PH_W] = word_s1[AK_CGRP_PH_LSB+(AK_NPH-1-slot)*AK_PH_W+:AK_PH_W];
        end
      end else begin
        hit_row_s1 = word_s1[AK_CHIT_ROW_LSB+:AK_ROW_W];
        hit_ph_s1[AK_PH_W-1:0] = word_s1[AK_CHIT_PH_LSB+:AK_PH_W];
      end
    end
  end

  // Check the hit crossing against e, or against the age while e is not known
  wire [AK_CN_W-1:0] hit_age_s1 = ak_cn - hit_cn_s1;
  wire [AK_CN_W-1:0] hit_lag_s1 = expect_q - hit_cn_s1;
  wire hit_past_s1 = (hit_age_s1 != {AK_CN_W{1'b0}});
  wire hit_in_range_s1 = adopt_q ? (hit_past_s1 && (hit_age_s1 <= AGE_VALID_MAX)) :
      pending_q ? (hit_past_s1 && ((hit_lag_s1 < AGE_WINDOW) || hit_lag_s1[AK_CN_W-1] || expect_stale ||
      stale_q)) :
      (hit_lag_s1 < AGE_WINDOW);

  // Check the word against the frame format
  reg word_malformed_s1;
  reg word_hit_s1;
  reg word_ctx_s1;
  reg drop_next_s1;
  reg [1:0] td_next_s1;

  always @(*) begin
    word_malformed_s1 = 1'b0;
    word_hit_s1 = 1'b0;
    word_ctx_s1 = 1'b0;
    drop_next_s1 = drop_q;
    td_next_s1 = TD_NONE;
    if (is_marker_s1) begin
      word_malformed_s1 = marker_zero_bad_s1 || (td_q == TD_GOOD);
      drop_next_s1 = 1'b0;
    end else if (ak_cfg_format) begin
      if (is_ctx_s1) begin
        word_malformed_s1 = ctx_zero_bad_s1;
        word_ctx_s1 = !ctx_zero_bad_s1;
        drop_next_s1 = ctx_zero_bad_s1;
      end else if (drop_q) begin
        word_malformed_s1 = 1'b0;
      end else if (ctx_valid_q && is_chit_s1 && !ak_cfg_group && !chit_zero_bad_s1) begin
        word_hit_s1 = 1'b1;
      end else if (ctx_valid_q && is_cgrp_s1 && ak_cfg_group && !cgrp_zero_bad_s1) begin
        word_hit_s1 = 1'b1;
      end else begin
        word_malformed_s1 = 1'b1;
        drop_next_s1 = 1'b1;
      end
    end else if (is_cgrp_s1 && (td_q == TD_GOOD)) begin
      word_malformed_s1 = cgrp_zero_bad_s1;
      word_hit_s1 = !cgrp_zero_bad_s1;
    end else if (is_cgrp_s1 && (td_q == TD_BAD)) begin
      word_malformed_s1 = 1'b0;
    end else if (fixed_hit_s1 && !ak_cfg_group) begin
      word_hit_s1 = 1'b1;
    end else if (is_ftd_s1 && ak_cfg_group && !ctx_zero_bad_s1) begin
      // A TD word replacing one that found no group leaves that one malformed
      word_malformed_s1 = (td_q == TD_GOOD);
      td_next_s1 = TD_GOOD;
    end else begin
      word_malformed_s1 = 1'b1;
      td_next_s1 = is_ftd_s1 ? TD_BAD : TD_NONE;
    end
  end

  wire hit_ok_s1 = word_hit_s1 && hit_in_range_s1;
  wire hit_range_err_s1 = word_hit_s1 && !hit_in_range_s1;

  // Classify the marker by the table of expected crossings
  wire [AK_CN_W-1:0] marker_cn_s1 = ts_cn_s1;
  wire [AK_CN_W-1:0] marker_age_s1 = ak_cn - marker_cn_s1;
  wire [AK_CN_W-1:0] marker_ahead_s1 = marker_cn_s1 - expect_q;
  wire marker_past_s1 = (marker_age_s1 != {AK_CN_W{1'b0}});
  wire marker_age_ok_s1 = marker_past_s1 && (marker_age_s1 <= AGE_VALID_MAX);
  wire marker_adopt_s1 = adopt_q && marker_age_ok_s1;

  // Take a late marker of e and a range of any forward distance, so a backlogged link catches up
  wire marker_expected_s1 = !adopt_q && (marker_cn_s1 == expect_q) && marker_past_s1;
  wire marker_range_s1 = !adopt_q && !marker_expected_s1 && pending_q && marker_past_s1 &&
      (marker_ahead_s1 != {AK_CN_W{1'b0}}) && !marker_ahead_s1[AK_CN_W-1];

  // Resume after a loss too long for a range from e, flagging only crossings that can be open
  wire marker_restart_s1 = !adopt_q && !marker_expected_s1 && !marker_range_s1 && pending_q &&
      marker_past_s1 && (stale_q || (expect_stale && (marker_age_s1 < expect_age)));
  wire marker_slip_s1 = !adopt_q && !marker_expected_s1 && !marker_range_s1 && !marker_restart_s1;

  wire [SLOTS-1:0] marker_slots_s1;
  assign marker_slots_s1[0] = word_malformed_s1 && !adopt_q;
  assign marker_slots_s1[1] = marker_slip_s1 && marker_age_ok_s1;
  assign marker_slots_s1[2] = marker_range_s1 || marker_restart_s1 || marker_slip_s1;
  assign marker_slots_s1[3] = 1'b1;

  // End a frame that adopt mode rejects quietly, so that its open cluster still closes with it
  wire marker_quiet_s1 = adopt_q && !marker_adopt_s1;

  // Pick the next marker item, from the queue while it holds items
  wire busy = (mq_valid_q != {SLOTS{1'b0}});
  wire [SLOTS-1:0] slots_src = busy ? mq_valid_q : marker_slots_s1;
  wire [SLOTS-1:0] slot_first = slots_src & (~slots_src + {{(SLOTS - 1) {1'b0}}, 1'b1});
  wire [AK_CN_W-1:0] expect_src = busy ? mq_expect_q : expect_q;
  wire [AK_CN_W-1:0] marker_src = busy ? mq_marker_q : marker_cn_s1;
  wire [AK_FLAGS_W-1:0] cause_src = busy ? mq_cause_q : pending_cause_q;
  wire slip_src = busy ? mq_slip_q : marker_slip_s1;
  wire restart_src = busy ? mq_restart_q : marker_restart_s1;
  wire [AK_CN_W-1:0] range_first_src = restart_src ? marker_src - AGE_WINDOW : expect_src;

  reg [AK_PITEM_W-1:0] marker_item;

  always @(*) begin
    case (slot_first)
      SLOT_MALFORMED:
      marker_item = token_item(AK_LBEAT_ERROR, expect_src, expect_src, CAUSE_MALFORMED);
      SLOT_TS_M: marker_item = token_item(AK_LBEAT_ERROR, marker_src, marker_src, CAUSE_TIMESTAMP);
      SLOT_E: begin
        if (slip_src) begin
          marker_item = token_item(AK_LBEAT_ERROR, expect_src, expect_src, CAUSE_TIMESTAMP);
        end else begin
          marker_item = token_item(AK_LBEAT_RANGE, range_first_src, marker_src - CN_ONE, cause_src);
        end
      end
      SLOT_END: begin
        marker_item = token_item(
          AK_LBEAT_FRAME_END,
          slip_src ? expect_src : marker_src,
          slip_src ? expect_src : marker_src,
          NO_CAUSE
        );
        marker_item[AK_PITEM_QUIET_BIT] = !busy && marker_quiet_s1;
      end
      default: marker_item = {AK_PITEM_W{1'b0}};
    endcase
  end

  // Map receiver causes to crossing flags
  wire [AK_FLAGS_W-1:0] rx_cause_s1 = (word_s1[AK_RXERR_CRC] ? CAUSE_CRC : NO_CAUSE) |
      (word_s1[AK_RXERR_ALIGN] ? CAUSE_ALIGN : NO_CAUSE) |
      ((word_s1[AK_RXERR_OVERFLOW] || word_s1[AK_RXERR_LONG]) ? CAUSE_OVERFLOW : NO_CAUSE);

  // Choose the item for a taken word
  reg word_emit_s1;
  reg [AK_PITEM_W-1:0] word_item_s1;

  always @(*) begin
    word_emit_s1 = 1'b0;
    word_item_s1 = token_item(AK_LBEAT_ERROR, expect_q, expect_q, CAUSE_TIMESTAMP);
    if (token_s1) begin
      // Send nothing for a token whose causes are already pending on the same e
      word_emit_s1 = !adopt_q && !(pending_q && ((rx_cause_s1 & ~pending_cause_q) == NO_CAUSE));
      word_item_s1 = token_item(AK_LBEAT_ERROR, expect_q, expect_q, rx_cause_s1);
    end else if (is_marker_s1) begin
      word_emit_s1 = 1'b1;
      word_item_s1 = marker_item;
    end else if (word_malformed_s1) begin
      word_emit_s1 = !adopt_q;
      word_item_s1 = token_item(AK_LBEAT_ERROR, expect_q, expect_q, CAUSE_MALFORMED);
    end else if (hit_range_err_s1) begin
      word_emit_s1 = !adopt_q;
    end else if (hit_ok_s1) begin
      word_emit_s1 = 1'b1;
      word_item_s1 = {AK_PITEM_W{1'b0}};
      word_item_s1[AK_PITEM_TYPE_LSB+:2] = AK_LBEAT_CLUSTER;
      word_item_s1[AK_PITEM_GROUP_BIT] = is_cgrp_s1;
      word_item_s1[AK_CLU_CN_LSB+:AK_CN_W] = hit_cn_s1;
      word_item_s1[AK_CLU_DEV_LSB+:AK_DEV_W] = hit_dev_s1;
      word_item_s1[AK_CLU_COL_LSB+:AK_COL_W] = hit_col_s1;
      word_item_s1[AK_CLU_ROW_LSB+:AK_ROW_W] = hit_row_s1;
      word_item_s1[AK_CLU_PH_LSB+:AK_PHS_W] = hit_ph_s1;
    end
  end

  // Take a word only when the output can take its first item
  assign rx_take_s1 = rx_valid_s1 && !busy && out_free;
  wire take_marker_s1 = rx_take_s1 && !token_s1 && is_marker_s1;
  wire take_frame_word_s1 = rx_take_s1 && !token_s1 && !is_marker_s1;
  wire leave_adopt = !ak_cfg_enable || ak_resync_restart;

  always @(*) begin
    out_item = busy ? marker_item : word_item_s1;
  end

  wire out_valid_s1 = busy || (rx_valid_s1 && word_emit_s1);

  // Track e, adopt mode and pending causes
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      adopt_q <= 1'b1;
      expect_q <= {AK_CN_W{1'b0}};
      pending_q <= 1'b0;
      pending_cause_q <= NO_CAUSE;
      stale_q <= 1'b0;
    end else begin
      stale_q <= stale_seen;
      if (rx_take_s1 && token_s1) begin
        pending_q <= 1'b1;
        pending_cause_q <= pending_cause_q | rx_cause_s1;
      end
      if (take_marker_s1) begin
        if (marker_adopt_s1 || marker_expected_s1 || marker_range_s1 || marker_restart_s1) begin
          expect_q <= marker_cn_s1 + CN_ONE;
          adopt_q  <= 1'b0;
        end else if (marker_slip_s1) begin
          expect_q <= expect_q + CN_ONE;
        end
        if (!adopt_q || marker_adopt_s1) begin
          pending_q <= 1'b0;
          pending_cause_q <= NO_CAUSE;
          stale_q <= 1'b0;
        end
      end
      if (leave_adopt) begin
        adopt_q <= 1'b1;
        pending_q <= 1'b0;
        pending_cause_q <= NO_CAUSE;
        stale_q <= 1'b0;
      end
    end
  end

  // Track the frame's context, drop and TD state
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ctx_valid_q <= 1'b0;
      ctx_cn_q <= {AK_CN_W{1'b0}};
      ctx_dev_q <= {AK_DEV_W{1'b0}};
      drop_q <= 1'b0;
      td_q <= TD_NONE;
      td_cn_q <= {AK_CN_W{1'b0}};
      td_dev_q <= {AK_DEV_W{1'b0}};
    end else begin
      if (take_frame_word_s1) begin
        drop_q <= drop_next_s1;
        td_q   <= td_next_s1;
        if (word_ctx_s1) begin
          ctx_valid_q <= 1'b1;
          ctx_cn_q <= ts_cn_s1;
          ctx_dev_q <= word_s1[AK_CTX_DEV_LSB+:AK_DEV_W];
        end else if (word_malformed_s1 && is_ctx_s1) begin
          ctx_valid_q <= 1'b0;
        end
        if (td_next_s1 == TD_GOOD) begin
          td_cn_q  <= ts_cn_s1;
          td_dev_q <= word_s1[AK_CTX_DEV_LSB+:AK_DEV_W];
        end
      end
      if ((rx_take_s1 && (token_s1 || is_marker_s1)) || leave_adopt) begin
        ctx_valid_q <= 1'b0;
        drop_q <= 1'b0;
        td_q <= TD_NONE;
      end
    end
  end

  // Hold the rest of a marker's items
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      mq_valid_q  <= {SLOTS{1'b0}};
      mq_expect_q <= {AK_CN_W{1'b0}};
      mq_marker_q <= {AK_CN_W{1'b0}};
      mq_cause_q  <= NO_CAUSE;
      mq_slip_q   <= 1'b0;
      mq_restart_q <= 1'b0;
    end else if (busy) begin
      if (out_free) begin
        mq_valid_q <= mq_valid_q & ~slot_first;
      end
    end else if (take_marker_s1) begin
      mq_valid_q  <= marker_slots_s1 & ~slot_first;
      mq_expect_q <= expect_q;
      mq_marker_q <= marker_cn_s1;
      mq_cause_q  <= pending_cause_q;
      mq_slip_q   <= marker_slip_s1;
      mq_restart_q <= marker_restart_s1;
    end
  end

  // Count malformed words and time-stamp errors
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_prs_malformed_evt <= 1'b0;
      ak_prs_ts_evt <= 1'b0;
    end else begin
      ak_prs_malformed_evt <= rx_take_s1 && !token_s1 && word_malformed_s1;
      ak_prs_ts_evt <= rx_take_s1 && !token_s1 &&
          ((is_marker_s1 && marker_slip_s1) || (is_marker_s1 && adopt_q && !marker_adopt_s1) ||
           (!is_marker_s1 && hit_range_err_s1));
    end
  end

  // Report idle once the hold is seen and no word or item is left
  // An empty slice register means an empty skid register too.
  reg hold_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) hold_q <= 1'b0;
    else hold_q <= ak_resync_hold;
  end

  assign ak_prs_idle = hold_q && !rx_valid_s1 && !busy && !ak_prs_valid;

  // Register the item stream
  ak_pipe_reg #(
      .WIDTH(AK_PITEM_W)
  ) u_out (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(out_valid_s1),
      .ak_in_ready(out_free),
      .ak_in_data(out_item),
      .ak_out_valid(ak_prs_valid),
      .ak_out_ready(ak_prs_ready),
      .ak_out_data(ak_prs_data)
  );

endmodule
