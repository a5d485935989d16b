// SECDED decoder

`default_nettype none
module ak_secded_dec (
    ak_code,
    ak_data,
    ak_corrected,
    ak_uncorrectable
);
  input wire [71:0] ak_code;
  output wire [63:0] ak_data;
  output wire ak_corrected;
  output wire ak_uncorrectable;

  `include "ak_secded.vh"

  wire [63:0] data_in = ak_code[63:0];
  wire [ 7:0] syndrome;
  wire [63:0] flip;

  genvar i, j;
  generate
    for (j = 0; j < 8; j = j + 1) begin : g_row
      wire [63:0] row;
      for (i = 0; i < 64; i = i + 1) begin : g_col
        assign row[i] = AK_SECDED_H_COLS[8*i+j];
      end
      assign syndrome[j] = ak_code[64+j] ^ (^(data_in & row));
    end
    for (i = 0; i < 64; i = i + 1) begin : g_flip
      assign flip[i] = (syndrome == AK_SECDED_H_COLS[8*i+7:8*i]);
    end
  endgenerate

  wire check_err = (syndrome != 8'h00) && ((syndrome & (syndrome - 8'h01)) == 8'h00);
  wire data_err = |flip;

  assign ak_data          = data_in ^ flip;
  assign ak_corrected     = data_err || check_err;
  assign ak_uncorrectable = (syndrome != 8'h00) && !ak_corrected;
endmodule
`default_nettype wire
