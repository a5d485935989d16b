// Writer log port
module ak_wr_log (
    ak_clk,
    ak_rst_n,
    ak_close_valid,
    ak_close_cn,
    ak_close_mask,
    ak_desc_valid,
    ak_desc_log,
    ak_tok_valid,
    ak_tok_log,
    ak_free_valid,
    ak_free_ready,
    ak_free_log,
    ak_log_valid,
    ak_log,
    ak_log_drop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer DEPTH = 16;

  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer FILL_W = PTR_W + 1;
  localparam [AK_CAUSE_W-1:0] CAUSE_INCOMPLETE = AK_FLAG_INCOMPLETE[AK_CAUSE_W-1:0];
  localparam [FILL_W-1:0] FILL_MAX = DEPTH[FILL_W-1:0];
  localparam [FILL_W-1:0] FILL_ONE = 1;

  // Take a free-list entry only while the queue holds at most two, so that free-list entries,
  // which can wait in their lists, never take the room of the entries that cannot
  localparam [FILL_W-1:0] FREE_FILL_MAX = 2;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_close_valid;
  input wire [AK_CN_W-1:0] ak_close_cn;
  input wire [AK_LINKS-1:0] ak_close_mask;
  input wire ak_desc_valid;
  input wire [LOG_W-1:0] ak_desc_log;
  input wire ak_tok_valid;
  input wire [LOG_W-1:0] ak_tok_log;
  input wire ak_free_valid;
  output wire ak_free_ready;
  input wire [LOG_W-1:0] ak_free_log;
  output reg ak_log_valid;
  output reg [LOG_W-1:0] ak_log;
  output reg [AK_WR_LOG_DROP_W-1:0] ak_log_drop;

  reg [LOG_W-1:0] slot_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [FILL_W-1:0] fill_q;

  // Entries of this cycle, in the order they enter
  wire close_new = ak_close_valid && (ak_close_mask != {AK_LINKS{1'b0}});
  wire [LOG_W-1:0] close_log = {ak_close_mask, AK_SRC_WR, CAUSE_INCOMPLETE, ak_close_cn};
  wire pop = (fill_q != {FILL_W{1'b0}});
  wire [FILL_W-1:0] room = FILL_MAX - fill_q + {{(FILL_W - 1) {1'b0}}, pop};

  // Admit entries while there is room, the close first
  wire close_in = close_new && (room >= FILL_ONE);
  wire [FILL_W-1:0] room_close = room - {{(FILL_W - 1) {1'b0}}, close_in};
  wire desc_in = ak_desc_valid && (room_close >= FILL_ONE);
  wire [FILL_W-1:0] room_desc = room_close - {{(FILL_W - 1) {1'b0}}, desc_in};
  wire tok_in = ak_tok_valid && (room_desc >= FILL_ONE);
  assign ak_free_ready = (fill_q <= FREE_FILL_MAX);
  wire free_in = ak_free_valid && ak_free_ready;

  // Count drops and pushes
  wire [1:0] drops = {1'b0, close_new && !close_in} + {1'b0, ak_desc_valid && !desc_in}
      + {1'b0, ak_tok_valid && !tok_in};
  wire [2:0] pushes = {2'b00, close_in} + {2'b00, desc_in} + {2'b00, tok_in} + {2'b00, free_in};

  // Place each admitted entry behind the ones before it
  wire [PTR_W-1:0] desc_ptr = wr_ptr_q + {{(PTR_W - 1) {1'b0}}, close_in};
  wire [PTR_W-1:0] tok_ptr = desc_ptr + {{(PTR_W - 1) {1'b0}}, desc_in};
  wire [PTR_W-1:0] free_ptr = tok_ptr + {{(PTR_W - 1) {1'b0}}, tok_in};

  always @(posedge ak_clk) begin
    if (close_in) slot_q[wr_ptr_q] <= close_log;
    if (desc_in) slot_q[desc_ptr] <= ak_desc_log;
    if (tok_in) slot_q[tok_ptr] <= ak_tok_log;
    if (free_in) slot_q[free_ptr] <= ak_free_log;
  end

  // Step the pointers and send the oldest entry
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      fill_q <= {FILL_W{1'b0}};
      ak_log_valid <= 1'b0;
      ak_log <= {LOG_W{1'b0}};
      ak_log_drop <= {AK_WR_LOG_DROP_W{1'b0}};
    end else begin
      wr_ptr_q <= wr_ptr_q + {{(PTR_W - 3) {1'b0}}, pushes};
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      fill_q <= fill_q + {{(FILL_W - 3) {1'b0}}, pushes} - {{(FILL_W - 1) {1'b0}}, pop};
      ak_log_valid <= pop;
      if (pop) ak_log <= slot_q[rd_ptr_q];
      ak_log_drop <= drops;
    end
  end

endmodule
