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

  parameter integer QUEUE_DEPTH = 4;

  localparam integer WORD_IDX_W = AK_DEV_W + AK_COL_W;
  localparam integer ROWS = AK_HMAP_WORD_W;
  localparam integer QUEUE_PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam integer QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam integer TBL_DATA_W = 64;
  localparam integer CHUNK_W = 2;
  localparam integer LOG_W = 38;
  localparam integer DETAIL_W = 16;
  localparam [QUEUE_CNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_CNT_W-1:0];
  localparam [QUEUE_CNT_W-1:0] QUEUE_ONE = 1;
  localparam integer QUEUE_LAST_SLOT = QUEUE_DEPTH - 1;
  localparam [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_LAST_SLOT[QUEUE_PTR_W-1:0];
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
  reg [15:0] period_q;
  reg [AK_HMAP_WORDS-1:0] valid0_q;
  reg [AK_HMAP_WORDS-1:0] valid1_q;

  reg upd_valid_s1;
  reg upd_buf_s1;
  reg [WORD_IDX_W-1:0] upd_word_s1;
  reg [AK_CN_W-1:0] upd_cn_s1;
  reg [ROWS-1:0] upd_bits_s1;

  reg [QUEUE_DEPTH-1:0] q_valid;
  reg [QUEUE_DEPTH-1:0] q_buf;
  reg [WORD_IDX_W-1:0] q_word[0:QUEUE_DEPTH-1];
  reg [ROWS-1:0] q_bits[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] head_q;
  reg [QUEUE_PTR_W-1:0] tail_q;
  reg [QUEUE_CNT_W-1:0] count_q;

  reg eng_write_q;
  reg eng_buf_q;
  reg [WORD_IDX_W-1:0] eng_word_q;
  reg [ROWS-1:0] eng_bits_q;

  reg [1:0] tbl_state_q;
  reg tbl_buf_q;
  reg tbl_valid_q;
  reg [CHUNK_W-1:0] tbl_chunk_q;

  wire idle_buf = idle_q;
  wire active_buf = !idle_q;
  wire [ROWS-1:0] ram_rdata[0:1];

  // Swap at the end of the period
  wire period_on = (ak_cfg_mon_period != 16'd0);
  wire swap = ak_strobe && period_on && (period_q >= ak_cfg_mon_period - PERIOD_ONE);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      idle_q <= 1'b0;
      period_q <= 16'd0;
      ak_hmap_swap_evt <= 1'b0;
    end else begin
      ak_hmap_swap_evt <= swap;
      if (swap) begin
        idle_q   <= !idle_q;
        period_q <= 16'd0;
      end else if (ak_strobe && period_on) begin
        period_q <= period_q + PERIOD_ONE;
      end
    end
  end

  assign ak_hmap_idle = idle_buf;

  // Take the pixels of each cluster
  wire fire = ak_mrg_valid && ak_mrg_ready && ak_mrg_clu_valid;
  wire [AK_ROW_W-1:0] clu_row = ak_mrg_clu[AK_CLU_ROW_LSB+:AK_ROW_W];
  wire [AK_NPH-1:0] clu_mask = ak_mrg_clu[AK_CLU_HMASK_LSB+:AK_NPH];
  wire [ROWS-1:0] row_first = {{(ROWS - 1) {1'b0}}, 1'b1} << clu_row;
  wire [ROWS-1:0] clu_bits = (row_first & {ROWS{clu_mask[0]}}) |
      ((row_first << 1) & {ROWS{clu_mask[1]}}) | ((row_first << 2) & {ROWS{clu_mask[2]}}) |
      ((row_first << 3) & {ROWS{clu_mask[3]}});

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      upd_valid_s1 <= 1'b0;
    end else begin
      upd_valid_s1 <= fire;
    end
  end

  always @(posedge ak_clk) begin
    if (fire) begin
      upd_buf_s1  <= active_buf;
      upd_word_s1 <= {ak_mrg_clu[AK_CLU_DEV_LSB+:AK_DEV_W], ak_mrg_clu[AK_CLU_COL_LSB+:AK_COL_W]};
      upd_cn_s1   <= ak_mrg_clu[AK_CLU_CN_LSB+:AK_CN_W];
      upd_bits_s1 <= clu_bits;
    end
  end

  // Serve the oldest queued word
  wire head_buf = q_buf[head_q];
  wire [WORD_IDX_W-1:0] head_word = q_word[head_q];
  wire head_word_valid = head_buf ? valid1_q[head_word] : valid0_q[head_word];
  wire pop = !eng_write_q && (count_q != {QUEUE_CNT_W{1'b0}});
  wire head_live = q_valid[head_q] && !(swap && (head_buf == idle_buf));
  wire head_read = pop && head_live && head_word_valid;
  wire head_direct = pop && head_live && !head_word_valid;
  wire rmw_write = eng_write_q && !(swap && (eng_buf_q == idle_buf));

  wire eng_en = rmw_write || head_read || head_direct;
  wire eng_we = rmw_write || head_direct;
  wire eng_buf = eng_write_q ? eng_buf_q : head_buf;
  wire [WORD_IDX_W-1:0] eng_word = eng_write_q ? eng_word_q : head_word;
  wire [ROWS-1:0] eng_wdata = eng_write_q ? (ram_rdata[eng_buf_q] | eng_bits_q) : q_bits[head_q];

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      eng_write_q <= 1'b0;
    end else begin
      eng_write_q <= head_read;
    end
  end

  always @(posedge ak_clk) begin
    if (head_read) begin
      eng_buf_q  <= head_buf;
      eng_word_q <= head_word;
      eng_bits_q <= q_bits[head_q];
    end
  end

  // Mark written words valid, clear the new active buffer at a swap
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid0_q <= {AK_HMAP_WORDS{1'b0}};
      valid1_q <= {AK_HMAP_WORDS{1'b0}};
    end else begin
      if (eng_we && !eng_buf) valid0_q[eng_word] <= 1'b1;
      if (eng_we && eng_buf) valid1_q[eng_word] <= 1'b1;
      if (swap && !idle_buf) valid0_q <= {AK_HMAP_WORDS{1'b0}};
      if (swap && idle_buf) valid1_q <= {AK_HMAP_WORDS{1'b0}};
    end
  end

  // Merge the update into a queued word, else queue it, else drop it
  wire upd_live = upd_valid_s1 && !(swap && (upd_buf_s1 == idle_buf));
  reg [QUEUE_DEPTH-1:0] match;
  integer e;
  always @(*) begin
    for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
      match[e] = q_valid[e] && (q_buf[e] == upd_buf_s1) && (q_word[e] == upd_word_s1) &&
          !(pop && (head_q == e[QUEUE_PTR_W-1:0]));
    end
  end

  wire merge = upd_live && (match != {QUEUE_DEPTH{1'b0}});
  wire room = (count_q != QUEUE_FULL) || pop;
  wire alloc = upd_live && !merge && room;
  wire drop = upd_live && !merge && !room;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      q_valid <= {QUEUE_DEPTH{1'b0}};
      head_q  <= {QUEUE_PTR_W{1'b0}};
      tail_q  <= {QUEUE_PTR_W{1'b0}};
      count_q <= {QUEUE_CNT_W{1'b0}};
    end else begin
      if (pop) begin
        q_valid[head_q] <= 1'b0;
        head_q <= (head_q == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : head_q + 1'b1;
      end
      if (swap) begin
        q_valid <= q_valid & ~(idle_buf ? q_buf : ~q_buf) & ~({{(QUEUE_DEPTH - 1) {1'b0}}, pop} << head_q);
      end
      if (alloc) begin
        q_valid[tail_q] <= 1'b1;
        tail_q <= (tail_q == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : tail_q + 1'b1;
      end
      count_q <= count_q + (alloc ? QUEUE_ONE : {QUEUE_CNT_W{1'b0}}) -
          (pop ? QUEUE_ONE : {QUEUE_CNT_W{1'b0}});
    end
  end

  always @(posedge ak_clk) begin
    for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
      if (merge && match[e]) q_bits[e] <= q_bits[e] | upd_bits_s1;
    end
    if (alloc) begin
      q_buf[tail_q]  <= upd_buf_s1;
      q_word[tail_q] <= upd_word_s1;
      q_bits[tail_q] <= upd_bits_s1;
    end
  end

  // Report drops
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

  // Hold table reads while updates of the idle buffer are outstanding
  wire queue_idle_pending = ((q_valid & (idle_buf ? q_buf : ~q_buf)) != {QUEUE_DEPTH{1'b0}});
  wire idle_pending = queue_idle_pending || (upd_valid_s1 && (upd_buf_s1 == idle_buf)) ||
      (eng_write_q && (eng_buf_q == idle_buf));
  wire tbl_in_range = (ak_tbl_sel == AK_TBL_HMAP) && !ak_tbl_we &&
      (ak_tbl_idx[TBL_IDX_W-1:WORD_IDX_W+CHUNK_W] == {(TBL_IDX_W - WORD_IDX_W - CHUNK_W) {1'b0}});
  wire tbl_issue = (tbl_state_q == TBL_WAIT) && !idle_pending;
  wire [WORD_IDX_W-1:0] tbl_word = ak_tbl_idx[CHUNK_W+:WORD_IDX_W];
  wire tbl_word_valid = idle_buf ? valid1_q[tbl_word] : valid0_q[tbl_word];
  wire [ROWS-1:0] tbl_word_data = ram_rdata[tbl_buf_q];

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tbl_state_q <= TBL_IDLE;
      tbl_buf_q <= 1'b0;
      tbl_valid_q <= 1'b0;
      tbl_chunk_q <= {CHUNK_W{1'b0}};
      ak_tbl_ack <= 1'b0;
      ak_tbl_rdata <= {TBL_DATA_W{1'b0}};
    end else begin
      ak_tbl_ack <= 1'b0;
      case (tbl_state_q)
        TBL_IDLE: begin
          if (ak_tbl_req && tbl_in_range) begin
            tbl_state_q <= TBL_WAIT;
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
            tbl_buf_q   <= idle_buf;
            tbl_valid_q <= tbl_word_valid;
            tbl_chunk_q <= ak_tbl_idx[CHUNK_W-1:0];
          end
        end
        TBL_DATA: begin
          tbl_state_q <= TBL_ACK;
          ak_tbl_ack <= 1'b1;
          ak_tbl_rdata <= tbl_valid_q ? tbl_word_data[tbl_chunk_q*TBL_DATA_W+:TBL_DATA_W] :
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

  // Two buffers, the engine on the active one and table reads on the idle one
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : u_buf
      wire eng_here = eng_en && (eng_buf == b);
      wire tbl_here = tbl_issue && (idle_buf == b);

      ak_ram_sp #(
          .DEPTH(AK_HMAP_WORDS),
          .WIDTH(ROWS)
      ) u_ram (
          .clk(ak_clk),
          .ak_en(eng_here || tbl_here),
          .ak_we(eng_here && eng_we),
          .ak_addr(eng_here ? eng_word : tbl_word),
          .ak_wdata(eng_wdata),
          .ak_rdata(ram_rdata[b])
      );
    end
  endgenerate

endmodule
