// Small wrapper for syn/tmr_keep_check.ys: one 8-bit ak_tmr_reg
`default_nettype none
module tmr_keep_top (clk, rst_n, en, d, q, mismatch);
  input  wire       clk;
  input  wire       rst_n;
  input  wire       en;
  input  wire [7:0] d;
  output wire [7:0] q;
  output wire       mismatch;

  ak_tmr_reg #(.WIDTH(8), .RESET_VALUE(8'hA5)) u_tmr (
    .ak_clk(clk), .ak_rst_n(rst_n), .ak_en(en), .ak_d(d), .ak_q(q), .ak_mismatch(mismatch));
endmodule
`default_nettype wire
