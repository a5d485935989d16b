// Store subsystem checker
module ak_store_harness_sva #(
    parameter integer PAGES = 8,
    parameter integer CN_W = 10,
    parameter integer CID_W = 8,
    parameter integer QUEUE_DEPTH = 32,
    parameter integer LAG_MAX = CN_W > 7 ? (1 << (CN_W - 1)) - 64 : 1 << (CN_W - 2)
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_strobe,
    input logic [CN_W-1:0] ak_cn,
    input logic [CN_W-1:0] ak_wr_cn,
    input logic [4:0] ak_cfg_window,
    input logic [7:0] ak_cfg_starve,
    input logic ak_com_valid,
    input logic ak_com_ready,
    input logic ak_com_hit_valid,
    input logic [69:0] ak_com_hit,
    input logic ak_com_tick_valid,
    input logic [11:0] ak_com_tick_cn,
    input logic [3:0] ak_wrq_req,
    input logic [3:0] ak_wrq_we,
    input logic [4*$clog2(PAGES)-1:0] ak_wrq_addr,
    input logic [4*64-1:0] ak_wrq_wdata,
    input logic [3:0] ak_wrq_gnt,
    input logic [3:0] ak_fl_req,
    input logic [3:0] ak_fl_we,
    input logic [4*$clog2(PAGES)-1:0] ak_fl_addr,
    input logic [4*64-1:0] ak_fl_wdata,
    input logic [3:0] ak_fl_gnt,
    input logic [3:0] ak_fl_rvalid,
    input logic [4*64-1:0] ak_fl_rdata,
    input logic [3:0] ak_zrd_req,
    input logic [4*$clog2(PAGES)-1:0] ak_zrd_addr,
    input logic [3:0] ak_zrd_gnt,
    input logic [3:0] ak_l1_req,
    input logic [4*$clog2(PAGES)-1:0] ak_l1_addr,
    input logic [3:0] ak_l1_gnt,
    input logic ak_desc_valid,
    input logic ak_desc_ready,
    input logic [63:0] ak_desc,
    input logic [CN_W-1:0] ak_desc_cn,
    input logic ak_wr_closed_valid,
    input logic [CN_W-1:0] ak_wr_closed_cn,
    input logic ak_l1_free_valid,
    input logic ak_l1_free_ready,
    input logic [$clog2(PAGES)-1:0] ak_l1_free_head,
    input logic [$clog2(PAGES)-1:0] ak_l1_free_tail,
    input logic ak_l1_free_quarantine,
    input logic [CN_W-1:0] ak_l1_free_cn,
    input logic [13:0] ak_l1_free_count,
    input logic ak_l1a_valid,
    input logic [CID_W-1:0] ak_l1a_crossing,
    input logic ak_ro_tvalid,
    input logic ak_ro_tready,
    input logic [63:0] ak_ro_tdata,
    input logic ak_ro_tlast,
    input logic [$clog2(PAGES):0] ak_store_used
);

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer ADDR_W = PAGE_W;
  localparam integer IDX_W = PAGE_W - 2;
  localparam integer PER_BANK = PAGES / 4;
  localparam integer BANKS = 4;
  localparam integer LISTS = 4;
  localparam integer CNS = 1 << CN_W;
  localparam integer SLOTS = 4;
  localparam integer ENT_W = $clog2(QUEUE_DEPTH);
  localparam integer OVF_W = 16;
  localparam integer SPL_W = $clog2(PAGES);
  localparam integer RECORDS_MAX = SLOTS * PAGES;

  // Readout latency of the interface reference: a fixed part and STARVE_LIMIT + 1 per record
  localparam integer EVENT_FIXED = 96;

  localparam logic [2:0] PG_FREE = 3'd0;
  localparam logic [2:0] PG_BUF = 3'd1;
  localparam logic [2:0] PG_OPEN = 3'd2;
  localparam logic [2:0] PG_CLOSED = 3'd3;
  localparam logic [2:0] PG_SPLICE = 3'd4;
  localparam logic [2:0] PG_RETIRED = 3'd5;

  localparam integer FLAG_FULL = 7;
  localparam integer FLAG_TRIG_OVERFLOW = 10;

  // Page ownership state

  logic [2:0] pst_q[PAGES];
  logic [PAGE_W-1:0] link_q[PAGES];
  logic [SLOTS-1:0] slot_q[PAGES];
  logic [CN_W-1:0] owner_q[PAGES];
  logic [PAGE_W-1:0] lhead_q[LISTS];
  logic [PAGE_W-1:0] ltail_q[LISTS];
  logic [LISTS-1:0] llive_q;
  logic [PAGES-1:0] spl_mask_q[PAGES];
  logic [PAGE_W-1:0] spl_head_q[PAGES];
  logic [PAGE_W-1:0] spl_tail_q[PAGES];
  logic [PAGES-1:0] spl_valid_q;
  logic [2:0] pop_valid_q[BANKS];
  logic [PAGE_W-1:0] pop_link_q[BANKS][3];

  logic [2:0] pst_d[PAGES];
  logic [PAGE_W-1:0] link_d[PAGES];
  logic [SLOTS-1:0] slot_d[PAGES];
  logic [CN_W-1:0] owner_d[PAGES];
  logic [PAGE_W-1:0] lhead_d[LISTS];
  logic [PAGE_W-1:0] ltail_d[LISTS];
  logic [PAGES-1:0] spl_mask_d;
  logic [PAGES-1:0] spl_valid_d;
  logic spl_push;
  logic [SPL_W-1:0] spl_slot;
  logic popped_q;
  logic [BANKS-1:0] pop_fire;
  logic [PAGE_W-1:0] pop_link[BANKS];

  logic err_sweep;
  logic err_pop;
  logic err_write;
  logic err_close;
  logic err_free;
  logic err_splice;
  logic err_read;
  logic err_lists;
  logic err_pop_data;
  logic err_used;

  // Layout that the sweep builds: list j holds the pages of index j mod 4, by index, and within an
  // index the banks from j mod 4 up
  function automatic logic [PAGE_W-1:0] page_of(input integer bank, input integer index);
    page_of = PAGE_W'((bank << IDX_W) | index);
  endfunction

  function automatic integer first_bank(input integer index);
    first_bank = index % LISTS;
  endfunction

  function automatic integer last_bank(input integer index);
    last_bank = (first_bank(index) + BANKS - 1) % BANKS;
  endfunction

  function automatic logic [PAGE_W-1:0] sweep_link(input integer page);
    integer bank;
    integer index;
    bank = page >> IDX_W;
    index = page % PER_BANK;
    if (bank != last_bank(index)) sweep_link = page_of((bank + 1) % BANKS, index);
    else if (index + LISTS < PER_BANK) sweep_link = page_of(first_bank(index), index + LISTS);
    else sweep_link = PAGE_W'(page);
  endfunction

  function automatic logic sweep_tail(input integer page);
    sweep_tail = (page >> IDX_W) == last_bank(page % PER_BANK) && (page % PER_BANK) + LISTS >= PER_BANK;
  endfunction

  // The same rules on a page number in bit fields, which a proof unrolls without dividers
  function automatic logic [PAGE_W-1:0] sweep_link_of(input logic [PAGE_W-1:0] page);
    logic [IDX_W+2:0] index;
    index = (IDX_W + 3)'(page[IDX_W-1:0]);
    if (page[PAGE_W-1-:2] != 2'(BANKS - 1)) sweep_link_of = {page[PAGE_W-1-:2] + 2'd1, page[IDX_W-1:0]};
    else if (index + (IDX_W + 3)'(LISTS) < (IDX_W + 3)'(PER_BANK)) sweep_link_of = {2'd0, IDX_W'(index + (IDX_W + 3)'(LISTS))};
    else sweep_link_of = page;
  endfunction

  function automatic logic sweep_tail_of(input logic [PAGE_W-1:0] page);
    sweep_tail_of = page[PAGE_W-1-:2] == 2'(BANKS - 1)
        && (IDX_W + 3)'(page[IDX_W-1:0]) + (IDX_W + 3)'(LISTS) >= (IDX_W + 3)'(PER_BANK);
  endfunction

  function automatic logic [PAGE_W-1:0] list_tail(input integer list);
    integer index;
    index = list;
    while (index + LISTS < PER_BANK) index = index + LISTS;
    list_tail = page_of(last_bank(index), index);
  endfunction

  // Apply this cycle's moves: sweep and splice writes, pops, record writes, close, free
  always_comb begin
    logic [PAGE_W-1:0] p;
    logic [1:0] slot;
    logic [13:0] count;
    logic [PAGE_W-1:0] q;
    logic found;
    logic [SPL_W-1:0] e;
    integer pages;
    p = '0;
    slot = '0;
    count = '0;
    q = '0;
    found = 1'b0;
    e = '0;
    pages = 0;
    for (int i = 0; i < PAGES; i++) begin
      pst_d[i] = pst_q[i];
      link_d[i] = link_q[i];
      slot_d[i] = slot_q[i];
      owner_d[i] = owner_q[i];
    end
    for (int j = 0; j < LISTS; j++) begin
      lhead_d[j] = lhead_q[j];
      ltail_d[j] = ltail_q[j];
    end
    err_sweep = 1'b0;
    err_pop = 1'b0;
    err_write = 1'b0;
    err_close = 1'b0;
    err_free = 1'b0;
    err_splice = 1'b0;
    err_read = 1'b0;
    spl_push = 1'b0;
    spl_valid_d = spl_valid_q;
    spl_slot = '0;
    spl_mask_d = '0;
    pop_fire = '0;
    for (int b = 0; b < BANKS; b++) pop_link[b] = '0;

    // Free-list writes: the sweep before any free, a splice onto a list tail after
    for (int b = 0; b < BANKS; b++) begin
      if (ak_fl_req[b] && ak_fl_gnt[b] && ak_fl_we[b]) begin
        p = PAGE_W'((b << IDX_W) | (ak_fl_addr[b*ADDR_W+:ADDR_W] >> 2));
        slot = ak_fl_addr[b*ADDR_W+:2];
        if (!popped_q) begin
          if (slot == 2'd0 && !sweep_tail_of(p) && ak_fl_wdata[b*64+:PAGE_W] != sweep_link_of(p))
            err_sweep = 1'b1;
        end else begin
          // Frees may be spliced out of order, so match the chain by its tail
          found = 1'b0;
          e = '0;
          for (int i = 0; i < PAGES; i++) begin
            if (spl_valid_d[i] && spl_tail_q[i] == ak_fl_wdata[b*64+:PAGE_W] && !found) begin
              found = 1'b1;
              e = SPL_W'(i);
            end
          end
          if (!found) err_splice = 1'b1;
          spl_valid_d[e] = 1'b0;
          found = 1'b0;
          for (int j = 0; j < LISTS; j++) begin
            if (llive_q[j] && ltail_d[j] == p && !found) begin
              found = 1'b1;
              ltail_d[j] = spl_head_q[e];
            end
          end
          if (!found || slot != 2'd0 || pst_d[p] != PG_FREE) err_splice = 1'b1;
          link_d[p] = ak_fl_wdata[b*64+:PAGE_W];
          for (int i = 0; i < PAGES; i++) if (spl_mask_q[e][i]) pst_d[i] = PG_FREE;
        end
      end
    end

    // Pops: word 0 of a list head that is not the list's last page
    for (int b = 0; b < BANKS; b++) begin
      if (ak_fl_req[b] && ak_fl_gnt[b] && !ak_fl_we[b]) begin
        p = PAGE_W'((b << IDX_W) | (ak_fl_addr[b*ADDR_W+:ADDR_W] >> 2));
        slot = ak_fl_addr[b*ADDR_W+:2];
        found = 1'b0;
        for (int j = 0; j < LISTS; j++) begin
          if (llive_q[j] && lhead_d[j] == p && ltail_d[j] != p && !found) begin
            found = 1'b1;
            lhead_d[j] = link_d[p];
          end
        end
        if (!found || slot != 2'd0 || pst_d[p] != PG_FREE) err_pop = 1'b1;
        pst_d[p] = PG_BUF;
        pop_fire[b] = 1'b1;
        pop_link[b] = link_d[p];
      end
    end

    // Record writes: slot 0 takes a buffered page, later slots follow in order with one link
    for (int b = 0; b < BANKS; b++) begin
      if (ak_wrq_req[b] && ak_wrq_gnt[b]) begin
        p = PAGE_W'((b << IDX_W) | (ak_wrq_addr[b*ADDR_W+:ADDR_W] >> 2));
        slot = ak_wrq_addr[b*ADDR_W+:2];
        if (!ak_wrq_we[b]) err_write = 1'b1;
        if (slot == 2'd0) begin
          if (pst_d[p] != PG_BUF) err_write = 1'b1;
          pst_d[p] = PG_OPEN;
          link_d[p] = ak_wrq_wdata[b*64+:PAGE_W];
          slot_d[p] = 4'b0001;
        end else begin
          if (pst_d[p] != PG_OPEN || !slot_d[p][slot-1] || slot_d[p][slot]
              || ak_wrq_wdata[b*64+:PAGE_W] != link_d[p])
            err_write = 1'b1;
          slot_d[p][slot] = 1'b1;
        end
      end
    end

    // Close: the descriptor names a chain of open pages, full except the tail
    if (ak_desc_valid && ak_desc_ready) begin
      count = ak_desc[36+:14];
      if (count != 0) begin
        pages = int'((15'(count) + 15'd3) >> 2);
        q = ak_desc[12+:PAGE_W];
        if (pages > PAGES) err_close = 1'b1;
        if (ak_desc[24+:PAGE_W] != ((pages > 1) ? link_d[q] : q)) err_close = 1'b1;
        for (int k = 0; k < PAGES; k++) begin
          if (k < pages) begin
            if (pst_d[q] != PG_OPEN) err_close = 1'b1;
            if (k == 0) begin
              if (slot_d[q] != 4'((5'd2 << 2'(count - 14'd1)) - 5'd1)) err_close = 1'b1;
            end else if (slot_d[q] != 4'b1111) begin
              err_close = 1'b1;
            end
            pst_d[q] = PG_CLOSED;
            owner_d[q] = ak_desc_cn;
            if (k == pages - 1) begin
              if (q != ak_desc[0+:PAGE_W]) err_close = 1'b1;
            end else begin
              q = link_d[q];
            end
          end
        end
      end
    end

    // Free: a closed chain of the named crossing, spliced later or retired now. A
    // command of count zero only marks a descriptor expired and moves no page.
    if (ak_l1_free_valid && ak_l1_free_ready && ak_l1_free_count != 0) begin
      count = ak_l1_free_count;
      pages = int'((15'(count) + 15'd3) >> 2);
      q = ak_l1_free_tail;
      for (int k = 0; k < PAGES; k++) begin
        if (k < pages) begin
          if (pst_d[q] != PG_CLOSED || owner_d[q] != ak_l1_free_cn) err_free = 1'b1;
          pst_d[q] = ak_l1_free_quarantine ? PG_RETIRED : PG_SPLICE;
          spl_mask_d[q] = 1'b1;
          if (k == pages - 1) begin
            if (q != ak_l1_free_head) err_free = 1'b1;
          end else begin
            q = link_d[q];
          end
        end
      end
      if (pages > PAGES) err_free = 1'b1;
      spl_push = !ak_l1_free_quarantine;
      found = 1'b0;
      for (int i = 0; i < PAGES; i++) begin
        if (!spl_valid_d[i] && !found) begin
          found = 1'b1;
          spl_slot = SPL_W'(i);
        end
      end
      if (spl_push) spl_valid_d[spl_slot] = 1'b1;
    end

    // Readers: the zone reader reads closed chains, the trigger unit any chain
    for (int b = 0; b < BANKS; b++) begin
      if (ak_zrd_req[b] && ak_zrd_gnt[b]) begin
        p = PAGE_W'((b << IDX_W) | (ak_zrd_addr[b*ADDR_W+:ADDR_W] >> 2));
        if (pst_q[p] != PG_CLOSED) err_read = 1'b1;
      end
      if (ak_l1_req[b] && ak_l1_gnt[b]) begin
        p = PAGE_W'((b << IDX_W) | (ak_l1_addr[b*ADDR_W+:ADDR_W] >> 2));
        if (pst_q[p] != PG_CLOSED && pst_q[p] != PG_OPEN) err_read = 1'b1;
      end
    end
  end

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int i = 0; i < PAGES; i++) begin
        pst_q[i] <= PG_FREE;
        link_q[i] <= sweep_link(i);
        slot_q[i] <= '0;
        owner_q[i] <= '0;
        spl_mask_q[i] <= '0;
        spl_head_q[i] <= '0;
        spl_tail_q[i] <= '0;
      end
      for (int j = 0; j < LISTS; j++) begin
        lhead_q[j] <= page_of(first_bank(j % PER_BANK), j % PER_BANK);
        ltail_q[j] <= list_tail(j);
        llive_q[j] <= j < PER_BANK;
      end
      spl_valid_q <= '0;
      popped_q <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        pop_valid_q[b] <= '0;
        for (int s = 0; s < 3; s++) pop_link_q[b][s] <= '0;
      end
    end else begin
      for (int i = 0; i < PAGES; i++) begin
        pst_q[i] <= pst_d[i];
        link_q[i] <= link_d[i];
        slot_q[i] <= slot_d[i];
        owner_q[i] <= owner_d[i];
      end
      for (int j = 0; j < LISTS; j++) begin
        lhead_q[j] <= lhead_d[j];
        ltail_q[j] <= ltail_d[j];
      end
      // Hold the live lists explicitly. Yosys with read_slang loses a register that only its
      // reset branch writes, and the proofs would then see no live list.
      llive_q <= llive_q;
      spl_valid_q <= spl_valid_d;
      if (spl_push) begin
        spl_mask_q[spl_slot] <= spl_mask_d;
        spl_head_q[spl_slot] <= ak_l1_free_head;
        spl_tail_q[spl_slot] <= ak_l1_free_tail;
      end
      if (|pop_fire) popped_q <= 1'b1;
      for (int b = 0; b < BANKS; b++) begin
        pop_valid_q[b] <= {pop_valid_q[b][1:0], pop_fire[b]};
        pop_link_q[b][0] <= pop_link[b];
        pop_link_q[b][1] <= pop_link_q[b][0];
        pop_link_q[b][2] <= pop_link_q[b][1];
      end
    end
  end

  // Pop data returns 3 cycles after the grant and names the next page of the list
  always_comb begin
    err_pop_data = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (pop_valid_q[b][2] && (!ak_fl_rvalid[b] || ak_fl_rdata[b*64+:PAGE_W] != pop_link_q[b][2]))
        err_pop_data = 1'b1;
    end
  end

  // Every free page is on exactly one list walk, and every page on a walk is free
  logic [3:0] visits[PAGES];
  integer used_min;
  integer used_max;
  always_comb begin
    logic [PAGE_W-1:0] q;
    logic done;
    q = '0;
    done = 1'b0;
    err_lists = 1'b0;
    for (int i = 0; i < PAGES; i++) visits[i] = '0;
    for (int j = 0; j < LISTS; j++) begin
      if (llive_q[j]) begin
        q = lhead_q[j];
        done = 1'b0;
        for (int k = 0; k < PAGES; k++) begin
          if (!done) begin
            visits[q] = visits[q] + 1'b1;
            if (q == ltail_q[j]) done = 1'b1;
            else q = link_q[q];
          end
        end
        if (!done) err_lists = 1'b1;
      end
    end
    used_min = 0;
    used_max = 0;
    for (int i = 0; i < PAGES; i++) begin
      if ((pst_q[i] == PG_FREE) != (visits[i] == 4'd1) || visits[i] > 4'd1) err_lists = 1'b1;
      if (pst_q[i] != PG_FREE) used_max = used_max + 1;
      if (pst_q[i] == PG_OPEN || pst_q[i] == PG_CLOSED || pst_q[i] == PG_RETIRED) used_min = used_min + 1;
    end
  end

  // Pages in use counts every page outside the lists and the buffer. A page leaves the buffer
  // inside the writer before its first record write and a freed chain joins its list inside
  // the writer, so only those pages may be counted either way.
  assign err_used = int'(ak_store_used) < used_min || int'(ak_store_used) > used_max;

  // Accepts as the trigger unit's held entries, each with a count of the accepts that overflowed
  // onto it. Events answer accepts in arrival order, so the expected event number is the count of
  // answered accepts.

  logic [CID_W-1:0] ent_id_q[QUEUE_DEPTH];
  logic [CN_W-1:0] ent_cn_a_q[QUEUE_DEPTH];
  logic [CN_W-1:0] ent_cn_b_q[QUEUE_DEPTH];
  logic [OVF_W-1:0] ent_ovf_q[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] ent_ready_a_q;
  logic [QUEUE_DEPTH-1:0] ent_ready_b_q;
  logic [ENT_W:0] held_q;
  logic [ENT_W-1:0] ent_rd_q;
  logic [ENT_W-1:0] ent_wr_q;
  logic [OVF_W-1:0] ovf_due_q;
  logic [7:0] answer_num_q;
  logic answer_ovf_q;
  logic [CNS-1:0] closed_q;
  logic in_event_q;
  integer bound_q;
  integer bound_max_q;
  integer records_q;
  integer margin_min_q;

  function automatic logic [CN_W-1:0] extend(input logic [CID_W-1:0] id, input logic [CN_W-1:0] cn);
    logic [CN_W-1:0] n;
    n = {cn[CN_W-1:CID_W], id};
    if (id > cn[CID_W-1:0]) n = n - CN_W'(1 << CID_W);
    extend = n;
  endfunction

  wire ro_fire = ak_ro_tvalid && ak_ro_tready;
  wire hdr_fire = ro_fire && !in_event_q;
  wire trl_fire = ro_fire && ak_ro_tlast;
  wire [CID_W-1:0] hdr_cid = ak_ro_tdata[50+:CID_W];
  wire hdr_cid_high = |(ak_ro_tdata[59:50] >> CID_W);
  wire [7:0] hdr_num = ak_ro_tdata[19:12];
  wire hdr_ovf_flag = ak_ro_tdata[20+FLAG_TRIG_OVERFLOW];
  wire hdr_ovf = hdr_ovf_flag && ak_ro_tdata[36+:14] == 14'd0 && hdr_cid == {CID_W{1'b1}};
  wire [CN_W-1:0] cn_next = ak_cn + CN_W'(ak_strobe);
  wire [CN_W-1:0] acc_cn_a = extend(ak_l1a_crossing, ak_cn);
  wire [CN_W-1:0] acc_cn_b = extend(ak_l1a_crossing, cn_next);
  wire [ENT_W-1:0] ent_newest = ent_wr_q - ENT_W'(1);

  // Count an accept against the entries held in the cycle after it arrives, when an entry whose
  // trailer is sent in that cycle is already free, as the interface reference states
  logic acc_valid_q;
  logic [CID_W-1:0] acc_id_q;
  logic [CN_W-1:0] acc_cn_a_q;
  logic [CN_W-1:0] acc_cn_b_q;
  wire entry_leaves = trl_fire && !answer_ovf_q && held_q != 0;
  wire [ENT_W:0] held_after = held_q - (ENT_W + 1)'(entry_leaves);
  wire acc_overflow = acc_valid_q && held_after == (ENT_W + 1)'(QUEUE_DEPTH);

  // An accept also takes no entry while the writer lags by LAG_MAX crossings or more in the
  // cycle after it arrives. It is counted on the newest held entry, or with none held it is
  // answered next. The lag is followed from the steps of both counters, without wrapping.
  logic [CN_W-1:0] lag_cn_prev_q;
  logic [CN_W-1:0] lag_wr_prev_q;
  integer lag_q;
  wire [CN_W-1:0] lag_cn_step = ak_cn - lag_cn_prev_q;
  wire [CN_W-1:0] lag_wr_step = ak_wr_cn - lag_wr_prev_q;
  wire integer lag_now = lag_q + int'(lag_cn_step) - int'(lag_wr_step);
  wire acc_refused = acc_valid_q && !acc_overflow && lag_now >= LAG_MAX;
  wire acc_counted = acc_overflow || (acc_refused && held_after != 0);
  wire acc_orphan = acc_refused && held_after == 0;

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      lag_cn_prev_q <= '0;
      lag_wr_prev_q <= '0;
      lag_q <= 0;
    end else begin
      lag_cn_prev_q <= ak_cn;
      lag_wr_prev_q <= ak_wr_cn;
      lag_q <= lag_now;
    end
  end
  wire answer_due = ovf_due_q != 0 || held_q != 0;
  wire head_armed = ovf_due_q != 0 || (held_q != 0 && ent_ready_a_q[ent_rd_q] && ent_ready_b_q[ent_rd_q]);

  // Bound of the event under way from its records so far, and of any event
  wire integer starve = int'(ak_cfg_starve);
  wire integer event_bound = EVENT_FIXED + (starve + 1) * records_q;
  wire integer event_bound_max = EVENT_FIXED + (starve + 1) * RECORDS_MAX;

  logic err_order;
  logic err_capacity;
  logic err_bound;
  always_comb begin
    err_order = 1'b0;
    if (hdr_fire) begin
      if (!answer_due || ak_ro_tdata[63:60] != 4'hE || hdr_cid_high || hdr_num != answer_num_q)
        err_order = 1'b1;
      else if (ovf_due_q != 0 && !hdr_ovf)
        err_order = 1'b1;
      else if (ovf_due_q == 0 && (hdr_cid != ent_id_q[ent_rd_q] || hdr_ovf_flag))
        err_order = 1'b1;
    end
    err_capacity = (acc_counted && ent_ovf_q[ent_newest] == {OVF_W{1'b1}})
        || (acc_orphan && ovf_due_q == {OVF_W{1'b1}});
    err_bound = (trl_fire && bound_q > event_bound) || bound_q > event_bound_max;
  end

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      held_q <= '0;
      acc_valid_q <= 1'b0;
      acc_id_q <= '0;
      acc_cn_a_q <= '0;
      acc_cn_b_q <= '0;
      ent_rd_q <= '0;
      ent_wr_q <= '0;
      ovf_due_q <= '0;
      answer_num_q <= '0;
      answer_ovf_q <= 1'b0;
      ent_ready_a_q <= '0;
      ent_ready_b_q <= '0;
      closed_q <= {{(CNS - 1) {1'b1}}, 1'b0};
      in_event_q <= 1'b0;
      bound_q <= 0;
      bound_max_q <= 0;
      records_q <= 0;
      margin_min_q <= EVENT_FIXED;
    end else begin
      logic [QUEUE_DEPTH-1:0] ready_a;
      logic [QUEUE_DEPTH-1:0] ready_b;
      ready_a = ent_ready_a_q;
      ready_b = ent_ready_b_q;

      // Crossing n is open from the strobe that starts it until the writer closes it
      if (ak_strobe) closed_q[cn_next] <= 1'b0;
      if (ak_wr_closed_valid) begin
        closed_q[ak_wr_closed_cn] <= 1'b1;
        for (int e = 0; e < QUEUE_DEPTH; e++) begin
          if (ent_cn_a_q[e] == ak_wr_closed_cn) ready_a[e] = 1'b1;
          if (ent_cn_b_q[e] == ak_wr_closed_cn) ready_b[e] = 1'b1;
        end
      end

      // Take an entry, or count the accept on the newest entry
      acc_valid_q <= ak_l1a_valid;
      acc_id_q <= ak_l1a_crossing;
      acc_cn_a_q <= acc_cn_a;
      acc_cn_b_q <= acc_cn_b;
      if (acc_counted) begin
        ent_ovf_q[ent_newest] <= ent_ovf_q[ent_newest] + OVF_W'(1);
      end else if (acc_valid_q && !acc_orphan) begin
        ent_id_q[ent_wr_q] <= acc_id_q;
        ent_cn_a_q[ent_wr_q] <= acc_cn_a_q;
        ent_cn_b_q[ent_wr_q] <= acc_cn_b_q;
        ent_ovf_q[ent_wr_q] <= '0;
        ready_a[ent_wr_q] = closed_q[acc_cn_a_q] || (ak_wr_closed_valid && ak_wr_closed_cn == acc_cn_a_q);
        ready_b[ent_wr_q] = closed_q[acc_cn_b_q] || (ak_wr_closed_valid && ak_wr_closed_cn == acc_cn_b_q);
        ent_wr_q <= ent_wr_q + ENT_W'(1);
      end
      ent_ready_a_q <= ready_a;
      ent_ready_b_q <= ready_b;

      // Answer: the overflows of the entry just released, then the oldest held entry
      if (hdr_fire) begin
        answer_num_q <= answer_num_q + 8'd1;
        answer_ovf_q <= ovf_due_q != 0;
      end
      if (entry_leaves) begin
        ovf_due_q <= ent_ovf_q[ent_rd_q] + OVF_W'(acc_orphan);
        ent_rd_q <= ent_rd_q + ENT_W'(1);
      end else if (trl_fire && answer_ovf_q && ovf_due_q != 0) begin
        ovf_due_q <= ovf_due_q - OVF_W'(1) + OVF_W'(acc_orphan);
      end else if (acc_orphan) begin
        ovf_due_q <= ovf_due_q + OVF_W'(1);
      end
      held_q <= held_q + (ENT_W + 1)'(acc_valid_q && !acc_counted && !acc_orphan) - (ENT_W + 1)'(entry_leaves);
      if (ro_fire) in_event_q <= !ak_ro_tlast;

      // Count ready cycles of the sink while the oldest accept can be answered
      if (trl_fire || !head_armed) bound_q <= 0;
      else if (ak_ro_tready) bound_q <= bound_q + 1;
      if (bound_q > bound_max_q) bound_max_q <= bound_q;
      if (trl_fire) records_q <= 0;
      else if (ro_fire && in_event_q) records_q <= records_q + 1;
      if (trl_fire && event_bound - bound_q < margin_min_q) margin_min_q <= event_bound - bound_q;
    end
  end

  // On-time hits per crossing, judged in stream order: cluster first, then the tick

  logic [CNS-1:0] open_q;
  logic [13:0] ontime_q[CNS];
  wire com_fire = ak_com_valid && ak_com_ready;
  wire [CN_W-1:0] hit_cn = ak_com_hit[CN_W-1:0];
  wire [CN_W-1:0] tick_cn = ak_com_tick_cn[CN_W-1:0];
  wire [CN_W-1:0] cut_cn = tick_cn - CN_W'(ak_cfg_window) - CN_W'(1);
  wire [13:0] desc_count = ak_desc[36+:14];
  wire desc_full = ak_desc[50+FLAG_FULL];

  logic err_late;
  always_comb begin
    err_late = 1'b0;
    if (ak_desc_valid && ak_desc_ready) begin
      if (desc_count > ontime_q[ak_desc_cn]) err_late = 1'b1;
      if (!desc_full && desc_count != ontime_q[ak_desc_cn]) err_late = 1'b1;
    end
  end

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      open_q <= {{(CNS - 1) {1'b0}}, 1'b1};
      for (int n = 0; n < CNS; n++) ontime_q[n] <= '0;
    end else begin
      logic [CNS-1:0] open;
      open = open_q;
      if (com_fire && ak_com_hit_valid && open[hit_cn]) ontime_q[hit_cn] <= ontime_q[hit_cn] + 14'd1;
      if (com_fire && ak_com_tick_valid) begin
        open[cut_cn] = 1'b0;
        open[tick_cn] = 1'b1;
        ontime_q[tick_cn] <= '0;
      end
      if (ak_wr_closed_valid) open[ak_wr_closed_cn] = 1'b0;
      open_q <= open;
    end
  end

  // Properties in the one-expression form that the proofs take

  a_own_sweep :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_sweep)
  else $error("harness: sweep writes a link that breaks the initial free lists");

  a_own_pop :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_pop)
  else $error("harness: pop of a page that is not the head of a list with a page to spare");

  a_own_pop_data :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_pop_data)
  else $error("harness: pop returned a link other than the next page of the list");

  a_own_write :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_write)
  else $error("harness: record write to a page that is neither buffered nor the open tail");

  a_own_close :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_close)
  else $error("harness: descriptor of crossing %0d does not name a chain of its open pages", ak_desc_cn);

  a_own_free :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_free)
  else $error("harness: free of crossing %0d names pages that are not its closed chain", ak_l1_free_cn);

  a_own_splice :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_splice)
  else $error("harness: splice write does not join a freed chain to a list tail");

  a_own_read :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_read)
  else $error("harness: reader reads a page outside every chain");

  a_own_lists :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_lists)
  else $error("harness: a free page is on no list or on two, or a list holds a page in use");

  a_own_used :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_used)
  else $error("harness: STORE_USED %0d, pages in use between %0d and %0d", ak_store_used, used_min,
              used_max);

  a_event_order :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_order)
  else $error("harness: event header %h does not answer accept %0d (%s)", ak_ro_tdata, answer_num_q,
              ovf_due_q != 0 ? "trigger overflow" : "held entry");

  a_accept_capacity :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_capacity)
  else $error("harness: more than %0d accepts overflowed onto one entry, checker too small", {OVF_W{1'b1}});

  a_event_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_bound)
  else $error("harness: event for accept %0d with %0d records open for %0d ready cycles, bound %0d",
              answer_num_q, records_q, bound_q, trl_fire ? event_bound : event_bound_max);

  a_no_late_store :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_late)
  else $error("harness: crossing %0d stores %0d records, %0d hits were on time", ak_desc_cn,
              desc_count, ontime_q[ak_desc_cn]);

  // Sequence forms for simulation

`ifndef FORMAL
  for (genvar b = 0; b < BANKS; b++) begin : g_pop_seq
    a_pop_return :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) pop_fire[b] |-> ##3 ak_fl_rvalid[b])
    else $error("harness: pop in bank %0d returned no data 3 cycles after its grant", b);
  end

  a_desc_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_desc_valid && !ak_desc_ready |=> ak_desc_valid && $stable(ak_desc) && $stable(ak_desc_cn))
  else $error("harness: descriptor changed before the zone reader took it");

  a_free_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_l1_free_valid && !ak_l1_free_ready |=> ak_l1_free_valid && $stable(ak_l1_free_head)
      && $stable(ak_l1_free_tail) && $stable(ak_l1_free_count) && $stable(ak_l1_free_cn))
  else $error("harness: free command changed before the writer took it");

  a_header_answers :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      hdr_fire |-> answer_due && hdr_num == answer_num_q)
  else $error("harness: event %0d without an accept waiting for it", hdr_num);

  a_closed_once :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_wr_closed_valid |-> !closed_q[ak_wr_closed_cn])
  else $error("harness: crossing %0d closed twice", ak_wr_closed_cn);
`endif

endmodule

bind ak_store_harness ak_store_harness_sva #(
    .PAGES(PAGES),
    .CN_W (CN_W),
    .CID_W(CID_W),
    .QUEUE_DEPTH(L1_QUEUE_DEPTH)
) u_ak_store_harness_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_strobe(ak_strobe),
    .ak_cn(ak_cn),
    .ak_wr_cn(ak_wr_cn),
    .ak_cfg_window(ak_cfg_window),
    .ak_cfg_starve(ak_cfg_starve),
    .ak_com_valid(ak_com_valid),
    .ak_com_ready(ak_com_ready),
    .ak_com_hit_valid(ak_com_hit_valid),
    .ak_com_hit(ak_com_hit),
    .ak_com_tick_valid(ak_com_tick_valid),
    .ak_com_tick_cn(ak_com_tick_cn),
    .ak_wrq_req(ak_wrq_req),
    .ak_wrq_we(ak_wrq_we),
    .ak_wrq_addr(ak_wrq_addr),
    .ak_wrq_wdata(ak_wrq_wdata),
    .ak_wrq_gnt(ak_wrq_gnt),
    .ak_fl_req(ak_fl_req),
    .ak_fl_we(ak_fl_we),
    .ak_fl_addr(ak_fl_addr),
    .ak_fl_wdata(ak_fl_wdata),
    .ak_fl_gnt(ak_fl_gnt),
    .ak_fl_rvalid(ak_fl_rvalid),
    .ak_fl_rdata(ak_fl_rdata),
    .ak_zrd_req(ak_zrd_req),
    .ak_zrd_addr(ak_zrd_addr),
    .ak_zrd_gnt(ak_zrd_gnt),
    .ak_l1_req(ak_l1_req),
    .ak_l1_addr(ak_l1_addr),
    .ak_l1_gnt(ak_l1_gnt),
    .ak_desc_valid(ak_desc_valid),
    .ak_desc_ready(ak_desc_ready),
    .ak_desc(ak_desc),
    .ak_desc_cn(ak_desc_cn),
    .ak_wr_closed_valid(ak_wr_closed_valid),
    .ak_wr_closed_cn(ak_wr_closed_cn),
    .ak_l1_free_valid(ak_l1_free_valid),
    .ak_l1_free_ready(ak_l1_free_ready),
    .ak_l1_free_head(ak_l1_free_head),
    .ak_l1_free_tail(ak_l1_free_tail),
    .ak_l1_free_quarantine(ak_l1_free_quarantine),
    .ak_l1_free_cn(ak_l1_free_cn),
    .ak_l1_free_count(ak_l1_free_count),
    .ak_l1a_valid(ak_l1a_valid),
    .ak_l1a_crossing(ak_l1a_crossing),
    .ak_ro_tvalid(ak_ro_tvalid),
    .ak_ro_tready(ak_ro_tready),
    .ak_ro_tdata(ak_ro_tdata),
    .ak_ro_tlast(ak_ro_tlast),
    .ak_store_used(ak_store_used)
);
