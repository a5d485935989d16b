// Reset synchronizer

`default_nettype none
module ak_rst_sync (
    ak_clk,
    ak_rst_async_n,
    ak_rst_n
);
  input wire ak_clk;
  input wire ak_rst_async_n;
  output wire ak_rst_n;

  (* keep *)reg sync1_q;
  (* keep *)reg sync2_q;

  always @(posedge ak_clk or negedge ak_rst_async_n) begin
    if (!ak_rst_async_n) begin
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
