// Triplicated register

`default_nettype none
module ak_tmr_reg (
    ak_clk,
    ak_rst_n,
    ak_en,
    ak_d,
    ak_q,
    ak_mismatch
);
  parameter WIDTH = 1;
  parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}};

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_en;
  input wire [WIDTH-1:0] ak_d;
  output wire [WIDTH-1:0] ak_q;
  output wire ak_mismatch;

  (* keep *)wire [WIDTH-1:0] copy0;
  (* keep *)wire [WIDTH-1:0] copy1;
  (* keep *)wire [WIDTH-1:0] copy2;
  wire [WIDTH-1:0] voted;
  wire [WIDTH-1:0] next;
  reg              mismatch_q;

  assign voted = (copy0 & copy1) | (copy1 & copy2) | (copy0 & copy2);
  assign next  = ak_en ? ak_d : voted;

  (* keep_hierarchy *) ak_tmr_reg_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy0 (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_d(next),
      .ak_q(copy0)
  );
  (* keep_hierarchy *) ak_tmr_reg_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy1 (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_d(next),
      .ak_q(copy1)
  );
  (* keep_hierarchy *) ak_tmr_reg_copy #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy2 (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_d(next),
      .ak_q(copy2)
  );

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) mismatch_q <= 1'b0;
    else mismatch_q <= (copy0 != copy1) || (copy1 != copy2);
  end

  assign ak_q        = voted;
  assign ak_mismatch = mismatch_q;
endmodule
`default_nettype wire
