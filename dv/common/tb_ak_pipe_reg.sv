// common_pipe: ak_pipe_reg with random valid/ready (sender holds valid and
// data until accepted), a scoreboard, and a full-throughput phase that must
// pass one word per cycle. ak_pipe_reg_sva is bound in.
module tb_ak_pipe_reg;
  localparam int W = 12;
  logic clk = 0, rst_n = 0;
  logic in_valid = 0, in_ready, out_valid, out_ready = 0;
  logic [W-1:0] in_data = 0, out_data;
  logic [W-1:0] sb[$];
  int errors = 0, pops = 0, pin = 50, pout = 50;
  ak_tb_pkg::ak_tb_random push_random;
  ak_tb_pkg::ak_tb_random ready_random;
  always #5 clk = ~clk;

  initial begin
    push_random = new("push");
    ready_random = new("ready");
  end

  ak_pipe_reg #(.WIDTH(W)) u_pipe (
    .ak_clk(clk), .ak_rst_n(rst_n), .ak_in_valid(in_valid), .ak_in_ready(in_ready), .ak_in_data(in_data),
    .ak_out_valid(out_valid), .ak_out_ready(out_ready), .ak_out_data(out_data));

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        pops++;
        if (sb.size() == 0 || out_data != sb[0]) begin errors++; $display("out %h", out_data); end
        if (sb.size() > 0) void'(sb.pop_front());
      end
      if (in_valid && in_ready) sb.push_back(in_data);
    end
    #1;
    if (!in_valid || in_ready) begin
      in_valid <= push_random.draw(100) < pin;
      in_data  <= W'(push_random.next());
    end
    out_ready <= ready_random.draw(100) < pout;
  end

  initial begin
    int p0;
    repeat (3) @(posedge clk);
    rst_n = 1;
    repeat (3000) @(posedge clk);
    pin = 100; pout = 100;
    repeat (5) @(posedge clk);
    p0 = pops;
    repeat (100) @(posedge clk);
    if (pops - p0 != 100) begin errors++; $display("throughput %0d/100", pops - p0); end
    pin = 60; pout = 30;
    repeat (1000) @(posedge clk);
    $display("pops %0d", pops);
    foreach (ak_tb_pkg::sources[i])
      $display("source %s: %0d draws", ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    if (errors == 0 && pops > 1000) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
