// Triplicated configuration registers
module ak_csr_cfg (
    ak_clk,
    ak_rst_n,
    ak_write,
    ak_wdata,
    ak_swap_start,
    ak_swap_done,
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
    ak_swap_pending,
    ak_mismatch,
    ak_mismatch_addr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_csr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Register numbers of the write strobes
  localparam integer CFG_LINK_ENABLE = 0;
  localparam integer CFG_LINK_FORMAT = 1;
  localparam integer CFG_HIT_MODE = 2;
  localparam integer CFG_WINDOW = 3;
  localparam integer CFG_LATENCY = 4;
  localparam integer CFG_MRG_BUSY = 5;
  localparam integer CFG_L1_BUSY = 6;
  localparam integer CFG_STARVE = 7;
  localparam integer CFG_MON_PERIOD = 8;
  localparam integer CFG_SCRUB = 9;
  localparam integer CFG_SWAP_CN = 10;
  localparam integer CFG_IRQ_ENABLE = 11;
  localparam integer CFG_REGS = 12;
  localparam integer IRQ_W = 6;
  localparam integer SCRUB_INTERVAL_LSB = 16;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [CFG_REGS-1:0] ak_write;
  input wire [31:0] ak_wdata;
  input wire ak_swap_start;
  input wire ak_swap_done;
  output wire [AK_LINKS-1:0] ak_cfg_link_enable;
  output wire [AK_LINKS-1:0] ak_cfg_link_format;
  output wire [AK_LINKS-1:0] ak_cfg_hit_mode;
  output wire [AK_WINDOW_W-1:0] ak_cfg_window;
  output wire [AK_LATENCY_W-1:0] ak_cfg_latency;
  output wire [6:0] ak_cfg_mrg_busy;
  output wire [5:0] ak_cfg_l1_busy;
  output wire [7:0] ak_cfg_starve;
  output wire [15:0] ak_cfg_mon_period;
  output wire ak_cfg_scrub_enable;
  output wire [15:0] ak_cfg_scrub_interval;
  output wire [AK_CN_W-1:0] ak_cfg_swap_cn;
  output wire [IRQ_W-1:0] ak_cfg_irq_enable;
  output wire ak_swap_pending;
  output wire ak_mismatch;
  output reg [15:0] ak_mismatch_addr;

  wire [CFG_REGS:0] mismatch;
  wire [16:0] scrub;

  ak_tmr_reg #(
      .WIDTH(AK_LINKS),
      .RESET_VALUE(16'hFFFF)
  ) u_link_enable (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_LINK_ENABLE]),
      .ak_d(ak_wdata[AK_LINKS-1:0]),
      .ak_q(ak_cfg_link_enable),
      .ak_mismatch(mismatch[CFG_LINK_ENABLE])
  );

  ak_tmr_reg #(
      .WIDTH(AK_LINKS),
      .RESET_VALUE(16'h0000)
  ) u_link_format (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_LINK_FORMAT]),
      .ak_d(ak_wdata[AK_LINKS-1:0]),
      .ak_q(ak_cfg_link_format),
      .ak_mismatch(mismatch[CFG_LINK_FORMAT])
  );

  ak_tmr_reg #(
      .WIDTH(AK_LINKS),
      .RESET_VALUE(16'h0000)
  ) u_hit_mode (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_HIT_MODE]),
      .ak_d(ak_wdata[AK_LINKS-1:0]),
      .ak_q(ak_cfg_hit_mode),
      .ak_mismatch(mismatch[CFG_HIT_MODE])
  );

  ak_tmr_reg #(
      .WIDTH(AK_WINDOW_W),
      .RESET_VALUE(AK_DEFAULT_WINDOW)
  ) u_window (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_WINDOW]),
      .ak_d(ak_wdata[AK_WINDOW_W-1:0]),
      .ak_q(ak_cfg_window),
      .ak_mismatch(mismatch[CFG_WINDOW])
  );

  ak_tmr_reg #(
      .WIDTH(AK_LATENCY_W),
      .RESET_VALUE(AK_DEFAULT_LATENCY)
  ) u_latency (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_LATENCY]),
      .ak_d(ak_wdata[AK_LATENCY_W-1:0]),
      .ak_q(ak_cfg_latency),
      .ak_mismatch(mismatch[CFG_LATENCY])
  );

  ak_tmr_reg #(
      .WIDTH(7),
      .RESET_VALUE(AK_DEFAULT_MRG_BUSY)
  ) u_mrg_busy (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_MRG_BUSY]),
      .ak_d(ak_wdata[6:0]),
      .ak_q(ak_cfg_mrg_busy),
      .ak_mismatch(mismatch[CFG_MRG_BUSY])
  );

  ak_tmr_reg #(
      .WIDTH(6),
      .RESET_VALUE(AK_DEFAULT_L1_BUSY)
  ) u_l1_busy (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_L1_BUSY]),
      .ak_d(ak_wdata[5:0]),
      .ak_q(ak_cfg_l1_busy),
      .ak_mismatch(mismatch[CFG_L1_BUSY])
  );

  ak_tmr_reg #(
      .WIDTH(8),
      .RESET_VALUE(AK_DEFAULT_STARVE)
  ) u_starve (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_STARVE]),
      .ak_d(ak_wdata[7:0]),
      .ak_q(ak_cfg_starve),
      .ak_mismatch(mismatch[CFG_STARVE])
  );

  ak_tmr_reg #(
      .WIDTH(16),
      .RESET_VALUE(AK_DEFAULT_MON_PERIOD)
  ) u_mon_period (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_MON_PERIOD]),
      .ak_d(ak_wdata[15:0]),
      .ak_q(ak_cfg_mon_period),
      .ak_mismatch(mismatch[CFG_MON_PERIOD])
  );

  ak_tmr_reg #(
      .WIDTH(17),
      .RESET_VALUE({AK_DEFAULT_SCRUB_INTERVAL, 1'b1})
  ) u_scrub (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_SCRUB]),
      .ak_d({ak_wdata[SCRUB_INTERVAL_LSB+:16], ak_wdata[0]}),
      .ak_q(scrub),
      .ak_mismatch(mismatch[CFG_SCRUB])
  );

  ak_tmr_reg #(
      .WIDTH(AK_CN_W),
      .RESET_VALUE(12'd0)
  ) u_swap_cn (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_SWAP_CN]),
      .ak_d(ak_wdata[AK_CN_W-1:0]),
      .ak_q(ak_cfg_swap_cn),
      .ak_mismatch(mismatch[CFG_SWAP_CN])
  );

  ak_tmr_reg #(
      .WIDTH(IRQ_W),
      .RESET_VALUE(6'd0)
  ) u_irq_enable (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(ak_write[CFG_IRQ_ENABLE]),
      .ak_d(ak_wdata[IRQ_W-1:0]),
      .ak_q(ak_cfg_irq_enable),
      .ak_mismatch(mismatch[CFG_IRQ_ENABLE])
  );

  // Swap pending, set by CTRL.SWAP and cleared by the translator
  ak_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_swap_pending (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(1'b1),
      .ak_d(ak_swap_start || (ak_swap_pending && !ak_swap_done)),
      .ak_q(ak_swap_pending),
      .ak_mismatch(mismatch[CFG_REGS])
  );

  assign ak_cfg_scrub_enable   = scrub[0];
  assign ak_cfg_scrub_interval = scrub[16:1];

  // Name the first register that disagreed
  always @(*) begin
    casez (mismatch)
      13'b?_????_????_???1: ak_mismatch_addr = AK_REG_LINK_ENABLE;
      13'b?_????_????_??10: ak_mismatch_addr = AK_REG_LINK_FORMAT;
      13'b?_????_????_?100: ak_mismatch_addr = AK_REG_HIT_MODE;
      13'b?_????_????_1000: ak_mismatch_addr = AK_REG_WINDOW;
      13'b?_????_???1_0000: ak_mismatch_addr = AK_REG_LATENCY;
      13'b?_????_??10_0000: ak_mismatch_addr = AK_REG_MRG_BUSY_THRESH;
      13'b?_????_?100_0000: ak_mismatch_addr = AK_REG_L1_BUSY_THRESH;
      13'b?_????_1000_0000: ak_mismatch_addr = AK_REG_STARVE_LIMIT;
      13'b?_???1_0000_0000: ak_mismatch_addr = AK_REG_MON_PERIOD;
      13'b?_??10_0000_0000: ak_mismatch_addr = AK_REG_SCRUB;
      13'b?_?100_0000_0000: ak_mismatch_addr = AK_REG_XLT_SWAP_CN;
      13'b?_1000_0000_0000: ak_mismatch_addr = AK_REG_IRQ_ENABLE;
      default: ak_mismatch_addr = AK_REG_STATUS;
    endcase
  end

  assign ak_mismatch = (mismatch != {(CFG_REGS + 1) {1'b0}});

endmodule
