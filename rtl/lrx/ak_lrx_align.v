// Link receiver sync search
module ak_lrx_align (
    ak_clk,
    ak_rst_n,
    ak_enable,
    ak_word,
    ak_word_valid,
    ak_valid_s3,
    ak_pair_s3,
    ak_found_s3,
    ak_offset_s3
);
  // Waive the shared localparams that this module does not use
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PAIR_W = 2 * AK_WORD_W;
  localparam integer OFFSET_W = 5;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_enable;
  input wire [AK_WORD_W-1:0] ak_word;
  input wire ak_word_valid;
  output reg ak_valid_s3;
  output reg [PAIR_W-1:0] ak_pair_s3;
  output reg ak_found_s3;
  output reg [OFFSET_W-1:0] ak_offset_s3;

  reg [AK_WORD_W-1:0] word_hi_s1;
  reg [AK_WORD_W-1:0] word_lo_s1;
  reg valid_s1;
  wire [PAIR_W-1:0] pair_s1;
  reg [AK_WORD_W-1:0] match_s1;
  reg [AK_WORD_W-1:0] match_s2;
  reg [PAIR_W-1:0] pair_s2;
  reg valid_s2;
  reg found_s2;
  reg [OFFSET_W-1:0] offset_s2;
  integer offset;

  // Shift raw words into the pair
  // The pair is reset because the first pair after reset or enable must see
  // a zero word in front of the first raw word.
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      word_hi_s1 <= AK_WORD_IDLE;
      word_lo_s1 <= AK_WORD_IDLE;
      valid_s1   <= 1'b0;
    end else if (!ak_enable) begin
      word_hi_s1 <= AK_WORD_IDLE;
      word_lo_s1 <= AK_WORD_IDLE;
      valid_s1   <= 1'b0;
    end else begin
      valid_s1 <= ak_word_valid;
      if (ak_word_valid) begin
        word_hi_s1 <= word_lo_s1;
        word_lo_s1 <= ak_word;
      end
    end
  end

  assign pair_s1 = {word_hi_s1, word_lo_s1};

  // Compare every offset with the sync word
  always @* begin
    for (offset = 0; offset < AK_WORD_W; offset = offset + 1) begin
      match_s1[offset] = pair_s1[PAIR_W-1-offset-:AK_WORD_W] == AK_WORD_SYNC;
    end
  end

  // Take the lowest matching offset
  always @* begin
    found_s2  = |match_s2;
    offset_s2 = {OFFSET_W{1'b0}};
    for (offset = AK_WORD_W - 1; offset >= 0; offset = offset - 1) begin
      if (match_s2[offset]) offset_s2 = offset[OFFSET_W-1:0];
    end
  end

  // Register the search stages
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid_s2    <= 1'b0;
      ak_valid_s3 <= 1'b0;
    end else if (!ak_enable) begin
      valid_s2    <= 1'b0;
      ak_valid_s3 <= 1'b0;
    end else begin
      valid_s2    <= valid_s1;
      ak_valid_s3 <= valid_s2;
    end
  end

  always @(posedge ak_clk) begin
    match_s2     <= match_s1;
    pair_s2      <= pair_s1;
    ak_found_s3  <= found_s2;
    ak_offset_s3 <= offset_s2;
    ak_pair_s3   <= pair_s2;
  end

endmodule
