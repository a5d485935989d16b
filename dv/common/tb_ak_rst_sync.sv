// common_rst_sync: every copy of ak_rst_n falls with rst_n without a clock
// edge, and all copies rise together on the second rising edge after rst_n
// rises.
module tb_ak_rst_sync;
  localparam int COPIES = 3;
  logic clk = 0, rst_n = 0;
  logic [COPIES-1:0] ak_rst_n;
  int errors = 0;
  always #5 clk = ~clk;

  ak_rst_sync #(.COPIES(COPIES)) u_sync (.ak_clk(clk), .ak_rst_async_n(rst_n), .ak_rst_n(ak_rst_n));

  task automatic expect_rst(input logic v, input string what);
    if (ak_rst_n !== {COPIES{v}}) begin
      errors++;
      $display("%s: ak_rst_n %b, expected every copy %b", what, ak_rst_n, v);
    end
  endtask

  initial begin
    for (int k = 0; k < 4; k++) begin
      $display("round %0d: release between edges, assert %0d ns after an edge", k, 1 + k);
      repeat (3) @(posedge clk);
      #2 expect_rst(0, "in reset");
      rst_n = 1;                       // released between edges
      @(posedge clk); #1 expect_rst(0, "1st edge");
      @(posedge clk); #1 expect_rst(1, "2nd edge");
      repeat (k + 1) @(posedge clk);
      #(1 + k) rst_n = 0;              // asynchronous assertion
      #1 expect_rst(0, "async assert");
    end
    if (errors == 0) $display("TEST PASSED"); else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
