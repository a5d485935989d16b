// Clusterizer checker
module ak_clu_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_resync_hold,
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
    input logic ak_clu_idle,
    input logic take_s1,
    input logic issue_s1,
    input logic is_pixel_s1,
    input logic [12:0] addr_s1,
    input logic request_room,
    input logic head_valid,
    input logic head_advance,
    input logic head_issue,
    input logic [49:0] head_item,
    input logic answer_take,
    input logic answer_valid,
    input logic [3:0] item_count,
    input logic [3:0] request_count,
    input logic [3:0] answer_count,
    input logic [3:0] inflight_q,
    input logic [2:0] credit_q,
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

  // Requests against credits, and every credit back before its answer
  a_req_credit: assert property (ak_mask_req |-> credit_q != 3'd0);
  a_credit_bound: assert property (credit_q <= 3'(AK_MASK_CREDITS));
  a_gnt_owed: assert property (ak_mask_gnt |-> credit_q < 3'(AK_MASK_CREDITS));
  a_credits_held: assert property (int'(credit_q) + int'(inflight_q) >= AK_MASK_CREDITS);
  a_answer_delay: assert property (ak_mask_gnt |-> ##AK_MASK_ANSWER_DELAY ak_mask_rvalid);
  a_answer_credited: assert property (ak_mask_rvalid |-> $past(ak_mask_gnt, AK_MASK_ANSWER_DELAY));
  a_answer_in_flight: assert property (ak_mask_rvalid |-> answer_take);

  // Queue room
  a_request_room: assert property (take_s1 && issue_s1 |-> request_room);
  a_answer_room: assert property (answer_take |-> answer_count < 4'(AK_CLU_QUEUE_DEPTH));
  a_word_ready: assert property (head_advance && head_issue |-> answer_valid);

  // Every queued issuing item owns exactly one queued request, read in flight or answer
  int issuing;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) issuing <= 0;
    else issuing <= issuing + int'(take_s1 && issue_s1) - int'(head_advance && head_issue);
  end
  a_owned: assert property (issuing == int'(request_count) + int'(inflight_q) + int'(answer_count));
  a_issuing_queued: assert property (issuing <= int'(item_count));

  // Per-link order: shadow addresses from issue to use
  logic [12:0] shadow[32];
  logic [4:0] issue_ptr, send_ptr, answer_ptr, use_ptr;
  logic [12:0] word_addr;
  logic word_valid;
  wire [12:0] head_addr = {head_item[AK_CLU_DEV_LSB+:2], head_item[AK_CLU_DEV_LSB+2+:4],
                           head_item[AK_CLU_COL_LSB+:5], head_item[AK_CLU_ROW_LSB+6+:2]};
  wire head_pixel = head_item[AK_PITEM_TYPE_LSB+:2] == AK_LBEAT_CLUSTER;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      issue_ptr <= '0;
      send_ptr <= '0;
      answer_ptr <= '0;
      use_ptr <= '0;
      word_valid <= 1'b0;
    end else begin
      if (take_s1 && issue_s1) begin
        shadow[issue_ptr] <= addr_s1;
        issue_ptr <= issue_ptr + 1'b1;
      end
      if (ak_mask_req) begin
        a_send_order: assert (send_ptr != issue_ptr && ak_mask_addr == shadow[send_ptr])
          else $error("ak_clu_sva: request %h sent out of issue order", ak_mask_addr);
        send_ptr <= send_ptr + 1'b1;
      end
      if (answer_take) begin
        a_answer_once: assert (answer_ptr != send_ptr) else $error("ak_clu_sva: answer with no request");
        answer_ptr <= answer_ptr + 1'b1;
      end
      if (head_advance && head_issue) begin
        a_use_order: assert (use_ptr != answer_ptr && head_addr == shadow[use_ptr])
          else $error("ak_clu_sva: item %h took the answer of %h", head_addr, shadow[use_ptr]);
        use_ptr <= use_ptr + 1'b1;
        word_addr <= head_addr;
        word_valid <= 1'b1;
      end
      if (head_advance && !head_issue && head_pixel) begin
        a_reuse_word: assert (word_valid && head_addr == word_addr)
          else $error("ak_clu_sva: item %h reused the word of %h", head_addr, word_addr);
      end
    end
  end

  // Flush and reuse
  a_issue_pixels: assert property (take_s1 && issue_s1 |-> is_pixel_s1);
  a_no_reuse_at_flush: assert property (take_s1 && is_pixel_s1 && ak_mask_flush |-> issue_s1);

  // Idle
  a_idle_needs_hold: assert property (ak_clu_idle |-> ak_resync_hold && $past(ak_resync_hold));
  a_idle_empty: assert property (ak_clu_idle |-> !head_valid && !ak_mask_req && inflight_q == 0 && !answer_valid &&
                                 !item_valid_s2 && !open_q && !ak_lb_valid);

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
    .ak_resync_hold(ak_resync_hold),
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
    .ak_clu_idle(ak_clu_idle),
    .take_s1(take_s1),
    .issue_s1(issue_s1),
    .is_pixel_s1(is_pixel_s1),
    .addr_s1(addr_s1),
    .request_room(request_room),
    .head_valid(head_valid),
    .head_advance(head_advance),
    .head_issue(head_issue),
    .head_item(head_item),
    .answer_take(answer_take),
    .answer_valid(answer_valid),
    .item_count(item_count),
    .request_count(request_count),
    .answer_count(answer_count),
    .inflight_q(inflight_q),
    .credit_q(credit_q),
    .open_q(open_q),
    .open_size_q(open_size_q),
    .out_valid_s2(out_valid_s2),
    .out_free(out_free),
    .out_beat_s2(out_beat_s2),
    .item_valid_s2(item_valid_s2),
    .pop_s2(pop_s2)
);
