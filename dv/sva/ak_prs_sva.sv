// Parser checker
module ak_prs_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_cfg_enable,
    input logic ak_resync_restart,
    input logic ak_resync_hold,
    input logic ak_prs_idle,
    input logic rx_valid_s1,
    input logic ak_rx_valid,
    input logic ak_rx_ready,
    input logic [32:0] ak_rx_word,
    input logic ak_prs_valid,
    input logic ak_prs_ready,
    input logic [49:0] ak_prs_data,
    input logic busy,
    input logic rx_take_s1,
    input logic token_s1,
    input logic is_marker_s1,
    input logic word_malformed_s1,
    input logic out_valid_s1,
    input logic out_free,
    input logic [49:0] out_item,
    input logic restart_src,
    input logic adopt_q
);

`include "ak_pdc_defs.vh"
`include "ak_front_defs.vh"

  default clocking @(posedge ak_clk);
  endclocking
  default disable iff (!ak_rst_n);

  wire [1:0] out_type = ak_prs_data[AK_PITEM_TYPE_LSB+:2];
  wire [11:0] out_first = ak_prs_data[AK_TOK_FIRST_LSB+:12];
  wire [11:0] out_last = ak_prs_data[AK_TOK_LAST_LSB+:12];

  // Handshakes. A disable empties the link's FIFO, so the word it offered may be withdrawn.
  a_rx_held: assert property (ak_rx_valid && !ak_rx_ready |=> !ak_cfg_enable || ak_rx_valid && $stable(ak_rx_word));
  a_out_held: assert property (ak_prs_valid && !ak_prs_ready |=> ak_prs_valid && $stable(ak_prs_data));

  // Marker items go out before the next word is taken
  a_busy_holds_input: assert property (busy |-> !rx_take_s1);
  a_busy_emits: assert property (busy |-> out_valid_s1);

  // Item fields
  a_group_only_on_hits: assert property (ak_prs_valid && out_type != AK_LBEAT_CLUSTER |->
                                         !ak_prs_data[AK_PITEM_GROUP_BIT]);
  a_token_first_last: assert property (ak_prs_valid && (out_type == AK_LBEAT_FRAME_END || out_type == AK_LBEAT_ERROR)
                                       |-> out_first == out_last);
  a_range_span: assert property (ak_prs_valid && out_type == AK_LBEAT_RANGE |-> 12'(out_last - out_first) <= 12'd2046);

  // Adopt mode
  a_restart_adopts: assert property (ak_resync_restart |=> adopt_q);
  a_disable_adopts: assert property (!ak_cfg_enable |=> adopt_q);
  a_adopt_quiet: assert property (rx_take_s1 && adopt_q && !is_marker_s1 && (token_s1 || word_malformed_s1) |->
                                  !out_valid_s1);

  // Idle exactly when a held parser has nothing left
  a_idle_empty: assert property (ak_prs_idle |-> $past(ak_resync_hold) && !ak_prs_valid && !busy && !rx_valid_s1);
  a_idle_reached: assert property ($past(ak_resync_hold) && !ak_prs_valid && !busy && !rx_valid_s1 |-> ak_prs_idle);

  // Frame ends advance by one, or jump to the end of a range token. A range after a loss too long
  // for e covers the 32 crossings before the marker instead.
  logic have_end;
  logic [11:0] next_end;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      have_end <= 1'b0;
    end else if (adopt_q) begin
      have_end <= 1'b0;
    end else if (out_valid_s1 && out_free) begin
      if (out_item[AK_PITEM_TYPE_LSB+:2] == AK_LBEAT_RANGE) begin
        a_range_from_next: assert (!have_end || restart_src || out_item[AK_TOK_FIRST_LSB+:12] == next_end)
          else $error("ak_prs_sva: range from %0d, expected %0d", out_item[AK_TOK_FIRST_LSB+:12], next_end);
        a_restart_span: assert (!restart_src ||
                                12'(out_item[AK_TOK_LAST_LSB+:12] - out_item[AK_TOK_FIRST_LSB+:12]) == 12'd31)
          else $error("ak_prs_sva: range after a long loss from %0d to %0d", out_item[AK_TOK_FIRST_LSB+:12],
                      out_item[AK_TOK_LAST_LSB+:12]);
        next_end <= out_item[AK_TOK_LAST_LSB+:12] + 12'd1;
      end
      if (out_item[AK_PITEM_TYPE_LSB+:2] == AK_LBEAT_FRAME_END) begin
        a_end_in_order: assert (!have_end || out_item[AK_TOK_FIRST_LSB+:12] == next_end)
          else $error("ak_prs_sva: frame end %0d, expected %0d", out_item[AK_TOK_FIRST_LSB+:12], next_end);
        have_end <= 1'b1;
        next_end <= out_item[AK_TOK_FIRST_LSB+:12] + 12'd1;
      end
    end
  end

endmodule

bind ak_prs ak_prs_sva u_ak_prs_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_cfg_enable(ak_cfg_enable),
    .ak_resync_restart(ak_resync_restart),
    .ak_resync_hold(ak_resync_hold),
    .ak_prs_idle(ak_prs_idle),
    .rx_valid_s1(rx_valid_s1),
    .ak_rx_valid(ak_rx_valid),
    .ak_rx_ready(ak_rx_ready),
    .ak_rx_word(ak_rx_word),
    .ak_prs_valid(ak_prs_valid),
    .ak_prs_ready(ak_prs_ready),
    .ak_prs_data(ak_prs_data),
    .busy(busy),
    .rx_take_s1(rx_take_s1),
    .token_s1(token_s1),
    .is_marker_s1(is_marker_s1),
    .word_malformed_s1(word_malformed_s1),
    .out_valid_s1(out_valid_s1),
    .out_free(out_free),
    .out_item(out_item),
    .restart_src(restart_src),
    .adopt_q(adopt_q)
);
