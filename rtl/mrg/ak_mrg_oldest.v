// Merger oldest-crossing tree
module ak_mrg_oldest (
    ak_clk,
    ak_rst_n,
    ak_valid,
    ak_age,
    ak_cn,
    ak_oldest_valid,
    ak_oldest_cn
);
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PAIRS = AK_LINKS / 2;
  localparam integer GROUPS = AK_LINKS / 4;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_LINKS-1:0] ak_valid;
  input wire [AK_LINKS*AK_CN_W-1:0] ak_age;
  input wire [AK_LINKS*AK_CN_W-1:0] ak_cn;
  output reg ak_oldest_valid;
  output reg [AK_CN_W-1:0] ak_oldest_cn;

  wire [PAIRS-1:0] pair_valid;
  wire [PAIRS*AK_CN_W-1:0] pair_age;
  wire [PAIRS*AK_CN_W-1:0] pair_cn;
  wire [GROUPS-1:0] group_valid;
  wire [GROUPS*AK_CN_W-1:0] group_age;
  wire [GROUPS*AK_CN_W-1:0] group_cn;

  reg [GROUPS-1:0] group_valid_s1;
  reg [GROUPS*AK_CN_W-1:0] group_age_s1;
  reg [GROUPS*AK_CN_W-1:0] group_cn_s1;

  wire [1:0] half_valid;
  wire [2*AK_CN_W-1:0] half_age;
  wire [2*AK_CN_W-1:0] half_cn;
  wire top_low;

  // Keep the older of each pair, the lower index on a tie
  genvar i;
  generate
    for (i = 0; i < PAIRS; i = i + 1) begin : g_pair
      wire low = ak_valid[2*i] &&
          (!ak_valid[2*i+1] || ak_age[2*i*AK_CN_W+:AK_CN_W] >= ak_age[(2*i+1)*AK_CN_W+:AK_CN_W]);
      assign pair_valid[i] = ak_valid[2*i] || ak_valid[2*i+1];
      assign pair_age[i*AK_CN_W+:AK_CN_W] = low ?
          ak_age[2*i*AK_CN_W+:AK_CN_W] : ak_age[(2*i+1)*AK_CN_W+:AK_CN_W];
      assign pair_cn[i*AK_CN_W+:AK_CN_W] = low ?
          ak_cn[2*i*AK_CN_W+:AK_CN_W] : ak_cn[(2*i+1)*AK_CN_W+:AK_CN_W];
    end

    for (i = 0; i < GROUPS; i = i + 1) begin : g_group
      wire low = pair_valid[2*i] &&
          (!pair_valid[2*i+1] ||
           pair_age[2*i*AK_CN_W+:AK_CN_W] >= pair_age[(2*i+1)*AK_CN_W+:AK_CN_W]);
      assign group_valid[i] = pair_valid[2*i] || pair_valid[2*i+1];
      assign group_age[i*AK_CN_W+:AK_CN_W] = low ?
          pair_age[2*i*AK_CN_W+:AK_CN_W] : pair_age[(2*i+1)*AK_CN_W+:AK_CN_W];
      assign group_cn[i*AK_CN_W+:AK_CN_W] = low ?
          pair_cn[2*i*AK_CN_W+:AK_CN_W] : pair_cn[(2*i+1)*AK_CN_W+:AK_CN_W];
    end

    for (i = 0; i < 2; i = i + 1) begin : g_half
      wire low = group_valid_s1[2*i] &&
          (!group_valid_s1[2*i+1] ||
           group_age_s1[2*i*AK_CN_W+:AK_CN_W] >= group_age_s1[(2*i+1)*AK_CN_W+:AK_CN_W]);
      assign half_valid[i] = group_valid_s1[2*i] || group_valid_s1[2*i+1];
      assign half_age[i*AK_CN_W+:AK_CN_W] = low ?
          group_age_s1[2*i*AK_CN_W+:AK_CN_W] : group_age_s1[(2*i+1)*AK_CN_W+:AK_CN_W];
      assign half_cn[i*AK_CN_W+:AK_CN_W] = low ?
          group_cn_s1[2*i*AK_CN_W+:AK_CN_W] : group_cn_s1[(2*i+1)*AK_CN_W+:AK_CN_W];
    end
  endgenerate

  assign top_low = half_valid[0] &&
      (!half_valid[1] || half_age[0+:AK_CN_W] >= half_age[AK_CN_W+:AK_CN_W]);

  // Register the group winners, then the overall winner
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      group_valid_s1  <= {GROUPS{1'b0}};
      ak_oldest_valid <= 1'b0;
    end else begin
      group_valid_s1  <= group_valid;
      ak_oldest_valid <= |half_valid;
    end
  end

  always @(posedge ak_clk) begin
    group_age_s1 <= group_age;
    group_cn_s1  <= group_cn;
    ak_oldest_cn <= top_low ? half_cn[0+:AK_CN_W] : half_cn[AK_CN_W+:AK_CN_W];
  end
endmodule
