// Descriptor table read pipeline
module ak_wr_desc_pipe (
    ak_clk,
    ak_rst_n,
    ak_flush,
    ak_issue_valid,
    ak_issue_kind,
    ak_issue_addr,
    ak_issue_cn,
    ak_write_valid,
    ak_write_addr,
    ak_raw,
    ak_wb_valid,
    ak_wb_addr,
    ak_wb_data,
    ak_wb_next,
    ak_ret_valid,
    ak_ret_kind,
    ak_ret_addr,
    ak_ret_cn,
    ak_ret_data,
    ak_ret_corr,
    ak_ret_unc,
    ak_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;

  localparam integer CNHI_W = CN_W - CID_W;
  localparam integer KIND_W = AK_DT_KIND_W;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_flush;
  input wire ak_issue_valid;
  input wire [KIND_W-1:0] ak_issue_kind;
  input wire [CID_W-1:0] ak_issue_addr;
  input wire [CN_W-1:0] ak_issue_cn;
  input wire ak_write_valid;
  input wire [CID_W-1:0] ak_write_addr;
  input wire [AK_ECC_W-1:0] ak_raw;
  output wire ak_wb_valid;
  output wire [CID_W-1:0] ak_wb_addr;
  output wire [AK_REC_W-1:0] ak_wb_data;
  output wire ak_wb_next;
  output wire ak_ret_valid;
  output wire [KIND_W-1:0] ak_ret_kind;
  output wire [CID_W-1:0] ak_ret_addr;
  output wire [CN_W-1:0] ak_ret_cn;
  output wire [AK_REC_W-1:0] ak_ret_data;
  output wire ak_ret_corr;
  output wire ak_ret_unc;
  output wire ak_busy;

  // Stage 1: RAM read
  reg s1_valid_q;
  reg [KIND_W-1:0] s1_kind_q;
  reg [CID_W-1:0] s1_addr_q;
  reg [CN_W-1:0] s1_cn_q;

  // Stage 2: decoded word
  reg s2_valid_q;
  reg [KIND_W-1:0] s2_kind_q;
  reg [CID_W-1:0] s2_addr_q;
  reg [CN_W-1:0] s2_cn_q;
  reg [AK_REC_W-1:0] s2_data_q;
  reg s2_corr_q;
  reg s2_unc_q;
  reg s2_kill_q;
  reg s2_early_q;

  // Stage 3: result and write-back
  reg s3_valid_q;
  reg [KIND_W-1:0] s3_kind_q;
  reg [CID_W-1:0] s3_addr_q;
  reg [CN_W-1:0] s3_cn_q;
  reg [AK_REC_W-1:0] s3_ret_q;
  reg [AK_REC_W-1:0] s3_data_q;
  reg s3_corr_q;
  reg s3_unc_q;
  reg s3_mod_q;
  reg s3_kill_q;
  reg s3_early_q;

  // Stage 4: last written word, kept for forwarding
  reg s4_mod_q;
  reg s4_early_q;
  reg [CID_W-1:0] s4_addr_q;
  reg [AK_REC_W-1:0] s4_data_q;

  // Decode
  wire [AK_REC_W-1:0] dec_data;
  wire dec_corr;
  wire dec_unc;

  ak_secded_dec u_dec (
      .ak_code(ak_raw),
      .ak_data(dec_data),
      .ak_corrected(dec_corr),
      .ak_uncorrectable(dec_unc)
  );

  // Forward the newest value of the entry from the two modifications granted just before
  // A stage-4 word overtaken by a direct write while it sat in stage 1 is older than the RAM.
  wire fwd3 = s3_valid_q && s3_mod_q && s3_addr_q == s2_addr_q;
  wire fwd4 = s4_mod_q && !s4_early_q && s4_addr_q == s2_addr_q;
  wire fwd = fwd3 || fwd4;
  wire [AK_REC_W-1:0] newest = fwd3 ? s3_data_q : (fwd4 ? s4_data_q : s2_data_q);
  wire corr = s2_corr_q && !fwd;
  wire unc = s2_unc_q && !fwd;

  // Modify
  wire is_late = s2_kind_q == AK_DT_KIND_LATE;
  wire is_expire = s2_kind_q == AK_DT_KIND_EXPIRE;
  wire is_scrub = s2_kind_q == AK_DT_KIND_SCRUB;
  wire names = newest[AK_DESC_VALID_BIT]
      && newest[AK_DESC_CNHI_LSB+:CNHI_W] == s2_cn_q[CID_W+:CNHI_W];
  wire modify = s2_valid_q && !unc && (((is_late || is_expire) && names) || (is_scrub && corr));
  reg [AK_REC_W-1:0] modified;
  always @(*) begin
    modified = newest;
    if (is_late) modified[AK_DESC_FLAGS_LSB+AK_FLAG_LATE] = 1'b1;
    if (is_expire) modified[AK_DESC_EXPIRED_BIT] = 1'b1;
  end

  // Drop a write-back that a later direct write overtakes, and a scrub write-back after any write
  wire wb_fire = s3_valid_q && s3_mod_q && !s3_kill_q;
  wire s1_hit_write = ak_write_valid && ak_write_addr == s1_addr_q;
  wire s1_hit_wb = wb_fire && s3_addr_q == s1_addr_q && s1_kind_q == AK_DT_KIND_SCRUB;
  wire s2_hit_write = ak_write_valid && ak_write_addr == s2_addr_q;
  wire s2_hit_wb = wb_fire && s3_addr_q == s2_addr_q && is_scrub;
  // Announce only a write-back that will reach the port, so a dropped one holds no close back
  wire s3_kill_next = s2_kill_q || s2_hit_write || s2_hit_wb || ak_flush;

  assign ak_wb_valid = wb_fire;
  assign ak_wb_addr = s3_addr_q;
  assign ak_wb_data = s3_data_q;
  assign ak_wb_next = modify && !s3_kill_next;
  assign ak_ret_valid = s3_valid_q;
  assign ak_ret_kind = s3_kind_q;
  assign ak_ret_addr = s3_addr_q;
  assign ak_ret_cn = s3_cn_q;
  assign ak_ret_data = s3_ret_q;
  assign ak_ret_corr = s3_corr_q;
  assign ak_ret_unc = s3_unc_q;
  // Leave scrub reads out of the busy state, so a short interval never holds off a resync
  assign ak_busy = (s1_valid_q && s1_kind_q != AK_DT_KIND_SCRUB) || (s2_valid_q && !is_scrub)
      || (s3_valid_q && s3_kind_q != AK_DT_KIND_SCRUB);

  // Step the stages
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_corr_q  <= 1'b0;
      s2_unc_q   <= 1'b0;
      s2_kill_q  <= 1'b0;
      s2_early_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_corr_q  <= 1'b0;
      s3_unc_q   <= 1'b0;
      s3_mod_q   <= 1'b0;
      s3_kill_q  <= 1'b0;
      s3_early_q <= 1'b0;
      s4_mod_q   <= 1'b0;
      s4_early_q <= 1'b0;
    end else begin
      s1_valid_q <= ak_issue_valid;

      s2_valid_q <= s1_valid_q;
      s2_corr_q  <= dec_corr;
      s2_unc_q   <= dec_unc;
      s2_kill_q  <= s1_hit_write || s1_hit_wb || ak_flush;
      s2_early_q <= s1_hit_write;

      s3_valid_q <= s2_valid_q;
      s3_corr_q  <= s2_valid_q && corr;
      s3_unc_q   <= s2_valid_q && unc;
      s3_mod_q   <= modify;
      s3_kill_q  <= s3_kill_next;
      s3_early_q <= s2_early_q;

      s4_mod_q   <= s3_valid_q && s3_mod_q && !ak_flush;
      s4_early_q <= s3_early_q;
    end
  end

  // Carry addresses and words
  always @(posedge ak_clk) begin
    s1_kind_q <= ak_issue_kind;
    s1_addr_q <= ak_issue_addr;
    s1_cn_q   <= ak_issue_cn;
    s2_kind_q <= s1_kind_q;
    s2_addr_q <= s1_addr_q;
    s2_cn_q   <= s1_cn_q;
    s2_data_q <= dec_data;
    s3_kind_q <= s2_kind_q;
    s3_addr_q <= s2_addr_q;
    s3_cn_q   <= s2_cn_q;
    s3_ret_q  <= newest;
    s3_data_q <= modified;
    s4_addr_q <= s3_addr_q;
    s4_data_q <= s3_data_q;
  end

endmodule
