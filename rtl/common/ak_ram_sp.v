// Single-port RAM

`default_nettype none
module ak_ram_sp (
    ak_clk,
    ak_en,
    ak_we,
    ak_addr,
    ak_wdata,
    ak_rdata
);
  parameter DEPTH = 256;
  parameter WIDTH = 16;
  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire ak_clk;
  input wire ak_en;
  input wire ak_we;
  input wire [AW-1:0] ak_addr;
  input wire [WIDTH-1:0] ak_wdata;
  output wire [WIDTH-1:0] ak_rdata;

`ifndef AK_ASAP7
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge ak_clk) begin
    if (ak_en) begin
      if (ak_we) mem[ak_addr] <= ak_wdata;
      else rdata_q <= mem[ak_addr];
    end
  end

  assign ak_rdata = rdata_q;
`else
  generate
    if (DEPTH * WIDTH > 4096) begin : g_macro
      ak_ram_sp_fakeram #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_fakeram (
          .ak_clk(ak_clk),
          .ak_en(ak_en),
          .ak_we(ak_we),
          .ak_addr(ak_addr),
          .ak_wdata(ak_wdata),
          .ak_rdata(ak_rdata)
      );
    end else begin : g_ff
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge ak_clk) begin
        if (ak_en) begin
          if (ak_we) mem[ak_addr] <= ak_wdata;
          else rdata_q <= mem[ak_addr];
        end
      end

      assign ak_rdata = rdata_q;
    end
  endgenerate
`endif
endmodule
`default_nettype wire
