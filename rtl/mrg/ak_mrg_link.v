// Merger link queue and head
module ak_mrg_link (
    ak_clk,
    ak_rst_n,
    ak_run,
    ak_lb_valid,
    ak_lb_ready,
    ak_lb_data,
    ak_cn,
    ak_cn_next,
    ak_oldest_valid,
    ak_oldest_cn,
    ak_pop,
    ak_head_valid,
    ak_head_data,
    ak_head_age,
    ak_head_cn_age,
    ak_head_level,
    ak_head_elig,
    ak_head_old,
    ak_empty
);
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  parameter integer QUEUE_DEPTH = 4;
  parameter integer LEVELS = 31;
  parameter integer HEAD_AGE_MAX = 1984;

  localparam integer COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [AK_CN_W-1:0] AGE_OLD = HEAD_AGE_MAX[AK_CN_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_run;
  input wire ak_lb_valid;
  output wire ak_lb_ready;
  input wire [AK_LBEAT_W-1:0] ak_lb_data;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire [AK_CN_W-1:0] ak_cn_next;
  input wire ak_oldest_valid;
  input wire [AK_CN_W-1:0] ak_oldest_cn;
  input wire ak_pop;
  output reg ak_head_valid;
  output reg [AK_LBEAT_W-1:0] ak_head_data;
  output reg [AK_CN_W-1:0] ak_head_age;
  output reg [AK_CN_W-1:0] ak_head_cn_age;
  output reg [LEVELS-1:0] ak_head_level;
  output reg ak_head_elig;
  output reg ak_head_old;
  output wire ak_empty;

  wire queue_ready;
  wire queue_valid;
  wire queue_pop;
  wire [AK_LBEAT_W-1:0] queue_data;
  // verilator lint_off UNUSEDSIGNAL
  wire [COUNT_W-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  wire [AK_CN_W-1:0] queue_cn;
  wire [AK_CN_W-1:0] head_cn;
  wire [AK_CN_W-1:0] queue_age;
  wire [AK_CN_W-1:0] head_age;
  wire [AK_CN_W-1:0] oldest_age;
  wire [AK_CN_W-1:0] queue_cn_age;
  wire [AK_CN_W-1:0] head_cn_age;
  wire queue_elig;
  wire head_elig;
  wire [LEVELS-1:0] queue_level;
  wire [LEVELS-1:0] head_level;

  // Queue link beats
  ak_fifo #(
      .WIDTH(AK_LBEAT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(ak_lb_valid && ak_run),
      .ak_in_ready(queue_ready),
      .ak_in_data(ak_lb_data),
      .ak_out_valid(queue_valid),
      .ak_out_ready(queue_pop),
      .ak_out_data(queue_data),
      .ak_count(queue_count)
  );

  assign ak_lb_ready = queue_ready && ak_run;
  assign ak_empty = !queue_valid && !ak_head_valid;
  assign queue_pop = queue_valid && (!ak_head_valid || ak_pop);

  // Order a range token by its last crossing and every other beat by its first
  assign queue_cn = queue_data[AK_LBEAT_TYPE_LSB+:2] == AK_LBEAT_RANGE ?
      queue_data[AK_TOK_LAST_LSB+:AK_CN_W] : queue_data[AK_TOK_FIRST_LSB+:AK_CN_W];
  assign head_cn = ak_head_data[AK_LBEAT_TYPE_LSB+:2] == AK_LBEAT_RANGE ?
      ak_head_data[AK_TOK_LAST_LSB+:AK_CN_W] : ak_head_data[AK_TOK_FIRST_LSB+:AK_CN_W];

  // Age both candidates for the head against the oldest head of the last tree pass
  assign queue_age = ak_cn - queue_cn;
  assign head_age = ak_cn - head_cn;
  assign oldest_age = ak_cn - ak_oldest_cn;
  assign queue_elig = (queue_data[AK_LBEAT_TYPE_LSB+:2] == AK_LBEAT_CLUSTER) &&
      (!ak_oldest_valid || queue_age >= oldest_age);
  assign head_elig = (ak_head_data[AK_LBEAT_TYPE_LSB+:2] == AK_LBEAT_CLUSTER) &&
      (!ak_oldest_valid || head_age >= oldest_age);

  // Age both candidates against the crossing that the merger registers next
  // The merger compares this age with its pointers in the cycle the head is seen, so it must be
  // exact there, unlike the ordering age, which sees a crossing step one cycle late.
  assign queue_cn_age = ak_cn_next - queue_cn;
  assign head_cn_age = ak_cn_next - head_cn;

  // Code small ages as a thermometer, so the grant can find the oldest class in one cycle
  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      assign queue_level[level] = queue_age > level;
      assign head_level[level]  = head_age > level;
    end
  endgenerate

  // Load the head
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) ak_head_valid <= 1'b0;
    else ak_head_valid <= (ak_head_valid && !ak_pop) || queue_valid;
  end

  always @(posedge ak_clk) begin
    if (queue_pop) begin
      ak_head_data  <= queue_data;
      ak_head_age   <= queue_age;
      ak_head_level <= queue_level;
      ak_head_elig  <= queue_elig;
      ak_head_old   <= queue_age >= AGE_OLD;
      ak_head_cn_age <= queue_cn_age;
    end else begin
      ak_head_age   <= head_age;
      ak_head_level <= head_level;
      ak_head_elig  <= head_elig;
      ak_head_old   <= head_age >= AGE_OLD;
      ak_head_cn_age <= head_cn_age;
    end
  end
endmodule
