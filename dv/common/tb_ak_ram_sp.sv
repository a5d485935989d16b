// common_ram / common_ram_asap7: ak_ram_sp in several shapes against a
// reference array with the behavioural semantics (read data one cycle after
// a read, held through writes and idle cycles). Built twice: default
// (behavioural `mem`, also upset by hierarchical reference) and with
// AK_ASAP7 on the dv/models fakeram7 models (2x2, 1x2, 2x2 partial and
// 4x2 partial tile arrays, one 256x256, and a flip-flop array).
// Both builds print the same signature of all data read.
module ram_h #(parameter int DEPTH = 64, parameter int WIDTH = 16, parameter int OPS = 20000) (
  input logic clk, output int errors, output logic done, output logic [31:0] sig
);
  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  logic             en = 0, we = 0;
  logic [AW-1:0]    addr = '0;
  logic [WIDTH-1:0] wdata = '0, rdata, exp_rdata;
  logic [WIDTH-1:0] ref_mem [DEPTH];
  logic             exp_valid = 0, probe = 0, probe_q = 0, rd_q = 0;
  int               reads = 0;

  ak_ram_sp #(.DEPTH(DEPTH), .WIDTH(WIDTH)) u_ram (
    .ak_clk(clk), .ak_en(en), .ak_we(we), .ak_addr(addr), .ak_wdata(wdata), .ak_rdata(rdata));

  // own xorshift32 per harness, so the stimulus does not depend on the
  // order in which the simulator runs the harnesses
  logic [31:0] rs = 32'h9E3779B9 ^ 32'(DEPTH * 1000 + WIDTH);
  function automatic logic [31:0] urand();
    rs ^= rs << 13; rs ^= rs >> 17; rs ^= rs << 5;
    return rs;
  endfunction

  function automatic logic [WIDTH-1:0] rnd();
    logic [WIDTH-1:0] v = '0;
    for (int k = 0; k < WIDTH; k += 32) v = (v << 32) | WIDTH'(urand());
    return v;
  endfunction

  always @(posedge clk) begin
    if (exp_valid && rdata !== exp_rdata) begin
      errors++;
      if (errors < 5) $display("RAM %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, exp_rdata);
    end
    if (en && we) ref_mem[addr] <= wdata;
    if (en && !we) begin exp_rdata <= ref_mem[addr]; exp_valid <= 1; reads++; end
    probe_q <= probe && en;
    rd_q    <= en && !we;
    if (rd_q && !probe_q) sig <= {sig[30:0], sig[31]} ^ 32'(rdata) ^ 32'(rdata >> (WIDTH / 2));
  end

  initial begin
    errors = 0; done = 0; sig = 0;
    // fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk); en = 1; we = 1; addr = AW'(a); wdata = rnd();
    end
    // random reads, writes and idle cycles
    for (int t = 0; t < OPS; t++) begin
      @(negedge clk);
      en = (urand() % 10) < 7;
      we = (urand() % 10) < 4;
      addr = AW'(urand() % DEPTH);
      wdata = rnd();
      // probe cycle: read one word; in the default build one of its bits is
      // upset before the read (by hierarchical reference) and restored after,
      // so both builds see the same stimulus and signature (the probe read
      // is left out of the signature)
      if (t % 997 == 500) begin
        int pa, pb;
        pa = (t * 7) % DEPTH; pb = (t * 13) % WIDTH;
        @(negedge clk); en = 1; we = 0; addr = AW'(pa); probe = 1;
`ifndef AK_ASAP7
        u_ram.mem[pa][pb] = ~u_ram.mem[pa][pb];
        ref_mem[pa][pb] = ~ref_mem[pa][pb];
`endif
        @(negedge clk); en = 0; probe = 0;
`ifndef AK_ASAP7
        u_ram.mem[pa][pb] = ~u_ram.mem[pa][pb];
        ref_mem[pa][pb] = ~ref_mem[pa][pb];
`endif
      end
    end
    @(negedge clk); en = 0;
    // read back every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk); en = 1; we = 0; addr = AW'(a);
    end
    @(negedge clk); en = 0;
    repeat (2) @(negedge clk);
    if (reads < DEPTH) begin errors++; $display("RAM %0dx%0d: %0d reads", DEPTH, WIDTH, reads); end
    done = 1;
  end
endmodule

module tb_ak_ram_sp;
  logic clk = 0;
  always #5 clk = ~clk;
  int          e[6];
  logic        d[6];
  logic [31:0] s[6];
  localparam logic [31:0] SIG [6] = '{32'h9a851864, 32'hb5ad6ce5, 32'hb2766cb8, 32'haf4d402f, 32'hb77461e6, 32'h84e0e54d};

  ram_h #(.DEPTH(64),   .WIDTH(16))  h0 (.clk, .errors(e[0]), .done(d[0]), .sig(s[0]));
  ram_h #(.DEPTH(4096), .WIDTH(72))  h1 (.clk, .errors(e[1]), .done(d[1]), .sig(s[1]));
  ram_h #(.DEPTH(2048), .WIDTH(72))  h2 (.clk, .errors(e[2]), .done(d[2]), .sig(s[2]));
  ram_h #(.DEPTH(256),  .WIDTH(256)) h3 (.clk, .errors(e[3]), .done(d[3]), .sig(s[3]));
  ram_h #(.DEPTH(3000), .WIDTH(40))  h4 (.clk, .errors(e[4]), .done(d[4]), .sig(s[4]));
  ram_h #(.DEPTH(1000), .WIDTH(300)) h5 (.clk, .errors(e[5]), .done(d[5]), .sig(s[5]));

  initial begin
    int total;
    wait (d[0] && d[1] && d[2] && d[3] && d[4] && d[5]);
`ifdef AK_ASAP7
    $display("build: AK_ASAP7 (fakeram7 models)");
    // expected tiling: {USE256, ROWS, COLS}
    if ({h1.u_ram.g_macro.u_fakeram.USE256 != 0, 4'(h1.u_ram.g_macro.u_fakeram.ROWS), 4'(h1.u_ram.g_macro.u_fakeram.COLS)} != 9'h022 ||
        {h2.u_ram.g_macro.u_fakeram.USE256 != 0, 4'(h2.u_ram.g_macro.u_fakeram.ROWS), 4'(h2.u_ram.g_macro.u_fakeram.COLS)} != 9'h012 ||
        {h3.u_ram.g_macro.u_fakeram.USE256 != 0, 4'(h3.u_ram.g_macro.u_fakeram.ROWS), 4'(h3.u_ram.g_macro.u_fakeram.COLS)} != 9'h111 ||
        {h4.u_ram.g_macro.u_fakeram.USE256 != 0, 4'(h4.u_ram.g_macro.u_fakeram.ROWS), 4'(h4.u_ram.g_macro.u_fakeram.COLS)} != 9'h022 ||
        {h5.u_ram.g_macro.u_fakeram.USE256 != 0, 4'(h5.u_ram.g_macro.u_fakeram.ROWS), 4'(h5.u_ram.g_macro.u_fakeram.COLS)} != 9'h142) begin
      $display("unexpected fakeram tiling"); e[0]++;
    end
    h0.u_ram.g_ff.mem[0][0] = h0.u_ram.g_ff.mem[0][0];   // small array stays flip-flops
`else
    $display("build: behavioural");
`endif
    total = 0;
    for (int k = 0; k < 6; k++) begin
      $display("shape %0d: errors %0d signature %h", k, e[k], s[k]);
      total += e[k];
      // signatures of the behavioural build: the AK_ASAP7 build must match
      // (update all six together if the stimulus changes)
      if (s[k] != SIG[k]) begin $display("shape %0d: signature differs from the behavioural build", k); total++; end
    end
    if (total == 0) $display("TEST PASSED"); else $display("TEST FAILED: %0d errors", total);
    $finish;
  end
endmodule
