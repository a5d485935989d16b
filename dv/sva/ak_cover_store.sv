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
    input logic [CN_W-1:0] window
);

  default clocking @(posedge ak_clk);
  endclocking

  // Open crossings held in the pointer cache
  cache_31_open: cover property (disable iff (!ak_rst_n) $countones(open_q) >= 31);

  // Early close on progress, and close at the latest tick
  close_early: cover property (disable iff (!ak_rst_n) close_go && prog_age <= close_age && close_age <= window);
  close_latest: cover property (disable iff (!ak_rst_n) close_go && close_age > window);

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
    .window(window)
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
