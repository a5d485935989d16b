// Link receiver assertions
module ak_lrx_sva (
    ak_clk,
    ak_rst_n,
    ak_enable,
    ak_resync_hold,
    ak_rx_valid,
    ak_rx_ready,
    ak_rx_word,
    ak_rx_fill,
    fill_q,
    committed_q,
    out_valid_q,
    wr_ptr_q,
    commit_ptr_q,
    rd_ptr_q,
    pending_q,
    pending_cause_q,
    write_word,
    write_token,
    token_want,
    cause_token,
    load,
    write_addr,
    ak_idle
);
  `include "ak_pdc_defs.vh"

  parameter int DEPTH = 64;

  localparam int CAUSE_W = AK_RXERR_LONG + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int FILL_W = PTR_W + 1;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_enable;
  input wire ak_resync_hold;
  input wire ak_rx_valid;
  input wire ak_rx_ready;
  input wire [AK_RXW_W-1:0] ak_rx_word;
  input wire [FILL_W-1:0] ak_rx_fill;
  input wire [FILL_W-1:0] fill_q;
  input wire [FILL_W-1:0] committed_q;
  input wire out_valid_q;
  input wire [PTR_W-1:0] wr_ptr_q;
  input wire [PTR_W-1:0] commit_ptr_q;
  input wire [PTR_W-1:0] rd_ptr_q;
  input wire pending_q;
  input wire [CAUSE_W-1:0] pending_cause_q;
  input wire write_word;
  input wire write_token;
  input wire token_want;
  input wire [CAUSE_W-1:0] cause_token;
  input wire load;
  input wire [PTR_W-1:0] write_addr;
  input wire ak_idle;

  int tokens_held;
  logic [AK_RXW_W-1:0] word_last;
  logic [CAUSE_W-1:0] cause_last;
  wire token_pop = ak_rx_valid && ak_rx_ready && ak_rx_word[AK_RXW_TOKEN_BIT];

  // Keep last cycle's word and token causes
  always @(posedge ak_clk) begin
    word_last  <= ak_rx_word;
    cause_last <= cause_token;
  end

  // Count tokens between write and output
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n || !ak_enable) tokens_held <= 0;
    else tokens_held <= tokens_held + int'(write_token) - int'(token_pop);
  end

  // Stream handshake
  a_hold_stable :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_rx_valid && !ak_rx_ready |=> !ak_enable || (ak_rx_valid && ak_rx_word == word_last))
  else $error("ak_lrx: stream word changed or dropped before ready");

  a_token_format :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_rx_valid && ak_rx_word[AK_RXW_TOKEN_BIT] |->
      ak_rx_word[AK_WORD_W-1:CAUSE_W] == '0 && ak_rx_word[CAUSE_W-1:0] != '0)
  else $error("ak_lrx: malformed token %h", ak_rx_word);

  // No output while disabled
  a_disabled_quiet :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !ak_enable |-> !ak_rx_valid)
  else $error("ak_lrx: output valid while the link is disabled");

  a_disabled_empty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !ak_enable |=> ak_rx_fill == 0)
  else $error("ak_lrx: FIFO not emptied by disable");

  // FIFO bounds
  a_fill_max :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      fill_q <= DEPTH && committed_q <= fill_q && fill_q == ak_rx_fill)
  else $error("ak_lrx: FIFO count out of range, fill %0d committed %0d", fill_q, committed_q);

  a_words_leave_room :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) fill_q - committed_q < DEPTH)
  else $error("ak_lrx: uncommitted words took the token entry");

  a_pointers :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      PTR_W'(wr_ptr_q - rd_ptr_q) == PTR_W'(fill_q - FILL_W'(out_valid_q)) &&
      PTR_W'(commit_ptr_q - rd_ptr_q) == PTR_W'(committed_q - FILL_W'(out_valid_q)))
  else $error("ak_lrx: FIFO pointers disagree with the counts");

  a_no_read_of_write :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      !(load && (write_word || write_token) && write_addr == rd_ptr_q))
  else $error("ak_lrx: entry %0d read and written in one cycle", rd_ptr_q);

  a_one_write :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !(write_word && write_token))
  else $error("ak_lrx: word and token written in one cycle");

  a_pending_clean :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) pending_q |-> wr_ptr_q == commit_ptr_q)
  else $error("ak_lrx: frame words written behind a pending token");

  // A token is never lost
  a_token_kept :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      token_want && !write_token && !ak_resync_hold ##1 ak_enable |->
      pending_q && (pending_cause_q & cause_last) == cause_last)
  else $error("ak_lrx: token neither written nor kept pending");

  a_token_out :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      tokens_held >= 0 && (committed_q != 0 || tokens_held == 0))
  else $error("ak_lrx: token written but never delivered (%0d held)", tokens_held);

  // The read side moves a committed word every cycle that the parser takes one
  a_read_rate :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_enable && committed_q > FILL_W'(ak_rx_valid && ak_rx_ready) ##1 ak_enable |-> ak_rx_valid)
  else $error("ak_lrx: committed words wait behind an empty output");

  // Idle exactly when a held receiver has nothing left
  a_idle_empty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_idle |-> $past(ak_resync_hold) && fill_q == 0 && !pending_q && !ak_rx_valid)
  else $error("ak_lrx: idle with fill %0d, pending %0d", fill_q, pending_q);

  a_idle_reached :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      $past(ak_resync_hold) && fill_q == 0 && !pending_q |-> ak_idle)
  else $error("ak_lrx: empty in the hold but not idle");

endmodule

bind ak_lrx_fifo ak_lrx_sva #(
    .DEPTH(DEPTH)
) u_ak_lrx_sva (
    .ak_clk         (ak_clk),
    .ak_rst_n       (ak_rst_n),
    .ak_enable      (ak_enable),
    .ak_resync_hold (ak_resync_hold),
    .ak_rx_valid    (ak_rx_valid),
    .ak_rx_ready    (ak_rx_ready),
    .ak_rx_word     (ak_rx_word),
    .ak_rx_fill     (ak_rx_fill),
    .fill_q         (fill_q),
    .committed_q    (committed_q),
    .out_valid_q    (out_valid_q),
    .wr_ptr_q       (wr_ptr_q),
    .commit_ptr_q   (commit_ptr_q),
    .rd_ptr_q       (rd_ptr_q),
    .pending_q      (pending_q),
    .pending_cause_q(pending_cause_q),
    .write_word     (write_word),
    .write_token    (write_token),
    .token_want     (token_want),
    .cause_token    (cause_token),
    .load           (load),
    .write_addr     (write_addr),
    .ak_idle        (ak_idle)
);
