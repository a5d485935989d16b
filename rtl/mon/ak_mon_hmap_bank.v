// Hit-map bank
module ak_mon_hmap_bank (
    ak_clk,
    ak_rst_n,
    ak_idle,
    ak_clear,
    ak_upd_valid,
    ak_upd_buf,
    ak_upd_addr,
    ak_upd_quarter,
    ak_upd_bits,
    ak_tbl_read,
    ak_tbl_addr,
    ak_tbl_chunk,
    ak_tbl_valid,
    ak_tbl_rdata,
    ak_drop,
    ak_idle_pending
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer QUEUE_DEPTH = AK_HMAP_QUEUE_DEPTH;

  localparam integer WORDS = AK_HMAP_WORDS / AK_HMAP_BANKS;
  localparam integer ADDR_W = $clog2(WORDS);
  localparam integer ROWS = AK_HMAP_WORD_W;
  localparam integer CHUNK_W = 2;
  localparam integer CHUNK_BITS = 64;
  localparam integer QUARTER_W = 2;
  localparam integer OFFSET_W = $clog2(ROWS) - QUARTER_W;
  localparam integer SPAN_W = (ROWS >> QUARTER_W) + AK_NPH;
  localparam integer QUEUE_PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam integer QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [QUEUE_CNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_CNT_W-1:0];
  localparam [QUEUE_CNT_W-1:0] QUEUE_ONE = 1;
  localparam integer QUEUE_LAST_SLOT = QUEUE_DEPTH - 1;
  localparam [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_LAST_SLOT[QUEUE_PTR_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_idle;
  input wire ak_clear;
  input wire ak_upd_valid;
  input wire ak_upd_buf;
  input wire [ADDR_W-1:0] ak_upd_addr;
  input wire [QUARTER_W-1:0] ak_upd_quarter;
  input wire [SPAN_W-1:0] ak_upd_bits;
  input wire ak_tbl_read;
  input wire [ADDR_W-1:0] ak_tbl_addr;
  input wire [CHUNK_W-1:0] ak_tbl_chunk;
  output wire ak_tbl_valid;
  output wire [CHUNK_BITS-1:0] ak_tbl_rdata;
  output wire ak_drop;
  output wire ak_idle_pending;

  reg [WORDS-1:0] valid0_q;
  reg [WORDS-1:0] valid1_q;

  reg [QUEUE_DEPTH-1:0] q_valid;
  reg [QUEUE_DEPTH-1:0] q_buf;
  reg [ADDR_W-1:0] q_addr[0:QUEUE_DEPTH-1];
  reg [QUARTER_W-1:0] q_quarter[0:QUEUE_DEPTH-1];
  reg [SPAN_W-1:0] q_bits[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] head_q;
  reg [QUEUE_PTR_W-1:0] tail_q;
  reg [QUEUE_CNT_W-1:0] count_q;

  reg eng_write_q;
  reg eng_buf_q;
  reg [ADDR_W-1:0] eng_addr_q;
  reg [QUARTER_W-1:0] eng_quarter_q;
  reg [SPAN_W-1:0] eng_bits_q;

  reg tbl_buf_q;
  reg [CHUNK_W-1:0] tbl_chunk_q;

  wire [ROWS-1:0] ram_rdata[0:1];

  // Serve the oldest queued word
  wire head_buf = q_buf[head_q];
  wire [ADDR_W-1:0] head_addr = q_addr[head_q];
  wire head_word_valid = head_buf ? valid1_q[head_addr] : valid0_q[head_addr];
  wire pop = !eng_write_q && (count_q != {QUEUE_CNT_W{1'b0}});
  wire head_live = q_valid[head_q] && !(ak_clear && (head_buf != ak_idle));
  wire head_read = pop && head_live && head_word_valid;
  wire head_direct = pop && head_live && !head_word_valid;
  wire rmw_write = eng_write_q && !(ak_clear && (eng_buf_q != ak_idle));

  wire eng_en = rmw_write || head_read || head_direct;
  wire eng_we = rmw_write || head_direct;
  wire eng_buf = eng_write_q ? eng_buf_q : head_buf;
  wire [ADDR_W-1:0] eng_addr = eng_write_q ? eng_addr_q : head_addr;

  // Widen the queued rows to the word, rows beyond the last fall off
  wire [QUARTER_W-1:0] eng_quarter = eng_write_q ? eng_quarter_q : q_quarter[head_q];
  wire [SPAN_W-1:0] eng_span = eng_write_q ? eng_bits_q : q_bits[head_q];
  wire [ROWS-1:0] eng_rows = {{(ROWS - SPAN_W) {1'b0}}, eng_span} << {eng_quarter, {OFFSET_W{1'b0}}};
  wire [ROWS-1:0] eng_wdata = eng_write_q ? (ram_rdata[eng_buf_q] | eng_rows[ROWS-1:0]) :
      eng_rows[ROWS-1:0];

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
      eng_addr_q <= head_addr;
      eng_quarter_q <= q_quarter[head_q];
      eng_bits_q <= q_bits[head_q];
    end
  end

  // Mark written words valid, clear the new active buffer after a swap
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid0_q <= {WORDS{1'b0}};
      valid1_q <= {WORDS{1'b0}};
    end else begin
      if (eng_we && !eng_buf) valid0_q[eng_addr] <= 1'b1;
      if (eng_we && eng_buf) valid1_q[eng_addr] <= 1'b1;
      if (ak_clear && ak_idle) valid0_q <= {WORDS{1'b0}};
      if (ak_clear && !ak_idle) valid1_q <= {WORDS{1'b0}};
    end
  end

  // Merge the update into a queued quarter, else queue it, else drop it
  wire upd_live = ak_upd_valid && !(ak_clear && (ak_upd_buf != ak_idle));
  reg [QUEUE_DEPTH-1:0] match;
  integer e;
  always @(*) begin
    for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
      match[e] = q_valid[e] && (q_buf[e] == ak_upd_buf) && (q_addr[e] == ak_upd_addr) &&
          (q_quarter[e] == ak_upd_quarter) && !(pop && (head_q == e[QUEUE_PTR_W-1:0]));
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
      if (ak_clear) begin
        q_valid <= q_valid & ~(ak_idle ? ~q_buf : q_buf) &
            ~({{(QUEUE_DEPTH - 1) {1'b0}}, pop} << head_q);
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
      if (merge && match[e]) q_bits[e] <= q_bits[e] | ak_upd_bits;
    end
    if (alloc) begin
      q_buf[tail_q]  <= ak_upd_buf;
      q_addr[tail_q] <= ak_upd_addr;
      q_quarter[tail_q] <= ak_upd_quarter;
      q_bits[tail_q] <= ak_upd_bits;
    end
  end

  assign ak_drop = drop;

  // Report updates of the idle buffer still on their way
  wire queue_idle_pending = ((q_valid & (ak_idle ? q_buf : ~q_buf)) != {QUEUE_DEPTH{1'b0}});
  assign ak_idle_pending = queue_idle_pending || (ak_upd_valid && (ak_upd_buf == ak_idle)) ||
      (eng_write_q && (eng_buf_q == ak_idle));

  // Read the idle buffer for the table port
  assign ak_tbl_valid = ak_idle ? valid1_q[ak_tbl_addr] : valid0_q[ak_tbl_addr];

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tbl_buf_q   <= 1'b0;
      tbl_chunk_q <= {CHUNK_W{1'b0}};
    end else if (ak_tbl_read) begin
      tbl_buf_q   <= ak_idle;
      tbl_chunk_q <= ak_tbl_chunk;
    end
  end

  wire [ROWS-1:0] tbl_word = ram_rdata[tbl_buf_q];
  assign ak_tbl_rdata = tbl_word[tbl_chunk_q*CHUNK_BITS+:CHUNK_BITS];

  // One RAM per buffer, the engine on one and table reads on the other
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : u_buf
      wire eng_here = eng_en && (eng_buf == b);
      wire tbl_here = ak_tbl_read && (ak_idle == b);

      ak_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(ROWS)
      ) u_ram (
          .ak_clk(ak_clk),
          .ak_en(eng_here || tbl_here),
          .ak_we(eng_here && eng_we),
          .ak_addr(eng_here ? eng_addr : ak_tbl_addr),
          .ak_wdata(eng_wdata),
          .ak_rdata(ram_rdata[b])
      );
    end
  endgenerate

endmodule
