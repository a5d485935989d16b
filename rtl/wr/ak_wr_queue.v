// Writer record queue of one bank
module ak_wr_queue (
    ak_clk,
    ak_rst_n,
    ak_push,
    ak_push_addr,
    ak_push_data,
    ak_push_entry,
    ak_full,
    ak_room,
    ak_empty,
    ak_req,
    ak_addr,
    ak_wdata,
    ak_gnt,
    ak_match_entry,
    ak_match
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer ADDR_W = AK_BANK_ADDR_W;
  parameter integer ENTRY_W = 5;
  parameter integer DEPTH = 4;

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];
  localparam integer ROOM_COUNT_I = DEPTH - 2;
  localparam [CNT_W-1:0] ROOM_COUNT = ROOM_COUNT_I[CNT_W-1:0];
  localparam integer LAST_SLOT_I = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_I[PTR_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_push;
  input wire [ADDR_W-1:0] ak_push_addr;
  input wire [AK_REC_W-1:0] ak_push_data;
  input wire [ENTRY_W-1:0] ak_push_entry;
  output reg ak_full;
  output reg ak_room;
  output wire ak_empty;
  output wire ak_req;
  output wire [ADDR_W-1:0] ak_addr;
  output wire [AK_REC_W-1:0] ak_wdata;
  input wire ak_gnt;
  input wire [ENTRY_W-1:0] ak_match_entry;
  output wire ak_match;

  reg [ADDR_W-1:0] addr_q[0:DEPTH-1];
  reg [AK_REC_W-1:0] data_q[0:DEPTH-1];
  reg [ENTRY_W-1:0] entry_q[0:DEPTH-1];
  reg [DEPTH-1:0] used_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire pop = ak_gnt && used_q[rd_ptr_q];
  wire [CNT_W-1:0] count_next = count_q + {{(CNT_W - 1) {1'b0}}, ak_push}
      - {{(CNT_W - 1) {1'b0}}, pop};

  // Head request
  assign ak_req   = used_q[rd_ptr_q];
  assign ak_addr  = addr_q[rd_ptr_q];
  assign ak_wdata = data_q[rd_ptr_q];
  assign ak_empty = (used_q == {DEPTH{1'b0}});

  // Match a crossing entry in any slot
  reg match;
  integer i;
  always @(*) begin
    match = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (used_q[i] && entry_q[i] == ak_match_entry) match = 1'b1;
    end
  end
  assign ak_match = match;

  // Move the pointers
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      used_q   <= {DEPTH{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
      ak_full  <= 1'b0;
      ak_room  <= 1'b1;
    end else begin
      if (ak_push) begin
        used_q[wr_ptr_q] <= 1'b1;
        wr_ptr_q <= (wr_ptr_q == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        used_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q <= (rd_ptr_q == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      ak_full <= (count_next == FULL_COUNT);
      ak_room <= (count_next <= ROOM_COUNT);
    end
  end

  // Store the record
  always @(posedge ak_clk) begin
    if (ak_push) begin
      addr_q[wr_ptr_q]  <= ak_push_addr;
      data_q[wr_ptr_q]  <= ak_push_data;
      entry_q[wr_ptr_q] <= ak_push_entry;
    end
  end

endmodule
