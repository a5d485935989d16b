// Free-list manager and store sweep
module ak_wr_free (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_rebuild,
    ak_rebuild_done,
    ak_ready,
    ak_idle,
    ak_fl_req,
    ak_fl_we,
    ak_fl_addr,
    ak_fl_wdata,
    ak_fl_gnt,
    ak_fl_rvalid,
    ak_fl_rdata,
    ak_fl_corr,
    ak_fl_unc,
    ak_qroom,
    ak_busy,
    ak_pick_valid,
    ak_pick_page,
    ak_take,
    ak_store_full,
    ak_free_valid,
    ak_free_ready,
    ak_free_hold,
    ak_free_head,
    ak_free_tail,
    ak_free_quarantine,
    ak_free_count,
    ak_free_cn,
    ak_pop_first,
    ak_peak_reset,
    ak_used,
    ak_peak,
    ak_retired,
    ak_ecc_corr,
    ak_ecc_unc,
    ak_irq_retired,
    ak_log_valid,
    ak_log_ready,
    ak_log
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer PAGES = AK_PAGES;
  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer IDX_W = PAGE_W - AK_BANK_W;
  localparam integer ADDR_W = PAGE_W;
  localparam integer USED_W = PAGE_W + 1;
  localparam integer PAGES_PER_BANK = PAGES / AK_BANKS;
  localparam integer LISTS = AK_FREE_LISTS;
  localparam integer LIST_W = 2;
  localparam integer LISTS_USED = (PAGES_PER_BANK < LISTS) ? PAGES_PER_BANK : LISTS;
  localparam integer LIST_PAGES = PAGES / LISTS_USED;
  localparam integer LIST_BITS = $clog2(LISTS_USED);
  localparam integer SLOTS_PER_LIST = AK_FREE_BUFFER_DEPTH / LISTS;
  localparam integer SLOTS = AK_FREE_BUFFER_DEPTH;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam [SLOT_W:0] FREE_LOW = AK_FREE_LOW[SLOT_W:0];
  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam integer READ_DELAY = 3;
  localparam [AK_CAUSE_W-1:0] CAUSE_CORR = AK_FLAG_ECC_CORR[AK_CAUSE_W-1:0];
  localparam [AK_CAUSE_W-1:0] CAUSE_UNC = AK_FLAG_ECC_UNC[AK_CAUSE_W-1:0];
  localparam integer IDX_LAST_I = PAGES_PER_BANK - 1;
  localparam [IDX_W-1:0] IDX_LAST = IDX_LAST_I[IDX_W-1:0];
  localparam [IDX_W-1:0] IDX_STEP = LISTS_USED[IDX_W-1:0];
  localparam [USED_W-1:0] PAGES_OF_LIST = LIST_PAGES[USED_W-1:0];
  localparam integer BANK_LAST_I = AK_BANKS - 1;
  localparam [AK_BANK_W-1:0] BANK_LAST = BANK_LAST_I[AK_BANK_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [CN_W-1:0] ak_cn;
  input wire ak_rebuild;
  output reg ak_rebuild_done;
  output wire ak_ready;
  output wire ak_idle;
  output wire [AK_BANKS-1:0] ak_fl_req;
  output wire [AK_BANKS-1:0] ak_fl_we;
  output wire [AK_BANKS*ADDR_W-1:0] ak_fl_addr;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_fl_wdata;
  input wire [AK_BANKS-1:0] ak_fl_gnt;
  input wire [AK_BANKS-1:0] ak_fl_rvalid;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_fl_rdata;
  input wire [AK_BANKS-1:0] ak_fl_corr;
  input wire [AK_BANKS-1:0] ak_fl_unc;
  input wire [AK_BANKS-1:0] ak_qroom;
  input wire [AK_BANKS-1:0] ak_busy;
  output wire ak_pick_valid;
  output wire [PAGE_W-1:0] ak_pick_page;
  input wire ak_take;
  output wire ak_store_full;
  input wire ak_free_valid;
  output wire ak_free_ready;
  input wire ak_free_hold;
  input wire [PAGE_W-1:0] ak_free_head;
  input wire [PAGE_W-1:0] ak_free_tail;
  input wire ak_free_quarantine;
  input wire [AK_COUNT_W-1:0] ak_free_count;
  input wire [CN_W-1:0] ak_free_cn;
  output wire [AK_BANKS-1:0] ak_pop_first;
  input wire ak_peak_reset;
  output wire [USED_W-1:0] ak_used;
  output wire [USED_W-1:0] ak_peak;
  output wire [USED_W-1:0] ak_retired;
  output reg [LISTS-1:0] ak_ecc_corr;
  output reg [LISTS-1:0] ak_ecc_unc;
  output reg ak_irq_retired;
  output reg ak_log_valid;
  input wire ak_log_ready;
  output reg [LOG_W-1:0] ak_log;

  // Lists
  reg [LISTS-1:0] live_q;
  reg [LISTS-1:0] popping_q;
  reg [PAGE_W-1:0] head_q[0:LISTS-1];
  reg [PAGE_W-1:0] tail_q[0:LISTS-1];
  reg [USED_W-1:0] count_q[0:LISTS-1];
  reg [LIST_W-1:0] pop_turn_q;
  reg [LIST_W-1:0] splice_turn_q;
  reg [LIST_W-1:0] take_turn_q;

  // Page buffer, two slots per list
  reg [SLOTS-1:0] buf_valid_q;
  reg [PAGE_W-1:0] buf_page_q[0:SLOTS-1];
  reg [LISTS-1:0] buf_older_q;
  reg buf_low_q;

  // Bank request registers
  reg [AK_BANKS-1:0] req_q;
  reg [AK_BANKS-1:0] we_q;
  reg [ADDR_W-1:0] addr_q[0:AK_BANKS-1];
  reg [AK_REC_W-1:0] wdata_q[0:AK_BANKS-1];
  reg [LIST_W-1:0] list_q[0:AK_BANKS-1];
  reg [AK_BANKS*READ_DELAY-1:0] tag_valid_q;
  reg [AK_BANKS*READ_DELAY*LIST_W-1:0] tag_list_q;

  // Sweep
  reg sweep_q;
  reg rebuild_q;
  reg rebuild_pend_q;
  reg rebuild_seen_q;
  reg [AK_BANKS-1:0] sweep_done_q;
  reg [ADDR_W-1:0] sweep_addr_q[0:AK_BANKS-1];

  // Pick register
  reg pick_valid_q;
  reg [LIST_W-1:0] pick_list_q;
  reg pick_half_q;
  reg [PAGE_W-1:0] pick_page_q;

  // Counts
  reg [USED_W-1:0] used_q;
  reg [USED_W-1:0] peak_q;
  reg [USED_W-1:0] retired_q;

  // Pending log entries, one slot per list and one for retired chains
  reg [LISTS-1:0] log_ecc_q;
  reg [LISTS-1:0] log_unc_q;
  reg [LISTS-1:0] log_ret_q;
  reg [PAGE_W-1:0] log_page_q[0:LISTS-1];
  reg [AK_CN_W-1:0] log_cn_q[0:LISTS-1];
  reg log_chain_q;
  reg [DETAIL_W-1:0] log_chain_detail_q;
  reg [AK_CN_W-1:0] log_chain_cn_q;

  genvar g;
  integer i;
  integer j;
  integer k;

  // Drive the store port
  generate
    for (g = 0; g < AK_BANKS; g = g + 1) begin : g_port
      assign ak_fl_req[g] = req_q[g];
      assign ak_fl_we[g] = we_q[g];
      assign ak_fl_addr[g*ADDR_W+:ADDR_W] = addr_q[g];
      assign ak_fl_wdata[g*AK_REC_W+:AK_REC_W] = wdata_q[g];
    end
  endgenerate

  wire [AK_CN_W-1:0] log_cn = ak_cn;

  assign ak_ready = !sweep_q && !rebuild_pend_q;
  assign ak_idle = !(|popping_q) && !(|req_q) && !sweep_q && !rebuild_pend_q;

  assign ak_used = used_q;
  assign ak_peak = peak_q;
  assign ak_retired = retired_q;

  // Pops that go ahead of the record writes of their bank
  assign ak_pop_first = req_q & ~we_q & {AK_BANKS{buf_low_q}};

  // Count the buffered pages
  reg [SLOT_W:0] buf_count;
  always @(*) begin
    buf_count = {(SLOT_W + 1) {1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) buf_count = buf_count + buf_valid_q[i];
  end

  // Banks of the list heads
  wire [AK_BANK_W-1:0] head_bank[0:LISTS-1];
  generate
    for (g = 0; g < LISTS; g = g + 1) begin : g_head_bank
      assign head_bank[g] = head_q[g][PAGE_W-1-:AK_BANK_W];
    end
  endgenerate

  // First list in turn from start whose bit is set, with a found flag on top
  function [LIST_W:0] first_list;
    input [LISTS-1:0] mask;
    input [LIST_W-1:0] start;
    integer n;
    reg [LIST_W-1:0] list;
    begin
      first_list = {1'b0, {LIST_W{1'b0}}};
      for (n = LISTS - 1; n >= 0; n = n - 1) begin
        list = start + n[LIST_W-1:0];
        if (mask[list]) first_list = {1'b1, list};
      end
    end
  endfunction

  // Candidate of each list: the buffered page popped first, or the only one
  reg [LISTS-1:0] cand_valid;
  reg [LISTS-1:0] cand_half;
  reg [LISTS-1:0] cand_room;
  reg [LISTS-1:0] cand_clear;
  reg [AK_BANK_W-1:0] cand_bank;
  always @(*) begin
    for (i = 0; i < LISTS; i = i + 1) begin
      cand_valid[i] = buf_valid_q[i*SLOTS_PER_LIST] || buf_valid_q[i*SLOTS_PER_LIST+1];
      cand_half[i] = buf_valid_q[i*SLOTS_PER_LIST+buf_older_q[i]] ? buf_older_q[i] : !buf_older_q[i];
      cand_bank = buf_page_q[i*SLOTS_PER_LIST+cand_half[i]][PAGE_W-1-:AK_BANK_W];
      cand_room[i] = cand_valid[i] && ak_qroom[cand_bank];
      cand_clear[i] = cand_room[i] && !ak_busy[cand_bank];
    end
  end

  // Candidate of the picked list once the pick is taken: its other page
  wire [SLOT_W-1:0] rest_slot = {pick_list_q, !pick_half_q};
  wire [AK_BANK_W-1:0] rest_bank = buf_page_q[rest_slot][PAGE_W-1-:AK_BANK_W];
  wire rest_room = buf_valid_q[rest_slot] && ak_qroom[rest_bank];
  wire rest_clear = rest_room && !ak_busy[rest_bank];
  wire [LISTS-1:0] pick_one = {{(LISTS - 1) {1'b0}}, 1'b1} << pick_list_q;
  wire [LISTS-1:0] after_room = (cand_room & ~pick_one) | (rest_room ? pick_one : {LISTS{1'b0}});
  wire [LISTS-1:0] after_clear = (cand_clear & ~pick_one) | (rest_clear ? pick_one : {LISTS{1'b0}});

  // Choose the next pick one cycle ahead, with and without a take of the current one
  // Both choices come from registered state only, and the take just selects between them, so a
  // page taken in this cycle is never picked again for the next.
  wire [LIST_W:0] keep_clear_first = first_list(cand_clear, take_turn_q);
  wire [LIST_W:0] keep_room_first = first_list(cand_room, take_turn_q);
  wire [LIST_W:0] after_clear_first = first_list(after_clear, pick_list_q + 1'b1);
  wire [LIST_W:0] after_room_first = first_list(after_room, pick_list_q + 1'b1);
  wire [LIST_W:0] keep_first = keep_clear_first[LIST_W] ? keep_clear_first : keep_room_first;
  wire [LIST_W:0] after_first = after_clear_first[LIST_W] ? after_clear_first : after_room_first;

  wire take_fire = ak_take && ak_pick_valid;
  wire [LIST_W:0] next_first = take_fire ? after_first : keep_first;
  wire [LIST_W-1:0] next_list = next_first[LIST_W-1:0];
  wire next_half = (take_fire && next_list == pick_list_q) ? !pick_half_q : cand_half[next_list];
  wire [PAGE_W-1:0] next_page = buf_page_q[{next_list, next_half}];

  wire [SLOT_W-1:0] pick_slot = {pick_list_q, pick_half_q};
  assign ak_pick_valid = pick_valid_q && ak_ready;
  assign ak_pick_page  = pick_page_q;

  // Drop only when every list is down to its last page
  reg lists_low;
  always @(*) begin
    lists_low = 1'b1;
    for (i = 0; i < LISTS; i = i + 1) begin
      if (live_q[i] && head_q[i] != tail_q[i]) lists_low = 1'b0;
    end
  end
  assign ak_store_full = ak_ready && !(|buf_valid_q) && !(|popping_q) && lists_low;

  // Choose the splice target in turn among the live lists
  reg [LIST_W-1:0] splice_list;
  reg splice_live;
  reg [LIST_W-1:0] splice_turn;
  always @(*) begin
    splice_list = {LIST_W{1'b0}};
    splice_live = 1'b0;
    for (i = LISTS - 1; i >= 0; i = i - 1) begin
      splice_turn = splice_turn_q + i[LIST_W-1:0];
      if (live_q[splice_turn]) begin
        splice_list = splice_turn;
        splice_live = 1'b1;
      end
    end
  end

  wire [PAGE_W-1:0] splice_page = tail_q[splice_list];
  wire [AK_BANK_W-1:0] splice_bank = splice_page[PAGE_W-1-:AK_BANK_W];
  wire splice_retire = ak_free_quarantine || !splice_live;
  // Hold a retiring free until the previous retired chain has been logged
  assign ak_free_ready = ak_ready && (splice_retire ? !log_chain_q : !req_q[splice_bank]);
  wire free_fire = ak_free_valid && ak_free_ready && !ak_free_hold;
  wire splice_fire = free_fire && !splice_retire;
  wire retire_fire = free_fire && splice_retire;

  // Keep pops out of the splice bank while a free waits, also while it is held outside, so that
  // its write waits at most for the one access already there
  wire splice_wait = ak_free_valid && !splice_retire;
  wire [AK_COUNT_W:0] chain_pages_full = ({1'b0, ak_free_count} + 3) >> AK_SLOT_W;

  // A quarantine of count zero comes from an uncorrectable descriptor. Its pages are unknown,
  // so it adds nothing to the retired count and is logged with the crossing id.
  wire chain_unknown = ak_free_count == {AK_COUNT_W{1'b0}};
  wire [DETAIL_W-1:0] chain_detail = chain_unknown ?
      {{(DETAIL_W - CID_W) {1'b0}}, ak_free_cn[CID_W-1:0]} :
      {{(DETAIL_W - PAGE_W) {1'b0}}, ak_free_head};
  wire unused_free_cn = ^ak_free_cn;
  wire [USED_W-1:0] chain_pages = chain_pages_full[USED_W-1:0];
  wire unused_pages = ^chain_pages_full[AK_COUNT_W:USED_W];

  // Choose one pop in turn
  // A list does not pop while its log slot is full, so an ECC result of the next pop never meets
  // an entry that is still waiting.
  reg [LIST_W-1:0] pop_list;
  reg pop_fire;
  reg [LISTS-1:0] pop_ok;
  reg [LIST_W-1:0] pop_turn;
  always @(*) begin
    for (i = 0; i < LISTS; i = i + 1) begin
      pop_ok[i] = ak_ready && live_q[i] && !popping_q[i] && head_q[i] != tail_q[i]
          && !(&buf_valid_q[i*SLOTS_PER_LIST+:SLOTS_PER_LIST])
          && !req_q[head_bank[i]]
          && !(splice_wait && splice_bank == head_bank[i])
          && !log_ecc_q[i] && !log_ret_q[i];
    end
    pop_list = {LIST_W{1'b0}};
    pop_fire = 1'b0;
    for (i = LISTS - 1; i >= 0; i = i - 1) begin
      pop_turn = pop_turn_q + i[LIST_W-1:0];
      if (pop_ok[pop_turn]) begin
        pop_list = pop_turn;
        pop_fire = 1'b1;
      end
    end
  end

  wire [PAGE_W-1:0] pop_page = head_q[pop_list];
  wire [AK_BANK_W-1:0] pop_bank = pop_page[PAGE_W-1-:AK_BANK_W];

  // Collect returning pops
  reg [AK_BANKS-1:0] ret_valid;
  reg [LIST_W-1:0] ret_list[0:AK_BANKS-1];
  always @(*) begin
    for (i = 0; i < AK_BANKS; i = i + 1) begin
      ret_valid[i] = ak_fl_rvalid[i] && tag_valid_q[i*READ_DELAY+READ_DELAY-1];
      ret_list[i]  = tag_list_q[(i*READ_DELAY+READ_DELAY-1)*LIST_W+:LIST_W];
    end
  end


  // Returns per list, at most one in flight each
  reg [ LISTS-1:0] list_ret;
  reg [ LISTS-1:0] list_ret_unc;
  reg [ LISTS-1:0] list_ret_corr;
  reg [PAGE_W-1:0] list_ret_link [0:LISTS-1];
  always @(*) begin
    for (j = 0; j < LISTS; j = j + 1) begin
      list_ret[j] = 1'b0;
      list_ret_unc[j] = 1'b0;
      list_ret_corr[j] = 1'b0;
      list_ret_link[j] = {PAGE_W{1'b0}};
      for (i = 0; i < AK_BANKS; i = i + 1) begin
        if (ret_valid[i] && ret_list[i] == j[LIST_W-1:0]) begin
          list_ret[j] = 1'b1;
          list_ret_unc[j] = ak_fl_unc[i];
          list_ret_corr[j] = ak_fl_corr[i];
          list_ret_link[j] = ak_fl_rdata[i*AK_REC_W+:PAGE_W];
        end
      end
    end
  end

  wire [LISTS-1:0] list_ecc = list_ret & (list_ret_corr | list_ret_unc);
  wire [LISTS-1:0] list_retire = list_ret & list_ret_unc;

  // Count each list's pages, merging a splice and a pop return of one cycle
  // Every sum comes from the registered count and the chain, and the return, which arrives late
  // from the store, only selects among them. The return must stay the outer select, because
  // synthesis moves a select of two sums that share an operand ahead of their adder.
  reg [LISTS-1:0] list_splice;
  reg [USED_W-1:0] list_count_less[0:LISTS-1];
  reg [USED_W-1:0] list_grown_kept[0:LISTS-1];
  reg [USED_W-1:0] list_grown_less[0:LISTS-1];
  reg [USED_W-1:0] list_count_next[0:LISTS-1];
  always @(*) begin
    for (j = 0; j < LISTS; j = j + 1) begin
      list_splice[j] = splice_fire && splice_list == j[LIST_W-1:0];
      list_count_less[j] = count_q[j] - 1'b1;
      list_grown_kept[j] = count_q[j] + chain_pages;
      list_grown_less[j] = list_count_less[j] + chain_pages;
      if (list_ret[j])
        list_count_next[j] = list_splice[j] ? list_grown_less[j] : list_count_less[j];
      else list_count_next[j] = list_splice[j] ? list_grown_kept[j] : count_q[j];
    end
  end

  // Count pages in use and retired pages for each set of lists that may retire in this cycle
  // The pop returns arrive late from the store, so both counts and the peak are formed for all
  // sixteen sets from registers and the chain, and the returns only select one set. A retiring
  // list keeps its count less the page that its return moves into the buffer, and a chain spliced
  // onto it in the same cycle is retired with it.
  localparam integer SETS = 1 << LISTS;
  wire rebuild_start = rebuild_pend_q && !(|popping_q) && !(|req_q) && !sweep_q;
  wire [USED_W-1:0] used_base = rebuild_start ? {USED_W{1'b0}} :
      used_q + {{(USED_W - 1) {1'b0}}, take_fire};
  wire [USED_W-1:0] retired_base = rebuild_start ? {USED_W{1'b0}} : retired_q;

  // Add the pages kept by lists 0 and 1 to the bases, and those kept by lists 2 and 3 apart
  wire [USED_W-1:0] used_low[0:3];
  wire [USED_W-1:0] retired_low[0:3];
  wire [USED_W-1:0] kept_high[0:3];
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_pair
      localparam [1:0] PAIR = g;
      wire [USED_W-1:0] kept_low = (PAIR[0] ? list_count_less[0] : {USED_W{1'b0}}) +
          (PAIR[1] ? list_count_less[1] : {USED_W{1'b0}});
      assign used_low[g] = used_base + kept_low;
      assign retired_low[g] = retired_base + kept_low;
      assign kept_high[g] = (PAIR[0] ? list_count_less[2] : {USED_W{1'b0}}) +
          (PAIR[1] ? list_count_less[3] : {USED_W{1'b0}});
    end
  endgenerate

  // Form the counts of each set and compare the new count with the peak
  // The count is compared both with and without the spliced chain taken off, so that the splice
  // only selects the result.
  wire [SETS*USED_W-1:0] set_used;
  wire [SETS*USED_W-1:0] set_retired;
  wire [SETS-1:0] set_peak;
  generate
    for (g = 0; g < SETS; g = g + 1) begin : g_set
      localparam [LISTS-1:0] SET = g;
      wire [USED_W-1:0] used_kept = used_low[SET[1:0]] + kept_high[SET[3:2]];
      wire [USED_W-1:0] retired_kept = retired_low[SET[1:0]] + kept_high[SET[3:2]];
      wire chain_kept = SET[splice_list];
      wire [USED_W-1:0] used_less = used_kept - chain_pages;
      wire chain_free = splice_fire && !chain_kept;
      assign set_used[g*USED_W+:USED_W] = chain_free ? used_less : used_kept;
      assign set_retired[g*USED_W+:USED_W] = (retire_fire || (splice_fire && chain_kept)) ?
          retired_kept + chain_pages : retired_kept;
      assign set_peak[g] = ak_peak_reset || (chain_free ? used_less > peak_q : used_kept > peak_q);
    end
  endgenerate

  // Select the set that retires
  wire [USED_W-1:0] used_next = set_used[list_retire*USED_W+:USED_W];
  wire [USED_W-1:0] retired_next = set_retired[list_retire*USED_W+:USED_W];
  wire [USED_W-1:0] peak_next = set_peak[list_retire] ? used_next : peak_q;

  // Offer one pending entry, retired chains after the lists
  reg log_sel_chain;
  reg [LIST_W-1:0] log_sel_list;
  reg log_sel_ecc;
  always @(*) begin
    ak_log_valid  = log_chain_q || (|log_ecc_q) || (|log_ret_q);
    log_sel_chain = !((|log_ecc_q) || (|log_ret_q));
    log_sel_list  = {LIST_W{1'b0}};
    log_sel_ecc   = 1'b0;
    for (j = LISTS - 1; j >= 0; j = j - 1) begin
      if (log_ecc_q[j] || log_ret_q[j]) begin
        log_sel_list = j[LIST_W-1:0];
        log_sel_ecc  = log_ecc_q[j];
      end
    end
    if (log_sel_chain) begin
      ak_log = {log_chain_detail_q, AK_SRC_WR, AK_CAUSE_RETIRED, log_chain_cn_q};
    end else if (log_sel_ecc) begin
      ak_log = {
        {(DETAIL_W - AK_BANK_W - ADDR_W) {1'b0}},
        log_page_q[log_sel_list],
        {AK_SLOT_W{1'b0}},
        AK_SRC_WR,
        log_unc_q[log_sel_list] ? CAUSE_UNC : CAUSE_CORR,
        log_cn_q[log_sel_list]
      };
    end else begin
      ak_log = {
        {(DETAIL_W - PAGE_W) {1'b0}},
        log_page_q[log_sel_list],
        AK_SRC_WR,
        AK_CAUSE_RETIRED,
        log_cn_q[log_sel_list]
      };
    end
  end
  wire log_take = ak_log_valid && ak_log_ready;

  // Bank that starts the pages of an index in its list
  function [AK_BANK_W-1:0] first_bank;
    input [IDX_W-1:0] index;
    integer n;
    begin
      first_bank = {AK_BANK_W{1'b0}};
      for (n = 0; n < LIST_BITS; n = n + 1) first_bank[n] = index[n];
    end
  endfunction

  // Link of each page in the initial lists
  // List j takes the indexes equal to j modulo the lists and, within an index, the banks from j
  // up, so the heads lie in different banks and a list never has two pages in a row in one bank.
  wire [PAGE_W-1:0] sweep_next[0:AK_BANKS-1];
  generate
    for (g = 0; g < AK_BANKS; g = g + 1) begin : g_sweep_next
      wire [IDX_W-1:0] index = sweep_addr_q[g][ADDR_W-1-:IDX_W];
      wire [AK_BANK_W-1:0] bank = g;
      wire [AK_BANK_W-1:0] next_bank = bank + 1'b1;
      assign sweep_next[g] = (next_bank == first_bank(
          index
      )) ? {next_bank, index + IDX_STEP} : {next_bank, index};
    end
  endgenerate

  // Next sweep word of each bank
  reg [AK_BANKS-1:0] sweep_load;
  reg [AK_BANKS-1:0] sweep_last;
  reg [AK_REC_W-1:0] sweep_data [0:AK_BANKS-1];
  always @(*) begin
    for (i = 0; i < AK_BANKS; i = i + 1) begin
      sweep_load[i] = sweep_q && !sweep_done_q[i] && (!req_q[i] || ak_fl_gnt[i]);
      sweep_last[i] = sweep_addr_q[i][ADDR_W-1-:IDX_W] == IDX_LAST
          && (rebuild_q || sweep_addr_q[i][AK_SLOT_W-1:0] == {AK_SLOT_W{1'b1}});
      if (sweep_addr_q[i][AK_SLOT_W-1:0] == {AK_SLOT_W{1'b0}}) begin
        sweep_data[i] = {{(AK_REC_W - PAGE_W) {1'b0}}, sweep_next[i]};
      end else begin
        sweep_data[i] = {AK_REC_W{1'b0}};
      end
    end
  end
  wire sweep_end = sweep_q && (&sweep_done_q) && !(|(req_q & ~ak_fl_gnt));

  // Move pages, lists and requests
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      live_q <= {LISTS{1'b0}};
      popping_q <= {LISTS{1'b0}};
      for (i = 0; i < LISTS; i = i + 1) begin
        head_q[i]  <= {PAGE_W{1'b0}};
        tail_q[i]  <= {PAGE_W{1'b0}};
        count_q[i] <= {USED_W{1'b0}};
      end
      pop_turn_q <= {LIST_W{1'b0}};
      splice_turn_q <= {LIST_W{1'b0}};
      take_turn_q <= {LIST_W{1'b0}};
      pick_valid_q <= 1'b0;
      pick_list_q <= {LIST_W{1'b0}};
      pick_half_q <= 1'b0;
      pick_page_q <= {PAGE_W{1'b0}};
      buf_valid_q <= {SLOTS{1'b0}};
      buf_older_q <= {LISTS{1'b0}};
      buf_low_q <= 1'b1;
      for (i = 0; i < SLOTS; i = i + 1) buf_page_q[i] <= {PAGE_W{1'b0}};
      req_q <= {AK_BANKS{1'b0}};
      we_q  <= {AK_BANKS{1'b0}};
      for (i = 0; i < AK_BANKS; i = i + 1) begin
        addr_q[i] <= {ADDR_W{1'b0}};
        wdata_q[i] <= {AK_REC_W{1'b0}};
        list_q[i] <= {LIST_W{1'b0}};
        sweep_addr_q[i] <= {ADDR_W{1'b0}};
      end
      tag_valid_q <= {(AK_BANKS * READ_DELAY) {1'b0}};
      tag_list_q <= {(AK_BANKS * READ_DELAY * LIST_W) {1'b0}};
      sweep_q <= 1'b1;
      rebuild_q <= 1'b0;
      rebuild_pend_q <= 1'b0;
      rebuild_seen_q <= 1'b0;
      sweep_done_q <= {AK_BANKS{1'b0}};
      used_q <= {USED_W{1'b0}};
      peak_q <= {USED_W{1'b0}};
      retired_q <= {USED_W{1'b0}};
      ak_rebuild_done <= 1'b0;
      ak_ecc_corr <= {LISTS{1'b0}};
      ak_ecc_unc <= {LISTS{1'b0}};
      ak_irq_retired <= 1'b0;
      log_ecc_q <= {LISTS{1'b0}};
      log_unc_q <= {LISTS{1'b0}};
      log_ret_q <= {LISTS{1'b0}};
      for (j = 0; j < LISTS; j = j + 1) begin
        log_page_q[j] <= {PAGE_W{1'b0}};
        log_cn_q[j]   <= {AK_CN_W{1'b0}};
      end
      log_chain_q <= 1'b0;
      log_chain_detail_q <= {DETAIL_W{1'b0}};
      log_chain_cn_q <= {AK_CN_W{1'b0}};
    end else begin
      ak_rebuild_done <= 1'b0;

      // Release granted requests and track reads
      for (i = 0; i < AK_BANKS; i = i + 1) begin
        if (ak_fl_gnt[i]) req_q[i] <= 1'b0;
        for (k = READ_DELAY - 1; k > 0; k = k - 1) begin
          tag_valid_q[i*READ_DELAY+k] <= tag_valid_q[i*READ_DELAY+k-1];
          tag_list_q[(i*READ_DELAY+k)*LIST_W+:LIST_W] <=
              tag_list_q[(i*READ_DELAY+k-1)*LIST_W+:LIST_W];
        end
        tag_valid_q[i*READ_DELAY] <= ak_fl_gnt[i] && req_q[i] && !we_q[i];
        tag_list_q[i*READ_DELAY*LIST_W+:LIST_W] <= list_q[i];
      end

      // Sweep every word, or word 0 of every page in a rebuild
      for (i = 0; i < AK_BANKS; i = i + 1) begin
        if (sweep_load[i]) begin
          req_q[i] <= 1'b1;
          we_q[i] <= 1'b1;
          addr_q[i] <= sweep_addr_q[i];
          wdata_q[i] <= sweep_data[i];
          if (sweep_last[i]) sweep_done_q[i] <= 1'b1;
          sweep_addr_q[i] <= rebuild_q ? sweep_addr_q[i] + (1 << AK_SLOT_W) :
              sweep_addr_q[i] + 1'b1;
        end
      end
      if (sweep_end) begin
        sweep_q <= 1'b0;
        rebuild_q <= 1'b0;
        ak_rebuild_done <= rebuild_q;
        for (j = 0; j < LISTS; j = j + 1) begin
          live_q[j]  <= (j < LISTS_USED);
          head_q[j]  <= {j[AK_BANK_W-1:0], j[IDX_W-1:0]};
          tail_q[j]  <= {j[AK_BANK_W-1:0] + BANK_LAST, IDX_LAST - IDX_STEP + 1'b1 + j[IDX_W-1:0]};
          count_q[j] <= (j < LISTS_USED) ? PAGES_OF_LIST : {USED_W{1'b0}};
        end
        pop_turn_q <= {LIST_W{1'b0}};
        splice_turn_q <= {LIST_W{1'b0}};
        take_turn_q <= {LIST_W{1'b0}};
      end

      // Start one rebuild per resync once the port is quiet. The request is a level that lasts
      // past the end of the rebuild, so only its first cycle is taken.
      rebuild_seen_q <= ak_rebuild;
      if (ak_rebuild && !rebuild_seen_q) rebuild_pend_q <= 1'b1;
      if (rebuild_start) begin
        rebuild_pend_q <= 1'b0;
        sweep_q <= 1'b1;
        rebuild_q <= 1'b1;
        sweep_done_q <= {AK_BANKS{1'b0}};
        for (i = 0; i < AK_BANKS; i = i + 1) sweep_addr_q[i] <= {ADDR_W{1'b0}};
        live_q <= {LISTS{1'b0}};
        buf_valid_q <= {SLOTS{1'b0}};
      end

      // Take the picked page for a record, and load the next pick
      if (take_fire) begin
        buf_valid_q[pick_slot] <= 1'b0;
        take_turn_q <= pick_list_q + 1'b1;
      end
      pick_valid_q <= next_first[LIST_W] && ak_ready;
      pick_list_q  <= next_list;
      pick_half_q  <= next_half;
      pick_page_q  <= next_page;

      // Note which slot of a list holds the page popped first
      for (j = 0; j < LISTS; j = j + 1) begin
        if (list_ret[j]) begin
          buf_older_q[j] <= !buf_valid_q[j*SLOTS_PER_LIST] && buf_valid_q[j*SLOTS_PER_LIST+1];
        end
      end

      // Splice a chain onto the tail of a list
      if (splice_fire) begin
        req_q[splice_bank] <= 1'b1;
        we_q[splice_bank] <= 1'b1;
        addr_q[splice_bank] <= {splice_page[IDX_W-1:0], {AK_SLOT_W{1'b0}}};
        wdata_q[splice_bank] <= {{(AK_REC_W - PAGE_W) {1'b0}}, ak_free_tail};
        tail_q[splice_list] <= ak_free_head;
        splice_turn_q <= splice_list + 1'b1;
      end

      // Issue a pop of a list head
      if (pop_fire) begin
        req_q[pop_bank] <= 1'b1;
        we_q[pop_bank] <= 1'b0;
        addr_q[pop_bank] <= {pop_page[IDX_W-1:0], {AK_SLOT_W{1'b0}}};
        list_q[pop_bank] <= pop_list;
        popping_q[pop_list] <= 1'b1;
        pop_turn_q <= pop_list + 1'b1;
      end

      // Return pops into the buffer, retiring the rest of a list at a bad link
      for (j = 0; j < LISTS; j = j + 1) begin
        if (list_ret[j]) begin
          popping_q[j] <= 1'b0;
          if (!buf_valid_q[j*SLOTS_PER_LIST]) begin
            buf_valid_q[j*SLOTS_PER_LIST] <= 1'b1;
            buf_page_q[j*SLOTS_PER_LIST]  <= head_q[j];
          end else begin
            buf_valid_q[j*SLOTS_PER_LIST+1] <= 1'b1;
            buf_page_q[j*SLOTS_PER_LIST+1]  <= head_q[j];
          end
          if (list_ret_unc[j]) begin
            live_q[j] <= 1'b0;
          end else begin
            head_q[j] <= list_ret_link[j];
          end
        end
        if (list_ret[j] && list_ret_unc[j]) count_q[j] <= {USED_W{1'b0}};
        else if (list_ret[j] || list_splice[j]) count_q[j] <= list_count_next[j];
      end

      // Send the offered entry, then collect new ones into their free slots
      if (log_take && log_sel_chain) log_chain_q <= 1'b0;
      if (log_take && !log_sel_chain && log_sel_ecc) log_ecc_q[log_sel_list] <= 1'b0;
      if (log_take && !log_sel_chain && !log_sel_ecc) log_ret_q[log_sel_list] <= 1'b0;
      if (retire_fire) begin
        log_chain_q <= 1'b1;
        log_chain_detail_q <= chain_detail;
        log_chain_cn_q <= log_cn;
      end
      for (j = 0; j < LISTS; j = j + 1) begin
        if (list_ecc[j]) begin
          log_ecc_q[j]  <= 1'b1;
          log_unc_q[j]  <= list_ret_unc[j];
          log_ret_q[j]  <= list_retire[j];
          log_page_q[j] <= head_q[j];
          log_cn_q[j]   <= log_cn;
        end
      end

      buf_low_q <= buf_count < FREE_LOW;
      used_q <= used_next;
      peak_q <= peak_next;
      retired_q <= retired_next;
      ak_ecc_corr <= list_ret & list_ret_corr;
      ak_ecc_unc <= list_ret & list_ret_unc;
      ak_irq_retired <= retire_fire || (|list_retire);
    end
  end

endmodule
