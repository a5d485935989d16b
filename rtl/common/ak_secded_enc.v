// ak_secded_enc: (72,64) Hsiao SEC-DED encoder, combinational.
//   Code word ak_code = {check[7:0], data[63:0]}.
//   H matrix (8 x 72): column i (i = 0..63) is data bit i, column 64+j is
//   check bit j and equals 1 << j. The data columns are the byte values of
//   AK_SECDED_H_COLS in rtl/include/ak_secded.vh (column i at [8i+7:8i]):
//     i = 0..55   the 56 byte values of weight 3, in increasing order
//     i = 56..63  8'h1F rotated left by i-56 (weight 5)
//   Every row of H has 26 ones among the data columns.
//   check[j] = XOR of data[i] over all i with bit j of column i set.
`default_nettype none
module ak_secded_enc (ak_data, ak_code);
  input  wire [63:0] ak_data;
  output wire [71:0] ak_code;

`include "ak_secded.vh"

  wire [7:0] check;

  genvar i, j;
  generate
    for (j = 0; j < 8; j = j + 1) begin : g_row
      wire [63:0] row;
      for (i = 0; i < 64; i = i + 1) begin : g_col
        assign row[i] = AK_SECDED_H_COLS[8*i+j];
      end
      assign check[j] = ^(ak_data & row);
    end
  endgenerate

  assign ak_code = {check, ak_data};
endmodule
`default_nettype wire
