// Two-port RAM from register-file macros

`default_nettype none
module ak_ram_tp_regfile (
    ak_clk,
    ak_we,
    ak_waddr,
    ak_wdata,
    ak_re,
    ak_raddr,
    ak_rdata
);
  parameter DEPTH = 64;
  parameter WIDTH = 33;
  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  localparam TD = 64;
  localparam TW = 64;
  localparam TAW = 6;
  localparam ROWS = (DEPTH + TD - 1) / TD;
  localparam COLS = (WIDTH + TW - 1) / TW;
  localparam XAW = (AW > TAW) ? AW : TAW + 1;
  localparam RSW = XAW - TAW;
  localparam PW = COLS * TW;

  input wire ak_clk;
  input wire ak_we;
  input wire [AW-1:0] ak_waddr;
  input wire [WIDTH-1:0] ak_wdata;
  input wire ak_re;
  input wire [AW-1:0] ak_raddr;
  output wire [WIDTH-1:0] ak_rdata;

  wire [XAW-1:0] waddr_x;
  wire [XAW-1:0] raddr_x;
  wire [PW-1:0] wdata_x;
  wire [PW-1:0] wmask_x;
  wire [TAW-1:0] wtile_addr = waddr_x[TAW-1:0];
  wire [TAW-1:0] rtile_addr = raddr_x[TAW-1:0];
  wire [RSW-1:0] wrow_sel = waddr_x[XAW-1:TAW];
  wire [RSW-1:0] rrow_sel = raddr_x[XAW-1:TAW];
  wire [PW-1:0] rd_row[0:ROWS-1];

  reg rd_valid_q;
  reg [RSW-1:0] rd_row_q;
  reg [WIDTH-1:0] hold_q;

  genvar r, c;
  generate
    if (XAW > AW) begin : g_apad
      assign waddr_x = {{(XAW - AW) {1'b0}}, ak_waddr};
      assign raddr_x = {{(XAW - AW) {1'b0}}, ak_raddr};
    end else begin : g_anopad
      assign waddr_x = ak_waddr;
      assign raddr_x = ak_raddr;
    end

    // Write only the used bits of the last column
    if (PW > WIDTH) begin : g_dpad
      assign wdata_x = {{(PW - WIDTH) {1'b0}}, ak_wdata};
      assign wmask_x = {{(PW - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
    end else begin : g_dnopad
      assign wdata_x = ak_wdata;
      assign wmask_x = {PW{1'b1}};
    end

    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      localparam [RSW-1:0] ROW_ID = r;
      wire wen = ak_we && (wrow_sel == ROW_ID);
      wire ren = ak_re && (rrow_sel == ROW_ID);
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        fakeregfile_64x64 u_macro (
            .rdata_out(rd_row[r][c*TW+:TW]),
            .raddr_in(rtile_addr),
            .ren_in(ren),
            .rclk(ak_clk),
            .waddr_in(wtile_addr),
            .wen_in(wen),
            .wdata_in(wdata_x[c*TW+:TW]),
            .wmask_in(wmask_x[c*TW+:TW]),
            .wclk(ak_clk)
        );
      end
    end
  endgenerate

  // Hold the last word read, the macro output is valid for one cycle only
  always @(posedge ak_clk) begin
    rd_valid_q <= ak_re;
    if (ak_re) rd_row_q <= rrow_sel;
    hold_q <= ak_rdata;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PW-1:0] rd_sel = rd_row[rd_row_q];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ak_rdata = rd_valid_q ? rd_sel[WIDTH-1:0] : hold_q;
endmodule
`default_nettype wire
