// Register slice

`default_nettype none
module ak_pipe_reg (
    ak_clk,
    ak_rst_n,
    ak_in_valid,
    ak_in_ready,
    ak_in_data,
    ak_out_valid,
    ak_out_ready,
    ak_out_data
);
  parameter WIDTH = 1;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_in_valid;
  output wire ak_in_ready;
  input wire [WIDTH-1:0] ak_in_data;
  output wire ak_out_valid;
  input wire ak_out_ready;
  output wire [WIDTH-1:0] ak_out_data;

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;

  wire             push = ak_in_valid && !skid_valid_q;
  wire             pop = out_valid_q && ak_out_ready;

  // Fill the output, spill into the skid register on a stall
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || ak_out_ready) out_valid_q <= skid_valid_q || ak_in_valid;
      if (skid_valid_q) skid_valid_q <= !ak_out_ready;
      else skid_valid_q <= ak_in_valid && out_valid_q && !ak_out_ready;
    end
  end

  // Move the data
  always @(posedge ak_clk) begin
    if (!out_valid_q || ak_out_ready) out_data_q <= skid_valid_q ? skid_data_q : ak_in_data;
    if (push && out_valid_q && !pop) skid_data_q <= ak_in_data;
  end

  assign ak_in_ready  = !skid_valid_q;
  assign ak_out_valid = out_valid_q;
  assign ak_out_data  = out_data_q;
endmodule
`default_nettype wire
