// Clusterizer checker
module ak_clu_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_prs_valid,
    input logic ak_prs_ready,
    input logic [49:0] ak_prs_data,
    input logic ak_mask_req,
    input logic [12:0] ak_mask_addr,
    input logic ak_mask_gnt,
    input logic ak_mask_rvalid,
    input logic ak_mask_flush,
    input logic ak_lb_valid,
    input logic ak_lb_ready,
    input logic [59:0] ak_lb_data,
    input logic wait_q,
    input logic cache_valid_q,
    input logic cache_once_q,
    input logic [12:0] cache_tag_q,
    input logic [12:0] addr_s1,
    input logic is_pixel_s1,
    input logic advance_s1,
    input logic open_q,
    input logic [2:0] open_size_q,
    input logic out_valid_s2,
    input logic out_free,
    input logic [59:0] out_beat_s2,
    input logic item_valid_s2,
    input logic pop_s2
);

`include "ak_pdc_defs.vh"
`include "ak_front_defs.vh"

  default clocking @(posedge ak_clk);
  endclocking
  default disable iff (!ak_rst_n);

  // Handshakes
  a_in_held: assert property (ak_prs_valid && !ak_prs_ready |=> ak_prs_valid && $stable(ak_prs_data));
  a_out_held: assert property (ak_lb_valid && !ak_lb_ready |=> ak_lb_valid && $stable(ak_lb_data));
  a_req_held: assert property (ak_mask_req && !ak_mask_gnt |=> ak_mask_req && $stable(ak_mask_addr));
  a_gnt_needs_req: assert property (ak_mask_gnt |-> ak_mask_req);
  a_read_latency: assert property (ak_mask_req && ak_mask_gnt |-> ##AK_MASK_READ_LATENCY ak_mask_rvalid);
  a_rvalid_expected: assert property (ak_mask_rvalid |-> wait_q);
  a_one_outstanding: assert property (wait_q |-> !ak_mask_req);

  // Cache
  a_hit_uses_tag: assert property (advance_s1 && is_pixel_s1 |->
                                   (cache_valid_q || cache_once_q) && cache_tag_q == addr_s1);
  a_flush_clears: assert property (ak_mask_flush |=> !cache_valid_q);
  a_miss_requests: assert property (ak_prs_valid && is_pixel_s1 && !(cache_valid_q || cache_once_q) && !wait_q
                                    && !ak_mask_req |=> ak_mask_req || wait_q);

  // Open cluster size and closing
  a_open_size: assert property (open_q |-> open_size_q >= 3'd1 && open_size_q <= 3'd3);

  // Tokens leave only after every cluster ahead of them
  wire [1:0] beat_type = out_beat_s2[AK_LBEAT_TYPE_LSB+:2];
  a_token_behind_clusters: assert property (out_valid_s2 && out_free && beat_type != AK_LBEAT_CLUSTER |-> !open_q);

  // Cluster records
  wire [1:0] lb_type = ak_lb_data[AK_LBEAT_TYPE_LSB+:2];
  wire [3:0] lb_hits = ak_lb_data[AK_CLU_HMASK_LSB+:4];
  wire [15:0] lb_ph = ak_lb_data[AK_CLU_PH_LSB+:16];
  a_cluster_has_hit: assert property (ak_lb_valid && lb_type == AK_LBEAT_CLUSTER |-> lb_hits != 4'd0);
  a_unused_slots_zero: assert property (ak_lb_valid && lb_type == AK_LBEAT_CLUSTER |->
                                        ((lb_ph[3:0] == 0 || lb_hits[0]) && (lb_ph[7:4] == 0 || lb_hits[1]) &&
                                         (lb_ph[11:8] == 0 || lb_hits[2]) && (lb_ph[15:12] == 0 || lb_hits[3])));
  a_token_zero_top: assert property (ak_lb_valid && lb_type != AK_LBEAT_CLUSTER |->
                                     ak_lb_data[AK_LBEAT_TYPE_LSB-1:AK_TOK_W] == '0);

  // Items keep moving while the output is free
  a_no_stall: assert property (item_valid_s2 && out_free |-> pop_s2 || open_q);

endmodule

bind ak_clu ak_clu_sva u_ak_clu_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_prs_valid(ak_prs_valid),
    .ak_prs_ready(ak_prs_ready),
    .ak_prs_data(ak_prs_data),
    .ak_mask_req(ak_mask_req),
    .ak_mask_addr(ak_mask_addr),
    .ak_mask_gnt(ak_mask_gnt),
    .ak_mask_rvalid(ak_mask_rvalid),
    .ak_mask_flush(ak_mask_flush),
    .ak_lb_valid(ak_lb_valid),
    .ak_lb_ready(ak_lb_ready),
    .ak_lb_data(ak_lb_data),
    .wait_q(wait_q),
    .cache_valid_q(cache_valid_q),
    .cache_once_q(cache_once_q),
    .cache_tag_q(cache_tag_q),
    .addr_s1(addr_s1),
    .is_pixel_s1(is_pixel_s1),
    .advance_s1(advance_s1),
    .open_q(open_q),
    .open_size_q(open_size_q),
    .out_valid_s2(out_valid_s2),
    .out_free(out_free),
    .out_beat_s2(out_beat_s2),
    .item_valid_s2(item_valid_s2),
    .pop_s2(pop_s2)
);
