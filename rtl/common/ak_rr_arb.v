// Round-robin arbiter

`default_nettype none
module ak_rr_arb (
    ak_clk,
    ak_rst_n,
    ak_req,
    ak_advance,
    ak_gnt
);
  parameter N = 2;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [N-1:0] ak_req;
  input wire ak_advance;
  output wire [N-1:0] ak_gnt;

  reg  [N-1:0] mask_q;
  wire [N-1:0] req_masked = ak_req & mask_q;
  wire [N-1:0] gnt_masked = req_masked & (~req_masked + {{(N - 1) {1'b0}}, 1'b1});
  wire [N-1:0] gnt_plain = ak_req & (~ak_req + {{(N - 1) {1'b0}}, 1'b1});
  wire [N-1:0] gnt = (|req_masked) ? gnt_masked : gnt_plain;
  wire [N-1:0] mask_next = ~(gnt | (gnt -{{(N - 1) {1'b0}}, 1'b1}));

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) mask_q <= {N{1'b1}};
    else if (ak_advance && (|gnt)) mask_q <= mask_next;
  end

  assign ak_gnt = gnt;
endmodule
`default_nettype wire
