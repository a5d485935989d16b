// Pixel clusterizer
module ak_clu (
    ak_clk,
    ak_rst_n,
    ak_resync_hold,
    ak_prs_valid,
    ak_prs_ready,
    ak_prs_data,
    ak_mask_req,
    ak_mask_addr,
    ak_mask_gnt,
    ak_mask_rvalid,
    ak_mask_rdata,
    ak_mask_corr,
    ak_mask_unc,
    ak_mask_flush,
    ak_lb_valid,
    ak_lb_ready,
    ak_lb_data,
    ak_clu_masked_evt,
    ak_clu_idle
);

  // Keep the shared definitions that this unit does not use quiet
  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_front_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LINK = 0;

  localparam [AK_LINK_W-1:0] LINK_ID = LINK[AK_LINK_W-1:0];
  localparam integer COUNT_W = 3;
  localparam [COUNT_W-1:0] FULL_SIZE = AK_NPH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam integer QUEUE_COUNT_W = $clog2(AK_CLU_QUEUE_DEPTH + 1);
  localparam integer INFLIGHT_W = QUEUE_COUNT_W;
  localparam integer CREDIT_W = $clog2(AK_MASK_CREDITS + 1);
  localparam [CREDIT_W-1:0] CREDITS = AK_MASK_CREDITS[CREDIT_W-1:0];
  localparam integer ANSWER_W = AK_MASK_WORD_W + 2;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_resync_hold;
  input wire ak_prs_valid;
  output wire ak_prs_ready;
  input wire [AK_PITEM_W-1:0] ak_prs_data;
  output wire ak_mask_req;
  output wire [AK_MASK_PORT_ADDR_W-1:0] ak_mask_addr;
  input wire ak_mask_gnt;
  input wire ak_mask_rvalid;
  input wire [AK_MASK_WORD_W-1:0] ak_mask_rdata;
  input wire ak_mask_corr;
  input wire ak_mask_unc;
  input wire ak_mask_flush;
  output wire ak_lb_valid;
  input wire ak_lb_ready;
  output wire [AK_LBEAT_W-1:0] ak_lb_data;
  output reg [COUNT_W-1:0] ak_clu_masked_evt;
  output wire ak_clu_idle;

  // Build a cluster beat
  function [AK_LBEAT_W-1:0] cluster_beat;
    input [AK_CN_W-1:0] cn;
    input [AK_DEV_W-1:0] dev;
    input [AK_COL_W-1:0] col;
    input [AK_ROW_W-1:0] row;
    input [AK_PHS_W-1:0] ph;
    input [AK_NPH-1:0] hit_mask;
    input cut;
    input corr;
    input unc;
    begin
      cluster_beat = {AK_LBEAT_W{1'b0}};
      cluster_beat[AK_LBEAT_TYPE_LSB+:2] = AK_LBEAT_CLUSTER;
      cluster_beat[AK_CLU_CN_LSB+:AK_CN_W] = cn;
      cluster_beat[AK_CLU_DEV_LSB+:AK_DEV_W] = dev;
      cluster_beat[AK_CLU_COL_LSB+:AK_COL_W] = col;
      cluster_beat[AK_CLU_ROW_LSB+:AK_ROW_W] = row;
      cluster_beat[AK_CLU_PH_LSB+:AK_PHS_W] = ph;
      cluster_beat[AK_CLU_HMASK_LSB+:AK_NPH] = hit_mask;
      cluster_beat[AK_CLU_CUT_BIT] = cut;
      cluster_beat[AK_CLU_CORR_BIT] = corr;
      cluster_beat[AK_CLU_UNC_BIT] = unc;
      cluster_beat[AK_CLU_LINK_LSB+:AK_LINK_W] = LINK_ID;
    end
  endfunction

  // Issue tag and current word
  reg tag_valid_q;
  reg [AK_MASK_PORT_ADDR_W-1:0] tag_q;
  reg [AK_MASK_WORD_W-1:0] word_q;
  reg word_corr_q;
  reg word_unc_q;
  reg [INFLIGHT_W-1:0] inflight_q;
  reg [CREDIT_W-1:0] credit_q;
  reg hold_q;

  // Masked item between lookup and join
  reg item_valid_s2;
  reg [AK_PITEM_W-1:0] item_s2;
  reg [AK_NPH-1:0] keep_s2;
  reg corr_s2;
  reg unc_s2;

  // Open cluster
  reg open_q;
  reg [AK_CN_W-1:0] open_cn_q;
  reg [AK_DEV_W-1:0] open_dev_q;
  reg [AK_COL_W-1:0] open_col_q;
  reg [AK_ROW_W-1:0] open_row_q;
  reg [COUNT_W-1:0] open_size_q;
  reg [AK_PHS_W-1:0] open_ph_q;
  reg [AK_NPH-1:0] open_hits_q;
  reg open_corr_q;
  reg open_unc_q;

  wire out_free;
  reg out_valid_s2;
  reg [AK_LBEAT_W-1:0] out_beat_s2;
  reg pop_s2;

  // Form the mask address of the arriving item
  wire [1:0] type_s1 = ak_prs_data[AK_PITEM_TYPE_LSB+:2];
  wire is_pixel_s1 = (type_s1 == AK_LBEAT_CLUSTER);
  wire [AK_DEV_W-1:0] dev_s1 = ak_prs_data[AK_CLU_DEV_LSB+:AK_DEV_W];
  wire [AK_COL_W-1:0] col_s1 = ak_prs_data[AK_CLU_COL_LSB+:AK_COL_W];
  wire [1:0] block_s1 = ak_prs_data[AK_CLU_ROW_LSB+6+:2];
  wire [AK_MASK_PORT_ADDR_W-1:0] addr_s1 = {dev_s1[1:0], dev_s1[5:2], col_s1, block_s1};

  // Reuse the newest request's word, unless a bank write is flushing it
  wire reuse_s1 = is_pixel_s1 && tag_valid_q && !ak_mask_flush && (tag_q == addr_s1);
  wire issue_s1 = is_pixel_s1 && !reuse_s1;

  // Take an item while both queues have room
  wire item_room;
  wire request_room;
  wire take_s1 = ak_prs_valid && item_room && request_room;
  assign ak_prs_ready = item_room && request_room;

  wire [QUEUE_COUNT_W-1:0] request_count;
  wire [QUEUE_COUNT_W-1:0] item_count;
  wire [QUEUE_COUNT_W-1:0] answer_count;

  wire answer_valid;
  wire [ANSWER_W-1:0] answer_entry;

  // The answer queue cannot fill, because it holds no more than the issuing items
  /* verilator lint_off UNUSEDSIGNAL */
  wire answer_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue the taken items in order
  wire head_valid;
  wire [AK_PITEM_W:0] head_entry;
  wire head_advance;

  ak_fifo #(
      .WIDTH(AK_PITEM_W + 1),
      .DEPTH(AK_CLU_QUEUE_DEPTH)
  ) u_items (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(ak_prs_valid && request_room),
      .ak_in_ready(item_room),
      .ak_in_data({issue_s1, ak_prs_data}),
      .ak_out_valid(head_valid),
      .ak_out_ready(head_advance),
      .ak_out_data(head_entry),
      .ak_count(item_count)
  );

  // Pick the word of the head item
  wire head_issue = head_entry[AK_PITEM_W];
  wire [AK_PITEM_W-1:0] head_item = head_entry[AK_PITEM_W-1:0];
  wire [1:0] head_type = head_item[AK_PITEM_TYPE_LSB+:2];
  wire head_is_pixel = (head_type == AK_LBEAT_CLUSTER);
  wire head_is_group = head_item[AK_PITEM_GROUP_BIT];
  wire [5:0] head_row = head_item[AK_CLU_ROW_LSB+:6];
  wire [AK_PHS_W-1:0] head_ph = head_item[AK_CLU_PH_LSB+:AK_PHS_W];
  wire [AK_MASK_WORD_W-1:0] head_word = head_issue ? answer_entry[AK_MASK_WORD_W-1:0] : word_q;
  wire head_corr = head_issue ? answer_entry[ANSWER_W-1] : word_corr_q;
  wire head_unc = head_issue ? answer_entry[ANSWER_W-2] : word_unc_q;

  // Queue the requests and send the head while a credit is left
  wire request_valid;
  wire credit_ok = (credit_q != {CREDIT_W{1'b0}});

  ak_fifo #(
      .WIDTH(AK_MASK_PORT_ADDR_W),
      .DEPTH(AK_CLU_QUEUE_DEPTH)
  ) u_requests (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(take_s1 && issue_s1),
      .ak_in_ready(request_room),
      .ak_in_data(addr_s1),
      .ak_out_valid(request_valid),
      .ak_out_ready(credit_ok),
      .ak_out_data(ak_mask_addr),
      .ak_count(request_count)
  );

  assign ak_mask_req = request_valid && credit_ok;

  // Count the credits. A credit comes back on ak_mask_gnt once the mask has taken the read from its
  // queue, so the request leaves here without waiting on any signal of the mask. A credit beyond
  // the full count, as after a reset of this unit alone, is dropped.
  wire credit_back = ak_mask_gnt && (credit_q != CREDITS);
  wire [CREDIT_W-1:0] credit_next = credit_q - {{(CREDIT_W - 1) {1'b0}}, ak_mask_req} +
      {{(CREDIT_W - 1) {1'b0}}, credit_back};

  // Ignore an answer with no read in flight, as after a reset of this unit alone
  wire answer_take = ak_mask_rvalid && (inflight_q != {INFLIGHT_W{1'b0}});
  wire [INFLIGHT_W-1:0] inflight_next = inflight_q + {{(INFLIGHT_W - 1) {1'b0}}, ak_mask_req} -
      {{(INFLIGHT_W - 1) {1'b0}}, answer_take};

  // Queue the answers in issue order
  ak_fifo #(
      .WIDTH(ANSWER_W),
      .DEPTH(AK_CLU_QUEUE_DEPTH)
  ) u_answers (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(answer_take),
      .ak_in_ready(answer_room),
      .ak_in_data({ak_mask_corr, ak_mask_unc, ak_mask_rdata}),
      .ak_out_valid(answer_valid),
      .ak_out_ready(head_advance && head_issue),
      .ak_out_data(answer_entry),
      .ak_count(answer_count)
  );

  // Track the tag, the credits and the reads in flight
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tag_valid_q <= 1'b0;
      tag_q <= {AK_MASK_PORT_ADDR_W{1'b0}};
      inflight_q <= {INFLIGHT_W{1'b0}};
      credit_q <= CREDITS;
      hold_q <= 1'b0;
    end else begin
      inflight_q <= inflight_next;
      credit_q <= credit_next;
      hold_q <= ak_resync_hold;
      if (ak_mask_flush) begin
        tag_valid_q <= 1'b0;
      end
      if (take_s1 && issue_s1) begin
        tag_valid_q <= 1'b1;
        tag_q <= addr_s1;
      end
    end
  end

  // Move the head on once its word is here
  wire head_word_ready = !head_issue || answer_valid;
  assign head_advance = head_valid && head_word_ready && (!item_valid_s2 || pop_s2);

  // Apply the mask; an uncorrectable word removes nothing
  wire [AK_NPH-1:0] mask_bits = head_word[{head_row[5:2], 2'b00}+:AK_NPH];
  wire mask_row = head_word[head_row[5:0]];
  reg [AK_NPH-1:0] hit_slots;
  reg [AK_NPH-1:0] head_keep;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < AK_NPH; slot = slot + 1) begin
      hit_slots[slot] = (head_ph[slot*AK_PH_W+:AK_PH_W] != {AK_PH_W{1'b0}});
    end
    if (head_is_group) begin
      head_keep = hit_slots & ~(head_unc ? {AK_NPH{1'b0}} : mask_bits);
    end else begin
      head_keep = {{(AK_NPH - 1) {1'b0}}, !mask_row || head_unc};
    end
  end

  wire [AK_NPH-1:0] removed = head_is_group ? (hit_slots & ~head_keep) : {{(AK_NPH - 1) {1'b0}}, !head_keep[0]};
  wire [COUNT_W-1:0] removed_count = {2'b00, removed[0]} + {2'b00, removed[1]} + {2'b00, removed[2]} +
      {2'b00, removed[3]};

  // Keep the word of an issuing item for the items that reuse it
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      word_q <= {AK_MASK_WORD_W{1'b0}};
      word_corr_q <= 1'b0;
      word_unc_q <= 1'b0;
    end else if (head_advance && head_issue) begin
      word_q <= answer_entry[AK_MASK_WORD_W-1:0];
      word_corr_q <= answer_entry[ANSWER_W-1];
      word_unc_q <= answer_entry[ANSWER_W-2];
    end
  end

  // Pass the masked item to the join stage
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      item_valid_s2 <= 1'b0;
      item_s2 <= {AK_PITEM_W{1'b0}};
      keep_s2 <= {AK_NPH{1'b0}};
      corr_s2 <= 1'b0;
      unc_s2 <= 1'b0;
      ak_clu_masked_evt <= {COUNT_W{1'b0}};
    end else begin
      ak_clu_masked_evt <= {COUNT_W{1'b0}};
      if (head_advance) begin
        item_valid_s2 <= 1'b1;
        item_s2 <= head_item;
        keep_s2 <= head_keep;
        corr_s2 <= head_is_pixel && head_corr;
        unc_s2 <= head_is_pixel && head_unc;
        if (head_is_pixel) begin
          ak_clu_masked_evt <= removed_count;
        end
      end else if (pop_s2) begin
        item_valid_s2 <= 1'b0;
      end
    end
  end

  // Decide joins, closes and token order
  wire [1:0] type_s2 = item_s2[AK_PITEM_TYPE_LSB+:2];
  wire is_pixel_s2 = (type_s2 == AK_LBEAT_CLUSTER);
  wire is_group_s2 = item_s2[AK_PITEM_GROUP_BIT];
  wire quiet_s2 = (type_s2 == AK_LBEAT_FRAME_END) && item_s2[AK_PITEM_QUIET_BIT];
  wire [AK_CN_W-1:0] cn_s2 = item_s2[AK_CLU_CN_LSB+:AK_CN_W];
  wire [AK_DEV_W-1:0] dev_s2 = item_s2[AK_CLU_DEV_LSB+:AK_DEV_W];
  wire [AK_COL_W-1:0] col_s2 = item_s2[AK_CLU_COL_LSB+:AK_COL_W];
  wire [AK_ROW_W-1:0] row_s2 = item_s2[AK_CLU_ROW_LSB+:AK_ROW_W];
  wire [AK_PHS_W-1:0] ph_s2 = item_s2[AK_CLU_PH_LSB+:AK_PHS_W];
  reg [AK_PHS_W-1:0] group_ph_s2;

  always @(*) begin
    for (slot = 0; slot < AK_NPH; slot = slot + 1) begin
      group_ph_s2[slot*AK_PH_W+:AK_PH_W] = keep_s2[slot] ? ph_s2[slot*AK_PH_W+:AK_PH_W] : {AK_PH_W{1'b0}};
    end
  end

  wire [AK_ROW_W:0] next_row_s2 = {1'b0, open_row_q} + {{(AK_ROW_W - COUNT_W + 1) {1'b0}}, open_size_q};
  wire join_s2 = open_q && (cn_s2 == open_cn_q) && (dev_s2 == open_dev_q) && (col_s2 == open_col_q) &&
      ({1'b0, row_s2} == next_row_s2) && (open_size_q < FULL_SIZE);
  wire [AK_LBEAT_W-1:0] open_beat = cluster_beat(
      open_cn_q,
      open_dev_q,
      open_col_q,
      open_row_q,
      open_ph_q,
      open_hits_q,
      type_s2 == AK_LBEAT_ERROR,
      open_corr_q,
      open_unc_q
  );
  wire [AK_PHS_W-1:0] joined_ph_s2 = open_ph_q | ({{(AK_PHS_W - AK_PH_W) {1'b0}}, ph_s2[AK_PH_W-1:0]} <<
                                                  (open_size_q * AK_PH_W));
  wire [AK_NPH-1:0] joined_hits_s2 = open_hits_q | ({{(AK_NPH - 1) {1'b0}}, 1'b1} << open_size_q);
  wire join_full_s2 = join_s2 && (open_size_q == FULL_SIZE - COUNT_ONE);
  reg [AK_LBEAT_W-1:0] token_beat_s2;

  always @(*) begin
    token_beat_s2 = {AK_LBEAT_W{1'b0}};
    token_beat_s2[AK_LBEAT_TYPE_LSB+:2] = type_s2;
    token_beat_s2[AK_TOK_W-1:0] = item_s2[AK_TOK_W-1:0];
    token_beat_s2[AK_TOK_LINK_LSB+:AK_LINK_W] = LINK_ID;
  end

  reg open_clear_s2;
  reg open_load_s2;
  reg open_join_s2;

  always @(*) begin
    out_valid_s2 = 1'b0;
    out_beat_s2 = open_beat;
    pop_s2 = 1'b0;
    open_clear_s2 = 1'b0;
    open_load_s2 = 1'b0;
    open_join_s2 = 1'b0;
    if (item_valid_s2) begin
      if (!is_pixel_s2 || is_group_s2) begin
        // Close the open cluster first, then send the token or group
        if (open_q) begin
          out_valid_s2  = 1'b1;
          open_clear_s2 = out_free;
        end else if (!is_pixel_s2) begin
          out_valid_s2 = !quiet_s2;
          out_beat_s2 = token_beat_s2;
          pop_s2 = out_free || quiet_s2;
        end else begin
          out_valid_s2 = (keep_s2 != {AK_NPH{1'b0}});
          out_beat_s2 = cluster_beat(cn_s2, dev_s2, col_s2, row_s2, group_ph_s2, keep_s2, 1'b0,
                                     corr_s2, unc_s2);
          pop_s2 = out_free || !out_valid_s2;
        end
      end else if (!keep_s2[0]) begin
        pop_s2 = 1'b1;
      end else if (join_s2) begin
        // Send a cluster as soon as it is full
        out_valid_s2 = join_full_s2;
        out_beat_s2 = cluster_beat(
          open_cn_q,
          open_dev_q,
          open_col_q,
          open_row_q,
          joined_ph_s2,
          joined_hits_s2,
          1'b0,
          open_corr_q || corr_s2,
          open_unc_q || unc_s2
        );
        pop_s2 = out_free || !join_full_s2;
        open_join_s2 = pop_s2 && !join_full_s2;
        open_clear_s2 = pop_s2 && join_full_s2;
      end else begin
        out_valid_s2 = open_q;
        pop_s2 = out_free || !open_q;
        open_load_s2 = pop_s2;
      end
    end
  end

  // Update the open cluster
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      open_q <= 1'b0;
      open_cn_q <= {AK_CN_W{1'b0}};
      open_dev_q <= {AK_DEV_W{1'b0}};
      open_col_q <= {AK_COL_W{1'b0}};
      open_row_q <= {AK_ROW_W{1'b0}};
      open_size_q <= {COUNT_W{1'b0}};
      open_ph_q <= {AK_PHS_W{1'b0}};
      open_hits_q <= {AK_NPH{1'b0}};
      open_corr_q <= 1'b0;
      open_unc_q <= 1'b0;
    end else if (open_clear_s2) begin
      open_q <= 1'b0;
    end else if (open_load_s2) begin
      open_q <= 1'b1;
      open_cn_q <= cn_s2;
      open_dev_q <= dev_s2;
      open_col_q <= col_s2;
      open_row_q <= row_s2;
      open_size_q <= COUNT_ONE;
      open_ph_q <= {{(AK_PHS_W - AK_PH_W) {1'b0}}, ph_s2[AK_PH_W-1:0]};
      open_hits_q <= {{(AK_NPH - 1) {1'b0}}, 1'b1};
      open_corr_q <= corr_s2;
      open_unc_q <= unc_s2;
    end else if (open_join_s2) begin
      open_size_q <= open_size_q + COUNT_ONE;
      open_ph_q   <= joined_ph_s2;
      open_hits_q <= joined_hits_s2;
      open_corr_q <= open_corr_q || corr_s2;
      open_unc_q  <= open_unc_q || unc_s2;
    end
  end

  // Register the link beats
  ak_pipe_reg #(
      .WIDTH(AK_LBEAT_W)
  ) u_out (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(out_valid_s2),
      .ak_in_ready(out_free),
      .ak_in_data(out_beat_s2),
      .ak_out_valid(ak_lb_valid),
      .ak_out_ready(ak_lb_ready),
      .ak_out_data(ak_lb_data)
  );

  // Report idle once the hold is seen and nothing is left in flight
  assign ak_clu_idle = hold_q && ak_resync_hold && (item_count == {QUEUE_COUNT_W{1'b0}}) &&
      (request_count == {QUEUE_COUNT_W{1'b0}}) && (answer_count == {QUEUE_COUNT_W{1'b0}}) &&
      (inflight_q == {INFLIGHT_W{1'b0}}) && !item_valid_s2 && !open_q && !ak_lb_valid;

endmodule
