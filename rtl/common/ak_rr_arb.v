// ak_rr_arb: round-robin arbiter over N requesters.
//   ak_gnt is one-hot (or zero when ak_req is zero), combinational from
//   ak_req and the priority state. The requester after the last accepted
//   grant has the highest priority, wrapping from N-1 to 0; after reset
//   requester 0 has it.
//   ak_advance: the current grant is accepted; the priority rotates to the
//   requester after the granted one at the next edge. Without it the
//   priority holds, so the same requester keeps the grant while it requests.
// Reset: rst_n asynchronous active low.
`default_nettype none
module ak_rr_arb (clk, rst_n, ak_req, ak_advance, ak_gnt);
  parameter N = 2;

  input  wire         clk;
  input  wire         rst_n;
  input  wire [N-1:0] ak_req;
  input  wire         ak_advance;
  output wire [N-1:0] ak_gnt;

  reg  [N-1:0] mask_q;
  wire [N-1:0] req_masked = ak_req & mask_q;
  wire [N-1:0] gnt_masked = req_masked & (~req_masked + {{(N-1){1'b0}}, 1'b1});
  wire [N-1:0] gnt_plain  = ak_req & (~ak_req + {{(N-1){1'b0}}, 1'b1});
  wire [N-1:0] gnt        = (|req_masked) ? gnt_masked : gnt_plain;
  wire [N-1:0] mask_next  = ~(gnt | (gnt - {{(N-1){1'b0}}, 1'b1}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      mask_q <= {N{1'b1}};
    else if (ak_advance && (|gnt))
      mask_q <= mask_next;
  end

  assign ak_gnt = gnt;
endmodule
`default_nettype wire
