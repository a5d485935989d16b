// Wait tracker of the chain checker
module ak_pdc_wait_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input int limit,
    input logic several,
    input logic restart,
    input logic load,
    input int load_limit,
    input logic load_several,
    input logic step,
    output int unsigned count,
    output int limit_now,
    output logic several_now
);

  // Hold the largest STARVE_LIMIT and whether several requests of one bank were starved at once, since
  // the last restart or load. The outputs include this cycle.
  int limit_held;
  logic several_held;
  assign limit_now = limit_held > limit ? limit_held : limit;
  assign several_now = several_held || several;

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      count <= 0;
      limit_held <= 0;
      several_held <= 1'b0;
    end else if (restart) begin
      count <= 0;
      limit_held <= 0;
      several_held <= 1'b0;
    end else if (load) begin
      limit_held <= load_limit;
      several_held <= load_several;
    end else begin
      if (step) count <= count + 1;
      limit_held <= limit_now;
      several_held <= several_now;
    end
  end

endmodule
