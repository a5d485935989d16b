// Zone reader
module ak_zrd (
    ak_clk,
    ak_rst_n,
    ak_desc_valid,
    ak_desc_ready,
    ak_desc,
    ak_desc_cn,
    ak_desc_resync,
    ak_zrd_req,
    ak_zrd_we,
    ak_zrd_addr,
    ak_zrd_wdata,
    ak_zrd_gnt,
    ak_zrd_rvalid,
    ak_zrd_rdata,
    ak_zrd_corr,
    ak_zrd_unc,
    ak_zone_tvalid,
    ak_zone_tready,
    ak_zone_tdata,
    ak_zone_tlast,
    ak_zrd_bank,
    ak_zrd_done_valid,
    ak_zrd_done_cn,
    ak_zrd_badlink_valid,
    ak_zrd_ecc_corr,
    ak_zrd_ecc_unc,
    ak_zrd_log_valid,
    ak_zrd_log,
    ak_resync_close,
    ak_resync_finish,
    ak_zrd_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Total pages of the store
  parameter integer PAGES = AK_PAGES;

  // Entries of each zone FIFO
  parameter integer FIFO_DEPTH = AK_ZONE_FIFO_DEPTH;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer IDX_W = PAGE_W - AK_BANK_W;
  localparam integer ADDR_W = PAGE_W;
  localparam integer ZONE_IDX_W = 3;
  localparam integer BEAT_W = AK_AXIS_W;
  localparam integer ENTRY_W = BEAT_W + 1;
  localparam integer FILL_W = $clog2(FIFO_DEPTH + 1);
  localparam integer RES_W = 4;
  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam [AK_CAUSE_W-1:0] CAUSE_CORR = AK_FLAG_ECC_CORR[AK_CAUSE_W-1:0];
  localparam [AK_CAUSE_W-1:0] CAUSE_UNC = AK_FLAG_ECC_UNC[AK_CAUSE_W-1:0];

  // Admit a request only while every zone FIFO keeps room for the beats in flight,
  // with two requests of margin because the room flag is registered
  localparam integer ROOM_FREE = 4;
  localparam integer ROOM_LIMIT_I = FIFO_DEPTH - ROOM_FREE;
  localparam [FILL_W:0] ROOM_LIMIT = ROOM_LIMIT_I[FILL_W:0];

  // Descriptor fields kept by the walk
  // Carried flags: the descriptor's flags and the resync close
  localparam integer ZF_W = AK_DESC_FLAGS_W + 1;

  localparam integer D_PREV_LSB = 0;
  localparam integer D_TAIL_LSB = D_PREV_LSB + PAGE_W;
  localparam integer D_COUNT_LSB = D_TAIL_LSB + PAGE_W;
  localparam integer D_FLAGS_LSB = D_COUNT_LSB + AK_COUNT_W;
  localparam integer D_CN_LSB = D_FLAGS_LSB + ZF_W;
  localparam integer D_W = D_CN_LSB + AK_CN_W;

  // Request tag fields
  localparam integer T_REC = 0;
  localparam integer T_END = 1;
  localparam integer T_LINK = 2;
  localparam integer T_BAD = 3;
  localparam integer T_BANK_LSB = 4;
  localparam integer T_ADDR_LSB = T_BANK_LSB + AK_BANK_W;
  localparam integer T_CN_LSB = T_ADDR_LSB + ADDR_W;
  localparam integer T_FLAGS_LSB = T_CN_LSB + AK_CN_W;
  localparam integer T_W = T_FLAGS_LSB + ZF_W;

  localparam [AK_SLOT_W-1:0] SLOT_FIRST = {AK_SLOT_W{1'b0}};
  localparam [AK_SLOT_W-1:0] SLOT_LAST = {AK_SLOT_W{1'b1}};

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_desc_valid;
  output wire ak_desc_ready;
  input wire [AK_REC_W-1:0] ak_desc;
  input wire [AK_CN_W-1:0] ak_desc_cn;
  input wire ak_desc_resync;
  output wire [AK_BANKS-1:0] ak_zrd_req;
  output wire [AK_BANKS-1:0] ak_zrd_we;
  output wire [AK_BANKS*ADDR_W-1:0] ak_zrd_addr;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_zrd_wdata;
  input wire [AK_BANKS-1:0] ak_zrd_gnt;
  input wire [AK_BANKS-1:0] ak_zrd_rvalid;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_zrd_rdata;
  input wire [AK_BANKS-1:0] ak_zrd_corr;
  input wire [AK_BANKS-1:0] ak_zrd_unc;
  output wire [AK_ZONES-1:0] ak_zone_tvalid;
  input wire [AK_ZONES-1:0] ak_zone_tready;
  output wire [AK_ZONES*BEAT_W-1:0] ak_zone_tdata;
  output wire [AK_ZONES-1:0] ak_zone_tlast;
  output wire [AK_BANKS-1:0] ak_zrd_bank;
  output wire ak_zrd_done_valid;
  output reg [AK_CN_W-1:0] ak_zrd_done_cn;
  output wire ak_zrd_badlink_valid;
  output reg ak_zrd_ecc_corr;
  output reg ak_zrd_ecc_unc;
  output reg ak_zrd_log_valid;
  output reg [LOG_W-1:0] ak_zrd_log;
  input wire ak_resync_close;
  input wire ak_resync_finish;
  output wire ak_zrd_idle;

  // Descriptor slice
  wire desc_valid;
  wire [D_W-1:0] desc;
  wire desc_load;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_desc = ^{ak_desc[AK_REC_W-1:AK_DESC_EXPIRED_BIT], ak_desc[AK_DESC_HEAD_LSB+:AK_PAGE_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  ak_pipe_reg #(
      .WIDTH(D_W)
  ) u_desc (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(ak_desc_valid),
      .ak_in_ready(ak_desc_ready),
      .ak_in_data({
        ak_desc_cn,
        ak_desc_resync,
        ak_desc[AK_DESC_FLAGS_LSB+:AK_DESC_FLAGS_W],
        ak_desc[AK_DESC_COUNT_LSB+:AK_COUNT_W],
        ak_desc[AK_DESC_TAIL_LSB+:PAGE_W],
        ak_desc[AK_DESC_PREV_LSB+:PAGE_W]
      }),
      .ak_out_valid(desc_valid),
      .ak_out_ready(desc_load),
      .ak_out_data(desc)
  );

  wire [AK_COUNT_W-1:0] desc_count = desc[D_COUNT_LSB+:AK_COUNT_W];

  // Walk position, the next request to issue
  reg pos_valid_q;
  reg pos_mark_q;
  reg [AK_CN_W-1:0] pos_cn_q;
  reg [ZF_W-1:0] pos_flags_q;
  reg [PAGE_W-1:0] pos_page_q;
  reg [PAGE_W-1:0] pos_prev_q;
  reg pos_tail_q;
  reg pos_need_link_q;
  reg [AK_SLOT_W-1:0] pos_slot_q;
  reg [AK_SLOT_W-1:0] pos_last_slot_q;
  reg [AK_COUNT_W-1:0] pos_rem_q;
  reg pos_rem_one_q;
  reg pos_rem_many_q;

  // Pending request
  reg issue_valid_q;
  reg [T_W-1:0] issue_q;

  // Link read for the next page
  reg link_valid_q;
  reg [PAGE_W-1:0] link_page_q;
  reg link_bad_q;

  // Requests in flight
  reg tag_s1_valid_q;
  reg tag_s2_valid_q;
  reg tag_s3_valid_q;
  reg [T_W-1:0] tag_s1_q;
  reg [T_W-1:0] tag_s2_q;
  reg [T_W-1:0] tag_s3_q;
  reg [RES_W-1:0] res_q;
  reg room_q;

  // Push stage
  reg s4_valid_q;
  reg s4_rec_q;
  reg s4_end_q;
  reg s4_bad_q;
  reg [1:0] s4_weight_q;
  reg s4_corr_q;
  reg s4_unc_q;
  reg [AK_CN_W-1:0] s4_cn_q;
  reg [ZF_W-1:0] s4_flags_q;
  reg [AK_REC_W-1:0] s4_data_q;

  // Crossing totals
  reg [AK_ZONES*AK_COUNT_W-1:0] zone_count_q;
  reg walk_corr_q;
  reg walk_unc_q;

  // Finished crossing
  reg done_valid_q;
  reg done_resync_q;
  reg badlink_valid_q;

  wire [AK_ZONES*FILL_W-1:0] fill;

  // Issue when the store grants the bank
  wire [AK_BANK_W-1:0] issue_bank = issue_q[T_BANK_LSB+:AK_BANK_W];
  wire fire = issue_valid_q && (!issue_q[T_REC] || ak_zrd_gnt[issue_bank]);
  wire slot_free = !issue_valid_q || fire;

  // Select the returning bank
  wire [AK_BANK_W-1:0] ret_bank = tag_s3_q[T_BANK_LSB+:AK_BANK_W];
  wire [AK_REC_W-1:0] ret_data = ak_zrd_rdata[ret_bank*AK_REC_W+:AK_REC_W];
  wire ret_valid = tag_s3_valid_q && tag_s3_q[T_REC] && ak_zrd_rvalid[ret_bank];
  wire ret_corr = ret_valid && ak_zrd_corr[ret_bank];
  wire ret_unc = ret_valid && ak_zrd_unc[ret_bank];

  // Link of the next page, from the return or held
  wire link_arrive = ret_valid && tag_s3_q[T_LINK];
  wire link_ready = link_valid_q || link_arrive;
  wire [PAGE_W-1:0] link_page = link_valid_q ? link_page_q : ret_data[AK_REC_LINK_LSB+:PAGE_W];
  wire link_bad = link_valid_q ? link_bad_q : ret_unc;

  // Create the next request
  wire create = slot_free && room_q && pos_valid_q && (!pos_need_link_q || link_ready);
  wire create_bad = pos_need_link_q && link_bad;
  wire create_mark = pos_mark_q || create_bad;
  wire crossing_done = create_mark || pos_rem_one_q;
  wire page_done = pos_slot_q == pos_last_slot_q;
  wire [PAGE_W-1:0] page = pos_need_link_q ? link_page : pos_page_q;
  wire create_link = !create_mark && !pos_tail_q && (pos_slot_q == SLOT_FIRST) && pos_rem_many_q;
  wire [T_W-1:0] create_tag;
  wire [1:0] create_weight = {1'b0, !create_mark} + {1'b0, crossing_done};

  assign create_tag[T_REC] = !create_mark;
  assign create_tag[T_END] = crossing_done;
  assign create_tag[T_LINK] = create_link;
  assign create_tag[T_BAD] = create_bad;
  assign create_tag[T_BANK_LSB+:AK_BANK_W] = page[PAGE_W-1-:AK_BANK_W];
  assign create_tag[T_ADDR_LSB+:ADDR_W] = {page[IDX_W-1:0], pos_slot_q};
  assign create_tag[T_CN_LSB+:AK_CN_W] = pos_cn_q;
  assign create_tag[T_FLAGS_LSB+:ZF_W] = pos_flags_q;

  assign desc_load = desc_valid && (!pos_valid_q || (create && crossing_done));

  // Walk the chain
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      pos_valid_q <= 1'b0;
      pos_mark_q <= 1'b0;
      pos_tail_q <= 1'b0;
      pos_need_link_q <= 1'b0;
      pos_slot_q <= SLOT_FIRST;
      pos_last_slot_q <= SLOT_FIRST;
      pos_rem_q <= {AK_COUNT_W{1'b0}};
      pos_rem_one_q <= 1'b0;
      pos_rem_many_q <= 1'b0;
      pos_cn_q <= {AK_CN_W{1'b0}};
      pos_flags_q <= {ZF_W{1'b0}};
      pos_page_q <= {PAGE_W{1'b0}};
      pos_prev_q <= {PAGE_W{1'b0}};
    end else if (desc_load) begin
      pos_valid_q <= 1'b1;
      pos_mark_q <= desc_count == {AK_COUNT_W{1'b0}};
      pos_tail_q <= 1'b1;
      pos_need_link_q <= 1'b0;
      pos_slot_q <= SLOT_FIRST;
      pos_last_slot_q <= desc_count[AK_SLOT_W-1:0] - 1'b1;
      pos_rem_q <= desc_count;
      pos_rem_one_q <= desc_count == 1;
      pos_rem_many_q <= desc_count > 4;
      pos_cn_q <= desc[D_CN_LSB+:AK_CN_W];
      pos_flags_q <= desc[D_FLAGS_LSB+:ZF_W];
      pos_page_q <= desc[D_TAIL_LSB+:PAGE_W];
      pos_prev_q <= desc[D_PREV_LSB+:PAGE_W];
    end else if (create) begin
      if (crossing_done) begin
        pos_valid_q <= 1'b0;
      end else begin
        pos_rem_q <= pos_rem_q - 1'b1;
        pos_rem_one_q <= pos_rem_q == 2;
        pos_rem_many_q <= pos_rem_q > 5;
        if (page_done) begin
          pos_slot_q <= SLOT_FIRST;
          pos_last_slot_q <= SLOT_LAST;
          pos_tail_q <= 1'b0;
          pos_page_q <= pos_prev_q;
          pos_need_link_q <= !pos_tail_q;
        end else begin
          pos_slot_q <= pos_slot_q + 1'b1;
          pos_page_q <= page;
          pos_need_link_q <= 1'b0;
        end
      end
    end
  end

  // Hold the request until granted
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      issue_valid_q <= 1'b0;
      issue_q <= {T_W{1'b0}};
    end else if (create) begin
      issue_valid_q <= 1'b1;
      issue_q <= create_tag;
    end else if (fire) begin
      issue_valid_q <= 1'b0;
    end
  end

  // Keep a link that returns before it is needed
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      link_valid_q <= 1'b0;
      link_page_q  <= {PAGE_W{1'b0}};
      link_bad_q   <= 1'b0;
    end else if (create && pos_need_link_q) begin
      link_valid_q <= 1'b0;
    end else if (link_arrive) begin
      link_valid_q <= 1'b1;
      link_page_q  <= ret_data[AK_REC_LINK_LSB+:PAGE_W];
      link_bad_q   <= ret_unc;
    end
  end

  assign ak_zrd_req = (issue_valid_q && issue_q[T_REC]) ? (1 << issue_bank) : {AK_BANKS{1'b0}};
  assign ak_zrd_we = {AK_BANKS{1'b0}};
  assign ak_zrd_addr = {AK_BANKS{issue_q[T_ADDR_LSB+:ADDR_W]}};
  assign ak_zrd_wdata = {AK_BANKS * AK_REC_W{1'b0}};

  // Banks of the pending request and of the next page
  wire pos_page_known = pos_valid_q && !pos_mark_q && !pos_need_link_q;
  assign ak_zrd_bank = ak_zrd_req
      | (pos_page_known ? (1 << pos_page_q[PAGE_W-1-:AK_BANK_W]) : {AK_BANKS{1'b0}});

  // Follow the store latency
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tag_s1_valid_q <= 1'b0;
      tag_s2_valid_q <= 1'b0;
      tag_s3_valid_q <= 1'b0;
    end else begin
      tag_s1_valid_q <= fire;
      tag_s2_valid_q <= tag_s1_valid_q;
      tag_s3_valid_q <= tag_s2_valid_q;
    end
  end

  always @(posedge ak_clk) begin
    tag_s1_q <= issue_q;
    tag_s2_q <= tag_s1_q;
    tag_s3_q <= tag_s2_q;
  end

  // Capture the returned record
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      s4_valid_q <= 1'b0;
      s4_rec_q <= 1'b0;
      s4_end_q <= 1'b0;
      s4_bad_q <= 1'b0;
      s4_weight_q <= 2'd0;
      s4_corr_q <= 1'b0;
      s4_unc_q <= 1'b0;
      ak_zrd_ecc_corr <= 1'b0;
      ak_zrd_ecc_unc <= 1'b0;
      ak_zrd_log_valid <= 1'b0;
      ak_zrd_log <= {LOG_W{1'b0}};
    end else begin
      s4_valid_q <= tag_s3_valid_q;
      s4_rec_q <= ret_valid;
      s4_end_q <= tag_s3_valid_q && tag_s3_q[T_END];
      s4_bad_q <= tag_s3_valid_q && tag_s3_q[T_BAD];
      s4_weight_q <= {1'b0, tag_s3_q[T_REC] && tag_s3_valid_q} + {1'b0, tag_s3_q[T_END] && tag_s3_valid_q};
      s4_corr_q <= ret_corr;
      s4_unc_q <= ret_unc;
      ak_zrd_ecc_corr <= ret_corr;
      ak_zrd_ecc_unc <= ret_unc;
      ak_zrd_log_valid <= ret_corr || ret_unc;
      if (ret_corr || ret_unc) begin
        ak_zrd_log <= {
          {(DETAIL_W - AK_BANK_W - ADDR_W) {1'b0}},
          ret_bank,
          tag_s3_q[T_ADDR_LSB+:ADDR_W],
          AK_SRC_ZRD,
          ret_unc ? CAUSE_UNC : CAUSE_CORR,
          tag_s3_q[T_CN_LSB+:AK_CN_W]
        };
      end
    end
  end

  always @(posedge ak_clk) begin
    s4_cn_q <= tag_s3_q[T_CN_LSB+:AK_CN_W];
    s4_flags_q <= tag_s3_q[T_FLAGS_LSB+:ZF_W];
    if (ret_valid) s4_data_q <= ret_data;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_s4_link = ^s4_data_q[AK_REC_LINK_LSB+:AK_PAGE_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Target zones of the record
  wire [ZONE_IDX_W-1:0] rec_zone = s4_data_q[AK_REC_ZONE_LSB+:ZONE_IDX_W];
  wire rec_overlap = s4_data_q[AK_REC_ZONE_LSB+ZONE_IDX_W];
  wire [ZONE_IDX_W-1:0] rec_next_zone = rec_zone + 1'b1;
  wire [AK_ZONES-1:0] target = !s4_rec_q ? {AK_ZONES{1'b0}} :
      ((1 << rec_zone) | (rec_overlap ? (1 << rec_next_zone) : {AK_ZONES{1'b0}}));

  // Build the beats
  wire [AK_CID_W-1:0] s4_cid = s4_cn_q[AK_CID_W-1:0];
  wire end_corr = walk_corr_q || s4_corr_q;
  wire end_unc = walk_unc_q || s4_unc_q || s4_bad_q;
  wire [AK_FLAGS_W-1:0] end_flags;
  wire [BEAT_W-1:0] rec_beat;

  assign end_flags = {{(AK_FLAGS_W - AK_DESC_FLAGS_W) {1'b0}}, s4_flags_q[AK_DESC_FLAGS_W-1:0]}
      | ({{(AK_FLAGS_W - 1) {1'b0}}, s4_flags_q[AK_DESC_FLAGS_W]} << AK_FLAG_RESYNC)
      | ({{(AK_FLAGS_W - 1) {1'b0}}, end_corr} << AK_FLAG_ECC_CORR)
      | ({{(AK_FLAGS_W - 1) {1'b0}}, end_unc} << AK_FLAG_ECC_UNC);

  assign rec_beat = {
    AK_ZBEAT_RECORD,
    s4_cid,
    s4_data_q[AK_REC_X_LSB+:AK_XY_W],
    s4_data_q[AK_REC_Y_LSB+:AK_XY_W],
    s4_data_q[AK_REC_Z_BIT],
    s4_data_q[AK_REC_ZONE_LSB+:AK_ZONE_W],
    s4_data_q[AK_REC_CUT_BIT],
    s4_corr_q,
    s4_unc_q,
    {AK_ZREC_UNC_BIT{1'b0}}
  };

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pulses = ^s4_data_q[AK_REC_PH_LSB+:AK_PHS_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Zone FIFOs and their outputs
  genvar z;
  generate
    for (z = 0; z < AK_ZONES; z = z + 1) begin : g_zone
      wire [AK_COUNT_W-1:0] count = zone_count_q[z*AK_COUNT_W+:AK_COUNT_W];
      wire [AK_COUNT_W-1:0] end_count = count + {{(AK_COUNT_W - 1) {1'b0}}, target[z]};
      wire [BEAT_W-1:0] end_beat = {
        AK_ZBEAT_END, s4_cid, end_count, end_flags, {AK_ZEND_FLAGS_LSB{1'b0}}
      };
      wire push_end = s4_valid_q && s4_end_q;
      wire push_a = target[z] || push_end;
      wire push_b = target[z] && push_end;
      wire [ENTRY_W-1:0] entry_a = target[z] ? {1'b0, rec_beat} : {1'b1, end_beat};
      wire [ENTRY_W-1:0] out_entry;

      ak_zrd_fifo #(
          .DEPTH(FIFO_DEPTH)
      ) u_fifo (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_push_a(push_a),
          .ak_data_a(entry_a),
          .ak_push_b(push_b),
          .ak_data_b({1'b1, end_beat}),
          .ak_out_valid(ak_zone_tvalid[z]),
          .ak_out_ready(ak_zone_tready[z]),
          .ak_out_data(out_entry),
          .ak_fill(fill[z*FILL_W+:FILL_W])
      );

      assign ak_zone_tdata[z*BEAT_W+:BEAT_W] = out_entry[BEAT_W-1:0];
      assign ak_zone_tlast[z] = out_entry[BEAT_W];

      // Count records per zone
      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          zone_count_q[z*AK_COUNT_W+:AK_COUNT_W] <= {AK_COUNT_W{1'b0}};
        end else if (push_end) begin
          zone_count_q[z*AK_COUNT_W+:AK_COUNT_W] <= {AK_COUNT_W{1'b0}};
        end else begin
          zone_count_q[z*AK_COUNT_W+:AK_COUNT_W] <= end_count;
        end
      end
    end
  endgenerate

  // Walk results and finished crossings
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      walk_corr_q <= 1'b0;
      walk_unc_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_resync_q <= 1'b0;
      badlink_valid_q <= 1'b0;
      ak_zrd_done_cn <= {AK_CN_W{1'b0}};
    end else begin
      if (s4_valid_q && s4_end_q) begin
        walk_corr_q <= 1'b0;
        walk_unc_q  <= 1'b0;
      end else begin
        walk_corr_q <= end_corr;
        walk_unc_q  <= end_unc;
      end
      done_valid_q <= s4_valid_q && s4_end_q;
      badlink_valid_q <= s4_valid_q && s4_end_q && s4_bad_q;
      if (s4_valid_q && s4_end_q) begin
        ak_zrd_done_cn <= s4_cn_q;
        done_resync_q  <= s4_flags_q[AK_DESC_FLAGS_W];
      end
    end
  end

  // Report no finish of a crossing closed by a resync once the close level has fallen. It was
  // ticked before the restart, and the restart has already reset the finished pointer.
  wire done_stale = done_resync_q && !ak_resync_close;

  assign ak_zrd_done_valid = done_valid_q && !done_stale;
  assign ak_zrd_badlink_valid = badlink_valid_q && !done_stale;

  // Reserve room for every request not yet pushed
  reg [AK_ZONES-1:0] zone_room;
  integer i;

  always @(*) begin
    for (i = 0; i < AK_ZONES; i = i + 1) begin
      zone_room[i] = ({1'b0, fill[i*FILL_W+:FILL_W]} + {{(FILL_W + 1 - RES_W) {1'b0}}, res_q})
          <= ROOM_LIMIT;
    end
  end

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      res_q  <= {RES_W{1'b0}};
      room_q <= 1'b0;
    end else begin
      res_q <= res_q + (create ? {{(RES_W - 2) {1'b0}}, create_weight} : {RES_W{1'b0}})
          - (s4_valid_q ? {{(RES_W - 2) {1'b0}}, s4_weight_q} : {RES_W{1'b0}});
      room_q <= &zone_room;
    end
  end

  // Count the crossings taken and not yet finished
  localparam integer FLIGHT_W = 4;
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = 1;

  wire take = ak_desc_valid && ak_desc_ready;
  reg [FLIGHT_W-1:0] flight_q;
  reg [FLIGHT_W-1:0] owed_q;
  reg resync_q;
  reg finish_q;

  wire [FLIGHT_W-1:0] flight_next = flight_q + (take ? FLIGHT_ONE : {FLIGHT_W{1'b0}})
      - (done_valid_q ? FLIGHT_ONE : {FLIGHT_W{1'b0}});

  // Keep the count as it stood when step 4 began and count it down as crossings finish.
  // The writer closes an empty crossing at every tick from step 3 on, so the zone reader
  // waits only for the crossings it held by then.
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      flight_q <= {FLIGHT_W{1'b0}};
      owed_q   <= {FLIGHT_W{1'b0}};
      resync_q <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      flight_q <= flight_next;
      resync_q <= ak_resync_close;
      finish_q <= ak_resync_finish;
      if (!finish_q) owed_q <= flight_next;
      else if (done_valid_q && owed_q != {FLIGHT_W{1'b0}}) owed_q <= owed_q - FLIGHT_ONE;
    end
  end

  // Idle once both levels are seen and every crossing held at step 4 has finished
  assign ak_zrd_idle = resync_q && ak_resync_close && finish_q && (owed_q == {FLIGHT_W{1'b0}});

endmodule
