// Ackee-PDC link checker for the link model self-test

module ak_tb_link_check #(
  parameter int LINK = 0
) (
  input logic        clk,
  input logic        rst_n,
  input logic [31:0] data,
  input logic        valid,
  input logic        context_format,
  input logic        group_mode
);
  import ak_tb_pkg::*;

  logic [31:0] previous;
  bit          have_previous = 1'b0;
  bit          locked = 1'b0;
  bit          in_frame = 1'b0;
  int          offset = 0;
  logic [31:0] body[$];

  int          good = 0;
  int          bad = 0;
  int          losses = 0;
  int          decode_errors = 0;
  logic [31:0] good_marker[$];
  int          good_length[$];
  int          good_hits[$];

  // Pixel hits of a body, with a format check
  function automatic int decode(logic [31:0] words[$], output bit error);
    int hits = 0;
    error = 1'b0;
    foreach (words[i]) begin
      logic [3:0] kind = words[i][31] ? 4'h8 : words[i][31:28];
      if (group_mode && kind == 4'h2) begin
        for (int slot = 0; slot < 4; slot++) if (words[i][4*slot +: 4] != 0) hits++;
      end else if (!group_mode && context_format && kind == 4'h1) begin
        hits++;
      end else if (!group_mode && !context_format && kind == 4'h8) begin
        hits++;
      end else if (!(context_format && kind == 4'h6) && !(!context_format && group_mode && kind == 4'h3)) begin
        error = 1'b1;
      end
    end
    return hits;
  endfunction

  function automatic logic [15:0] frame_crc(logic [31:0] words[$], logic [31:0] marker);
    logic [15:0] crc = crc16_step(16'hFFFF, SYNC_WORD, 32);
    foreach (words[i]) crc = crc16_step(crc, words[i], 32);
    return crc16_step(crc, {16'h0, marker[31:16]}, 16);
  endfunction

  // Hunt over word pairs, then frame at the found offset
  always @(posedge clk) begin
    if (!rst_n) begin
      have_previous = 1'b0;
      locked = 1'b0;
      in_frame = 1'b0;
    end else if (valid) begin
      if (have_previous) begin
        logic [63:0] pair;
        logic [31:0] word;
        bit error;
        int hits;
        pair = {previous, data};
        word = pair[63 - offset -: 32];
        if (!locked) begin
          for (int s = 0; s < 32; s++) begin
            if (!locked && pair[63 - s -: 32] == SYNC_WORD) begin
              locked = 1'b1;
              offset = s;
              in_frame = 1'b1;
              body = {};
            end
          end
        end else begin
          if (!in_frame) begin
            if (word == SYNC_WORD) begin
              in_frame = 1'b1;
              body = {};
            end else if (word != 0) begin
              losses++;
              locked = 1'b0;
            end
          end else if (word == SYNC_WORD) begin
            bad++;
            body = {};
          end else if (word[31:28] == 4'h7) begin
            in_frame = 1'b0;
            if (word[15:0] == frame_crc(body, word)) begin
              hits = decode(body, error);
              if (error) decode_errors++;
              good++;
              good_marker.push_back(word);
              good_length.push_back(body.size());
              good_hits.push_back(hits);
            end else begin
              bad++;
              locked = 1'b0;
            end
          end else begin
            body.push_back(word);
            if (body.size() > 62) begin
              losses++;
              locked = 1'b0;
              in_frame = 1'b0;
            end
          end
        end
      end
      previous = data;
      have_previous = 1'b1;
    end
  end

endmodule
