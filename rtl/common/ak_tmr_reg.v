// ak_tmr_reg: triplicated register with bitwise majority vote.
//   Three copies (ak_tmr_reg_copy u_copy0..2 in ak_tmr_reg_copy.v, kept by keep_hierarchy and keep)
//   each load ak_d when ak_en is high, and otherwise reload the voted value,
//   so a single upset in one copy is repaired at the next rising edge.
//   ak_q         voted value (combinational majority of the three copies)
//   ak_mismatch  registered: high for one cycle after any cycle in which the
//                copies disagreed (an upset in one copy gives one pulse)
// Reset: rst_n asynchronous active low, all copies to RESET_VALUE.
`default_nettype none
module ak_tmr_reg (clk, rst_n, ak_en, ak_d, ak_q, ak_mismatch);
  parameter WIDTH = 1;
  parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}};

  input  wire             clk;
  input  wire             rst_n;
  input  wire             ak_en;
  input  wire [WIDTH-1:0] ak_d;
  output wire [WIDTH-1:0] ak_q;
  output wire             ak_mismatch;

  (* keep *) wire [WIDTH-1:0] copy0;
  (* keep *) wire [WIDTH-1:0] copy1;
  (* keep *) wire [WIDTH-1:0] copy2;
  wire [WIDTH-1:0] voted;
  wire [WIDTH-1:0] next;
  reg              mismatch_q;

  assign voted = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);
  assign next  = ak_en ? ak_d : voted;

  (* keep_hierarchy *) ak_tmr_reg_copy #(.WIDTH(WIDTH), .RESET_VALUE(RESET_VALUE)) u_copy0 (
    .clk(clk), .rst_n(rst_n), .ak_d(next), .ak_q(copy0));
  (* keep_hierarchy *) ak_tmr_reg_copy #(.WIDTH(WIDTH), .RESET_VALUE(RESET_VALUE)) u_copy1 (
    .clk(clk), .rst_n(rst_n), .ak_d(next), .ak_q(copy1));
  (* keep_hierarchy *) ak_tmr_reg_copy #(.WIDTH(WIDTH), .RESET_VALUE(RESET_VALUE)) u_copy2 (
    .clk(clk), .rst_n(rst_n), .ak_d(next), .ak_q(copy2));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mismatch_q <= 1'b0;
    else        mismatch_q <= (copy0 != copy1) || (copy1 != copy2);
  end

  assign ak_q        = voted;
  assign ak_mismatch = mismatch_q;
endmodule
`default_nettype wire
