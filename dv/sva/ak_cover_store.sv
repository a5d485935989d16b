// Writer and scrubber cover points of the test plan
module ak_cover_wr_cache #(
    parameter integer ENTRIES = 32,
    parameter integer CN_W = 12
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [ENTRIES-1:0] open_q,
    input logic close_go,
    input logic [CN_W-1:0] close_age,
    input logic [CN_W-1:0] prog_age,
    input logic [CN_W-1:0] window,
    input logic close_open,
    input logic [CN_W-1:0] close_cn_q,
    input logic [CN_W-1:0] cur_q
);

  default clocking @(posedge ak_clk);
  endclocking

  // Open crossings held in the pointer cache
  cache_31_open: cover property (disable iff (!ak_rst_n) $countones(open_q) >= 31);

  // Early close on progress, and close at the latest tick
  close_early: cover property (disable iff (!ak_rst_n) close_go && prog_age <= close_age && close_age <= window);
  close_latest: cover property (disable iff (!ak_rst_n) close_go && close_age > window);

  // Oldest open crossing before the counter wrap, newest after it
  window_across_wrap: cover property (disable iff (!ak_rst_n) close_open && close_cn_q > cur_q);

endmodule

module ak_cover_scrub (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_scrub_req,
    input logic ak_scrub_we,
    input logic ak_scrub_gnt,
    input logic ak_scrub_corr_evt,
    input logic ak_scrub_unc_evt,
    input logic stale_q
);

  default clocking @(posedge ak_clk);
  endclocking

  scrub_write_back: cover property (disable iff (!ak_rst_n) ak_scrub_req && ak_scrub_we && ak_scrub_gnt);
  scrub_corrected: cover property (disable iff (!ak_rst_n) ak_scrub_corr_evt);
  scrub_uncorrectable_left: cover property (disable iff (!ak_rst_n) ak_scrub_unc_evt);
  write_before_write_back: cover property (disable iff (!ak_rst_n) $rose(stale_q));

endmodule

bind ak_wr_cache ak_cover_wr_cache #(
    .ENTRIES(ENTRIES),
    .CN_W(CN_W)
) u_ak_cover_wr_cache (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .open_q(open_q),
    .close_go(close_go),
    .close_age(close_age),
    .prog_age(prog_age),
    .window(window),
    .close_open(close_open),
    .close_cn_q(close_cn_q),
    .cur_q(cur_q)
);

module ak_cover_wr_free #(
    parameter integer LISTS = 4
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [LISTS-1:0] retired,
    input logic [LISTS-1:0] used,
    input logic pop_fire,
    input logic [1:0] pop_turn_q,
    input logic splice_fire,
    input logic [1:0] splice_turn_q,
    input logic ak_store_full
);

  default clocking @(posedge ak_clk);
  endclocking

  // Retired list passed over by a pop and by a splice in its turn
  retired_list_skipped_by_pop: cover property (disable iff (!ak_rst_n) pop_fire && retired[pop_turn_q]);
  retired_list_skipped_by_splice: cover property (disable iff (!ak_rst_n) splice_fire && retired[splice_turn_q]);

  // Full store once every list has retired
  store_full_all_retired: cover property (disable iff (!ak_rst_n) ak_store_full && retired == used);

endmodule

bind ak_wr_free ak_cover_wr_free #(
    .LISTS(LISTS)
) u_ak_cover_wr_free (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .retired(~live_q & ~({LISTS{1'b1}} << LISTS_USED)),
    .used(~({LISTS{1'b1}} << LISTS_USED)),
    .pop_fire(pop_fire),
    .pop_turn_q(pop_turn_q),
    .splice_fire(splice_fire),
    .splice_turn_q(splice_turn_q),
    .ak_store_full(ak_store_full)
);

bind ak_scrub ak_cover_scrub u_ak_cover_scrub (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_scrub_req(ak_scrub_req),
    .ak_scrub_we(ak_scrub_we),
    .ak_scrub_gnt(ak_scrub_gnt),
    .ak_scrub_corr_evt(ak_scrub_corr_evt),
    .ak_scrub_unc_evt(ak_scrub_unc_evt),
    .stale_q(stale_q)
);
