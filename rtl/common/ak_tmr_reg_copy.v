// One copy of a triplicated register

`default_nettype none
// ak_tmr_reg_copy: one copy of ak_tmr_reg. Only ak_tmr_reg instantiates it.
// The flip-flops are in q (upset target: u_tmr.u_copyN.q).
(* keep_hierarchy *)
module ak_tmr_reg_copy (
    ak_clk,
    ak_rst_n,
    ak_d,
    ak_q
);
  parameter WIDTH = 1;
  parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}};

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [WIDTH-1:0] ak_d;
  output wire [WIDTH-1:0] ak_q;

  (* keep *) reg [WIDTH-1:0] q;

  // keep on the process puts keep on the flip-flop cells, which stops
  // opt_merge from merging the three copies in a flattened netlist
  (* keep *) always
    @(posedge ak_clk or negedge ak_rst_n) begin
      if (!ak_rst_n) q <= RESET_VALUE;
      else q <= ak_d;
    end

  assign ak_q = q;
endmodule
`default_nettype wire
