// Trigger-unit cover points of the test plan
module ak_cover_l1 (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic acc_valid_s1,
    input logic acc_wrap,
    input logic cn_high_zero,
    input logic [9:0] acc_age,
    input logic [9:0] ak_cfg_latency,
    input logic acc_valid_s2,
    input logic acc_resync_s2,
    input logic [9:0] acc_age_s2,
    input logic [1:0] acc_kind,
    input logic push,
    input logic commit_valid,
    input logic acc_in_commit,
    input logic ak_l1a_valid,
    input logic full,
    input logic ak_l1_busy,
    input logic live_head_open
);

  default clocking @(posedge ak_clk);
  endclocking

  // Accept ages, from a live accept before its close to one past expiry
  covergroup cg_age @(posedge ak_clk);
    option.per_instance = 0;
    age: coverpoint acc_age iff (ak_rst_n && acc_valid_s1) {
      bins age_0 = {0};
      bins age_1 = {1};
      bins age_2 = {2};
      bins age_3 = {3};
      bins age_4 = {4};
    }
  endgroup
  cg_age ages = new;

  // Liveness at the latency edge and in the expiry stage
  live_at_latency: cover property (disable iff (!ak_rst_n) push && acc_kind == 2'd0 && acc_age_s2 == ak_cfg_latency);
  expired_after_latency: cover property (disable iff (!ak_rst_n)
      push && acc_kind == 2'd1 && acc_age_s2 == ak_cfg_latency + 10'd1);
  accept_in_expiry_stage: cover property (disable iff (!ak_rst_n) acc_valid_s2 && commit_valid && acc_in_commit);
  accept_across_zero: cover property (disable iff (!ak_rst_n) acc_valid_s1 && acc_wrap && cn_high_zero);
  accept_in_resync: cover property (disable iff (!ak_rst_n) acc_valid_s2 && acc_resync_s2);

  // Queue full and busy
  accept_queue_full: cover property (disable iff (!ak_rst_n) ak_l1a_valid && full);
  busy_with_room: cover property (disable iff (!ak_rst_n) ak_l1_busy && !full);

  // Live accept at the head of an idle reader, waiting for its crossing to close
  live_accept_waits_at_head: cover property (disable iff (!ak_rst_n) live_head_open);

endmodule

bind ak_l1 ak_cover_l1 u_ak_cover_l1 (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .acc_valid_s1(acc_valid_s1),
    .acc_wrap(acc_wrap),
    .cn_high_zero(ak_cn[CN_W-1:CID_W] == '0),
    .acc_age(acc_age),
    .ak_cfg_latency(ak_cfg_latency),
    .acc_valid_s2(acc_valid_s2),
    .acc_resync_s2(acc_resync_s2),
    .acc_age_s2(acc_age_s2),
    .acc_kind(acc_kind),
    .push(push),
    .commit_valid(commit_valid),
    .acc_in_commit(acc_cn_s2 == commit_cn),
    .ak_l1a_valid(ak_l1a_valid),
    .full(full),
    .ak_l1_busy(ak_l1_busy),
    .live_head_open(head_valid && head_kind == KIND_LIVE && !head_copied && !head_closed && !reader_busy)
);

module ak_cover_l1_queue #(
    parameter integer DEPTH = 32
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [DEPTH-1:0] match
);

  default clocking @(posedge ak_clk);
  endclocking

  // One descriptor copied into two queued accepts of its crossing
  two_accepts_share_descriptor: cover property (disable iff (!ak_rst_n) $countones(match) >= 2);

endmodule

bind ak_l1_queue ak_cover_l1_queue #(
    .DEPTH(DEPTH)
) u_ak_cover_l1_queue (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .match(match)
);
