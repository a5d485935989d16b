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

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_clear;
  input wire ak_inc;
  output reg [WIDTH-1:0] ak_value;
  output wire ak_saturate;

  localparam [WIDTH-1:0] ONE = {{(WIDTH - 1) {1'b0}}, 1'b1};

  wire at_max = &ak_value;

  // Flag the increment that reaches the maximum
  assign ak_saturate = ak_inc && !ak_clear && (ak_value == ~ONE);

  // Count, clear first
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_value <= {WIDTH{1'b0}};
    end else if (ak_clear) begin
      ak_value <= {WIDTH{1'b0}};
    end else if (ak_inc && !at_max) begin
      ak_value <= ak_value + ONE;
    end
  end

endmodule
