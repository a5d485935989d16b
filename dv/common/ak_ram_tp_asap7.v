// Lint harness of the AK_ASAP7 mapping of ak_ram_tp

`default_nettype none
module ak_ram_tp_asap7 (
    clk,
    rst_n,
    we,
    re,
    waddr,
    raddr,
    wdata,
    rdata_a,
    rdata_b,
    rdata_c
);
  input wire clk;
  input wire rst_n;
  input wire [2:0] we;
  input wire [2:0] re;
  input wire [6:0] waddr;
  input wire [6:0] raddr;
  input wire [99:0] wdata;
  output wire [32:0] rdata_a;
  output wire [99:0] rdata_b;
  output wire [7:0] rdata_c;

  ak_ram_tp #(
      .DEPTH(64),
      .WIDTH(33)
  ) u_ram_a (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_we(we[0]),
      .ak_waddr(waddr[5:0]),
      .ak_wdata(wdata[32:0]),
      .ak_re(re[0]),
      .ak_raddr(raddr[5:0]),
      .ak_rdata(rdata_a)
  );

  ak_ram_tp #(
      .DEPTH(128),
      .WIDTH(100)
  ) u_ram_b (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_we(we[1]),
      .ak_waddr(waddr),
      .ak_wdata(wdata),
      .ak_re(re[1]),
      .ak_raddr(raddr),
      .ak_rdata(rdata_b)
  );

  ak_ram_tp #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram_c (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_we(we[2]),
      .ak_waddr(waddr[3:0]),
      .ak_wdata(wdata[7:0]),
      .ak_re(re[2]),
      .ak_raddr(raddr[3:0]),
      .ak_rdata(rdata_c)
  );
endmodule
`default_nettype wire
