// Link receiver frame FIFO
module ak_lrx_fifo (
    ak_clk,
    ak_rst_n,
    ak_enable,
    ak_resync_hold,
    ak_cn,
    ak_write_s5,
    ak_commit_s5,
    ak_drop_s5,
    ak_start_s5,
    ak_cause_s5,
    ak_word_s5,
    ak_rx_valid,
    ak_rx_ready,
    ak_rx_word,
    ak_rx_cn,
    ak_rx_fill,
    ak_overflow_evt,
    ak_idle
);
  // Waive the shared localparams that this module does not use
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Keep the depth a power of two, so that the pointers wrap by themselves
  parameter integer DEPTH = 64;

  localparam integer CAUSE_W = AK_RXERR_LONG + 1;
  localparam integer ENTRY_W = AK_CN_W + AK_RXW_W;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer FILL_W = PTR_W + 1;
  localparam [31:0] DEPTH_FULL = DEPTH;
  localparam [31:0] DEPTH_WORDS = DEPTH - 1;
  localparam [FILL_W-1:0] FILL_FULL = DEPTH_FULL[FILL_W-1:0];
  localparam [FILL_W-1:0] FILL_WORDS = DEPTH_WORDS[FILL_W-1:0];
  localparam [FILL_W-1:0] FILL_ONE = 1;
  localparam [PTR_W-1:0] PTR_ONE = 1;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_enable;
  input wire ak_resync_hold;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire ak_write_s5;
  input wire ak_commit_s5;
  input wire ak_drop_s5;
  input wire ak_start_s5;
  input wire [CAUSE_W-1:0] ak_cause_s5;
  input wire [AK_WORD_W-1:0] ak_word_s5;
  output wire ak_rx_valid;
  input wire ak_rx_ready;
  output wire [AK_RXW_W-1:0] ak_rx_word;
  output wire [AK_CN_W-1:0] ak_rx_cn;
  output wire [FILL_W-1:0] ak_rx_fill;
  output reg ak_overflow_evt;
  output wire ak_idle;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] commit_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [FILL_W-1:0] fill_q;
  reg [FILL_W-1:0] committed_q;
  reg out_valid_q;
  reg overflow_q;
  reg skip_q;
  reg pending_q;
  reg [CAUSE_W-1:0] pending_cause_q;
  reg hold_q;

  reg [FILL_W-1:0] fill_next;
  reg [FILL_W-1:0] committed_next;
  reg [PTR_W-1:0] wr_ptr_next;
  reg [PTR_W-1:0] commit_ptr_next;

  wire pop;
  wire load;
  wire skip_now;
  wire word_room;
  wire write_try;
  wire write_word;
  wire overflow_now;
  wire frame_overflow;
  wire frame_end;
  wire commit;
  wire rollback;
  wire token_overflow;
  wire [CAUSE_W-1:0] cause_new;
  wire token_skip;
  wire token_new;
  wire token_want;
  wire token_room;
  wire write_token;
  wire [CAUSE_W-1:0] cause_token;
  wire [PTR_W-1:0] write_addr;
  wire [AK_RXW_W-1:0] write_data;

  assign ak_rx_valid = out_valid_q && ak_enable;
  assign ak_rx_fill = fill_q;

  // Report idle once the hold has stopped writes and every entry has left
  assign ak_idle = hold_q && fill_q == {FILL_W{1'b0}} && !pending_q;
  assign pop = ak_rx_valid && ak_rx_ready;
  assign load = committed_q > {{(FILL_W - 1) {1'b0}}, out_valid_q} && (!out_valid_q || pop);

  // Write body words while one entry stays free for a token
  // A pop in the same cycle counts as room, so frames of 62 words sent back to
  // back never overflow while the parser takes a word every cycle.
  assign skip_now = skip_q || ak_resync_hold;
  assign word_room = !pending_q && (fill_q < FILL_WORDS || (pop && fill_q == FILL_WORDS));
  assign write_try = ak_write_s5 && !skip_now && !overflow_q;
  assign write_word = write_try && word_room;
  assign overflow_now = write_try && !word_room;
  assign frame_overflow = overflow_q || overflow_now;
  assign frame_end = ak_commit_s5 || ak_drop_s5;
  assign commit = ak_commit_s5 && write_word;
  assign rollback = ak_resync_hold || overflow_now || ak_drop_s5 || (ak_commit_s5 && !write_word);

  // Raise a token, merged with one still waiting for room
  // A frame dropped without a cause is a failed check and never raises a token.
  assign token_overflow = frame_overflow && (ak_commit_s5 || (ak_drop_s5 && |ak_cause_s5));
  assign cause_new = ak_cause_s5 | ({{(CAUSE_W - 1) {1'b0}}, token_overflow} << AK_RXERR_OVERFLOW);
  assign token_skip = frame_end ? skip_now : ak_resync_hold;
  assign token_new = |cause_new && !token_skip;
  assign token_want = token_new || (pending_q && !ak_resync_hold);
  assign token_room = committed_q != FILL_FULL || pop;
  assign write_token = token_want && token_room;
  assign cause_token = (token_new ? cause_new : {CAUSE_W{1'b0}}) |
      (pending_q ? pending_cause_q : {CAUSE_W{1'b0}});

  assign write_addr = write_token ? commit_ptr_q : wr_ptr_q;
  assign write_data = write_token ?
      {1'b1, {(AK_WORD_W - CAUSE_W) {1'b0}}, cause_token} : {1'b0, ak_word_s5};

  // Move the pointers and counts
  always @* begin
    fill_next       = fill_q;
    committed_next  = committed_q;
    wr_ptr_next     = wr_ptr_q;
    commit_ptr_next = commit_ptr_q;
    if (write_token) begin
      fill_next       = committed_q + FILL_ONE;
      committed_next  = committed_q + FILL_ONE;
      wr_ptr_next     = commit_ptr_q + PTR_ONE;
      commit_ptr_next = commit_ptr_q + PTR_ONE;
    end else if (write_word) begin
      fill_next   = fill_q + FILL_ONE;
      wr_ptr_next = wr_ptr_q + PTR_ONE;
      if (commit) begin
        committed_next  = fill_q + FILL_ONE;
        commit_ptr_next = wr_ptr_q + PTR_ONE;
      end
    end else if (rollback) begin
      fill_next   = committed_q;
      wr_ptr_next = commit_ptr_q;
    end
    if (pop) begin
      fill_next      = fill_next - FILL_ONE;
      committed_next = committed_next - FILL_ONE;
    end
  end

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      wr_ptr_q        <= {PTR_W{1'b0}};
      commit_ptr_q    <= {PTR_W{1'b0}};
      rd_ptr_q        <= {PTR_W{1'b0}};
      fill_q          <= {FILL_W{1'b0}};
      committed_q     <= {FILL_W{1'b0}};
      out_valid_q     <= 1'b0;
      overflow_q      <= 1'b0;
      skip_q          <= 1'b0;
      pending_q       <= 1'b0;
      pending_cause_q <= {CAUSE_W{1'b0}};
      ak_overflow_evt <= 1'b0;
      hold_q          <= 1'b0;
    end else if (!ak_enable) begin
      wr_ptr_q        <= {PTR_W{1'b0}};
      commit_ptr_q    <= {PTR_W{1'b0}};
      rd_ptr_q        <= {PTR_W{1'b0}};
      fill_q          <= {FILL_W{1'b0}};
      committed_q     <= {FILL_W{1'b0}};
      out_valid_q     <= 1'b0;
      overflow_q      <= 1'b0;
      skip_q          <= 1'b0;
      pending_q       <= 1'b0;
      pending_cause_q <= {CAUSE_W{1'b0}};
      ak_overflow_evt <= 1'b0;
      hold_q          <= ak_resync_hold;
    end else begin
      wr_ptr_q        <= wr_ptr_next;
      commit_ptr_q    <= commit_ptr_next;
      fill_q          <= fill_next;
      committed_q     <= committed_next;
      overflow_q      <= !ak_start_s5 && frame_overflow;
      skip_q          <= ak_start_s5 ? ak_resync_hold : skip_now;
      pending_q       <= token_want && !token_room && !ak_resync_hold;
      pending_cause_q <= cause_token;
      ak_overflow_evt <= token_overflow && !token_skip;
      hold_q          <= ak_resync_hold;
      if (load) begin
        rd_ptr_q    <= rd_ptr_q + PTR_ONE;
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Store entries with the crossing of their write, and load the output word
  // The parser extends time stamps against that crossing, so a word may wait
  // here longer than the 8-bit stamp spans. A load never reads the entry
  // written in the same cycle, because writes go to free entries and loads to
  // committed ones.
  ak_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_we(write_token || write_word),
      .ak_waddr(write_addr),
      .ak_wdata({ak_cn, write_data}),
      .ak_re(load),
      .ak_raddr(rd_ptr_q),
      .ak_rdata({ak_rx_cn, ak_rx_word})
  );

endmodule
