// Two-port RAM testbench

// Drive one shape against a reference array
module ram_tp_h #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 33,
    parameter int OPS = 20000
) (
    input logic clk,
    input logic rst_n,
    output int errors,
    output int reads,
    output logic done
);
  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Read during reset, which must leave no read in the macro output
  logic we = 0, re = 1;
  logic [AW-1:0] waddr = '0, raddr = '0;
  logic [WIDTH-1:0] wdata = '0, rdata, exp_rdata;
  logic [WIDTH-1:0] ref_mem[DEPTH];
  logic exp_valid = 0;

  ak_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_we(we),
      .ak_waddr(waddr),
      .ak_wdata(wdata),
      .ak_re(re),
      .ak_raddr(raddr),
      .ak_rdata(rdata)
  );

  logic [31:0] rs = 32'h2545F491 ^ 32'(DEPTH * 1000 + WIDTH);
  function automatic logic [31:0] urand();
    rs ^= rs << 13;
    rs ^= rs >> 17;
    rs ^= rs << 5;
    return rs;
  endfunction

  function automatic logic [WIDTH-1:0] rnd();
    logic [WIDTH-1:0] v = '0;
    for (int k = 0; k < WIDTH; k += 32) v = (v << 32) | WIDTH'(urand());
    return v;
  endfunction

  // Compare every cycle, so held data is checked through idle cycles
  always @(posedge clk) begin
    if (exp_valid && rdata !== exp_rdata) begin
      errors++;
      if (errors < 5) $display("RAM %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, exp_rdata);
    end
    if (we) ref_mem[waddr] <= wdata;
    if (re && rst_n) begin
      exp_rdata <= ref_mem[raddr];
      exp_valid <= 1;
      reads++;
    end
  end

  initial begin
    errors = 0;
    reads = 0;
    done = 0;
    wait (rst_n);
    re = 0;

    // Fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we = 1;
      waddr = AW'(a);
      wdata = rnd();
    end

    // Write and read at random, never one word in both ports at once
    for (int t = 0; t < OPS; t++) begin
      @(negedge clk);
      we = (urand() % 10) < 6;
      re = (urand() % 10) < 6;
      waddr = AW'(urand() % DEPTH);
      raddr = AW'(urand() % DEPTH);
      if (we && re && waddr == raddr) raddr = AW'((32'(raddr) + 1) % DEPTH);
      wdata = rnd();
    end
    @(negedge clk);
    we = 0;
    re = 0;

    // Read back every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      re = 1;
      raddr = AW'(a);
    end
    @(negedge clk);
    re = 0;
    repeat (3) @(negedge clk);
    done = 1;
  end
endmodule

module tb_ak_ram_tp;
  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  int e[4];
  int n[4];
  logic d[4];

  ram_tp_h #(.DEPTH(64), .WIDTH(33)) h0 (.clk, .rst_n, .errors(e[0]), .reads(n[0]), .done(d[0]));
  ram_tp_h #(.DEPTH(128), .WIDTH(100)) h1 (.clk, .rst_n, .errors(e[1]), .reads(n[1]), .done(d[1]));
  ram_tp_h #(.DEPTH(200), .WIDTH(64)) h2 (.clk, .rst_n, .errors(e[2]), .reads(n[2]), .done(d[2]));
  ram_tp_h #(.DEPTH(16), .WIDTH(8)) h3 (.clk, .rst_n, .errors(e[3]), .reads(n[3]), .done(d[3]));

  // Check that reset holds off the read valid of the macro output, then release it
  int reset_errors = 0;
  initial begin
    repeat (3) @(negedge clk);
`ifdef AK_ASAP7
    if (h0.u_ram.g_macro.u_regfile.rd_valid_q !== 1'b0 || h1.u_ram.g_macro.u_regfile.rd_valid_q !== 1'b0 ||
        h2.u_ram.g_macro.u_regfile.rd_valid_q !== 1'b0) begin
      $display("read valid set by a read during reset");
      reset_errors++;
    end
`endif
    rst_n = 1;
  end

  initial begin
    int total;
    wait (d[0] && d[1] && d[2] && d[3]);
    total = reset_errors;

    // Check the mapping of each shape
`ifdef AK_ASAP7
    $display("build: AK_ASAP7 (fakeregfile models)");
    if (h0.u_ram.g_macro.u_regfile.ROWS != 1 || h0.u_ram.g_macro.u_regfile.COLUMNS != 1 ||
        h1.u_ram.g_macro.u_regfile.ROWS != 2 || h1.u_ram.g_macro.u_regfile.COLUMNS != 2 ||
        h2.u_ram.g_macro.u_regfile.ROWS != 4 || h2.u_ram.g_macro.u_regfile.COLUMNS != 1) begin
      $display("unexpected register-file tiling");
      total++;
    end
    h3.u_ram.g_ff.mem[0][0] = h3.u_ram.g_ff.mem[0][0];
`else
    $display("build: behavioural");
`endif

    // Report each shape
    for (int k = 0; k < 4; k++) begin
      $display("shape %0d: %0d reads, %0d errors", k, n[k], e[k]);
      total += e[k];
      if (n[k] < 1000) begin
        $display("shape %0d: too few reads", k);
        total++;
      end
    end
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end
endmodule
