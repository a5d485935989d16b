// ak_pipe_reg: valid/ready register slice (skid buffer), full throughput.
//   Accepts one word per cycle while the output is not stalled; all outputs
//   (in_ready, out_valid, out_data) come straight from flip-flops, so the
//   slice cuts the combinational path on valid, ready and data.
//   A word moves in when in_valid && in_ready, out when out_valid && out_ready.
// Reset: rst_n asynchronous active low (empties the slice; data not reset).
`default_nettype none
module ak_pipe_reg (clk, rst_n, in_valid, in_ready, in_data, out_valid, out_ready, out_data);
  parameter WIDTH = 1;

  input  wire             clk;
  input  wire             rst_n;
  input  wire             in_valid;
  output wire             in_ready;
  input  wire [WIDTH-1:0] in_data;
  output wire             out_valid;
  input  wire             out_ready;
  output wire [WIDTH-1:0] out_data;

  reg             out_valid_q;
  reg [WIDTH-1:0] out_data_q;
  reg             skid_valid_q;
  reg [WIDTH-1:0] skid_data_q;

  wire push = in_valid && !skid_valid_q;
  wire pop  = out_valid_q && out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_ready)
        out_valid_q <= skid_valid_q || in_valid;
      if (skid_valid_q)
        skid_valid_q <= !out_ready;
      else
        skid_valid_q <= in_valid && out_valid_q && !out_ready;
    end
  end

  always @(posedge clk) begin
    if (!out_valid_q || out_ready)
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    if (push && out_valid_q && !pop)
      skid_data_q <= in_data;
  end

  assign in_ready  = !skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
endmodule
`default_nettype wire
