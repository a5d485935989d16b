// Frame FIFO commit and rollback assertions
module ak_lrx_fifo_sva #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 33
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_enable,
    input logic ak_rx_valid,
    input logic ak_rx_ready,
    input logic [WIDTH-1:0] ak_rx_word,
    input logic [$clog2(DEPTH):0] ak_rx_fill,
    input logic [$clog2(DEPTH):0] committed_q,
    input logic write_word,
    input logic write_token,
    input logic commit,
    input logic rollback,
    input logic [WIDTH-1:0] write_data,
    input logic [$clog2(DEPTH)-1:0] write_addr,
    input logic load,
    input logic [$clog2(DEPTH)-1:0] rd_ptr_q
);

  localparam integer FILL_W = $clog2(DEPTH) + 1;

  // Pick the entry to follow: any cycle in a proof, one write in eight in simulation
`ifdef FORMAL
  (* anyseq *) wire track;
`else
  // Draw from a checker LFSR, seeded from the test seed and restarted at reset
  logic [15:0] pick;
  logic track;
  ak_lfsr_sva #(
      .SEED(16'hACE1)
  ) u_pick (
      .ak_clk  (ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_lfsr (pick)
  );

  always @(posedge ak_clk) track <= pick[2:0] == 3'd0;
`endif

  // Entries as the commit and rollback rules leave them: committed, then the open frame
  logic [FILL_W-1:0] held_q;
  logic [FILL_W-1:0] open_q;
  logic armed_q;
  logic done_q;
  logic [FILL_W-1:0] ahead_q;
  logic [WIDTH-1:0] value_q;

  wire pop = ak_rx_valid && ak_rx_ready;
  wire drop_open = write_token || (rollback && !write_word);
  wire [FILL_W-1:0] held_pop = held_q - FILL_W'(pop);
  wire arm = !armed_q && track && (write_word || write_token);

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      held_q <= '0;
      open_q <= '0;
      armed_q <= 1'b0;
      done_q <= 1'b0;
      ahead_q <= '0;
      value_q <= '0;
    end else if (!ak_enable) begin
      held_q <= '0;
      open_q <= '0;
      armed_q <= 1'b0;
    end else begin
      // Count entries
      if (write_token) begin
        held_q <= held_pop + FILL_W'(1);
        open_q <= '0;
      end else if (write_word && commit) begin
        held_q <= held_pop + open_q + FILL_W'(1);
        open_q <= '0;
      end else if (write_word) begin
        held_q <= held_pop;
        open_q <= open_q + FILL_W'(1);
      end else begin
        held_q <= held_pop;
        if (rollback) open_q <= '0;
      end

      // Follow one entry from its write to its pop, or to the rollback of its frame
      if (arm) begin
        armed_q <= 1'b1;
        value_q <= write_data;
        done_q <= write_token || commit;
        ahead_q <= write_token ? held_pop : held_pop + open_q;
      end else if (armed_q) begin
        if (!done_q && drop_open) armed_q <= 1'b0;
        if (!done_q && write_word && commit) done_q <= 1'b1;
        if (pop) begin
          if (ahead_q == '0) armed_q <= 1'b0;
          else ahead_q <= ahead_q - FILL_W'(1);
        end
      end
    end
  end

  a_fifo_count :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_rx_fill == held_q + open_q && committed_q == held_q && held_q + open_q <= FILL_W'(DEPTH)
      && (held_q != '0 || !ak_rx_valid))
  else $error("ak_lrx_fifo: fill %0d committed %0d, expected %0d and %0d", ak_rx_fill, committed_q,
              held_q + open_q, held_q);

  a_fifo_order :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      !(armed_q && pop && ahead_q == '0) || (done_q && ak_rx_word == value_q))
  else $error("ak_lrx_fifo: popped %h where the followed entry %h (%s) was due", ak_rx_word, value_q,
              done_q ? "committed" : "never committed");

  // The RAM macro leaves a read of the entry written in the same cycle undefined
  a_fifo_ram_collision :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      !(load && (write_word || write_token) && write_addr == rd_ptr_q))
  else $error("ak_lrx_fifo: load reads entry %0d while it is written", rd_ptr_q);

endmodule

bind ak_lrx_fifo ak_lrx_fifo_sva #(
    .DEPTH(DEPTH),
    .WIDTH(AK_RXW_W)
) u_ak_lrx_fifo_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_enable(ak_enable),
    .ak_rx_valid(ak_rx_valid),
    .ak_rx_ready(ak_rx_ready),
    .ak_rx_word(ak_rx_word),
    .ak_rx_fill(ak_rx_fill),
    .committed_q(committed_q),
    .write_word(write_word),
    .write_token(write_token),
    .commit(commit),
    .rollback(rollback),
    .write_data(write_data),
    .write_addr(write_addr),
    .load(load),
    .rd_ptr_q(rd_ptr_q)
);
