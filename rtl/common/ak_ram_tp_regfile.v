// Two-port RAM from register-file macros

`default_nettype none
module ak_ram_tp_regfile (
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
  parameter integer WIDTH = 33;
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Tiles of fakeregfile_64x64
  localparam integer TILE_DEPTH = 64;
  localparam integer TILE_WIDTH = 64;
  localparam integer TILE_ADDR_W = 6;
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  // Keep at least one row-select bit, so that a single row needs no special case
  localparam integer FULL_ADDR_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W + 1;
  localparam integer ROW_SEL_W = FULL_ADDR_W - TILE_ADDR_W;
  localparam integer ROW_WIDTH = COLUMNS * TILE_WIDTH;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_we;
  input wire [ADDR_W-1:0] ak_waddr;
  input wire [WIDTH-1:0] ak_wdata;
  input wire ak_re;
  input wire [ADDR_W-1:0] ak_raddr;
  output wire [WIDTH-1:0] ak_rdata;

  wire [FULL_ADDR_W-1:0] waddr_full;
  wire [FULL_ADDR_W-1:0] raddr_full;
  wire [ROW_WIDTH-1:0] wdata_row;
  wire [ROW_WIDTH-1:0] wmask_row;
  wire [TILE_ADDR_W-1:0] wtile_addr = waddr_full[TILE_ADDR_W-1:0];
  wire [TILE_ADDR_W-1:0] rtile_addr = raddr_full[TILE_ADDR_W-1:0];
  wire [ROW_SEL_W-1:0] wrow_sel = waddr_full[FULL_ADDR_W-1:TILE_ADDR_W];
  wire [ROW_SEL_W-1:0] rrow_sel = raddr_full[FULL_ADDR_W-1:TILE_ADDR_W];
  wire [ROW_WIDTH-1:0] rd_row[0:ROWS-1];

  reg rd_valid_q;
  reg [ROW_SEL_W-1:0] rd_row_q;
  reg [WIDTH-1:0] hold_q;

  genvar r, c;
  generate
    // Pad the addresses to the row select
    if (FULL_ADDR_W > ADDR_W) begin : g_apad
      assign waddr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, ak_waddr};
      assign raddr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, ak_raddr};
    end else begin : g_anopad
      assign waddr_full = ak_waddr;
      assign raddr_full = ak_raddr;
    end

    // Write only the used bits of the last column
    if (ROW_WIDTH > WIDTH) begin : g_dpad
      assign wdata_row = {{(ROW_WIDTH - WIDTH) {1'b0}}, ak_wdata};
      assign wmask_row = {{(ROW_WIDTH - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
    end else begin : g_dnopad
      assign wdata_row = ak_wdata;
      assign wmask_row = {ROW_WIDTH{1'b1}};
    end

    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      localparam [ROW_SEL_W-1:0] ROW_ID = r;
      wire wen = ak_we && (wrow_sel == ROW_ID);
      wire ren = ak_re && (rrow_sel == ROW_ID);
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
        fakeregfile_64x64 u_macro (
            .rdata_out(rd_row[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .raddr_in(rtile_addr),
            .ren_in(ren),
            .rclk(ak_clk),
            .waddr_in(wtile_addr),
            .wen_in(wen),
            .wdata_in(wdata_row[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in(wmask_row[c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk(ak_clk)
        );
      end
    end
  endgenerate

  // Track a read in the macro output
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) rd_valid_q <= 1'b0;
    else rd_valid_q <= ak_re;
  end

  // Hold the last word read, because the macro output is valid for one cycle only
  always @(posedge ak_clk) begin
    if (ak_re) rd_row_q <= rrow_sel;
    hold_q <= ak_rdata;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_WIDTH-1:0] rd_sel = rd_row[rd_row_q];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ak_rdata = rd_valid_q ? rd_sel[WIDTH-1:0] : hold_q;
endmodule
`default_nettype wire
