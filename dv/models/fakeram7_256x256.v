// Simulation model of the ASAP7 fakeram7_256x256 macro (single port, no write
// mask), replacing the platform model whose write ORs into the old word.
//   rising clk, ce_in && we_in:   mem[addr_in] <= wd_in; rd_out unknown
//   rising clk, ce_in && !we_in:  rd_out <= mem[addr_in]
//   rising clk, !ce_in:           rd_out unknown
// Users must take rd_out only in the cycle after a read (ak_ram_sp_fakeram
// does). Upset a bit with <path>.u_macro.mem[addr][bit].
`default_nettype none
module fakeram7_256x256 (rd_out, addr_in, we_in, wd_in, clk, ce_in);
  parameter BITS = 256;
  parameter WORD_DEPTH = 256;
  parameter ADDR_WIDTH = 8;

  output reg  [BITS-1:0]       rd_out;
  input  wire [ADDR_WIDTH-1:0] addr_in;
  input  wire                  we_in;
  input  wire [BITS-1:0]       wd_in;
  input  wire                  clk;
  input  wire                  ce_in;

  reg [BITS-1:0] mem [0:WORD_DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else                 rd_out <= {BITS{1'bx}};
  end
endmodule
`default_nettype wire
