// common_secded: ak_secded_enc/dec against a bit-serial reference built from
// the H-matrix rule (not from ak_secded.vh): encoder output, clean decode,
// every single-bit error (all 72 positions of random words), every double
// error of a few words and many random pairs, and random garbage words.
module tb_ak_secded;
  logic [63:0] enc_in, dec_data;
  logic [71:0] enc_out, dec_in;
  logic        corr, unc;
  logic [7:0]  col [0:71];
  int          errors = 0, checks = 0;
  ak_tb_pkg::ak_tb_random word_random;
  ak_tb_pkg::ak_tb_random error_random;

  ak_secded_enc u_enc (.ak_data(enc_in), .ak_code(enc_out));
  ak_secded_dec u_dec (.ak_code(dec_in), .ak_data(dec_data), .ak_corrected(corr), .ak_uncorrectable(unc));

  function automatic logic [7:0] ref_check(input logic [63:0] d);
    automatic logic [7:0] c = 0;
    for (int i = 0; i < 64; i++) if (d[i]) c ^= col[i];
    return c;
  endfunction

  // reference decode: returns {uncorrectable, corrected, data}
  function automatic logic [65:0] ref_decode(input logic [71:0] w);
    logic [7:0]  s = w[71:64] ^ ref_check(w[63:0]);
    automatic logic [63:0] d = w[63:0];
    if (s == 0) return {2'b00, d};
    for (int i = 0; i < 72; i++)
      if (s == col[i]) begin
        if (i < 64) d[i] = ~d[i];
        return {2'b01, d};
      end
    return {2'b10, d};
  endfunction

  task automatic check_dec(input logic [71:0] w, input logic [63:0] exp_d,
                           input logic exp_c, input logic exp_u, input string what);
    dec_in = w; #1;
    checks++;
    if (dec_data !== exp_d || corr !== exp_c || unc !== exp_u || ref_decode(w) !== {exp_u, exp_c, exp_d}) begin
      errors++;
      if (errors < 10) $display("%s: code %h: data %h corr %b unc %b, expected %h %b %b", what, w, dec_data, corr, unc, exp_d, exp_c, exp_u);
    end
  endtask

  function automatic logic [63:0] rnd64();
    return word_random.next64();
  endfunction

  initial begin
    int n = 0;
    word_random = new("words");
    error_random = new("errors");
    for (int v = 0; v < 256; v++) if ($countones(v) == 3) col[n++] = 8'(v);
    for (int k = 0; k < 8; k++) col[56+k] = 8'((8'h1F << k) | (8'h1F >> (8 - k)));
    for (int j = 0; j < 8; j++) col[64+j] = 8'(1 << j);

    // all-zero word and encoder output
    check_dec(72'd0, 64'd0, 0, 0, "zero");
    for (int t = 0; t < 2000; t++) begin
      automatic logic [63:0] d = (t < 64) ? (64'd1 << t) : rnd64();
      enc_in = d; #1;
      if (enc_out !== {ref_check(d), d}) begin errors++; $display("enc %h: %h", d, enc_out); end
      check_dec(enc_out, d, 0, 0, "clean");
    end
    // every single-bit error
    for (int t = 0; t < 300; t++) begin
      automatic logic [63:0] d = (t == 0) ? 64'd0 : (t == 1) ? ~64'd0 : rnd64();
      enc_in = d; #1;
      for (int p = 0; p < 72; p++) check_dec(enc_out ^ (72'd1 << p), d, 1, 0, "single");
    end
    // every double error of a few words
    for (int t = 0; t < 4; t++) begin
      automatic logic [63:0] d = (t == 0) ? 64'd0 : (t == 1) ? ~64'd0 : rnd64();
      enc_in = d; #1;
      for (int p = 0; p < 72; p++)
        for (int q = p + 1; q < 72; q++) begin
          automatic logic [71:0] w = enc_out ^ (72'd1 << p) ^ (72'd1 << q);
          check_dec(w, w[63:0], 0, 1, "double-all");
        end
    end
    // random double errors
    for (int t = 0; t < 20000; t++) begin
      automatic int p = error_random.draw(72), q;
      logic [71:0] w;
      do q = error_random.draw(72); while (q == p);
      enc_in = rnd64(); #1;
      w = enc_out ^ (72'd1 << p) ^ (72'd1 << q);
      check_dec(w, w[63:0], 0, 1, "double-rnd");
    end
    // random words: compare with the reference decoder
    for (int t = 0; t < 20000; t++) begin
      automatic logic [71:0] w = {8'(word_random.next()), rnd64()};
      automatic logic [65:0] r = ref_decode(w);
      check_dec(w, r[63:0], r[64], r[65], "garbage");
    end
    $display("%0d decodes checked", checks);
    foreach (ak_tb_pkg::sources[i])
      $display("source %s: %0d draws", ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    if (errors == 0) $display("TEST PASSED"); else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
