// CRC-32 next state

`default_nettype none
module ak_crc32 (
    ak_crc,
    ak_data,
    ak_crc_next
);
  parameter DATA_W = 64;

  input wire [31:0] ak_crc;
  input wire [DATA_W-1:0] ak_data;
  output wire [31:0] ak_crc_next;

  localparam [31:0] POLY = 32'h04C11DB7;

  wire [31:0] state[0:DATA_W];
  assign state[0] = ak_crc;

  genvar k;
  generate
    for (k = 0; k < DATA_W; k = k + 1) begin : g_bit
      wire fb = state[k][31] ^ ak_data[DATA_W-1-k];
      assign state[k+1] = {state[k][30:0], 1'b0} ^ (POLY & {32{fb}});
    end
  endgenerate

  assign ak_crc_next = state[DATA_W];
endmodule
`default_nettype wire
