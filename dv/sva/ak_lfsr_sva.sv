// Checker pick LFSR
module ak_lfsr_sva #(
    parameter logic [15:0] SEED = 16'hACE1
) (
    input logic ak_clk,
    output logic [15:0] ak_lfsr
);

  // Step every cycle from the seed, with no reset, so each checker keeps its own stream
  logic [15:0] lfsr_q = SEED;
  always @(posedge ak_clk) lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};

  assign ak_lfsr = lfsr_q;

endmodule
