// Frame FIFO proof wrapper
module ak_lrx_fifo_formal (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_enable,
    input logic ak_resync_hold,
    input logic ak_write_s5,
    input logic ak_commit_s5,
    input logic ak_drop_s5,
    input logic ak_start_s5,
    input logic [3:0] ak_cause_s5,
    input logic [31:0] ak_word_s5,
    input logic ak_rx_ready
);

  localparam integer DEPTH = 4;

  logic ak_rx_valid;
  logic [32:0] ak_rx_word;
  logic [$clog2(DEPTH):0] ak_rx_fill;
  logic ak_overflow_evt;
  logic ak_idle;

  // Start in reset
  logic first_q = 1'b1;
  always @(posedge ak_clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!ak_rst_n);
  end

  // Frame stage rules: a marker is written with its commit, a drop writes nothing
  always @(*) begin
    assume (!ak_commit_s5 || ak_write_s5);
    assume (!(ak_drop_s5 && ak_write_s5));
  end

  ak_lrx_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_enable(ak_enable),
      .ak_resync_hold(ak_resync_hold),
      .ak_write_s5(ak_write_s5),
      .ak_commit_s5(ak_commit_s5),
      .ak_drop_s5(ak_drop_s5),
      .ak_start_s5(ak_start_s5),
      .ak_cause_s5(ak_cause_s5),
      .ak_word_s5(ak_word_s5),
      .ak_rx_valid(ak_rx_valid),
      .ak_rx_ready(ak_rx_ready),
      .ak_rx_word(ak_rx_word),
      .ak_rx_fill(ak_rx_fill),
      .ak_overflow_evt(ak_overflow_evt),
      .ak_idle(ak_idle)
  );

endmodule
