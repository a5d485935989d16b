// ak_ram_sp: single-port synchronous RAM.
//   DEPTH words of WIDTH bits; ak_addr must be below DEPTH.
//   ak_en && ak_we   write ak_wdata to ak_addr at the rising edge
//   ak_en && !ak_we  read ak_addr: ak_rdata shows the word after the edge
//                    and holds it until the next read (writes and idle
//                    cycles do not change ak_rdata)
//   No reset: ak_rdata and the array are unknown until written/read.
// Default build: behavioural flip-flop array `mem` (upset a bit from a
// testbench with u_ram.mem[addr][bit]).
// With AK_ASAP7 defined: arrays of more than 4096 bits are built from
// fakeram7 macros by ak_ram_sp_fakeram (u_ram.g_macro.u_fakeram); smaller
// arrays stay flip-flops (u_ram.g_ff.mem).
`default_nettype none
module ak_ram_sp (clk, ak_en, ak_we, ak_addr, ak_wdata, ak_rdata);
  parameter DEPTH = 256;
  parameter WIDTH = 16;
  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input  wire             clk;
  input  wire             ak_en;
  input  wire             ak_we;
  input  wire [AW-1:0]    ak_addr;
  input  wire [WIDTH-1:0] ak_wdata;
  output wire [WIDTH-1:0] ak_rdata;

`ifndef AK_ASAP7
  reg [WIDTH-1:0] mem [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (ak_en) begin
      if (ak_we) mem[ak_addr] <= ak_wdata;
      else       rdata_q <= mem[ak_addr];
    end
  end

  assign ak_rdata = rdata_q;
`else
  generate
    if (DEPTH * WIDTH > 4096) begin : g_macro
      ak_ram_sp_fakeram #(.DEPTH(DEPTH), .WIDTH(WIDTH)) u_fakeram (
        .clk(clk), .ak_en(ak_en), .ak_we(ak_we), .ak_addr(ak_addr),
        .ak_wdata(ak_wdata), .ak_rdata(ak_rdata));
    end else begin : g_ff
      reg [WIDTH-1:0] mem [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ak_en) begin
          if (ak_we) mem[ak_addr] <= ak_wdata;
          else       rdata_q <= mem[ak_addr];
        end
      end

      assign ak_rdata = rdata_q;
    end
  endgenerate
`endif
endmodule
`default_nettype wire
