// common_arb: ak_rr_arb (N = 1, 3, 5, 8) against a round-robin reference
// with random requests and advances, plus fairness: with all requesting and
// every grant accepted, every N consecutive grants name each requester once.
module arb_h #(parameter int N = 4) (input logic clk, input logic rst_n, input int mode, output int errors);
  logic [N-1:0] req, gnt, gnt_hist[$];
  logic         adv;
  int           last;
  ak_tb_pkg::ak_tb_random request_random;

  ak_rr_arb #(.N(N)) u_arb (.ak_clk(clk), .ak_rst_n(rst_n), .ak_req(req), .ak_advance(adv), .ak_gnt(gnt));

  function automatic logic [N-1:0] ref_gnt(input logic [N-1:0] r, input int l);
    for (int k = 1; k <= N; k++) if (r[(l + k) % N]) return N'(1) << ((l + k) % N);
    return '0;
  endfunction

  initial begin
    errors = 0; last = N - 1; req = '0; adv = 0;
    request_random = new($sformatf("arb%0d.request", N));
  end

  always @(negedge clk) begin
    req = (mode == 0) ? {N{1'b1}} : N'(request_random.next());
    adv = (mode == 0) ? 1'b1 : request_random.draw(3) != 0;
  end

  always @(posedge clk) begin
    if (!rst_n) last = N - 1;
    else begin
      if (gnt !== ref_gnt(req, last)) begin
        errors++; if (errors < 10) $display("N=%0d req %b gnt %b, expected %b", N, req, gnt, ref_gnt(req, last));
      end
      if (adv && req != 0) begin
        for (int k = 0; k < N; k++) if (gnt[k]) last = k;
        if (mode == 0) begin
          gnt_hist.push_back(gnt);
          if (gnt_hist.size() > N) void'(gnt_hist.pop_front());
          if (gnt_hist.size() == N) begin
            logic [N-1:0] acc;
            acc = '0;
            foreach (gnt_hist[i]) acc |= gnt_hist[i];
            if (acc != {N{1'b1}}) begin errors++; $display("N=%0d unfair window", N); end
          end
        end else gnt_hist.delete();
      end
    end
  end
endmodule

module tb_ak_rr_arb;
  logic clk = 0, rst_n = 0;
  int   mode = 0, e1, e3, e5, e8;
  always #5 clk = ~clk;

  arb_h #(.N(1)) h1 (.clk, .rst_n, .mode, .errors(e1));
  arb_h #(.N(3)) h3 (.clk, .rst_n, .mode, .errors(e3));
  arb_h #(.N(5)) h5 (.clk, .rst_n, .mode, .errors(e5));
  arb_h #(.N(8)) h8 (.clk, .rst_n, .mode, .errors(e8));

  initial begin
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 6; k++) begin
      mode = k % 2;
      repeat (1000) @(posedge clk);
    end
    foreach (ak_tb_pkg::sources[i])
      $display("source %s: %0d draws", ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    if (e1 + e3 + e5 + e8 == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", e1 + e3 + e5 + e8);
    $finish;
  end
endmodule
