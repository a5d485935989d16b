// Flip-flop FIFO

`default_nettype none
module ak_fifo (
    ak_clk,
    ak_rst_n,
    ak_in_valid,
    ak_in_ready,
    ak_in_data,
    ak_out_valid,
    ak_out_ready,
    ak_out_data,
    ak_count
);
  parameter WIDTH = 8;
  parameter DEPTH = 4;
  localparam PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CW = $clog2(DEPTH + 1);

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_in_valid;
  output wire ak_in_ready;
  input wire [WIDTH-1:0] ak_in_data;
  output wire ak_out_valid;
  input wire ak_out_ready;
  output wire [WIDTH-1:0] ak_out_data;
  output wire [CW-1:0] ak_count;

  localparam [31:0] LAST32 = DEPTH - 1;
  localparam [31:0] FULL32 = DEPTH;
  localparam [PW-1:0] LAST = LAST32[PW-1:0];
  localparam [CW-1:0] FULL = FULL32[CW-1:0];

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [PW-1:0] wr_ptr_q;
  reg [PW-1:0] rd_ptr_q;
  reg [CW-1:0] count_q;
  reg in_ready_q;
  reg out_valid_q;

  // Ready and valid come from flip-flops, so a full FIFO refuses a push even in
  // a cycle that pops.
  wire push = ak_in_valid && in_ready_q;
  wire pop = out_valid_q && ak_out_ready;

  wire [CW-1:0] count_next = count_q + {{(CW - 1) {1'b0}}, push} - {{(CW - 1) {1'b0}}, pop};

  // Move the pointers and flags
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      wr_ptr_q    <= {PW{1'b0}};
      rd_ptr_q    <= {PW{1'b0}};
      count_q     <= {CW{1'b0}};
      in_ready_q  <= 1'b1;
      out_valid_q <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == LAST) ? {PW{1'b0}} : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == LAST) ? {PW{1'b0}} : rd_ptr_q + 1'b1;
      count_q     <= count_next;
      in_ready_q  <= (count_next != FULL);
      out_valid_q <= (count_next != {CW{1'b0}});
    end
  end

  // Write the data
  always @(posedge ak_clk) begin
    if (push) mem[wr_ptr_q] <= ak_in_data;
  end

  assign ak_in_ready  = in_ready_q;
  assign ak_out_valid = out_valid_q;
  assign ak_out_data  = mem[rd_ptr_q];
  assign ak_count     = count_q;
endmodule
`default_nettype wire
