// ak_ram_sp_asap7: lint/elaboration harness for the AK_ASAP7 branch of
// ak_ram_sp (list rtl/ak_ram_sp_asap7.f defines AK_ASAP7 and reads the
// dv/models fakeram7 models). One instance per mapping: 2x2 tiles of
// 2048x39, one 256x256, and a small array that stays flip-flops.
`default_nettype none
module ak_ram_sp_asap7 (clk, en, we, addr, wdata, rdata_a, rdata_b, rdata_c);
  input  wire         clk;
  input  wire [2:0]   en;
  input  wire         we;
  input  wire [11:0]  addr;
  input  wire [255:0] wdata;
  output wire [71:0]  rdata_a;
  output wire [255:0] rdata_b;
  output wire [15:0]  rdata_c;

  ak_ram_sp #(.DEPTH(4096), .WIDTH(72)) u_ram_a (
    .ak_clk(clk), .ak_en(en[0]), .ak_we(we), .ak_addr(addr),
    .ak_wdata(wdata[71:0]), .ak_rdata(rdata_a));
  ak_ram_sp #(.DEPTH(256), .WIDTH(256)) u_ram_b (
    .ak_clk(clk), .ak_en(en[1]), .ak_we(we), .ak_addr(addr[7:0]),
    .ak_wdata(wdata), .ak_rdata(rdata_b));
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_addr = ^addr[11:6];
  /* verilator lint_on UNUSEDSIGNAL */
  ak_ram_sp #(.DEPTH(64), .WIDTH(16)) u_ram_c (
    .ak_clk(clk), .ak_en(en[2]), .ak_we(we), .ak_addr(addr[5:0]),
    .ak_wdata(wdata[15:0]), .ak_rdata(rdata_c));
endmodule
`default_nettype wire
