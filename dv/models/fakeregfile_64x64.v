// Simulation model of the ASAP7 fakeregfile_64x64 macro
// The platform model has the pins of a single-port RAM, while the macro's LEF
// and Liberty view has one write port (wclk, wen_in, waddr_in, wdata_in,
// wmask_in) and one read port (rclk, ren_in, raddr_in, rdata_out). A mask bit
// of 1 writes that bit. rdata_out is unknown after a cycle without a read and
// after a read of the word written at the same edge, so users must take it
// only in the cycle after a read of another word. Upset a bit with
// <path>.u_macro.mem[addr][bit].
`default_nettype none
module fakeregfile_64x64 (
    rdata_out,
    raddr_in,
    ren_in,
    rclk,
    waddr_in,
    wen_in,
    wdata_in,
    wmask_in,
    wclk
);
  parameter BITS = 64;
  parameter WORD_DEPTH = 64;
  parameter ADDR_WIDTH = 6;

  output reg [BITS-1:0] rdata_out;
  input wire [ADDR_WIDTH-1:0] raddr_in;
  input wire ren_in;
  input wire rclk;
  input wire [ADDR_WIDTH-1:0] waddr_in;
  input wire wen_in;
  input wire [BITS-1:0] wdata_in;
  input wire [BITS-1:0] wmask_in;
  input wire wclk;

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // Read, unknown on a collision with the write of the same edge
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= {BITS{1'bx}};
  end
endmodule
`default_nettype wire
