// Two-port RAM

`default_nettype none
module ak_ram_tp (
    ak_clk,
    ak_rst_n,
    ak_we,
    ak_waddr,
    ak_wdata,
    ak_re,
    ak_raddr,
    ak_rdata
);
  parameter integer DEPTH = 64;
  parameter integer WIDTH = 16;
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_we;
  input wire [ADDR_W-1:0] ak_waddr;
  input wire [WIDTH-1:0] ak_wdata;
  input wire ak_re;
  input wire [ADDR_W-1:0] ak_raddr;
  output wire [WIDTH-1:0] ak_rdata;

  // A read of the word written in the same cycle returns the old word here but
  // is undefined in the macro, so users must never make one.
`ifndef AK_ASAP7
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  wire unused_rst = ak_rst_n;

  always @(posedge ak_clk) begin
    if (ak_we) mem[ak_waddr] <= ak_wdata;
    if (ak_re) rdata_q <= mem[ak_raddr];
  end

  assign ak_rdata = rdata_q;
`else
  // Use register-file macros only where their bits are at least half used
  localparam TILES = ((DEPTH + 63) / 64) * ((WIDTH + 63) / 64);

  generate
    if (2 * DEPTH * WIDTH >= TILES * 4096) begin : g_macro
      ak_ram_tp_regfile #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_regfile (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_we(ak_we),
          .ak_waddr(ak_waddr),
          .ak_wdata(ak_wdata),
          .ak_re(ak_re),
          .ak_raddr(ak_raddr),
          .ak_rdata(ak_rdata)
      );
    end else begin : g_ff
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;
      wire unused_rst = ak_rst_n;

      always @(posedge ak_clk) begin
        if (ak_we) mem[ak_waddr] <= ak_wdata;
        if (ak_re) rdata_q <= mem[ak_raddr];
      end

      assign ak_rdata = rdata_q;
    end
  endgenerate
`endif
endmodule
`default_nettype wire
