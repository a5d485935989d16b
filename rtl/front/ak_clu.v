// Pixel clusterizer
module ak_clu (
    ak_clk,
    ak_rst_n,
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
    ak_clu_masked_evt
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

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_prs_valid;
  output wire ak_prs_ready;
  input wire [AK_PITEM_W-1:0] ak_prs_data;
  output reg ak_mask_req;
  output reg [AK_MASK_PORT_ADDR_W-1:0] ak_mask_addr;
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

  // Cached mask word
  reg cache_valid_q;
  reg cache_once_q;
  reg [AK_MASK_PORT_ADDR_W-1:0] cache_tag_q;
  reg [AK_MASK_WORD_W-1:0] cache_data_q;
  reg cache_corr_q;
  reg cache_unc_q;
  reg wait_q;
  reg stale_q;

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

  // Form the mask address of the head item
  wire [1:0] type_s1 = ak_prs_data[AK_PITEM_TYPE_LSB+:2];
  wire is_pixel_s1 = (type_s1 == AK_LBEAT_CLUSTER);
  wire is_group_s1 = ak_prs_data[AK_PITEM_GROUP_BIT];
  wire [AK_DEV_W-1:0] dev_s1 = ak_prs_data[AK_CLU_DEV_LSB+:AK_DEV_W];
  wire [AK_COL_W-1:0] col_s1 = ak_prs_data[AK_CLU_COL_LSB+:AK_COL_W];
  wire [AK_ROW_W-1:0] row_s1 = ak_prs_data[AK_CLU_ROW_LSB+:AK_ROW_W];
  wire [AK_PHS_W-1:0] ph_s1 = ak_prs_data[AK_CLU_PH_LSB+:AK_PHS_W];
  wire [AK_MASK_PORT_ADDR_W-1:0] addr_s1 = {dev_s1[1:0], dev_s1[5:2], col_s1, row_s1[7:6]};

  wire cache_hit_s1 = (cache_valid_q || cache_once_q) && (cache_tag_q == addr_s1);
  wire lookup_ready_s1 = !is_pixel_s1 || cache_hit_s1;
  wire advance_s1 = ak_prs_valid && lookup_ready_s1 && (!item_valid_s2 || pop_s2);
  assign ak_prs_ready = advance_s1;

  // Apply the mask; an uncorrectable word removes nothing
  wire [AK_NPH-1:0] mask_bits_s1 = cache_data_q[{row_s1[5:2], 2'b00}+:AK_NPH];
  wire mask_row_s1 = cache_data_q[row_s1[5:0]];
  reg [AK_NPH-1:0] hit_slots_s1;
  reg [AK_NPH-1:0] keep_s1;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < AK_NPH; slot = slot + 1) begin
      hit_slots_s1[slot] = (ph_s1[slot*AK_PH_W+:AK_PH_W] != {AK_PH_W{1'b0}});
    end
    if (is_group_s1) begin
      keep_s1 = hit_slots_s1 & ~(cache_unc_q ? {AK_NPH{1'b0}} : mask_bits_s1);
    end else begin
      keep_s1 = {{(AK_NPH - 1) {1'b0}}, !mask_row_s1 || cache_unc_q};
    end
  end

  wire [AK_NPH-1:0] removed_s1 = is_group_s1 ? (hit_slots_s1 & ~keep_s1) :
      {{(AK_NPH - 1) {1'b0}}, !keep_s1[0]};
  wire [COUNT_W-1:0] removed_count_s1 = {2'b00, removed_s1[0]} + {2'b00, removed_s1[1]} +
      {2'b00, removed_s1[2]} + {2'b00, removed_s1[3]};

  // Fetch a missing mask word
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_mask_req <= 1'b0;
      ak_mask_addr <= {AK_MASK_PORT_ADDR_W{1'b0}};
      wait_q <= 1'b0;
      stale_q <= 1'b0;
      cache_valid_q <= 1'b0;
      cache_once_q <= 1'b0;
      cache_tag_q <= {AK_MASK_PORT_ADDR_W{1'b0}};
      cache_data_q <= {AK_MASK_WORD_W{1'b0}};
      cache_corr_q <= 1'b0;
      cache_unc_q <= 1'b0;
    end else begin
      if (ak_prs_valid && !lookup_ready_s1 && !ak_mask_req && !wait_q) begin
        ak_mask_req  <= 1'b1;
        ak_mask_addr <= addr_s1;
      end
      if (ak_mask_req && ak_mask_gnt) begin
        ak_mask_req <= 1'b0;
        wait_q <= 1'b1;
        stale_q <= ak_mask_flush;
      end else if (wait_q && ak_mask_flush) begin
        stale_q <= 1'b1;
      end
      if (advance_s1 && is_pixel_s1) begin
        cache_once_q <= 1'b0;
      end
      if (ak_mask_flush) begin
        cache_valid_q <= 1'b0;
      end
      // Keep a word read across a table write for its own hit only
      if (wait_q && ak_mask_rvalid) begin
        wait_q <= 1'b0;
        cache_valid_q <= !stale_q && !ak_mask_flush;
        cache_once_q <= 1'b1;
        cache_tag_q <= ak_mask_addr;
        cache_data_q <= ak_mask_rdata;
        cache_corr_q <= ak_mask_corr;
        cache_unc_q <= ak_mask_unc;
      end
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
      if (advance_s1) begin
        item_valid_s2 <= 1'b1;
        item_s2 <= ak_prs_data;
        keep_s2 <= keep_s1;
        corr_s2 <= is_pixel_s1 && cache_corr_q;
        unc_s2 <= is_pixel_s1 && cache_unc_q;
        if (is_pixel_s1) begin
          ak_clu_masked_evt <= removed_count_s1;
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
          out_valid_s2 = 1'b1;
          out_beat_s2 = token_beat_s2;
          pop_s2 = out_free;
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
      .clk(ak_clk),
      .rst_n(ak_rst_n),
      .in_valid(out_valid_s2),
      .in_ready(out_free),
      .in_data(out_beat_s2),
      .out_valid(ak_lb_valid),
      .out_ready(ak_lb_ready),
      .out_data(ak_lb_data)
  );

endmodule
