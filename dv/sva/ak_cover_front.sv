// Front-end cover points of the test plan
module ak_cover_lrx (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic valid_s4,
    input logic take_found,
    input logic [4:0] offset_s4,
    input logic [4:0] offset_q,
    input logic [1:0] state_q,
    input logic crc_evt,
    input logic crc_bad_q,
    input logic align_evt
);

  localparam logic [1:0] ST_HUNT = 2'd0;
  localparam logic [1:0] ST_GAP = 2'd2;

  default clocking @(posedge ak_clk);
  endclocking

  // Lock offsets
  covergroup cg_offset with function sample (logic [4:0] offset);
    option.per_instance = 0;
    lock_offset: coverpoint offset {
      bins offset_0 = {0};
      bins offset_1 = {1};
      bins offset_17 = {17};
      bins offset_31 = {31};
    }
  endgroup
  cg_offset offsets = new;

  // Pass the offset to the sample call at the lock edge. Clocked on its own and reading offset_s4 itself,
  // the covergroup read 0 at the lock in the coverage build of the front chain, so a lock at 17 counted as 0.
  always @(posedge ak_clk) if (ak_rst_n && valid_s4 && take_found) offsets.sample(offset_s4);

  // Frame faults and relock
  crc_token: cover property (disable iff (!ak_rst_n) crc_evt);
  second_bad_frame: cover property (disable iff (!ak_rst_n) crc_evt && crc_bad_q);
  align_lost_in_gap: cover property (disable iff (!ak_rst_n) align_evt && state_q == ST_GAP);
  relock_new_offset: cover property (disable iff (!ak_rst_n)
      valid_s4 && take_found && state_q != ST_HUNT && offset_s4 != offset_q);

endmodule

module ak_cover_prs (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic rx_take_s1,
    input logic token_s1,
    input logic [3:0] kind_s1,
    input logic ak_cfg_format,
    input logic ak_cfg_group,
    input logic is_marker_s1,
    input logic is_ctx_s1,
    input logic is_ftd_s1,
    input logic drop_q,
    input logic [1:0] td_q,
    input logic marker_zero_bad_s1,
    input logic ctx_zero_bad_s1,
    input logic word_malformed_s1,
    input logic take_marker_s1,
    input logic adopt_q,
    input logic marker_adopt_s1,
    input logic marker_range_s1,
    input logic marker_slip_s1,
    input logic pending_q
);

  localparam logic [1:0] TD_GOOD = 2'd1;

  default clocking @(posedge ak_clk);
  endclocking

  wire word_taken = rx_take_s1 && !token_s1;

  // Word kinds in each format
  covergroup cg_kind @(posedge ak_clk);
    option.per_instance = 0;
    kind: coverpoint kind_s1 iff (ak_rst_n && word_taken) {
      bins context_hit = {4'h1};
      bins context_group = {4'h2};
      bins fixed_td = {4'h3};
      bins context_word = {4'h6};
      bins marker = {4'h7};
      bins fixed_hit = {[4'h8:4'hf]};
    }
    format: coverpoint ak_cfg_format iff (ak_rst_n && word_taken);
    kind_format: cross kind, format;
  endgroup
  cg_kind kinds = new;
  token_taken: cover property (disable iff (!ak_rst_n) rx_take_s1 && token_s1);

  // Malformed cases
  malformed_marker_bits: cover property (disable iff (!ak_rst_n) word_taken && is_marker_s1 && marker_zero_bad_s1);
  malformed_td_before_marker: cover property (disable iff (!ak_rst_n) word_taken && is_marker_s1 && td_q == TD_GOOD);
  malformed_context_bits: cover property (disable iff (!ak_rst_n)
      word_taken && ak_cfg_format && is_ctx_s1 && ctx_zero_bad_s1);
  malformed_context_word: cover property (disable iff (!ak_rst_n)
      word_taken && ak_cfg_format && !is_marker_s1 && !is_ctx_s1 && !drop_q && word_malformed_s1);
  malformed_td_replaced: cover property (disable iff (!ak_rst_n)
      word_taken && !ak_cfg_format && ak_cfg_group && is_ftd_s1 && td_q == TD_GOOD && word_malformed_s1);
  malformed_fixed_word: cover property (disable iff (!ak_rst_n)
      word_taken && !ak_cfg_format && !is_marker_s1 && !is_ftd_s1 && word_malformed_s1);
  context_skip: cover property (disable iff (!ak_rst_n) word_taken && ak_cfg_format && drop_q && !is_ctx_s1 && !is_marker_s1);

  // Marker classes
  marker_adopted: cover property (disable iff (!ak_rst_n) take_marker_s1 && adopt_q && marker_adopt_s1);
  range_after_loss: cover property (disable iff (!ak_rst_n) take_marker_s1 && marker_range_s1 && pending_q);
  slip_flagged: cover property (disable iff (!ak_rst_n) take_marker_s1 && marker_slip_s1);

endmodule

module ak_cover_clu (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic head_advance,
    input logic head_is_pixel,
    input logic head_is_group,
    input logic [3:0] hit_slots,
    input logic item_valid_s2,
    input logic is_pixel_s2,
    input logic is_group_s2,
    input logic out_valid_s2,
    input logic out_free,
    input logic open_q,
    input logic join_s2,
    input logic join_full_s2,
    input logic [2:0] open_size_q
);

  default clocking @(posedge ak_clk);
  endclocking

  // Close of an open cluster, by size in rows
  wire sent_open = item_valid_s2 && out_valid_s2 && out_free && open_q && !(is_pixel_s2 && !is_group_s2 && join_s2);

  covergroup cg_cluster @(posedge ak_clk);
    option.per_instance = 0;
    rows: coverpoint open_size_q iff (ak_rst_n && sent_open) {
      bins rows_1 = {1};
      bins rows_2 = {2};
      bins rows_3 = {3};
    }
    group_mask: coverpoint hit_slots iff (ak_rst_n && head_advance && head_is_pixel && head_is_group) {
      bins mask[] = {[1:15]};
    }
  endgroup
  cg_cluster clusters = new;

  rows_4: cover property (disable iff (!ak_rst_n) item_valid_s2 && join_full_s2 && out_free);
  cut_by_frame_end: cover property (disable iff (!ak_rst_n) item_valid_s2 && !is_pixel_s2 && open_q && out_free);

endmodule

bind ak_lrx_frame ak_cover_lrx u_ak_cover_lrx (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .valid_s4(valid_s4),
    .take_found(take_found),
    .offset_s4(offset_s4),
    .offset_q(offset_q),
    .state_q(state_q),
    .crc_evt(crc_evt),
    .crc_bad_q(crc_bad_q),
    .align_evt(align_evt)
);

bind ak_prs ak_cover_prs u_ak_cover_prs (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .rx_take_s1(rx_take_s1),
    .token_s1(token_s1),
    .kind_s1(kind_s1),
    .ak_cfg_format(ak_cfg_format),
    .ak_cfg_group(ak_cfg_group),
    .is_marker_s1(is_marker_s1),
    .is_ctx_s1(is_ctx_s1),
    .is_ftd_s1(is_ftd_s1),
    .drop_q(drop_q),
    .td_q(td_q),
    .marker_zero_bad_s1(marker_zero_bad_s1),
    .ctx_zero_bad_s1(ctx_zero_bad_s1),
    .word_malformed_s1(word_malformed_s1),
    .take_marker_s1(take_marker_s1),
    .adopt_q(adopt_q),
    .marker_adopt_s1(marker_adopt_s1),
    .marker_range_s1(marker_range_s1),
    .marker_slip_s1(marker_slip_s1),
    .pending_q(pending_q)
);

bind ak_clu ak_cover_clu u_ak_cover_clu (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .head_advance(head_advance),
    .head_is_pixel(head_is_pixel),
    .head_is_group(head_is_group),
    .hit_slots(hit_slots),
    .item_valid_s2(item_valid_s2),
    .is_pixel_s2(is_pixel_s2),
    .is_group_s2(is_group_s2),
    .out_valid_s2(out_valid_s2),
    .out_free(out_free),
    .open_q(open_q),
    .join_s2(join_s2),
    .join_full_s2(join_full_s2),
    .open_size_q(open_size_q)
);
