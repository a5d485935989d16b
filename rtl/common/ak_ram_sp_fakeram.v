// Single-port RAM from fakeram macros

`default_nettype none
module ak_ram_sp_fakeram (
    ak_clk,
    ak_en,
    ak_we,
    ak_addr,
    ak_wdata,
    ak_rdata
);
  parameter DEPTH = 4096;
  parameter WIDTH = 72;
  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  localparam AREA39 = ((DEPTH + 2047) / 2048) * ((WIDTH + 38) / 39) * 3387;
  localparam AREA256 = ((DEPTH + 255) / 256) * ((WIDTH + 255) / 256) * 2793;
  localparam USE256 = (AREA256 < AREA39);
  localparam TD = USE256 ? 256 : 2048;
  localparam TW = USE256 ? 256 : 39;
  localparam TAW = USE256 ? 8 : 11;
  localparam ROWS = (DEPTH + TD - 1) / TD;
  localparam COLS = (WIDTH + TW - 1) / TW;
  localparam XAW = (AW > TAW) ? AW : TAW + 1;
  localparam RSW = XAW - TAW;
  localparam PW = COLS * TW;

  input wire ak_clk;
  input wire ak_en;
  input wire ak_we;
  input wire [AW-1:0] ak_addr;
  input wire [WIDTH-1:0] ak_wdata;
  output wire [WIDTH-1:0] ak_rdata;

  wire [  XAW-1:0] addr_x;
  wire [   PW-1:0] wdata_x;
  wire [  TAW-1:0] tile_addr = addr_x[TAW-1:0];
  wire [  RSW-1:0] row_sel = addr_x[XAW-1:TAW];
  wire [   PW-1:0] rd_row                      [0:ROWS-1];

  reg              rd_valid_q;
  reg  [  RSW-1:0] rd_row_q;
  reg  [WIDTH-1:0] hold_q;

  genvar r, c;
  generate
    if (XAW > AW) begin : g_apad
      assign addr_x = {{(XAW - AW) {1'b0}}, ak_addr};
    end else begin : g_anopad
      assign addr_x = ak_addr;
    end
    if (PW > WIDTH) begin : g_dpad
      assign wdata_x = {{(PW - WIDTH) {1'b0}}, ak_wdata};
    end else begin : g_dnopad
      assign wdata_x = ak_wdata;
    end

    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      localparam [RSW-1:0] ROW_ID = r;
      wire ce = ak_en && (row_sel == ROW_ID);
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        if (USE256) begin : g_256
          fakeram7_256x256 u_macro (
              .rd_out(rd_row[r][c*TW+:TW]),
              .addr_in(tile_addr),
              .we_in(ak_we),
              .wd_in(wdata_x[c*TW+:TW]),
              .clk(ak_clk),
              .ce_in(ce)
          );
        end else begin : g_39
          fakeram7_2048x39 u_macro (
              .rd_out(rd_row[r][c*TW+:TW]),
              .addr_in(tile_addr),
              .we_in(ak_we),
              .wd_in(wdata_x[c*TW+:TW]),
              .clk(ak_clk),
              .ce_in(ce)
          );
        end
      end
    end
  endgenerate

  always @(posedge ak_clk) begin
    rd_valid_q <= ak_en && !ak_we;
    if (ak_en && !ak_we) rd_row_q <= row_sel;
    hold_q <= ak_rdata;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PW-1:0] rd_sel = rd_row[rd_row_q];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ak_rdata = rd_valid_q ? rd_sel[WIDTH-1:0] : hold_q;
endmodule
`default_nettype wire
