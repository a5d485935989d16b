// Reset synchronizer

`default_nettype none
module ak_rst_sync (
    ak_clk,
    ak_rst_async_n,
    ak_rst_n
);
  parameter integer COPIES = 1;

  input wire ak_clk;
  input wire ak_rst_async_n;
  output wire [COPIES-1:0] ak_rst_n;

  // Give every reset tree a last stage of its own
  // The copies take the first stage on the same edge, so every tree is
  // released on the same clock edge, and the layout can place each copy at
  // the tree it drives to meet recovery and removal there.
  (* keep *) reg sync1_q;
  (* keep *) reg [COPIES-1:0] sync2_q;

  always @(posedge ak_clk or negedge ak_rst_async_n) begin
    if (!ak_rst_async_n) begin
      sync1_q <= 1'b0;
      sync2_q <= {COPIES{1'b0}};
    end else begin
      sync1_q <= 1'b1;
      sync2_q <= {COPIES{sync1_q}};
    end
  end

  assign ak_rst_n = sync2_q;
endmodule
`default_nettype wire
