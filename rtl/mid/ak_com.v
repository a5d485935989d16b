// Centroid
module ak_com (
    ak_clk,
    ak_rst_n,
    ak_resync_hold,
    ak_xlt_valid,
    ak_xlt_ready,
    ak_xlt_clu_valid,
    ak_xlt_clu,
    ak_xlt_entry,
    ak_xlt_zone,
    ak_xlt_tick_valid,
    ak_xlt_tick_cn,
    ak_xlt_tick_mask,
    ak_xlt_tick_restart,
    ak_xlt_prog_valid,
    ak_xlt_prog_cn,
    ak_xlt_tok_valid,
    ak_xlt_tok,
    ak_com_valid,
    ak_com_ready,
    ak_com_hit_valid,
    ak_com_hit,
    ak_com_tick_valid,
    ak_com_tick_cn,
    ak_com_tick_mask,
    ak_com_tick_restart,
    ak_com_prog_valid,
    ak_com_prog_cn,
    ak_com_tok_valid,
    ak_com_tok,
    ak_com_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = 64;
  localparam integer SUM_W = 6;
  localparam integer MOMENT_W = 7;
  localparam integer NUMERATOR_W = MOMENT_W + SUM_W;
  localparam integer DENOMINATOR_W = SUM_W + 1;
  localparam integer QUOTIENT_W = 7;

  // Side bands
  localparam integer SIDE_TICK_MASK_LSB = 0;
  localparam integer SIDE_TICK_CN_LSB = SIDE_TICK_MASK_LSB + AK_LINKS;
  localparam integer SIDE_TICK_BIT = SIDE_TICK_CN_LSB + AK_CN_W;
  localparam integer SIDE_RESTART_BIT = SIDE_TICK_BIT + 1;
  localparam integer SIDE_PROG_CN_LSB = SIDE_RESTART_BIT + 1;
  localparam integer SIDE_PROG_BIT = SIDE_PROG_CN_LSB + AK_CN_W;
  localparam integer SIDE_TOK_LSB = SIDE_PROG_BIT + 1;
  localparam integer SIDE_TOK_BIT = SIDE_TOK_LSB + AK_TOK_W;
  localparam integer SIDE_W = SIDE_TOK_BIT + 1;

  // Payload carried beside the divider
  localparam integer PAY_X_LSB = 0;
  localparam integer PAY_Y_LSB = PAY_X_LSB + AK_XY_W;
  localparam integer PAY_Z_BIT = PAY_Y_LSB + AK_XY_W;
  localparam integer PAY_AXIS_BIT = PAY_Z_BIT + 1;
  localparam integer PAY_SIGN_BIT = PAY_AXIS_BIT + 1;
  localparam integer PAY_ZONE_LSB = PAY_SIGN_BIT + 1;
  localparam integer PAY_CLU_LSB = PAY_ZONE_LSB + AK_ZONE_W;
  localparam integer PAY_CLU_BIT = PAY_CLU_LSB + AK_CLU_W;
  localparam integer PAY_SIDE_LSB = PAY_CLU_BIT + 1;
  localparam integer PAY_W = PAY_SIDE_LSB + SIDE_W;

  // Output beat
  localparam integer OUT_SIDE_LSB = 0;
  localparam integer OUT_HIT_BIT = OUT_SIDE_LSB + SIDE_W;
  localparam integer OUT_HIT_LSB = OUT_HIT_BIT + 1;
  localparam integer OUT_W = OUT_HIT_LSB + AK_HIT_W;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_resync_hold;
  input wire ak_xlt_valid;
  output wire ak_xlt_ready;
  input wire ak_xlt_clu_valid;
  input wire [AK_CLU_W-1:0] ak_xlt_clu;
  input wire [ENTRY_W-1:0] ak_xlt_entry;
  input wire [AK_ZONE_W-1:0] ak_xlt_zone;
  input wire ak_xlt_tick_valid;
  input wire [AK_CN_W-1:0] ak_xlt_tick_cn;
  input wire [AK_LINKS-1:0] ak_xlt_tick_mask;
  input wire ak_xlt_tick_restart;
  input wire ak_xlt_prog_valid;
  input wire [AK_CN_W-1:0] ak_xlt_prog_cn;
  input wire ak_xlt_tok_valid;
  input wire [AK_TOK_W-1:0] ak_xlt_tok;
  output wire ak_com_valid;
  input wire ak_com_ready;
  output wire ak_com_hit_valid;
  output wire [AK_HIT_W-1:0] ak_com_hit;
  output wire ak_com_tick_valid;
  output wire [AK_CN_W-1:0] ak_com_tick_cn;
  output wire [AK_LINKS-1:0] ak_com_tick_mask;
  output wire ak_com_tick_restart;
  output wire ak_com_prog_valid;
  output wire [AK_CN_W-1:0] ak_com_prog_cn;
  output wire ak_com_tok_valid;
  output wire [AK_TOK_W-1:0] ak_com_tok;
  output wire ak_com_idle;

  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg valid_s4;
  reg valid_s5;
  reg valid_s6;
  reg [PAY_W-1:0] payload_s1;
  reg [PAY_W-1:0] payload_s2;
  reg [PAY_W-1:0] payload_s3;
  reg [PAY_W-1:0] payload_s4;
  reg [PAY_W-1:0] payload_s5;
  reg [PAY_W-1:0] payload_s6;
  reg [NUMERATOR_W-1:0] numerator_s2;
  reg [DENOMINATOR_W-1:0] denominator_s2;
  reg hold_seen;

  // Every stage moves only while the output slice takes a beat
  wire advance;
  assign ak_xlt_ready = advance;

  wire [PAY_W-1:0] payload_in = {
    ak_xlt_tok_valid,
    ak_xlt_tok,
    ak_xlt_prog_valid,
    ak_xlt_prog_cn,
    ak_xlt_tick_restart,
    ak_xlt_tick_valid,
    ak_xlt_tick_cn,
    ak_xlt_tick_mask,
    ak_xlt_clu_valid,
    ak_xlt_clu,
    ak_xlt_zone,
    ak_xlt_entry[AK_XLT_SIGN_BIT],
    ak_xlt_entry[AK_XLT_AXIS_BIT],
    ak_xlt_entry[AK_XLT_Z_BIT],
    ak_xlt_entry[AK_XLT_Y_LSB+:AK_XY_W],
    ak_xlt_entry[AK_XLT_X_LSB+:AK_XY_W]
  };

  // Weights, falling back to the hit mask when every pulse height is zero
  wire [AK_PHS_W-1:0] heights_s1 = payload_s1[PAY_CLU_LSB+AK_CLU_PH_LSB+:AK_PHS_W];
  wire [AK_NPH-1:0] mask_s1 = payload_s1[PAY_CLU_LSB+AK_CLU_HMASK_LSB+:AK_NPH];
  wire use_mask_s1 = (heights_s1 == {AK_PHS_W{1'b0}});
  wire [AK_PH_W-1:0] weight_s1[0:AK_NPH-1];

  genvar slot;
  generate
    for (slot = 0; slot < AK_NPH; slot = slot + 1) begin : g_weight
      assign weight_s1[slot] = use_mask_s1 ? {{(AK_PH_W - 1) {1'b0}}, mask_s1[slot]} :
          heights_s1[slot*AK_PH_W+:AK_PH_W];
    end
  endgenerate

  // Sum and first moment
  wire [SUM_W-1:0] sum_s1 = {2'b00, weight_s1[0]} + {2'b00, weight_s1[1]} +
      {2'b00, weight_s1[2]} + {2'b00, weight_s1[3]};
  wire [MOMENT_W-1:0] moment_s1 = {3'b000, weight_s1[1]} + {2'b00, weight_s1[2], 1'b0} +
      {2'b00, weight_s1[3], 1'b0} + {3'b000, weight_s1[3]};

  // Numerator 64 T + S is a concatenation because S is below 64
  wire [NUMERATOR_W-1:0] numerator_s1 = {moment_s1, sum_s1};
  wire [DENOMINATOR_W-1:0] denominator_s1 = {sum_s1, 1'b0};

  // Stage registers
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= ak_xlt_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  always @(posedge ak_clk) begin
    if (advance) begin
      payload_s1 <= payload_in;
      payload_s2 <= payload_s1;
      payload_s3 <= payload_s2;
      payload_s4 <= payload_s3;
      payload_s5 <= payload_s4;
      payload_s6 <= payload_s5;
      numerator_s2 <= numerator_s1;
      denominator_s2 <= denominator_s1;
    end
  end

  // Divide in stages 3 to 6
  wire [QUOTIENT_W-1:0] center_s6;

  ak_com_div #(
      .NUMERATOR_W(NUMERATOR_W),
      .DENOMINATOR_W(DENOMINATOR_W),
      .QUOTIENT_W(QUOTIENT_W),
      .STEPS_PER_STAGE(2)
  ) u_div (
      .ak_clk(ak_clk),
      .ak_enable(advance),
      .ak_numerator(numerator_s2),
      .ak_denominator(denominator_s2),
      .ak_quotient(center_s6)
  );

  // Row position and coordinates
  wire [AK_CLU_W-1:0] clu_s6 = payload_s6[PAY_CLU_LSB+:AK_CLU_W];
  wire [AK_ROW_W-1:0] row_s6 = clu_s6[AK_CLU_ROW_LSB+:AK_ROW_W];
  wire [AK_ROWPOS_W-1:0] rowpos_s6 = {row_s6, {AK_SUBPIX_W{1'b0}}} +
      {{(AK_ROWPOS_W - QUOTIENT_W) {1'b0}}, center_s6};
  wire [AK_XY_W-1:0] x_base_s6 = payload_s6[PAY_X_LSB+:AK_XY_W];
  wire [AK_XY_W-1:0] y_base_s6 = payload_s6[PAY_Y_LSB+:AK_XY_W];
  wire axis_s6 = payload_s6[PAY_AXIS_BIT];
  wire sign_s6 = payload_s6[PAY_SIGN_BIT];
  wire [AK_XY_W-1:0] along_s6 = axis_s6 ? y_base_s6 : x_base_s6;
  wire [AK_XY_W-1:0] offset_s6 = {{(AK_XY_W - AK_ROWPOS_W) {1'b0}}, rowpos_s6};
  wire [AK_XY_W-1:0] moved_s6 = sign_s6 ? along_s6 - offset_s6 : along_s6 + offset_s6;
  wire [AK_XY_W-1:0] x_s6 = axis_s6 ? x_base_s6 : moved_s6;
  wire [AK_XY_W-1:0] y_s6 = axis_s6 ? moved_s6 : y_base_s6;

  // Hit record
  wire [AK_HIT_W-1:0] hit_s6 = {
    clu_s6[AK_CLU_LINK_LSB+:AK_LINK_W],
    clu_s6[AK_CLU_UNC_BIT],
    clu_s6[AK_CLU_CORR_BIT],
    clu_s6[AK_CLU_CUT_BIT],
    clu_s6[AK_CLU_PH_LSB+:AK_PHS_W],
    payload_s6[PAY_ZONE_LSB+:AK_ZONE_W],
    payload_s6[PAY_Z_BIT],
    y_s6,
    x_s6,
    clu_s6[AK_CLU_CN_LSB+:AK_CN_W]
  };

  // Output slice
  wire [OUT_W-1:0] out_data;

  ak_pipe_reg #(
      .WIDTH(OUT_W)
  ) u_out (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(valid_s6),
      .ak_in_ready(advance),
      .ak_in_data({hit_s6, payload_s6[PAY_CLU_BIT], payload_s6[PAY_SIDE_LSB+:SIDE_W]}),
      .ak_out_valid(ak_com_valid),
      .ak_out_ready(ak_com_ready),
      .ak_out_data(out_data)
  );

  assign ak_com_hit = out_data[OUT_HIT_LSB+:AK_HIT_W];
  assign ak_com_hit_valid = out_data[OUT_HIT_BIT];
  // Idle once the hold is seen and no stage or slice word holds a cluster or a token
  // Beats with only a tick or progress are left out. The strobes go on sending them during a
  // resync, so at short strobe periods the unit would never be idle.
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      hold_seen <= 1'b0;
    end else begin
      hold_seen <= ak_resync_hold;
    end
  end

  function carries_work;
    input [PAY_W-1:0] payload;
    carries_work = payload[PAY_CLU_BIT] || payload[PAY_SIDE_LSB+SIDE_TOK_BIT];
  endfunction

  wire work_s1 = valid_s1 && carries_work(payload_s1);
  wire work_s2 = valid_s2 && carries_work(payload_s2);
  wire work_s3 = valid_s3 && carries_work(payload_s3);
  wire work_s4 = valid_s4 && carries_work(payload_s4);
  wire work_s5 = valid_s5 && carries_work(payload_s5);
  wire work_s6 = valid_s6 && carries_work(payload_s6);
  wire work_out = ak_com_valid && (ak_com_hit_valid || ak_com_tok_valid);

  assign ak_com_idle = hold_seen && !work_out &&
      !(work_s1 || work_s2 || work_s3 || work_s4 || work_s5 || work_s6);

  assign ak_com_tok_valid = out_data[OUT_SIDE_LSB+SIDE_TOK_BIT];
  assign ak_com_tok = out_data[OUT_SIDE_LSB+SIDE_TOK_LSB+:AK_TOK_W];
  assign ak_com_prog_valid = out_data[OUT_SIDE_LSB+SIDE_PROG_BIT];
  assign ak_com_prog_cn = out_data[OUT_SIDE_LSB+SIDE_PROG_CN_LSB+:AK_CN_W];
  assign ak_com_tick_valid = out_data[OUT_SIDE_LSB+SIDE_TICK_BIT];
  assign ak_com_tick_cn = out_data[OUT_SIDE_LSB+SIDE_TICK_CN_LSB+:AK_CN_W];
  assign ak_com_tick_mask = out_data[OUT_SIDE_LSB+SIDE_TICK_MASK_LSB+:AK_LINKS];
  assign ak_com_tick_restart = out_data[OUT_SIDE_LSB+SIDE_RESTART_BIT];

endmodule
