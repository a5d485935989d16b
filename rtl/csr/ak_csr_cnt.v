// Event counters
module ak_csr_cnt (
    ak_clk,
    ak_rst_n,
    ak_clear,
    ak_cnt_inc,
    ak_link_evt,
    ak_tmr_evt,
    ak_swap_evt,
    ak_global_idx,
    ak_link_idx,
    ak_global_rdata,
    ak_link_rdata,
    ak_tmr_errors,
    ak_hmap_swaps,
    ak_saturate
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_csr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Width of each per-link counter, read as a 32-bit value
  parameter integer LINK_COUNT_W = 32;

  localparam integer GLOBAL_COUNTERS = AK_GLOBAL_COUNTERS;
  localparam integer INC_W = AK_CNT_INC_W;
  localparam integer LINK_COUNTERS = 8;
  localparam integer LINK_TOTAL = AK_LINKS * LINK_COUNTERS;
  localparam integer COUNT_W = 32;
  localparam integer SHORT_W = 16;
  localparam integer GLOBAL_IDX_W = 5;
  localparam integer LINK_IDX_W = 7;
  localparam [GLOBAL_IDX_W-1:0] GLOBAL_LAST = GLOBAL_COUNTERS[GLOBAL_IDX_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_clear;
  input wire [GLOBAL_COUNTERS*INC_W-1:0] ak_cnt_inc;
  input wire [LINK_TOTAL-1:0] ak_link_evt;
  input wire ak_tmr_evt;
  input wire ak_swap_evt;
  input wire [GLOBAL_IDX_W-1:0] ak_global_idx;
  input wire [LINK_IDX_W-1:0] ak_link_idx;
  output wire [COUNT_W-1:0] ak_global_rdata;
  output wire [COUNT_W-1:0] ak_link_rdata;
  output wire [SHORT_W-1:0] ak_tmr_errors;
  output wire [SHORT_W-1:0] ak_hmap_swaps;
  output reg ak_saturate;

  wire [GLOBAL_COUNTERS*COUNT_W-1:0] global_value;
  wire [LINK_TOTAL*COUNT_W-1:0] link_value;
  wire [GLOBAL_COUNTERS-1:0] global_saturate;
  wire [LINK_TOTAL-1:0] link_saturate;
  wire tmr_saturate;
  wire swap_saturate;

  // Global counters
  genvar i;
  generate
    for (i = 0; i < GLOBAL_COUNTERS; i = i + 1) begin : u_global
      ak_csr_counter #(
          .WIDTH(COUNT_W),
          .INC_W(INC_W)
      ) u_counter (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_clear(ak_clear),
          .ak_inc(ak_cnt_inc[i*INC_W+:INC_W]),
          .ak_value(global_value[i*COUNT_W+:COUNT_W]),
          .ak_saturate(global_saturate[i])
      );
    end

    // Per-link counters
    for (i = 0; i < LINK_TOTAL; i = i + 1) begin : u_link
      wire [LINK_COUNT_W-1:0] value;

      ak_csr_counter #(
          .WIDTH(LINK_COUNT_W)
      ) u_counter (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_clear(ak_clear),
          .ak_inc(ak_link_evt[i]),
          .ak_value(value),
          .ak_saturate(link_saturate[i])
      );

      if (LINK_COUNT_W < COUNT_W) begin : g_extend
        assign link_value[i*COUNT_W+:COUNT_W] = {{(COUNT_W - LINK_COUNT_W) {1'b0}}, value};
      end else begin : g_full
        assign link_value[i*COUNT_W+:COUNT_W] = value;
      end
    end
  endgenerate

  // Short counters of the status registers
  ak_csr_counter #(
      .WIDTH(SHORT_W)
  ) u_tmr_errors (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_clear(ak_clear),
      .ak_inc(ak_tmr_evt),
      .ak_value(ak_tmr_errors),
      .ak_saturate(tmr_saturate)
  );

  ak_csr_counter #(
      .WIDTH(SHORT_W)
  ) u_hmap_swaps (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_clear(ak_clear),
      .ak_inc(ak_swap_evt),
      .ak_value(ak_hmap_swaps),
      .ak_saturate(swap_saturate)
  );

  // Select the counters being read
  wire [GLOBAL_IDX_W-1:0] global_sel = (ak_global_idx < GLOBAL_LAST) ? ak_global_idx : {GLOBAL_IDX_W{1'b0}};
  assign ak_global_rdata = global_value[global_sel*COUNT_W+:COUNT_W];
  assign ak_link_rdata   = link_value[ak_link_idx*COUNT_W+:COUNT_W];

  // Report a counter that saturates
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_saturate <= 1'b0;
    end else begin
      ak_saturate <= (|global_saturate) || (|link_saturate) || tmr_saturate || swap_saturate;
    end
  end

endmodule
