// SECDED encoder

`default_nettype none
module ak_secded_enc (
    ak_data,
    ak_code
);
  input wire [63:0] ak_data;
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
