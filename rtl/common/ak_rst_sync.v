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

  (* keep *) reg sync1_q;

  (* keep *) always @(posedge ak_clk or negedge ak_rst_async_n) begin
    if (!ak_rst_async_n) begin
      sync1_q <= 1'b0;
    end else begin
      sync1_q <= 1'b1;
    end
  end

  // Give every reset tree a last stage of its own
  // The copies take the first stage on the same edge, so every tree is
  // released on the same clock edge, and the layout can place each copy at
  // the tree it drives to meet recovery and removal there. Each copy is a
  // register of its own with keep on its process, because Yosys shrinks a
  // vector register whose bits share one input to a single flip-flop.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg sync2_q;

      (* keep *) always @(posedge ak_clk or negedge ak_rst_async_n) begin
        if (!ak_rst_async_n) begin
          sync2_q <= 1'b0;
        end else begin
          sync2_q <= sync1_q;
        end
      end

      assign ak_rst_n[copy] = sync2_q;
    end
  endgenerate
endmodule
`default_nettype wire
