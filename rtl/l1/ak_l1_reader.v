// Trigger event reader
module ak_l1_reader (
    ak_clk,
    ak_rst_n,
    ak_head_valid,
    ak_head_kind,
    ak_head_cn,
    ak_head_num,
    ak_head_ovf,
    ak_head_ovf_break,
    ak_head_ovf_split,
    ak_ovf_add,
    ak_ovf_add_num,
    ak_ovf_add_renum,
    ak_head_copied,
    ak_head_stat,
    ak_head_tail,
    ak_head_prev,
    ak_head_count,
    ak_head_flags,
    ak_closed,
    ak_retire_ok,
    ak_pop,
    ak_started,
    ak_started_event,
    ak_trail,
    ak_sent,
    ak_busy,
    ak_dt_req,
    ak_dt_idx,
    ak_dt_ack,
    ak_dt_rdata,
    ak_dt_corr,
    ak_dt_unc,
    ak_bad_valid,
    ak_bad_cn,
    ak_l1_req,
    ak_l1_we,
    ak_l1_addr,
    ak_l1_wdata,
    ak_l1_gnt,
    ak_l1_rvalid,
    ak_l1_rdata,
    ak_l1_corr,
    ak_l1_unc,
    ak_l1_bank,
    ak_ro_tvalid,
    ak_ro_tready,
    ak_ro_tdata,
    ak_ro_tlast,
    ak_cnt_event,
    ak_cnt_flag,
    ak_ecc_valid,
    ak_ecc_corr,
    ak_ecc_cn,
    ak_ecc_detail
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer PAGES = AK_PAGES;
  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;
  parameter integer OVF_W = 10;
  parameter integer OUT_DEPTH = 16;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer IDX_W = PAGE_W - AK_BANK_W;
  localparam integer ADDR_W = PAGE_W;
  localparam integer CNHI_W = CN_W - CID_W;
  localparam integer NUM_W = AK_EVT_NUM_W;
  localparam integer FLAGS_W = AK_FLAGS_W;
  localparam integer DFLAGS_W = AK_DESC_FLAGS_W;
  localparam integer USED_W = $clog2(OUT_DEPTH + 1);
  localparam integer BEAT_W = AK_AXIS_W;
  localparam integer DETAIL_W = 16;
  localparam integer EVT_FLAGS = 3;

  localparam [1:0] KIND_LIVE = 2'd0;
  localparam [1:0] KIND_RESYNC = 2'd2;
  localparam [1:0] STAT_OK = 2'd0;
  localparam [1:0] STAT_UNC = 2'd1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DT = 3'd1;
  localparam [2:0] ST_WALK = 3'd2;
  localparam [2:0] ST_TRAIL = 3'd3;
  localparam [2:0] ST_OTRAIL = 3'd4;

  localparam [1:0] BEAT_HEADER = 2'd0;
  localparam [1:0] BEAT_RECORD = 2'd1;
  localparam [1:0] BEAT_TRAILER = 2'd2;

  localparam [FLAGS_W-1:0] F_CORR = 1 << AK_FLAG_ECC_CORR;
  localparam [FLAGS_W-1:0] F_UNC = 1 << AK_FLAG_ECC_UNC;
  localparam [FLAGS_W-1:0] F_TRIG = 1 << AK_FLAG_TRIG_OVERFLOW;
  localparam [FLAGS_W-1:0] F_EXPIRED = 1 << AK_FLAG_EXPIRED;
  localparam [FLAGS_W-1:0] F_RESYNC = 1 << AK_FLAG_RESYNC;

  localparam [AK_SLOT_W-1:0] SLOT_FIRST = {AK_SLOT_W{1'b0}};
  localparam [AK_SLOT_W-1:0] SLOT_LAST = {AK_SLOT_W{1'b1}};
  localparam integer USED_ONE_I = OUT_DEPTH - 1;
  localparam [USED_W-1:0] USED_ONE = USED_ONE_I[USED_W-1:0];
  localparam integer USED_TWO_I = OUT_DEPTH - 2;
  localparam [USED_W-1:0] USED_TWO = USED_TWO_I[USED_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_head_valid;
  input wire [1:0] ak_head_kind;
  input wire [CN_W-1:0] ak_head_cn;
  input wire [NUM_W-1:0] ak_head_num;
  input wire [OVF_W-1:0] ak_head_ovf;
  input wire ak_head_ovf_break;
  input wire [OVF_W-1:0] ak_head_ovf_split;
  input wire ak_ovf_add;
  input wire [NUM_W-1:0] ak_ovf_add_num;
  input wire ak_ovf_add_renum;
  input wire ak_head_copied;
  input wire [1:0] ak_head_stat;
  input wire [PAGE_W-1:0] ak_head_tail;
  input wire [PAGE_W-1:0] ak_head_prev;
  input wire [AK_COUNT_W-1:0] ak_head_count;
  input wire [DFLAGS_W-1:0] ak_head_flags;
  input wire ak_closed;
  input wire ak_retire_ok;
  output wire ak_pop;
  output wire ak_started;
  output wire ak_started_event;
  output wire ak_trail;
  output wire ak_sent;
  output wire ak_busy;
  output wire ak_dt_req;
  output wire [CID_W-1:0] ak_dt_idx;
  input wire ak_dt_ack;
  input wire [AK_REC_W-1:0] ak_dt_rdata;
  input wire ak_dt_corr;
  input wire ak_dt_unc;
  output reg ak_bad_valid;
  output reg [CN_W-1:0] ak_bad_cn;
  output wire [AK_BANKS-1:0] ak_l1_req;
  output wire [AK_BANKS-1:0] ak_l1_we;
  output wire [AK_BANKS*ADDR_W-1:0] ak_l1_addr;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_l1_wdata;
  input wire [AK_BANKS-1:0] ak_l1_gnt;
  input wire [AK_BANKS-1:0] ak_l1_rvalid;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_l1_rdata;
  input wire [AK_BANKS-1:0] ak_l1_corr;
  input wire [AK_BANKS-1:0] ak_l1_unc;
  output wire [AK_BANKS-1:0] ak_l1_bank;
  output wire ak_ro_tvalid;
  input wire ak_ro_tready;
  output wire [BEAT_W-1:0] ak_ro_tdata;
  output wire ak_ro_tlast;
  output reg ak_cnt_event;
  output reg [EVT_FLAGS-1:0] ak_cnt_flag;
  output reg ak_ecc_valid;
  output reg ak_ecc_corr;
  output reg [CN_W-1:0] ak_ecc_cn;
  output reg [DETAIL_W-1:0] ak_ecc_detail;

  reg [2:0] state_q;

  // Descriptor read result for the head entry
  reg res_valid_q;
  reg [AK_REC_W-1:0] res_q;
  reg res_corr_q;
  reg res_unc_q;

  // Event in progress
  reg [CN_W-1:0] ev_cn_q;
  reg [FLAGS_W-1:0] ev_flags_q;
  reg [AK_COUNT_W-1:0] sent_q;
  reg walk_corr_q;
  reg walk_unc_q;
  reg cut_q;
  reg [OVF_W-1:0] ovf_left_q;
  reg [NUM_W-1:0] ovf_num_q;
  reg ovf_break_q;
  reg [OVF_W-1:0] ovf_split_q;

  // Beat stage ahead of the readout FIFO
  reg p_valid_q;
  reg [1:0] p_kind_q;
  reg [BEAT_W-1:0] p_data_q;
  reg [31:0] crc_q;
  reg [USED_W-1:0] used_q;

  // Walk position
  reg pos_valid_q;
  reg [PAGE_W-1:0] pos_page_q;
  reg [PAGE_W-1:0] pos_prev_q;
  reg pos_tail_q;
  reg pos_need_link_q;
  reg [AK_SLOT_W-1:0] pos_slot_q;
  reg [AK_SLOT_W-1:0] pos_last_slot_q;
  reg [AK_COUNT_W-1:0] pos_rem_q;
  reg rem_step_q;
  reg pos_rem_one_q;
  reg pos_rem_many_q;

  // Pending request and link of the next page
  reg issue_valid_q;
  reg issue_link_q;
  reg [AK_BANK_W-1:0] issue_bank_q;
  reg [ADDR_W-1:0] issue_addr_q;
  reg link_valid_q;
  reg [PAGE_W-1:0] link_page_q;
  reg link_bad_q;

  // Requests in flight
  reg tag_s1_valid_q;
  reg tag_s2_valid_q;
  reg tag_s3_valid_q;
  reg tag_s1_link_q;
  reg tag_s2_link_q;
  reg tag_s3_link_q;
  reg [AK_BANK_W+ADDR_W-1:0] tag_s1_q;
  reg [AK_BANK_W+ADDR_W-1:0] tag_s2_q;
  reg [AK_BANK_W+ADDR_W-1:0] tag_s3_q;

  // Plan the head entry's event
  wire res_names = res_q[AK_DESC_VALID_BIT] && !res_q[AK_DESC_EXPIRED_BIT]
      && res_q[AK_DESC_CNHI_LSB+:CNHI_W] == ak_head_cn[CN_W-1:CID_W];
  wire [FLAGS_W-1:0] res_corr_flag = res_corr_q ? F_CORR : {FLAGS_W{1'b0}};

  reg plan_ready;
  reg plan_walk;
  reg [FLAGS_W-1:0] plan_flags;
  reg [AK_COUNT_W-1:0] plan_count;
  reg [PAGE_W-1:0] plan_tail;
  reg [PAGE_W-1:0] plan_prev;

  always @(*) begin
    plan_ready = 1'b0;
    plan_flags = {FLAGS_W{1'b0}};
    plan_count = {AK_COUNT_W{1'b0}};
    plan_tail  = ak_head_tail;
    plan_prev  = ak_head_prev;
    if (ak_head_kind == KIND_RESYNC) begin
      plan_ready = 1'b1;
      plan_flags = F_RESYNC;
    end else if (ak_head_kind != KIND_LIVE) begin
      plan_ready = 1'b1;
      plan_flags = F_EXPIRED;
    end else if (ak_head_copied) begin
      plan_ready = 1'b1;
      if (ak_head_stat == STAT_OK) begin
        plan_flags = {{(FLAGS_W - DFLAGS_W) {1'b0}}, ak_head_flags};
        plan_count = ak_head_count;
      end else if (ak_head_stat == STAT_UNC) begin
        plan_flags = F_UNC;
      end else begin
        plan_flags = F_EXPIRED;
      end
    end else if (res_valid_q) begin
      plan_ready = 1'b1;
      plan_tail  = res_q[AK_DESC_TAIL_LSB+:PAGE_W];
      plan_prev  = res_q[AK_DESC_PREV_LSB+:PAGE_W];
      if (res_unc_q) begin
        plan_flags = F_UNC;
      end else if (!res_names) begin
        plan_flags = F_EXPIRED | res_corr_flag;
      end else begin
        plan_flags = {{(FLAGS_W - DFLAGS_W) {1'b0}}, res_q[AK_DESC_FLAGS_LSB+:DFLAGS_W]}
            | res_corr_flag;
        plan_count = res_q[AK_DESC_COUNT_LSB+:AK_COUNT_W];
      end
    end
    plan_walk = plan_count != {AK_COUNT_W{1'b0}};
  end

  // Start events when the FIFO has room for a header and a trailer
  wire room_two = used_q <= USED_TWO;
  wire room_one = used_q <= USED_ONE;
  wire idle = state_q == ST_IDLE;
  wire ovf_start = idle && ovf_left_q != {OVF_W{1'b0}} && room_two;
  wire head_go = idle && ovf_left_q == {OVF_W{1'b0}} && ak_head_valid;
  wire start = head_go && plan_ready && room_two;
  wire dt_start = head_go && !plan_ready && ak_head_kind == KIND_LIVE && !ak_head_copied && ak_closed;
  wire trail_go = state_q == ST_TRAIL && ak_retire_ok;
  wire otrail_go = state_q == ST_OTRAIL;
  wire walk_done = state_q == ST_WALK && !pos_valid_q && !issue_valid_q && !tag_s1_valid_q
      && !tag_s2_valid_q && !tag_s3_valid_q;

  // Overflow events still to send after this cycle's trailer. A retiring head hands over the
  // accepts counted on it. The events from a break on are numbered from zero, so the break
  // is dropped once the next event is the first of them.
  wire [OVF_W-1:0] ovf_left = trail_go ? ak_head_ovf : ovf_left_q - {{(OVF_W - 1) {1'b0}}, otrail_go};
  wire [NUM_W-1:0] ovf_num = trail_go ? ak_head_num + 1'b1 : ovf_num_q + {{(NUM_W - 1) {1'b0}}, otrail_go};
  wire ovf_break = trail_go ? ak_head_ovf_break : ovf_break_q;
  wire [OVF_W-1:0] ovf_split = trail_go ? ak_head_ovf_split :
      ovf_split_q - {{(OVF_W - 1) {1'b0}}, otrail_go};
  wire ovf_at_break = ovf_break && ovf_split == {OVF_W{1'b0}};

  // Add an accept that took no entry, numbered on its own when none is left, one break kept
  wire ovf_first = ak_ovf_add && ovf_left == {OVF_W{1'b0}};
  wire ovf_renum = ak_ovf_add && ak_ovf_add_renum && !ovf_first && !(ovf_break && !ovf_at_break);
  wire ovf_more = ak_ovf_add && ovf_left != {OVF_W{1'b1}};

  assign ak_pop = trail_go;
  assign ak_started = state_q == ST_WALK || state_q == ST_TRAIL;
  assign ak_started_event = ovf_start || start;
  assign ak_trail = state_q == ST_TRAIL;
  assign ak_busy = state_q == ST_DT || state_q == ST_WALK || state_q == ST_TRAIL;
  assign ak_dt_req = state_q == ST_DT;
  assign ak_dt_idx = ak_head_cn[CID_W-1:0];

  // Select the returning bank
  wire [AK_BANK_W-1:0] ret_bank = tag_s3_q[ADDR_W+:AK_BANK_W];
  wire [AK_REC_W-1:0] ret_data = ak_l1_rdata[ret_bank*AK_REC_W+:AK_REC_W];
  wire ret_valid = tag_s3_valid_q && ak_l1_rvalid[ret_bank];
  wire ret_corr = ret_valid && ak_l1_corr[ret_bank];
  wire ret_unc = ret_valid && ak_l1_unc[ret_bank];

  // Link of the next page, from the return or held
  wire link_arrive = ret_valid && tag_s3_link_q;
  wire link_ready = link_valid_q || link_arrive;
  wire [PAGE_W-1:0] link_page = link_valid_q ? link_page_q : ret_data[AK_REC_LINK_LSB+:PAGE_W];
  wire link_bad = link_valid_q ? link_bad_q : ret_unc;

  // Create the next read, or cut the walk at a bad link
  wire fire = issue_valid_q && ak_l1_gnt[issue_bank_q];
  wire slot_free = !issue_valid_q || fire;
  wire advance = state_q == ST_WALK && pos_valid_q && slot_free && (!pos_need_link_q || link_ready);
  wire cut = advance && pos_need_link_q && link_bad;
  wire create = advance && !cut && room_one;
  wire page_done = pos_slot_q == pos_last_slot_q;
  wire [PAGE_W-1:0] page = pos_need_link_q ? link_page : pos_page_q;
  wire create_link = !pos_tail_q && pos_slot_q == SLOT_FIRST && pos_rem_many_q;

  // Count each read off the remaining count in the cycle after its creation
  // The grant reaches create late in the cycle, and synthesis put create at the head of the
  // borrow chain of a decrement made in the same cycle.
  wire rem_step = create && !pos_rem_one_q;
  wire [AK_COUNT_W-1:0] rem_now = pos_rem_q - {{(AK_COUNT_W - 1) {1'b0}}, rem_step_q};

  // Step the event
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      state_q <= ST_IDLE;
      res_valid_q <= 1'b0;
      res_q <= {AK_REC_W{1'b0}};
      res_corr_q <= 1'b0;
      res_unc_q <= 1'b0;
      ev_cn_q <= {CN_W{1'b0}};
      ev_flags_q <= {FLAGS_W{1'b0}};
      ovf_left_q <= {OVF_W{1'b0}};
      ovf_num_q <= {NUM_W{1'b0}};
      ovf_break_q <= 1'b0;
      ovf_split_q <= {OVF_W{1'b0}};
      cut_q <= 1'b0;
      ak_bad_valid <= 1'b0;
      ak_bad_cn <= {CN_W{1'b0}};
    end else begin
      ak_bad_valid <= cut;
      if (cut) ak_bad_cn <= ev_cn_q;
      case (state_q)
        ST_IDLE: begin
          if (ovf_start) begin
            state_q <= ST_OTRAIL;
            ev_flags_q <= F_TRIG;
            cut_q <= 1'b0;
          end else if (start) begin
            state_q <= plan_walk ? ST_WALK : ST_TRAIL;
            res_valid_q <= 1'b0;
            ev_cn_q <= ak_head_cn;
            ev_flags_q <= plan_flags;
            cut_q <= 1'b0;
          end else if (dt_start) begin
            state_q <= ST_DT;
          end
        end
        ST_DT: begin
          if (ak_dt_ack) begin
            state_q <= ST_IDLE;
            res_valid_q <= 1'b1;
            res_q <= ak_dt_rdata;
            res_corr_q <= ak_dt_corr;
            res_unc_q <= ak_dt_unc;
          end
        end
        ST_WALK: begin
          if (cut) cut_q <= 1'b1;
          if (walk_done) state_q <= ST_TRAIL;
        end
        ST_TRAIL: begin
          if (trail_go) state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // Step the overflow events still to send
      ovf_left_q  <= ovf_left + {{(OVF_W - 1) {1'b0}}, ovf_more};
      ovf_num_q   <= ovf_first ? ak_ovf_add_num : (ovf_at_break ? {NUM_W{1'b0}} : ovf_num);
      ovf_break_q <= ovf_renum || (ovf_break && !ovf_at_break && !ovf_first);
      ovf_split_q <= ovf_renum ? ovf_left : ovf_split;
    end
  end

  // Walk the chain from its tail
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      pos_valid_q <= 1'b0;
      pos_page_q <= {PAGE_W{1'b0}};
      pos_prev_q <= {PAGE_W{1'b0}};
      pos_tail_q <= 1'b0;
      pos_need_link_q <= 1'b0;
      pos_slot_q <= SLOT_FIRST;
      pos_last_slot_q <= SLOT_FIRST;
      pos_rem_one_q <= 1'b0;
      pos_rem_many_q <= 1'b0;
    end else if (start && plan_walk) begin
      pos_valid_q <= 1'b1;
      pos_page_q <= plan_tail;
      pos_prev_q <= plan_prev;
      pos_tail_q <= 1'b1;
      pos_need_link_q <= 1'b0;
      pos_slot_q <= SLOT_FIRST;
      pos_last_slot_q <= plan_count[AK_SLOT_W-1:0] - 1'b1;
      pos_rem_one_q <= plan_count == 1;
      pos_rem_many_q <= plan_count > 4;
    end else if (cut) begin
      pos_valid_q <= 1'b0;
    end else if (create) begin
      if (pos_rem_one_q) begin
        pos_valid_q <= 1'b0;
      end else begin
        pos_rem_one_q  <= rem_now == 2;
        pos_rem_many_q <= rem_now > 5;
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

  // Step the remaining count
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      pos_rem_q  <= {AK_COUNT_W{1'b0}};
      rem_step_q <= 1'b0;
    end else begin
      rem_step_q <= rem_step;
      if (start && plan_walk) pos_rem_q <= plan_count;
      else pos_rem_q <= rem_now;
    end
  end

  // Hold the request until granted
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      issue_valid_q <= 1'b0;
      issue_link_q  <= 1'b0;
      issue_bank_q  <= {AK_BANK_W{1'b0}};
      issue_addr_q  <= {ADDR_W{1'b0}};
    end else if (create) begin
      issue_valid_q <= 1'b1;
      issue_link_q  <= create_link;
      issue_bank_q  <= page[PAGE_W-1-:AK_BANK_W];
      issue_addr_q  <= {page[IDX_W-1:0], pos_slot_q};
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
    end else begin
      if (start || ((create || cut) && pos_need_link_q)) link_valid_q <= 1'b0;
      else if (link_arrive) link_valid_q <= 1'b1;

      // Load every returning link, even one used at once, to keep the grant off these registers.
      // They are read only while link_valid_q is set.
      if (link_arrive) begin
        link_page_q <= ret_data[AK_REC_LINK_LSB+:PAGE_W];
        link_bad_q  <= ret_unc;
      end
    end
  end

  assign ak_l1_req = issue_valid_q ? (1 << issue_bank_q) : {AK_BANKS{1'b0}};
  assign ak_l1_we = {AK_BANKS{1'b0}};
  assign ak_l1_addr = {AK_BANKS{issue_addr_q}};
  assign ak_l1_wdata = {AK_BANKS * AK_REC_W{1'b0}};

  // Banks of the pending request and of the next page
  wire pos_page_known = state_q == ST_WALK && pos_valid_q && !pos_need_link_q;
  assign ak_l1_bank = ak_l1_req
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
    tag_s1_link_q <= issue_link_q;
    tag_s2_link_q <= tag_s1_link_q;
    tag_s3_link_q <= tag_s2_link_q;
    tag_s1_q <= {issue_bank_q, issue_addr_q};
    tag_s2_q <= tag_s1_q;
    tag_s3_q <= tag_s2_q;
  end

  // Report store ECC results of the walk
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_ecc_valid <= 1'b0;
      ak_ecc_corr <= 1'b0;
      ak_ecc_cn <= {CN_W{1'b0}};
      ak_ecc_detail <= {DETAIL_W{1'b0}};
    end else begin
      ak_ecc_valid <= ret_corr || ret_unc;
      ak_ecc_corr <= ret_corr;
      ak_ecc_cn <= ev_cn_q;
      ak_ecc_detail <= {{(DETAIL_W - AK_BANK_W - ADDR_W) {1'b0}}, tag_s3_q};
    end
  end

  // Build the beat: header at the start, records as they return, trailer at the end
  wire [FLAGS_W-1:0] final_flags = ev_flags_q | (walk_corr_q ? F_CORR : {FLAGS_W{1'b0}})
      | ((walk_unc_q || cut_q) ? F_UNC : {FLAGS_W{1'b0}});
  wire [31:0] crc_next;
  wire [BEAT_W-1:0] beat = p_kind_q == BEAT_TRAILER ?
      {AK_EVT_TRAIL_MAGIC, sent_q, final_flags, crc_q ^ AK_CRC32_XOROUT} : p_data_q;
  wire [CID_W-1:0] overflow_cid = AK_EVT_OVERFLOW_CID[CID_W-1:0];

  // Header fields of a head entry and of an overflow event
  wire [CID_W-1:0] head_cid = ovf_start ? overflow_cid : ak_head_cn[CID_W-1:0];
  wire [AK_COUNT_W-1:0] head_count = ovf_start ? {AK_COUNT_W{1'b0}} : plan_count;
  wire [FLAGS_W-1:0] head_flags = ovf_start ? F_TRIG : plan_flags;
  wire [NUM_W-1:0] head_num = ovf_start ? ovf_num_q : ak_head_num;
  wire [BEAT_W-1:0] head_beat = ({{(BEAT_W - 4) {1'b0}}, AK_EVT_HEAD_MAGIC} << AK_EVT_MAGIC_LSB)
      | ({{(BEAT_W - CID_W) {1'b0}}, head_cid} << AK_EVT_CID_LSB)
      | ({{(BEAT_W - AK_COUNT_W) {1'b0}}, head_count} << AK_EVT_COUNT_LSB)
      | ({{(BEAT_W - FLAGS_W) {1'b0}}, head_flags} << AK_EVT_FLAGS_LSB)
      | ({{(BEAT_W - NUM_W) {1'b0}}, head_num} << AK_EVT_NUM_LSB);

  ak_crc32 #(
      .DATA_W(BEAT_W)
  ) u_crc (
      .ak_crc(p_kind_q == BEAT_HEADER ? AK_CRC32_INIT : crc_q),
      .ak_data(p_data_q),
      .ak_crc_next(crc_next)
  );

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      p_valid_q <= 1'b0;
      p_kind_q <= BEAT_HEADER;
      p_data_q <= {BEAT_W{1'b0}};
      crc_q <= AK_CRC32_INIT;
      sent_q <= {AK_COUNT_W{1'b0}};
      walk_corr_q <= 1'b0;
      walk_unc_q <= 1'b0;
    end else begin
      p_valid_q <= ovf_start || start || ret_valid || trail_go || otrail_go;
      if (ovf_start || start) begin
        p_kind_q <= BEAT_HEADER;
        p_data_q <= head_beat;
      end else if (ret_valid) begin
        p_kind_q <= BEAT_RECORD;
        p_data_q <= {
          ret_data[AK_REC_W-1:AK_REC_X_LSB], {(AK_REC_X_LSB - 2) {1'b0}}, ret_unc, ret_corr
        };
      end else if (trail_go || otrail_go) begin
        p_kind_q <= BEAT_TRAILER;
      end
      if (p_valid_q && p_kind_q != BEAT_TRAILER) crc_q <= crc_next;
      if (ovf_start || start) begin
        sent_q <= {AK_COUNT_W{1'b0}};
        walk_corr_q <= 1'b0;
        walk_unc_q <= 1'b0;
      end else if (p_valid_q && p_kind_q == BEAT_RECORD) begin
        sent_q <= sent_q + 1'b1;
        walk_corr_q <= walk_corr_q || p_data_q[AK_EVT_RCORR_BIT];
        walk_unc_q <= walk_unc_q || p_data_q[AK_EVT_RUNC_BIT];
      end
    end
  end

  // Count beats held or promised to the FIFO
  wire ro_take = ak_ro_tvalid && ak_ro_tready;
  wire [USED_W-1:0] reserve = (ovf_start || start) ? 2 : (create ? 1 : 0);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      used_q <= {USED_W{1'b0}};
    end else begin
      used_q <= used_q + reserve - {{(USED_W - 1) {1'b0}}, ro_take};
    end
  end

  // Readout FIFO, never pushed when full because of the count above
  wire unused_fifo_in_ready;
  wire [USED_W-1:0] unused_fifo_count;

  wire [BEAT_W:0] out_word;

  ak_fifo #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(p_valid_q),
      .ak_in_ready(unused_fifo_in_ready),
      .ak_in_data({p_kind_q == BEAT_TRAILER, beat}),
      .ak_out_valid(ak_ro_tvalid),
      .ak_out_ready(ak_ro_tready),
      .ak_out_data(out_word),
      .ak_count(unused_fifo_count)
  );

  // Drive zeros while no beat is offered, since the FIFO array is not reset
  assign {ak_ro_tlast, ak_ro_tdata} = ak_ro_tvalid ? out_word : {(BEAT_W + 1) {1'b0}};

  // Release an entry as its trailer leaves. Only overflow events carry the
  // trigger-overflow flag, because descriptor flags stop below it.
  wire ro_overflow = ak_ro_tdata[AK_EVT_TFLAGS_LSB+AK_FLAG_TRIG_OVERFLOW];
  assign ak_sent = ro_take && ak_ro_tlast && !ro_overflow;

  // Count events as their trailers leave
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_cnt_event <= 1'b0;
      ak_cnt_flag  <= {EVT_FLAGS{1'b0}};
    end else begin
      ak_cnt_event <= ro_take && ak_ro_tlast;
      ak_cnt_flag <= (ro_take && ak_ro_tlast) ?
          ak_ro_tdata[AK_EVT_TFLAGS_LSB+AK_FLAG_TRIG_OVERFLOW+:EVT_FLAGS] : {EVT_FLAGS{1'b0}};
    end
  end

endmodule
