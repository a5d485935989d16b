// Checker pick LFSR
module ak_lfsr_sva #(
    parameter logic [15:0] SEED = 16'hACE1
) (
    input logic ak_clk,
    // Pulled up by its net type rather than a port default, because Verilator 5.052 drives a
    // port default onto a connected net at time zero and would cut the unit's first reset
    input tri1 ak_rst_n,
    output logic [15:0] ak_lfsr
);

  logic [15:0] start;
  logic [15:0] lfsr_q;

  // Fold the test's seed into the start value, or keep SEED when the test names none. An
  // instance whose reset is left open starts from the same value at time zero.
  initial begin
    int unsigned seed;
    start = SEED;
    if ($value$plusargs("seed=%d", seed)) start = SEED ^ seed[15:0] ^ seed[31:16];
    if (start == '0) start = SEED;
    lfsr_q = start;
  end

  // Step every cycle, and start again at every reset
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) lfsr_q <= start;
    else lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
  end

  assign ak_lfsr = lfsr_q;

endmodule
