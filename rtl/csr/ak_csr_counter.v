// Saturating event counter
module ak_csr_counter (
    ak_clk,
    ak_rst_n,
    ak_clear,
    ak_inc,
    ak_value,
    ak_saturate
);

  parameter integer WIDTH = 32;
  parameter integer INC_W = 1;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_clear;
  input wire [INC_W-1:0] ak_inc;
  output reg [WIDTH-1:0] ak_value;
  output wire ak_saturate;

  localparam [WIDTH-1:0] MAX = {WIDTH{1'b1}};

  wire at_max = &ak_value;
  wire [WIDTH:0] sum = {1'b0, ak_value} + {{(WIDTH + 1 - INC_W) {1'b0}}, ak_inc};
  wire reach_max = sum[WIDTH] || (sum[WIDTH-1:0] == MAX);
  wire any_inc = (ak_inc != {INC_W{1'b0}});

  // Flag the increment that reaches the maximum
  assign ak_saturate = any_inc && !ak_clear && !at_max && reach_max;

  // Count, clear first
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_value <= {WIDTH{1'b0}};
    end else if (ak_clear) begin
      ak_value <= {WIDTH{1'b0}};
    end else if (reach_max) begin
      ak_value <= MAX;
    end else begin
      ak_value <= sum[WIDTH-1:0];
    end
  end

endmodule
