// ak_fifo: synchronous FIFO in flip-flops, first-word fall-through.
//   WIDTH  data width; DEPTH  number of words, any value >= 1
//   Push side: a word enters when in_valid && in_ready.
//   Pop side:  out_data is the oldest word while out_valid; it leaves when
//              out_valid && out_ready. A word pushed into an empty FIFO is
//              visible on out_valid/out_data one cycle later.
//   count      number of words held (0..DEPTH), registered.
//   in_ready, out_valid and count are flip-flop outputs; in_ready is low when
//   full even if a pop happens in the same cycle (no ready-path through the
//   FIFO); out_data is a read multiplexer on a registered pointer.
// Reset: rst_n asynchronous active low (empties the FIFO; data not reset).
`default_nettype none
module ak_fifo (clk, rst_n, in_valid, in_ready, in_data, out_valid, out_ready, out_data, count);
  parameter WIDTH = 8;
  parameter DEPTH = 4;
  localparam PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CW = $clog2(DEPTH + 1);

  input  wire             clk;
  input  wire             rst_n;
  input  wire             in_valid;
  output wire             in_ready;
  input  wire [WIDTH-1:0] in_data;
  output wire             out_valid;
  input  wire             out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CW-1:0]    count;

  localparam [31:0]   LAST32 = DEPTH - 1;
  localparam [31:0]   FULL32 = DEPTH;
  localparam [PW-1:0] LAST   = LAST32[PW-1:0];
  localparam [CW-1:0] FULL   = FULL32[CW-1:0];

  reg [WIDTH-1:0] mem [0:DEPTH-1];
  reg [PW-1:0]    wr_ptr_q;
  reg [PW-1:0]    rd_ptr_q;
  reg [CW-1:0]    count_q;
  reg             in_ready_q;
  reg             out_valid_q;

  wire push = in_valid && in_ready_q;
  wire pop  = out_valid_q && out_ready;

  wire [CW-1:0] count_next = count_q + {{(CW-1){1'b0}}, push} - {{(CW-1){1'b0}}, pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= {PW{1'b0}};
      rd_ptr_q    <= {PW{1'b0}};
      count_q     <= {CW{1'b0}};
      in_ready_q  <= 1'b1;
      out_valid_q <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == LAST) ? {PW{1'b0}} : wr_ptr_q + 1'b1;
      if (pop)  rd_ptr_q <= (rd_ptr_q == LAST) ? {PW{1'b0}} : rd_ptr_q + 1'b1;
      count_q     <= count_next;
      in_ready_q  <= (count_next != FULL);
      out_valid_q <= (count_next != {CW{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (push) mem[wr_ptr_q] <= in_data;
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = mem[rd_ptr_q];
  assign count     = count_q;
endmodule
`default_nettype wire
