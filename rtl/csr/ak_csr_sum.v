// Pipelined event sum
module ak_csr_sum (
    ak_clk,
    ak_rst_n,
    ak_in,
    ak_sum
);

  parameter integer COUNT = 16;
  parameter integer IN_W = 1;
  parameter integer OUT_W = 5;

  localparam integer GROUP = 4;
  localparam integer GROUPS = (COUNT + GROUP - 1) / GROUP;
  localparam integer PART_W = IN_W + 2;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [COUNT*IN_W-1:0] ak_in;
  output reg [OUT_W-1:0] ak_sum;

  reg [GROUPS*PART_W-1:0] part_s1;

  // Add groups of four
  reg [GROUPS*PART_W-1:0] part;
  integer g;
  integer i;
  always @(*) begin
    part = {GROUPS * PART_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (i = g * GROUP; i < (g + 1) * GROUP; i = i + 1) begin
        if (i < COUNT) begin
          part[g*PART_W+:PART_W] = part[g*PART_W+:PART_W] +
              {{(PART_W - IN_W) {1'b0}}, ak_in[i*IN_W+:IN_W]};
        end
      end
    end
  end

  // Add the group sums
  reg [OUT_W-1:0] total;
  always @(*) begin
    total = {OUT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      total = total + {{(OUT_W - PART_W) {1'b0}}, part_s1[g*PART_W+:PART_W]};
    end
  end

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      part_s1 <= {GROUPS * PART_W{1'b0}};
      ak_sum  <= {OUT_W{1'b0}};
    end else begin
      part_s1 <= part;
      ak_sum  <= total;
    end
  end

endmodule
