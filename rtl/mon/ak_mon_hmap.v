// Hit map
module ak_mon_hmap (
    ak_clk,
    ak_rst_n,
    ak_strobe,
    ak_cfg_mon_period,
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
    ak_hmap_idle,
    ak_hmap_swap_evt,
    ak_hmap_drop_evt,
    ak_hmap_log_valid,
    ak_hmap_log
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_csr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer QUEUE_DEPTH = AK_HMAP_QUEUE_DEPTH;
  // Chips held, a power of two from 8 to 64, eight to each RAM pair
  parameter integer CHIPS = 1 << AK_DEV_W;

  localparam integer WORD_IDX_W = AK_DEV_W + AK_COL_W;
  localparam integer ROWS = AK_HMAP_WORD_W;
  localparam integer CHIP_W = $clog2(CHIPS);
  localparam integer BANK_WORDS = AK_HMAP_WORDS / AK_HMAP_BANKS;
  localparam integer BANKS = (CHIPS << AK_COL_W) / BANK_WORDS;
  localparam integer BANK_SHIFT = $clog2(BANKS);
  localparam integer BANK_W = (BANKS > 1) ? BANK_SHIFT : 1;
  localparam integer BANK_LAST = BANKS - 1;
  localparam [BANK_W-1:0] BANK_MASK = BANK_LAST[BANK_W-1:0];
  localparam integer BANK_ADDR_W = CHIP_W + AK_COL_W - BANK_SHIFT;
  localparam [AK_DEV_W:0] CHIP_COUNT = CHIPS[AK_DEV_W:0];
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam integer TBL_DATA_W = 64;
  localparam integer CHUNK_W = 2;
  localparam integer QUARTER_W = 2;
  localparam integer OFFSET_W = AK_ROW_W - QUARTER_W;
  localparam integer SPAN_W = (ROWS >> QUARTER_W) + AK_NPH;
  localparam integer LOG_W = 38;
  localparam integer DETAIL_W = 16;
  localparam [15:0] PERIOD_ONE = 16'd1;

  // Table access states
  localparam [1:0] TBL_IDLE = 2'd0;
  localparam [1:0] TBL_WAIT = 2'd1;
  localparam [1:0] TBL_DATA = 2'd2;
  localparam [1:0] TBL_ACK = 2'd3;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_strobe;
  input wire [15:0] ak_cfg_mon_period;
  input wire ak_mrg_valid;
  input wire ak_mrg_ready;
  input wire ak_mrg_clu_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AK_CLU_W-1:0] ak_mrg_clu;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ak_tbl_req;
  input wire ak_tbl_we;
  input wire [TBL_SEL_W-1:0] ak_tbl_sel;
  input wire [TBL_IDX_W-1:0] ak_tbl_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TBL_DATA_W-1:0] ak_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg ak_tbl_ack;
  output reg [TBL_DATA_W-1:0] ak_tbl_rdata;
  output wire ak_tbl_corr;
  output wire ak_tbl_unc;
  output wire ak_hmap_idle;
  output reg ak_hmap_swap_evt;
  output reg ak_hmap_drop_evt;
  output reg ak_hmap_log_valid;
  output reg [LOG_W-1:0] ak_hmap_log;

  reg idle_q;
  reg [15:0] tick_q;

  reg upd_valid_s1;
  reg upd_buf_s1;
  reg [BANK_W-1:0] upd_bank_s1;
  reg [BANK_ADDR_W-1:0] upd_addr_s1;
  reg [WORD_IDX_W-1:0] upd_word_s1;
  reg [AK_CN_W-1:0] upd_cn_s1;
  reg [QUARTER_W-1:0] upd_quarter_s1;
  reg [SPAN_W-1:0] upd_bits_s1;

  reg clear_q;

  reg [1:0] tbl_state_q;
  reg [BANK_W-1:0] tbl_bank_q;
  reg [BANK_ADDR_W-1:0] tbl_addr_q;
  reg [CHUNK_W-1:0] tbl_chunk_q;
  reg tbl_valid_q;

  wire [BANKS-1:0] bank_drop;
  wire [BANKS-1:0] bank_pending;
  wire [BANKS-1:0] bank_tbl_valid;
  wire [BANKS*TBL_DATA_W-1:0] bank_tbl_rdata;

  wire idle_buf = idle_q;
  wire active_buf = !idle_q;

  // Swap at the end of the period
  // Number the strobes of a period from one, so that MON_PERIOD, which arrives late from the
  // register file, meets a comparator and no subtractor.
  wire period_on = (ak_cfg_mon_period != 16'd0);
  wire swap = ak_strobe && period_on && (tick_q >= ak_cfg_mon_period);

  // Clear the new active buffer in the cycle after the swap, so that the strobe and MON_PERIOD
  // reach only the swap registers. No update of the new period reaches a bank before then,
  // because every update is registered first.
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      idle_q <= 1'b0;
      tick_q <= PERIOD_ONE;
      clear_q <= 1'b0;
      ak_hmap_swap_evt <= 1'b0;
    end else begin
      clear_q <= swap;
      ak_hmap_swap_evt <= swap;
      if (swap) begin
        idle_q <= !idle_q;
        tick_q <= PERIOD_ONE;
      end else if (ak_strobe && period_on) begin
        tick_q <= tick_q + PERIOD_ONE;
      end
    end
  end

  assign ak_hmap_idle = idle_buf;

  // Take the pixels of each cluster on a chip that the map holds
  wire [AK_DEV_W-1:0] clu_dev = ak_mrg_clu[AK_CLU_DEV_LSB+:AK_DEV_W];
  wire [AK_COL_W-1:0] clu_col = ak_mrg_clu[AK_CLU_COL_LSB+:AK_COL_W];
  wire clu_held = ({1'b0, clu_dev} < CHIP_COUNT);
  wire fire = ak_mrg_valid && ak_mrg_ready && ak_mrg_clu_valid && clu_held;
  wire [AK_ROW_W-1:0] clu_row = ak_mrg_clu[AK_CLU_ROW_LSB+:AK_ROW_W];
  wire [AK_NPH-1:0] clu_mask = ak_mrg_clu[AK_CLU_HMASK_LSB+:AK_NPH];

  // Place the hit mask in the quarter of the word that holds its first row
  wire [QUARTER_W-1:0] clu_quarter = clu_row[AK_ROW_W-1-:QUARTER_W];
  wire [SPAN_W-1:0] clu_bits = {{(SPAN_W - AK_NPH) {1'b0}}, clu_mask} << clu_row[OFFSET_W-1:0];

  // Spread the columns of a chip, and the same column of neighbouring chips, over the banks
  wire [BANK_W-1:0] clu_bank = (clu_col[BANK_W-1:0] ^ clu_dev[BANK_W-1:0]) & BANK_MASK;
  wire [BANK_ADDR_W-1:0] clu_addr = {clu_dev[CHIP_W-1:0], clu_col[AK_COL_W-1:BANK_SHIFT]};

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      upd_valid_s1 <= 1'b0;
    end else begin
      upd_valid_s1 <= fire;
    end
  end

  always @(posedge ak_clk) begin
    if (fire) begin
      upd_buf_s1 <= active_buf;
      upd_bank_s1 <= clu_bank;
      upd_addr_s1 <= clu_addr;
      upd_word_s1 <= {clu_dev, clu_col};
      upd_cn_s1 <= ak_mrg_clu[AK_CLU_CN_LSB+:AK_CN_W];
      upd_quarter_s1 <= clu_quarter;
      upd_bits_s1 <= clu_bits;
    end
  end

  // Report drops
  wire drop = (bank_drop != {BANKS{1'b0}});

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_hmap_drop_evt <= 1'b0;
      ak_hmap_log_valid <= 1'b0;
      ak_hmap_log <= {LOG_W{1'b0}};
    end else begin
      ak_hmap_drop_evt  <= drop;
      ak_hmap_log_valid <= drop;
      if (drop) begin
        ak_hmap_log <= {
          {(DETAIL_W - WORD_IDX_W) {1'b0}}, upd_word_s1, AK_SRC_MON, AK_CAUSE_HMAP_DROP, upd_cn_s1
        };
      end
    end
  end

  // Take the table index into registers, then hold the read while its bank has updates of the
  // idle buffer outstanding
  wire [AK_DEV_W-1:0] tbl_dev = ak_tbl_idx[CHUNK_W+AK_COL_W+:AK_DEV_W];
  wire [AK_COL_W-1:0] tbl_col = ak_tbl_idx[CHUNK_W+:AK_COL_W];
  wire tbl_in_range = (ak_tbl_sel == AK_TBL_HMAP) && !ak_tbl_we &&
      (ak_tbl_idx[TBL_IDX_W-1:WORD_IDX_W+CHUNK_W] == {(TBL_IDX_W - WORD_IDX_W - CHUNK_W) {1'b0}}) &&
      ({1'b0, tbl_dev} < CHIP_COUNT);
  wire [BANK_W-1:0] tbl_bank = (tbl_col[BANK_W-1:0] ^ tbl_dev[BANK_W-1:0]) & BANK_MASK;
  wire [BANK_ADDR_W-1:0] tbl_addr = {tbl_dev[CHIP_W-1:0], tbl_col[AK_COL_W-1:BANK_SHIFT]};
  wire tbl_issue = (tbl_state_q == TBL_WAIT) && !bank_pending[tbl_bank_q];

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tbl_state_q  <= TBL_IDLE;
      tbl_bank_q   <= {BANK_W{1'b0}};
      tbl_addr_q   <= {BANK_ADDR_W{1'b0}};
      tbl_chunk_q  <= {CHUNK_W{1'b0}};
      tbl_valid_q  <= 1'b0;
      ak_tbl_ack   <= 1'b0;
      ak_tbl_rdata <= {TBL_DATA_W{1'b0}};
    end else begin
      ak_tbl_ack <= 1'b0;
      case (tbl_state_q)
        TBL_IDLE: begin
          if (ak_tbl_req && tbl_in_range) begin
            tbl_state_q <= TBL_WAIT;
            tbl_bank_q  <= tbl_bank;
            tbl_addr_q  <= tbl_addr;
            tbl_chunk_q <= ak_tbl_idx[CHUNK_W-1:0];
          end else if (ak_tbl_req) begin
            // Answer writes and indexes beyond the map with zero
            tbl_state_q  <= TBL_ACK;
            ak_tbl_ack   <= 1'b1;
            ak_tbl_rdata <= {TBL_DATA_W{1'b0}};
          end
        end
        TBL_WAIT: begin
          if (tbl_issue) begin
            tbl_state_q <= TBL_DATA;
            tbl_valid_q <= bank_tbl_valid[tbl_bank_q];
          end
        end
        TBL_DATA: begin
          tbl_state_q <= TBL_ACK;
          ak_tbl_ack <= 1'b1;
          ak_tbl_rdata <= tbl_valid_q ? bank_tbl_rdata[tbl_bank_q*TBL_DATA_W+:TBL_DATA_W] :
              {TBL_DATA_W{1'b0}};
        end
        default: begin
          tbl_state_q <= TBL_IDLE;
        end
      endcase
    end
  end

  assign ak_tbl_corr = 1'b0;
  assign ak_tbl_unc  = 1'b0;

  // One bank per eight chips, each with its own queue and engine
  genvar k;
  generate
    for (k = 0; k < BANKS; k = k + 1) begin : u_bank
      ak_mon_hmap_bank #(
          .QUEUE_DEPTH(QUEUE_DEPTH)
      ) u_bank (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_idle(idle_buf),
          .ak_clear(clear_q),
          .ak_upd_valid(upd_valid_s1 && (upd_bank_s1 == k)),
          .ak_upd_buf(upd_buf_s1),
          .ak_upd_addr(upd_addr_s1),
          .ak_upd_quarter(upd_quarter_s1),
          .ak_upd_bits(upd_bits_s1),
          .ak_tbl_read(tbl_issue && (tbl_bank_q == k)),
          .ak_tbl_addr(tbl_addr_q),
          .ak_tbl_chunk(tbl_chunk_q),
          .ak_tbl_valid(bank_tbl_valid[k]),
          .ak_tbl_rdata(bank_tbl_rdata[k*TBL_DATA_W+:TBL_DATA_W]),
          .ak_drop(bank_drop[k]),
          .ak_idle_pending(bank_pending[k])
      );
    end
  endgenerate

endmodule
