// Zone FIFO with two write ports
module ak_zrd_fifo (
    ak_clk,
    ak_rst_n,
    ak_push_a,
    ak_data_a,
    ak_push_b,
    ak_data_b,
    ak_out_valid,
    ak_out_ready,
    ak_out_data,
    ak_fill
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer WIDTH = AK_AXIS_W + 1;
  parameter integer DEPTH = AK_ZONE_FIFO_DEPTH;

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer FILL_W = $clog2(DEPTH + 1);

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_push_a;
  input wire [WIDTH-1:0] ak_data_a;
  input wire ak_push_b;
  input wire [WIDTH-1:0] ak_data_b;
  output reg ak_out_valid;
  input wire ak_out_ready;
  output wire [WIDTH-1:0] ak_out_data;
  output reg [FILL_W-1:0] ak_fill;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;

  wire pop = ak_out_valid && ak_out_ready;
  wire [PTR_W-1:0] wr_ptr_b = wr_ptr_q + 1'b1;
  wire [FILL_W-1:0] pushed = {{(FILL_W - 1) {1'b0}}, ak_push_a} + {{(FILL_W - 1) {1'b0}}, ak_push_b};
  wire [FILL_W-1:0] fill_next = ak_fill + pushed - {{(FILL_W - 1) {1'b0}}, pop};

  // Port b writes behind port a, and only with it
  always @(posedge ak_clk) begin
    if (ak_push_a) mem[wr_ptr_q] <= ak_data_a;
    if (ak_push_b) mem[wr_ptr_b] <= ak_data_b;
  end

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      ak_fill <= {FILL_W{1'b0}};
      ak_out_valid <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + pushed[PTR_W-1:0];
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      ak_fill <= fill_next;
      ak_out_valid <= fill_next != {FILL_W{1'b0}};
    end
  end

  // Hold the data at zero while empty
  assign ak_out_data = ak_out_valid ? mem[rd_ptr_q] : {WIDTH{1'b0}};

endmodule
