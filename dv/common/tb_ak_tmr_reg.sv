// common_tmr: ak_tmr_reg reset value, loads, and single upsets injected by
// hierarchical reference into one copy: ak_q holds, the copy is repaired at
// the next edge and ak_mismatch pulses for exactly one cycle.
module tb_ak_tmr_reg;
  localparam int W = 16;
  localparam logic [W-1:0] RV = 16'hC3A5;
  logic clk = 0, rst_n = 0, en = 0, mism;
  logic [W-1:0] d = 0, q, exp_q;
  int errors = 0, pulses = 0;
  ak_tb_pkg::ak_tb_random load_random;
  ak_tb_pkg::ak_tb_random upset_random;
  always #5 clk = ~clk;

  ak_tmr_reg #(.WIDTH(W), .RESET_VALUE(RV)) u_tmr (
    .ak_clk(clk), .ak_rst_n(rst_n), .ak_en(en), .ak_d(d), .ak_q(q), .ak_mismatch(mism));

  function automatic logic [W-1:0] copy(input int n);
    case (n)
      0: return u_tmr.u_copy0.q;
      1: return u_tmr.u_copy1.q;
      default: return u_tmr.u_copy2.q;
    endcase
  endfunction

  task automatic upset(input int n, input int b);
    case (n)
      0: u_tmr.u_copy0.q[b] = ~u_tmr.u_copy0.q[b];
      1: u_tmr.u_copy1.q[b] = ~u_tmr.u_copy1.q[b];
      default: u_tmr.u_copy2.q[b] = ~u_tmr.u_copy2.q[b];
    endcase
  endtask

  task automatic check(input string what);
    if (q !== exp_q) begin errors++; $display("%s: q %h, expected %h", what, q, exp_q); end
    for (int n = 0; n < 3; n++)
      if (copy(n) !== exp_q) begin errors++; $display("%s: copy%0d %h, expected %h", what, n, copy(n), exp_q); end
  endtask

  always @(posedge clk) if (rst_n && mism) pulses++;

  initial begin
    load_random = new("loads");
    upset_random = new("upsets");
    @(posedge clk); #1;             // rst_n low from time 0: reset at the edge
    exp_q = RV; check("reset");
    @(posedge clk);
    #1 rst_n = 1;
    for (int k = 0; k < 200; k++) begin
      int n, b, hold;
      // load a new value
      @(negedge clk); en = 1; d = W'(load_random.next());
      @(negedge clk); en = 0; exp_q = d; d = W'(load_random.next());
      check("load");
      // upset one bit of one copy mid-cycle (k odd: during an enable, where
      // the new value overwrites it)
      n = upset_random.draw(3); b = upset_random.draw(W); hold = k % 2;
      @(posedge clk); #2;
      upset(n, b);
      #1;
      if (q !== exp_q) begin errors++; $display("upset: q %h, expected %h", q, exp_q); end
      if (copy(n) === exp_q) begin errors++; $display("upset did not land"); end
      if (hold) begin en = 1; d = W'(load_random.next()); end
      @(posedge clk); #1;
      if (hold) begin en = 0; exp_q = d; end
      check("repaired");
      if (mism !== 1) begin errors++; $display("no ak_mismatch pulse"); end
      @(posedge clk); #1;
      if (mism !== 0) begin errors++; $display("ak_mismatch longer than one cycle"); end
    end
    foreach (ak_tb_pkg::sources[i])
      $display("source %s: %0d draws", ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    if (pulses != 200) begin errors++; $display("pulses %0d, expected 200", pulses); end
    if (errors == 0) $display("TEST PASSED"); else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
