// common_crc: ak_crc16 (DATA_W 8, 16, 32) and ak_crc32 (DATA_W 8, 64)
// against a bit-serial reference, and the standard check values of ASCII
// "123456789": CRC-16/IBM-3740 0x29B1, CRC-32/BZIP2 0xFC891918.
module tb_ak_crc;
  logic [15:0] c16_in, c16_8, c16_16, c16_32;
  logic [31:0] c32_in, c32_8, c32_64;
  logic [63:0] din;
  int errors = 0;

  ak_crc16 #(.DATA_W(8))  u_c16_8  (.ak_crc(c16_in), .ak_data(din[7:0]),  .ak_crc_next(c16_8));
  ak_crc16 #(.DATA_W(16)) u_c16_16 (.ak_crc(c16_in), .ak_data(din[15:0]), .ak_crc_next(c16_16));
  ak_crc16 #(.DATA_W(32)) u_c16_32 (.ak_crc(c16_in), .ak_data(din[31:0]), .ak_crc_next(c16_32));
  ak_crc32 #(.DATA_W(8))  u_c32_8  (.ak_crc(c32_in), .ak_data(din[7:0]),  .ak_crc_next(c32_8));
  ak_crc32 #(.DATA_W(64)) u_c32_64 (.ak_crc(c32_in), .ak_data(din),       .ak_crc_next(c32_64));

  function automatic logic [15:0] ref16(input logic [15:0] c, input logic [63:0] d, input int n);
    for (int k = n - 1; k >= 0; k--) c = (c[15] ^ d[k]) ? ((c << 1) ^ 16'h1021) : (c << 1);
    return c;
  endfunction
  function automatic logic [31:0] ref32(input logic [31:0] c, input logic [63:0] d, input int n);
    for (int k = n - 1; k >= 0; k--) c = (c[31] ^ d[k]) ? ((c << 1) ^ 32'h04C11DB7) : (c << 1);
    return c;
  endfunction

  task automatic cmp(input logic [31:0] got, input logic [31:0] exp, input string what);
    if (got !== exp) begin errors++; if (errors < 10) $display("%s: %h, expected %h", what, got, exp); end
  endtask

  initial begin
    ak_tb_pkg::ak_tb_random vector_random;
    logic [71:0] msg = "123456789";
    logic [15:0] s16;
    logic [31:0] s32;
    vector_random = new("vectors");
    // check values: whole words first, last byte through the 8-bit instance
    c16_in = 16'hFFFF; din = {32'd0, msg[71:40]}; #1 s16 = c16_32;
    c16_in = s16;      din = {32'd0, msg[39:8]};  #1 s16 = c16_32;
    c16_in = s16;      din = {56'd0, msg[7:0]};   #1 s16 = c16_8;
    cmp({16'd0, s16}, 32'h29B1, "CRC-16/IBM-3740 check");
    c16_in = 16'hFFFF; s16 = 16'hFFFF;
    for (int b = 8; b >= 0; b--) begin c16_in = s16; din = {56'd0, msg[8*b +: 8]}; #1 s16 = c16_8; end
    cmp({16'd0, s16}, 32'h29B1, "CRC-16/IBM-3740 check, bytes");
    c32_in = 32'hFFFFFFFF; din = msg[71:8]; #1 s32 = c32_64;
    c32_in = s32;          din = {56'd0, msg[7:0]}; #1 s32 = c32_8;
    cmp(s32 ^ 32'hFFFFFFFF, 32'hFC891918, "CRC-32/BZIP2 check");
    // random states and data
    for (int t = 0; t < 20000; t++) begin
      c16_in = 16'(vector_random.next()); c32_in = vector_random.next(); din = vector_random.next64();
      if (t < 64) begin din = 64'd1 << t; c16_in = 0; c32_in = 0; end
      #1;
      cmp({16'd0, c16_8},  {16'd0, ref16(c16_in, din, 8)},  "crc16/8");
      cmp({16'd0, c16_16}, {16'd0, ref16(c16_in, din, 16)}, "crc16/16");
      cmp({16'd0, c16_32}, {16'd0, ref16(c16_in, din, 32)}, "crc16/32");
      cmp(c32_8,  ref32(c32_in, din, 8),  "crc32/8");
      cmp(c32_64, ref32(c32_in, din, 64), "crc32/64");
    end
    $display("source %s: %0d draws", vector_random.name, vector_random.draws);
    if (errors == 0) $display("TEST PASSED"); else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
