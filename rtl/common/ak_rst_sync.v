// ak_rst_sync: reset synchronizer, asynchronous assertion, synchronous
// deassertion through two flip-flops. The only reset synchronizer of the
// design: every clock domain derives its rst_n from one of these.
//   rst_n     raw asynchronous reset, active low
//   ak_rst_n  synchronized reset, active low: goes low at once with rst_n,
//             goes high on the second rising clk edge after rst_n rises
`default_nettype none
module ak_rst_sync (clk, rst_n, ak_rst_n);
  input  wire clk;
  input  wire rst_n;
  output wire ak_rst_n;

  (* keep *) reg sync1_q;
  (* keep *) reg sync2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync1_q <= 1'b0;
      sync2_q <= 1'b0;
    end else begin
      sync1_q <= 1'b1;
      sync2_q <= sync1_q;
    end
  end

  assign ak_rst_n = sync2_q;
endmodule
`default_nettype wire
