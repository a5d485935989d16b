// common_fifo: random push/pop traffic on ak_fifo of depths 1, 4 and 5
// against a scoreboard; phases fill it to full and drain it to empty.
// ak_fifo_sva is bound into every instance.
module fifo_h #(parameter int WIDTH = 8, parameter int DEPTH = 4) (
  input logic clk, input logic rst_n, input int phase, output int errors, output int pops
);
  logic             in_valid, in_ready, out_valid, out_ready;
  logic [WIDTH-1:0] in_data, out_data;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic [WIDTH-1:0] sb[$];
  int  seen_full, seen_empty;
  ak_tb_pkg::ak_tb_random push_random;
  ak_tb_pkg::ak_tb_random ready_random;

  ak_fifo #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_fifo (
    .ak_clk(clk), .ak_rst_n(rst_n), .ak_in_valid(in_valid), .ak_in_ready(in_ready), .ak_in_data(in_data),
    .ak_out_valid(out_valid), .ak_out_ready(out_ready), .ak_out_data(out_data), .ak_count(count));

  initial begin
    errors = 0; pops = 0; seen_full = 0; seen_empty = 0;
    push_random = new($sformatf("fifo%0d.push", DEPTH));
    ready_random = new($sformatf("fifo%0d.ready", DEPTH));
  end

  always @(negedge clk) begin
    int pin, pout;
    case (phase)
      0: begin pin = 50; pout = 50; end
      1: begin pin = 90; pout = 10; end
      2: begin pin = 10; pout = 90; end
      default: begin pin = 100; pout = 100; end
    endcase
    in_valid  <= push_random.draw(100) < pin;
    out_ready <= ready_random.draw(100) < pout;
    in_data   <= WIDTH'(push_random.next());
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (count != sb.size()) begin
        errors++; $display("FIFO%0d: count %0d, expected %0d", DEPTH, count, sb.size());
      end
      if (count == DEPTH) seen_full++;
      if (count == 0) seen_empty++;
      if (out_valid && out_ready) begin
        pops++;
        if (sb.size() == 0 || out_data != sb[0]) begin
          errors++; $display("FIFO%0d: popped %h", DEPTH, out_data);
        end
        if (sb.size() > 0) void'(sb.pop_front());
      end
      if (in_valid && in_ready) sb.push_back(in_data);
    end
  end
endmodule

module tb_ak_fifo;
  logic clk = 0, rst_n = 0;
  int   phase = 0;
  int   e1, e4, e5, p1, p4, p5;
  always #5 clk = ~clk;

  // Print the draws of every random source
  task automatic print_sources();
    foreach (ak_tb_pkg::sources[i])
      $display("source %s: %0d draws", ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
  endtask

  fifo_h #(.WIDTH(3),  .DEPTH(1)) h1 (.clk, .rst_n, .phase, .errors(e1), .pops(p1));
  fifo_h #(.WIDTH(16), .DEPTH(4)) h4 (.clk, .rst_n, .phase, .errors(e4), .pops(p4));
  fifo_h #(.WIDTH(8),  .DEPTH(5)) h5 (.clk, .rst_n, .phase, .errors(e5), .pops(p5));

  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1;
    for (int k = 0; k < 8; k++) begin
      phase = k % 4;
      repeat (500) @(posedge clk);
    end
    if (h4.seen_full == 0 || h5.seen_full == 0 || h4.seen_empty == 0 || h5.seen_empty == 0) begin
      $display("TEST FAILED: full/empty not reached"); $finish;
    end
    $display("pops: %0d %0d %0d, full cycles %0d %0d", p1, p4, p5, h4.seen_full, h5.seen_full);
    print_sources();
    if (e1 + e4 + e5 == 0 && p1 > 100 && p4 > 100 && p5 > 100) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", e1 + e4 + e5);
    $finish;
  end
endmodule
