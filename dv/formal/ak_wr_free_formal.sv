// Free-list ownership proof wrapper
module ak_wr_free_formal #(
    parameter integer PAGES = 8
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [3:0] ak_cn,
    input logic ak_rebuild,
    input logic [3:0] ak_fl_gnt,
    input logic [3:0] ak_fl_corr,
    input logic [3:0] ak_fl_unc,
    input logic [3:0] ak_qroom,
    input logic [3:0] ak_busy,
    input logic ak_take,
    input logic ak_free_valid,
    input logic [$clog2(PAGES)-1:0] ak_free_head,
    input logic [$clog2(PAGES)-1:0] ak_free_tail,
    input logic ak_free_quarantine,
    input logic [13:0] ak_free_count,
    input logic [3:0] ak_free_cn,
    input logic ak_peak_reset,
    input logic ak_log_ready,
    input logic env_link_we,
    input logic [$clog2(PAGES)-1:0] env_link_page,
    input logic [$clog2(PAGES)-1:0] env_link_next
);

  localparam integer BANKS = 4;
  localparam integer LISTS = 4;
  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer IDX_W = PAGE_W - 2;
  localparam integer ADDR_W = PAGE_W;
  localparam integer USED_W = PAGE_W + 1;
  localparam integer PER_BANK = PAGES / BANKS;
  localparam integer LISTS_USED = PER_BANK < LISTS ? PER_BANK : LISTS;
  localparam integer SLOTS = 8;
  localparam integer DELAY = 3;

  // Owners: lists 0 to 3, then these
  localparam logic [2:0] OWN_BUF = 3'd4;
  localparam logic [2:0] OWN_TAKEN = 3'd5;
  localparam logic [2:0] OWN_CHAIN = 3'd6;
  localparam logic [2:0] OWN_RETIRED = 3'd7;

  logic ak_rebuild_done;
  logic ak_ready;
  logic ak_idle;
  logic [3:0] ak_fl_req;
  logic [3:0] ak_fl_we;
  logic [4*ADDR_W-1:0] ak_fl_addr;
  logic [4*64-1:0] ak_fl_wdata;
  logic [3:0] ak_fl_rvalid;
  logic [4*64-1:0] ak_fl_rdata;
  logic ak_pick_valid;
  logic [PAGE_W-1:0] ak_pick_page;
  logic ak_store_full;
  logic ak_free_ready;
  logic [3:0] ak_pop_first;
  logic [USED_W-1:0] ak_used;
  logic [USED_W-1:0] ak_peak;
  logic [USED_W-1:0] ak_retired;
  logic [3:0] ak_ecc_corr;
  logic [3:0] ak_ecc_unc;
  logic ak_irq_retired;
  logic ak_log_valid;
  logic [37:0] ak_log;

  ak_wr_free #(
      .PAGES(PAGES),
      .CN_W (4),
      .CID_W(2)
  ) u_free (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(ak_cn),
      .ak_rebuild(ak_rebuild),
      .ak_rebuild_done(ak_rebuild_done),
      .ak_ready(ak_ready),
      .ak_idle(ak_idle),
      .ak_fl_req(ak_fl_req),
      .ak_fl_we(ak_fl_we),
      .ak_fl_addr(ak_fl_addr),
      .ak_fl_wdata(ak_fl_wdata),
      .ak_fl_gnt(ak_fl_gnt),
      .ak_fl_rvalid(ak_fl_rvalid),
      .ak_fl_rdata(ak_fl_rdata),
      .ak_fl_corr(ak_fl_corr),
      .ak_fl_unc(ak_fl_unc),
      .ak_qroom(ak_qroom),
      .ak_busy(ak_busy),
      .ak_pick_valid(ak_pick_valid),
      .ak_pick_page(ak_pick_page),
      .ak_take(ak_take),
      .ak_store_full(ak_store_full),
      .ak_free_valid(ak_free_valid),
      .ak_free_ready(ak_free_ready),
      .ak_free_hold(1'b0),
      .ak_free_head(ak_free_head),
      .ak_free_tail(ak_free_tail),
      .ak_free_quarantine(ak_free_quarantine),
      .ak_free_count(ak_free_count),
      .ak_free_cn(ak_free_cn),
      .ak_pop_first(ak_pop_first),
      .ak_peak_reset(ak_peak_reset),
      .ak_used(ak_used),
      .ak_peak(ak_peak),
      .ak_retired(ak_retired),
      .ak_ecc_corr(ak_ecc_corr),
      .ak_ecc_unc(ak_ecc_unc),
      .ak_irq_retired(ak_irq_retired),
      .ak_log_valid(ak_log_valid),
      .ak_log_ready(ak_log_ready),
      .ak_log(ak_log)
  );

  // Start in reset
  logic first_q = 1'b1;
  always @(posedge ak_clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!ak_rst_n);
  end

  // Ghost state
  logic [2:0] own_q[PAGES];
  logic [PAGE_W-1:0] link_q[PAGES];
  logic [PAGE_W-1:0] head_q[LISTS];
  logic [PAGE_W-1:0] tail_q[LISTS];
  logic [USED_W-1:0] count_q[LISTS];
  logic [LISTS-1:0] live_q;
  logic on_q;
  logic ready_q;
  logic [BANKS-1:0] held_q;
  logic [DELAY-1:0] rd_valid_q[BANKS];
  logic [PAGE_W-1:0] rd_page_q[BANKS][DELAY];
  logic pend_q;
  logic [PAGE_W-1:0] pend_head_q;
  logic [PAGE_W-1:0] pend_tail_q;
  logic [USED_W-1:0] pend_pages_q;
  logic [LISTS-1:0] pend_live_q;

  function automatic logic [PAGE_W-1:0] page_at(input integer bank, input logic [ADDR_W-1:0] addr);
    page_at = {2'(bank), addr[ADDR_W-1-:IDX_W]};
  endfunction

  // Initial lists that the sweep builds
  function automatic logic [2:0] layout_owner(input logic [PAGE_W-1:0] page);
    layout_owner = 3'(int'(page[IDX_W-1:0]) % LISTS_USED);
  endfunction

  function automatic logic [PAGE_W-1:0] layout_head(input integer list);
    layout_head = {2'(list), IDX_W'(list)};
  endfunction

  function automatic logic [PAGE_W-1:0] layout_tail(input integer list);
    layout_tail = {2'(list + BANKS - 1), IDX_W'(PER_BANK - LISTS_USED + list)};
  endfunction

  // Link of each page as the sweep writes it
  function automatic logic [PAGE_W-1:0] sweep_link(input logic [PAGE_W-1:0] page);
    logic [1:0] next_bank;
    logic [IDX_W-1:0] index;
    index = page[IDX_W-1:0];
    next_bank = page[PAGE_W-1-:2] + 2'd1;
    if (int'(next_bank) == int'(index) % LISTS_USED) sweep_link = {next_bank, IDX_W'(index + IDX_W'(LISTS_USED))};
    else sweep_link = {next_bank, index};
  endfunction

  // Store port events
  logic [BANKS-1:0] rd_grant;
  logic [BANKS-1:0] wr_grant;
  logic [BANKS-1:0] wr_raised;
  logic [PAGE_W-1:0] port_page[BANKS];
  logic [BANKS-1:0] port_word0;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      port_page[b] = page_at(b, ak_fl_addr[b*ADDR_W+:ADDR_W]);
      port_word0[b] = ak_fl_addr[b*ADDR_W+:2] == 2'd0;
      rd_grant[b] = ak_fl_req[b] && ak_fl_gnt[b] && !ak_fl_we[b];
      wr_grant[b] = ak_fl_req[b] && ak_fl_gnt[b] && ak_fl_we[b];
      wr_raised[b] = ak_fl_req[b] && ak_fl_we[b] && !held_q[b];
    end
  end

  // Link of a page once the writes waiting at the port are done
  logic [PAGE_W-1:0] eff_link[PAGES];
  always_comb begin
    for (int p = 0; p < PAGES; p++) begin
      eff_link[p] = link_q[p];
      for (int b = 0; b < BANKS; b++) begin
        if (ak_fl_req[b] && ak_fl_we[b] && port_word0[b] && port_page[b] == PAGE_W'(p))
          eff_link[p] = ak_fl_wdata[b*64+:PAGE_W];
      end
    end
  end

  // Store returns each read three cycles after its grant with the link it holds
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ak_fl_rvalid[b] = rd_valid_q[b][DELAY-1];
      ak_fl_rdata[b*64+:64] = 64'(eff_link[rd_page_q[b][DELAY-1]]);
      assume (!ak_fl_gnt[b] || ak_fl_req[b]);
    end
  end

  // Ghost state at the start of the cycle, with the lists of a finished sweep
  logic rise;
  logic [2:0] base_own[PAGES];
  logic [PAGE_W-1:0] base_head[LISTS];
  logic [PAGE_W-1:0] base_tail[LISTS];
  logic [USED_W-1:0] base_count[LISTS];
  logic [LISTS-1:0] base_live;
  logic base_on;
  always_comb begin
    rise = ak_ready && !ready_q;
    base_on = on_q || rise;
    base_live = rise ? LISTS'((1 << LISTS_USED) - 1) : live_q;
    for (int p = 0; p < PAGES; p++) base_own[p] = rise ? layout_owner(PAGE_W'(p)) : own_q[p];
    for (int j = 0; j < LISTS; j++) begin
      base_head[j] = rise ? layout_head(j) : head_q[j];
      base_tail[j] = rise ? layout_tail(j) : tail_q[j];
      base_count[j] = rise ? (j < LISTS_USED ? USED_W'(PAGES / LISTS_USED) : '0) : count_q[j];
    end
  end

  // Walk a chain of pages by their links, giving a repeat flag, the pages passed and the last one
  function automatic logic [PAGES+PAGE_W:0] walk(input logic [PAGE_W-1:0] first, input logic [USED_W-1:0] pages,
                                                input logic [PAGE_W-1:0] links[PAGES]);
    logic [PAGE_W-1:0] page;
    logic [PAGES-1:0] mask;
    logic [PAGE_W-1:0] last;
    logic repeated;
    mask = '0;
    page = first;
    last = first;
    repeated = 1'b0;
    for (int k = 0; k < PAGES; k++) begin
      if (USED_W'(k) < pages) begin
        if (mask[page]) repeated = 1'b1;
        mask[page] = 1'b1;
        last = page;
        page = links[page];
      end
    end
    if (pages > USED_W'(PAGES)) repeated = 1'b1;
    walk = {repeated, mask, last};
  endfunction

  // Freed chain: count records in pages linked from the tail to the head, all taken
  wire fh = ak_free_valid && ak_free_ready;
  wire [14:0] free_pages_full = (15'(ak_free_count) + 15'd3) >> 2;
  wire [USED_W-1:0] free_pages = USED_W'(free_pages_full);
  wire [PAGES+PAGE_W:0] free_walk = walk(ak_free_tail, free_pages, link_q);
  wire [PAGES-1:0] free_mask = free_walk[PAGE_W+:PAGES];
  logic [PAGES-1:0] taken_mask;
  always_comb begin
    for (int p = 0; p < PAGES; p++) taken_mask[p] = base_own[p] == OWN_TAKEN;
  end

  always_comb begin
    if (ak_free_valid) begin
      assume (base_on && ak_ready);
      assume (ak_free_count != 14'd0 && free_pages_full <= 15'(PAGES));
      assume (free_walk[PAGE_W-1:0] == ak_free_head);
      assume ((free_mask & ~taken_mask) == '0);
      assume (!free_walk[PAGES+PAGE_W]);
    end
    if (env_link_we) assume (ak_ready && !ak_free_valid && base_own[env_link_page] == OWN_TAKEN);
  end

  // List that a pending splice joins: the live list whose tail gets the new write
  logic pend_found;
  logic [1:0] pend_list;
  logic pend_ok;
  always_comb begin
    pend_found = 1'b0;
    pend_list = '0;
    pend_ok = 1'b0;
    for (int j = 0; j < LISTS; j++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (pend_live_q[j] && wr_raised[b] && port_page[b] == tail_q[j] && !pend_found) begin
          pend_found = 1'b1;
          pend_list = 2'(j);
          pend_ok = port_word0[b] && ak_fl_wdata[b*64+:PAGE_W] == pend_tail_q;
        end
      end
    end
  end

  // Properties of the unit
  logic err_take;
  logic err_pop;
  logic err_splice;
  logic err_write;
  logic [PAGES-1:0] chain_mask;
  always_comb begin
    logic found;
    err_take = ak_take && ak_pick_valid && base_own[ak_pick_page] != OWN_BUF;
    err_pop = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (rd_grant[b]) begin
        found = 1'b0;
        for (int j = 0; j < LISTS; j++) begin
          if (base_live[j] && base_head[j] == port_page[b] && base_count[j] >= USED_W'(2)) found = 1'b1;
        end
        if (!found || !port_word0[b] || !base_on) err_pop = 1'b1;
      end
    end
    err_splice = pend_q && !(pend_found && pend_ok);
    err_write = 1'b0;
    for (int b = 0; b < BANKS; b++) if (wr_raised[b] && ready_q && !pend_q) err_write = 1'b1;
    for (int p = 0; p < PAGES; p++) begin
      chain_mask[p] = base_own[p] == OWN_CHAIN;
    end
  end

  always @(*) begin
    if (ak_rst_n) begin
      a_take_buffer: assert (!err_take);
      a_pop_head: assert (!err_pop);
      a_splice_tail: assert (!err_splice);
      a_write_splice: assert (!err_write);
    end
  end

  // Helper invariants that tie the ghost to the unit

  // A sweep that ends into another rebuild leaves the unit quiet until that rebuild starts,
  // so the invariants of a sweep hold there too.
  logic stale_q;
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) stale_q <= 1'b0;
    else stale_q <= u_free.sweep_q || (stale_q && !ak_ready);
  end
  wire sweep = u_free.sweep_q || (stale_q && !ak_ready);
  wire [1:0] splice_last = u_free.splice_turn_q - 2'd1;

  logic err_inv_sweep;
  logic err_inv_lists;
  logic err_inv_buffer;
  logic err_inv_pops;
  logic err_inv_chain;
  always_comb begin
    logic [PAGES-1:0] own_mask;
    logic [PAGES-1:0] buf_mask;
    logic [PAGE_W-1:0] tail;
    logic [USED_W-1:0] count;
    logic [1:0] list;
    logic [PAGE_W-1:0] page;
    logic [PAGES+PAGE_W:0] list_walk;
    integer flights;
    logic buffered;
    err_inv_sweep = 1'b0;
    err_inv_lists = 1'b0;
    err_inv_buffer = 1'b0;
    err_inv_pops = 1'b0;
    err_inv_chain = 1'b0;

    // Sweep: no list, buffer or pop, and the words passed hold the initial links
    if (sweep) begin
      if (u_free.sweep_q && u_free.live_q != '0) err_inv_sweep = 1'b1;
      if (ak_used != '0 || ak_retired != '0) err_inv_sweep = 1'b1;
      if (u_free.popping_q != '0 || u_free.buf_valid_q != '0) err_inv_sweep = 1'b1;
      if ((u_free.req_q & ~u_free.we_q) != '0 || u_free.pick_valid_q) err_inv_sweep = 1'b1;
      for (int b = 0; b < BANKS; b++) begin
        if (u_free.sweep_q && u_free.rebuild_q && u_free.sweep_addr_q[b][1:0] != 2'd0) err_inv_sweep = 1'b1;
        for (int i = 0; i < PER_BANK; i++) begin
          page = {2'(b), IDX_W'(i)};
          if (u_free.sweep_q && (u_free.sweep_done_q[b] || u_free.sweep_addr_q[b] > {IDX_W'(i), 2'd0})
              && eff_link[page] != sweep_link(page))
            err_inv_sweep = 1'b1;
        end
      end
    end else if (!base_on) begin
      err_inv_sweep = 1'b1;
    end
    if (!on_q && !sweep && !rise) err_inv_sweep = 1'b1;

    // Lists: the unit's head, tail and count, and a walk over exactly the list's pages
    for (int j = 0; j < LISTS; j++) begin
      for (int p = 0; p < PAGES; p++) own_mask[p] = base_own[p] == 3'(j);
      if (j >= LISTS_USED && live_q[j]) err_inv_lists = 1'b1;
      if (!sweep) begin
        tail = (pend_q && splice_last == 2'(j)) ? pend_head_q : base_tail[j];
        count = base_count[j] + ((pend_q && splice_last == 2'(j)) ? pend_pages_q : '0);
        if (u_free.live_q[j] != base_live[j]) err_inv_lists = 1'b1;
        if (j < LISTS_USED && base_live[j]) begin
          if (u_free.head_q[j] != base_head[j] || u_free.tail_q[j] != tail || u_free.count_q[j] != count)
            err_inv_lists = 1'b1;
          list_walk = walk(base_head[j], base_count[j], eff_link);
          if (base_count[j] == '0 || list_walk != {1'b0, own_mask, base_tail[j]}) err_inv_lists = 1'b1;
        end else if (own_mask != '0) begin
          err_inv_lists = 1'b1;
        end
      end
    end

    // Chain waiting for its splice write
    if (pend_q) begin
      if (sweep || !pend_live_q[splice_last] || pend_pages_q == '0) err_inv_chain = 1'b1;
      if (!pend_found || pend_list != splice_last) err_inv_chain = 1'b1;
      if (walk(pend_tail_q, pend_pages_q, eff_link) != {1'b0, chain_mask, pend_head_q}) err_inv_chain = 1'b1;
      tail = tail_q[splice_last];
      if (!u_free.req_q[tail[PAGE_W-1-:2]] || !u_free.we_q[tail[PAGE_W-1-:2]] || held_q[tail[PAGE_W-1-:2]])
        err_inv_chain = 1'b1;
      if (u_free.addr_q[tail[PAGE_W-1-:2]] != {tail[IDX_W-1:0], 2'd0}
          || u_free.wdata_q[tail[PAGE_W-1-:2]][PAGE_W-1:0] != pend_tail_q)
        err_inv_chain = 1'b1;
    end else if (!sweep && chain_mask != '0) begin
      err_inv_chain = 1'b1;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (held_q[b] && !u_free.req_q[b]) err_inv_chain = 1'b1;
      page = port_page[b];
      if (!sweep && ak_fl_req[b] && ak_fl_we[b] && port_word0[b] && base_own[page] >= OWN_BUF
          && base_own[page] != OWN_RETIRED)
        err_inv_chain = 1'b1;
      for (int k = 0; k < DELAY; k++) begin
        if (ak_fl_req[b] && ak_fl_we[b] && port_word0[b] && rd_valid_q[b][k] && rd_page_q[b][k] == page)
          err_inv_chain = 1'b1;
      end
    end

    // Buffer: distinct pages owned by the buffer, and the pick among them
    for (int p = 0; p < PAGES; p++) buf_mask[p] = base_own[p] == OWN_BUF;
    for (int p = 0; p < PAGES; p++) begin
      buffered = 1'b0;
      for (int s = 0; s < SLOTS; s++) if (u_free.buf_valid_q[s] && u_free.buf_page_q[s] == PAGE_W'(p)) buffered = 1'b1;
      if (!sweep && buf_mask[p] != buffered) err_inv_buffer = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      for (int t = s + 1; t < SLOTS; t++) begin
        if (u_free.buf_valid_q[s] && u_free.buf_valid_q[t] && u_free.buf_page_q[s] == u_free.buf_page_q[t])
          err_inv_buffer = 1'b1;
      end
    end
    if (u_free.pick_valid_q && (!u_free.buf_valid_q[{u_free.pick_list_q, u_free.pick_half_q}]
        || u_free.buf_page_q[{u_free.pick_list_q, u_free.pick_half_q}] != u_free.pick_page_q))
      err_inv_buffer = 1'b1;

    // Pops: one in flight per popping list, at its head, with a page to spare and a free slot
    for (int b = 0; b < BANKS; b++) begin
      if (u_free.req_q[b] && !u_free.we_q[b]) begin
        list = u_free.list_q[b];
        if (!u_free.popping_q[list] || u_free.head_q[list][PAGE_W-1-:2] != 2'(b)
            || u_free.addr_q[b] != {u_free.head_q[list][IDX_W-1:0], 2'd0})
          err_inv_pops = 1'b1;
      end
      for (int k = 0; k < DELAY; k++) begin
        if (u_free.tag_valid_q[b*DELAY+k] != rd_valid_q[b][k]) err_inv_pops = 1'b1;
        list = u_free.tag_list_q[(b*DELAY+k)*2+:2];
        if (rd_valid_q[b][k] && (!u_free.popping_q[list] || u_free.head_q[list] != rd_page_q[b][k]))
          err_inv_pops = 1'b1;
      end
    end
    for (int j = 0; j < LISTS; j++) begin
      flights = 0;
      for (int b = 0; b < BANKS; b++) begin
        if (u_free.req_q[b] && !u_free.we_q[b] && u_free.list_q[b] == 2'(j)) flights++;
        for (int k = 0; k < DELAY; k++) begin
          if (rd_valid_q[b][k] && u_free.tag_list_q[(b*DELAY+k)*2+:2] == 2'(j)) flights++;
        end
      end
      if (flights != (u_free.popping_q[j] ? 1 : 0)) err_inv_pops = 1'b1;
      if (u_free.popping_q[j] && (!u_free.live_q[j] || base_count[j] < USED_W'(2)
          || u_free.head_q[j] == u_free.tail_q[j] || (&u_free.buf_valid_q[j*2+:2])))
        err_inv_pops = 1'b1;
    end
  end

  always @(*) begin
    if (ak_rst_n) begin
      a_inv_sweep: assert (!err_inv_sweep);
      a_inv_lists: assert (!err_inv_lists);
      a_inv_chain: assert (!err_inv_chain);
      a_inv_buffer: assert (!err_inv_buffer);
      a_inv_pops: assert (!err_inv_pops);
    end
  end

  // Step the ghost: join a pending splice, return pops, take, free
  logic [2:0] own_d[PAGES];
  logic [PAGE_W-1:0] head_d[LISTS];
  logic [PAGE_W-1:0] tail_d[LISTS];
  logic [USED_W-1:0] count_d[LISTS];
  logic [LISTS-1:0] live_d;
  always_comb begin
    logic [2:0] list;
    for (int p = 0; p < PAGES; p++) own_d[p] = base_own[p];
    for (int j = 0; j < LISTS; j++) begin
      head_d[j] = base_head[j];
      tail_d[j] = base_tail[j];
      count_d[j] = base_count[j];
    end
    live_d = base_live;

    // Join the chain to its list, or retire it with a list that died meanwhile
    if (pend_q && pend_found) begin
      for (int p = 0; p < PAGES; p++) begin
        if (own_d[p] == OWN_CHAIN) own_d[p] = live_d[pend_list] ? 3'(pend_list) : OWN_RETIRED;
      end
      tail_d[pend_list] = pend_head_q;
      count_d[pend_list] = count_d[pend_list] + pend_pages_q;
    end

    // Return pops into the buffer
    for (int b = 0; b < BANKS; b++) begin
      if (ak_fl_rvalid[b]) begin
        list = own_d[rd_page_q[b][DELAY-1]];
        own_d[rd_page_q[b][DELAY-1]] = OWN_BUF;
        if (list < 3'd4) begin
          if (ak_fl_unc[b]) begin
            for (int p = 0; p < PAGES; p++) if (own_d[p] == list) own_d[p] = OWN_RETIRED;
            live_d[list[1:0]] = 1'b0;
          end else begin
            head_d[list[1:0]] = eff_link[rd_page_q[b][DELAY-1]];
            count_d[list[1:0]] = count_d[list[1:0]] - USED_W'(1);
          end
        end
      end
    end

    if (ak_take && ak_pick_valid) own_d[ak_pick_page] = OWN_TAKEN;

    if (fh) begin
      for (int p = 0; p < PAGES; p++) begin
        if (free_mask[p]) own_d[p] = (ak_free_quarantine || base_live == '0) ? OWN_RETIRED : OWN_CHAIN;
      end
    end
  end

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      on_q <= 1'b0;
      ready_q <= 1'b0;
      held_q <= '0;
      live_q <= '0;
      pend_q <= 1'b0;
      for (int b = 0; b < BANKS; b++) rd_valid_q[b] <= '0;
    end else begin
      on_q <= base_on;
      ready_q <= ak_ready;
      held_q <= ak_fl_req & ~ak_fl_gnt;
      live_q <= live_d;
      pend_q <= fh && !ak_free_quarantine && base_live != '0;
      for (int b = 0; b < BANKS; b++) rd_valid_q[b] <= {rd_valid_q[b][DELAY-2:0], rd_grant[b]};
    end
  end

  always_ff @(posedge ak_clk) begin
    for (int p = 0; p < PAGES; p++) own_q[p] <= own_d[p];
    for (int j = 0; j < LISTS; j++) begin
      head_q[j]  <= head_d[j];
      tail_q[j]  <= tail_d[j];
      count_q[j] <= count_d[j];
    end
    pend_head_q <= ak_free_head;
    pend_tail_q <= ak_free_tail;
    pend_pages_q <= free_pages;
    pend_live_q <= base_live;
    for (int b = 0; b < BANKS; b++) begin
      rd_page_q[b][0] <= port_page[b];
      for (int k = 1; k < DELAY; k++) rd_page_q[b][k] <= rd_page_q[b][k-1];
      if (wr_grant[b] && port_word0[b]) link_q[port_page[b]] <= ak_fl_wdata[b*64+:PAGE_W];
    end
    if (env_link_we) link_q[env_link_page] <= env_link_next;
  end

endmodule
