// Store writer testbench
module tb_wr;

  import ak_tb_pkg::ak_tb_random;
  import ak_tb_pkg::print_random;

  `include "ak_pdc_defs.vh"
  `include "ak_secded.vh"
  `include "tb_store_lib.svh"

  localparam int NB = AK_BANKS;
  localparam int AW = AK_BANK_ADDR_W;
  localparam int PAGES = AK_PAGES;
  localparam int CNS = 1 << AK_CN_W;
  localparam int ENTRIES = 32;
  localparam int LOG_DEPTH = 16;
  localparam longint WATCHDOG = 3_000_000;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  always #5 ak_clk = ~ak_clk;

  // Configuration
  logic [4:0] cfg_window = AK_DEFAULT_WINDOW;
  logic cfg_scrub_enable = 1'b1;
  logic [15:0] cfg_scrub_interval = 16'd8;

  // Stream from the centroid unit
  logic com_valid = 1'b0;
  wire com_ready;
  logic com_hit_valid = 1'b0;
  logic [AK_HIT_W-1:0] com_hit = '0;
  logic com_tick_valid = 1'b0;
  logic [11:0] com_tick_cn = '0;
  logic [15:0] com_tick_mask = '0;
  logic com_tick_restart = 1'b0;
  logic com_prog_valid = 1'b0;
  logic [11:0] com_prog_cn = '0;
  logic com_tok_valid = 1'b0;
  logic [AK_TOK_W-1:0] com_tok = '0;

  // Readers
  logic [NB-1:0] zrd_bank = '0;
  logic [NB-1:0] l1_bank = '0;
  logic [NB-1:0] zrd_req = '0;
  logic [NB*AW-1:0] zrd_addr = '0;
  wire [NB-1:0] zrd_gnt;
  wire [NB-1:0] zrd_rvalid;
  wire [NB*64-1:0] zrd_rdata;
  wire [NB-1:0] zrd_corr;
  wire [NB-1:0] zrd_unc;
  wire [NB-1:0] l1_gnt;
  wire [NB-1:0] l1_rvalid;
  wire [NB*64-1:0] l1_rdata;
  wire [NB-1:0] l1_corr;
  wire [NB-1:0] l1_unc;

  // Writer and free-list ports of the store
  wire [NB-1:0] wrq_req;
  wire [NB-1:0] wrq_we;
  wire [NB*AW-1:0] wrq_addr;
  wire [NB*64-1:0] wrq_wdata;
  wire [NB-1:0] wrq_gnt;
  wire [NB-1:0] wrq_rvalid;
  wire [NB*64-1:0] wrq_rdata;
  wire [NB-1:0] wrq_corr;
  wire [NB-1:0] wrq_unc;
  wire [NB-1:0] fl_req;
  wire [NB-1:0] fl_we;
  wire [NB*AW-1:0] fl_addr;
  wire [NB*64-1:0] fl_wdata;
  wire [NB-1:0] fl_gnt;
  wire [NB-1:0] fl_rvalid;
  wire [NB*64-1:0] fl_rdata;
  wire [NB-1:0] fl_corr;
  wire [NB-1:0] fl_unc;
  wire sto_ecc_corr;
  wire sto_ecc_unc;
  wire sto_log_valid;
  wire [37:0] sto_log;

  // Descriptors, table port and frees
  wire desc_valid;
  logic desc_ready = 1'b0;
  wire [63:0] desc;
  wire [11:0] desc_cn;
  wire desc_resync;
  logic dt_req = 1'b0;
  logic dt_we = 1'b0;
  logic [9:0] dt_idx = '0;
  logic [63:0] dt_wdata = '0;
  wire dt_ack;
  wire [63:0] dt_rdata;
  wire dt_corr;
  wire dt_unc;
  logic free_valid = 1'b0;
  wire free_ready;
  logic [11:0] free_head = '0;
  logic [11:0] free_tail = '0;
  logic free_quarantine = 1'b0;
  logic free_expire = 1'b0;
  logic [11:0] free_cn = '0;
  logic [13:0] free_count = '0;
  logic [11:0] expiry_cn = '0;
  int expiry_k = 0;
  logic tbl_req = 1'b0;
  logic tbl_we = 1'b0;
  logic [2:0] tbl_sel = 3'd4;
  logic [23:0] tbl_idx = '0;
  wire tbl_ack;
  wire [63:0] tbl_rdata;
  wire tbl_corr;
  wire tbl_unc;

  // Resync and status
  logic resync_close = 1'b0;
  logic resync_rebuild = 1'b0;
  logic resync_restart = 1'b0;
  wire rebuild_done;
  wire wr_idle;
  wire wr_ready;
  wire [11:0] wr_cn;
  wire closed_valid;
  wire [11:0] closed_cn;
  logic peak_reset = 1'b0;
  wire [12:0] store_used;
  wire [12:0] store_peak;
  wire [12:0] store_retired;
  wire cnt_clusters;
  wire cnt_closed;
  wire cnt_late;
  wire cnt_full;
  wire [9:0] cnt_flags;
  wire [AK_WR_ECC_W-1:0] wr_ecc_corr;
  wire [AK_WR_ECC_W-1:0] wr_ecc_unc;
  wire irq_retired;
  wire log_valid;
  wire [37:0] log_entry;
  wire [AK_WR_LOG_DROP_W-1:0] log_drop;

  ak_sto u_sto (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(wr_cn),
      .ak_cfg_starve(AK_DEFAULT_STARVE),
      .ak_cfg_scrub_enable(cfg_scrub_enable),
      .ak_cfg_scrub_interval(cfg_scrub_interval),
      .ak_zrd_req(zrd_req),
      .ak_zrd_we(4'b0),
      .ak_zrd_addr(zrd_addr),
      .ak_zrd_wdata('0),
      .ak_zrd_gnt(zrd_gnt),
      .ak_zrd_rvalid(zrd_rvalid),
      .ak_zrd_rdata(zrd_rdata),
      .ak_zrd_corr(zrd_corr),
      .ak_zrd_unc(zrd_unc),
      .ak_wrq_req(wrq_req),
      .ak_wrq_we(wrq_we),
      .ak_wrq_addr(wrq_addr),
      .ak_wrq_wdata(wrq_wdata),
      .ak_wrq_gnt(wrq_gnt),
      .ak_wrq_rvalid(wrq_rvalid),
      .ak_wrq_rdata(wrq_rdata),
      .ak_wrq_corr(wrq_corr),
      .ak_wrq_unc(wrq_unc),
      .ak_fl_req(fl_req),
      .ak_fl_we(fl_we),
      .ak_fl_addr(fl_addr),
      .ak_fl_wdata(fl_wdata),
      .ak_fl_gnt(fl_gnt),
      .ak_fl_rvalid(fl_rvalid),
      .ak_fl_rdata(fl_rdata),
      .ak_fl_corr(fl_corr),
      .ak_fl_unc(fl_unc),
      .ak_l1_req(4'b0),
      .ak_l1_we(4'b0),
      .ak_l1_addr('0),
      .ak_l1_wdata('0),
      .ak_l1_gnt(l1_gnt),
      .ak_l1_rvalid(l1_rvalid),
      .ak_l1_rdata(l1_rdata),
      .ak_l1_corr(l1_corr),
      .ak_l1_unc(l1_unc),
      .ak_sto_ecc_corr(sto_ecc_corr),
      .ak_sto_ecc_unc(sto_ecc_unc),
      .ak_sto_log_valid(sto_log_valid),
      .ak_sto_log(sto_log)
  );

  ak_wr dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cfg_window(cfg_window),
      .ak_cfg_scrub_enable(cfg_scrub_enable),
      .ak_cfg_scrub_interval(cfg_scrub_interval),
      .ak_com_valid(com_valid),
      .ak_com_ready(com_ready),
      .ak_com_hit_valid(com_hit_valid),
      .ak_com_hit(com_hit),
      .ak_com_tick_valid(com_tick_valid),
      .ak_com_tick_cn(com_tick_cn),
      .ak_com_tick_mask(com_tick_mask),
      .ak_com_tick_restart(com_tick_restart),
      .ak_com_prog_valid(com_prog_valid),
      .ak_com_prog_cn(com_prog_cn),
      .ak_com_tok_valid(com_tok_valid),
      .ak_com_tok(com_tok),
      .ak_zrd_bank(zrd_bank),
      .ak_l1_bank(l1_bank),
      .ak_wrq_req(wrq_req),
      .ak_wrq_we(wrq_we),
      .ak_wrq_addr(wrq_addr),
      .ak_wrq_wdata(wrq_wdata),
      .ak_wrq_gnt(wrq_gnt),
      .ak_wrq_rvalid(wrq_rvalid),
      .ak_wrq_rdata(wrq_rdata),
      .ak_wrq_corr(wrq_corr),
      .ak_wrq_unc(wrq_unc),
      .ak_fl_req(fl_req),
      .ak_fl_we(fl_we),
      .ak_fl_addr(fl_addr),
      .ak_fl_wdata(fl_wdata),
      .ak_fl_gnt(fl_gnt),
      .ak_fl_rvalid(fl_rvalid),
      .ak_fl_rdata(fl_rdata),
      .ak_fl_corr(fl_corr),
      .ak_fl_unc(fl_unc),
      .ak_desc_valid(desc_valid),
      .ak_desc_ready(desc_ready),
      .ak_desc(desc),
      .ak_desc_cn(desc_cn),
      .ak_desc_resync(desc_resync),
      .ak_l1_dt_req(dt_req),
      .ak_l1_dt_we(dt_we),
      .ak_l1_dt_idx(dt_idx),
      .ak_l1_dt_wdata(dt_wdata),
      .ak_l1_dt_ack(dt_ack),
      .ak_l1_dt_rdata(dt_rdata),
      .ak_l1_dt_corr(dt_corr),
      .ak_l1_dt_unc(dt_unc),
      .ak_l1_free_valid(free_valid),
      .ak_l1_free_ready(free_ready),
      .ak_l1_free_head(free_head),
      .ak_l1_free_tail(free_tail),
      .ak_l1_free_quarantine(free_quarantine),
      .ak_l1_free_expire(free_expire),
      .ak_l1_free_cn(free_cn),
      .ak_l1_free_count(free_count),
      .ak_l1_expiry_cn(expiry_cn),
      .ak_l1_expiry_frozen(resync_mode),
      .ak_tbl_req(tbl_req),
      .ak_tbl_we(tbl_we),
      .ak_tbl_sel(tbl_sel),
      .ak_tbl_idx(tbl_idx),
      .ak_tbl_wdata(64'h0),
      .ak_tbl_ack(tbl_ack),
      .ak_tbl_rdata(tbl_rdata),
      .ak_tbl_corr(tbl_corr),
      .ak_tbl_unc(tbl_unc),
      .ak_resync_close(resync_close),
      .ak_resync_rebuild(resync_rebuild),
      .ak_resync_restart(resync_restart),
      .ak_rebuild_done(rebuild_done),
      .ak_wr_idle(wr_idle),
      .ak_wr_ready(wr_ready),
      .ak_wr_cn(wr_cn),
      .ak_wr_closed_valid(closed_valid),
      .ak_wr_closed_cn(closed_cn),
      .ak_store_peak_reset(peak_reset),
      .ak_store_used(store_used),
      .ak_store_peak(store_peak),
      .ak_store_retired(store_retired),
      .ak_wr_cnt_clusters(cnt_clusters),
      .ak_wr_cnt_closed(cnt_closed),
      .ak_wr_cnt_late(cnt_late),
      .ak_wr_cnt_full(cnt_full),
      .ak_wr_cnt_flags(cnt_flags),
      .ak_wr_ecc_corr(wr_ecc_corr),
      .ak_wr_ecc_unc(wr_ecc_unc),
      .ak_wr_irq_retired(irq_retired),
      .ak_wr_log_valid(log_valid),
      .ak_wr_log(log_entry),
      .ak_wr_log_drop(log_drop)
  );

  // Backdoor views of the store and of the writer's structures

  // Take a write granted in the previous cycle from the store's access register
  // The bank applies each access in the cycle after its grant, so the array
  // does not hold that write yet.
  function automatic logic [71:0] mem_word(int b, int a);
    logic write;
    logic [AW-1:0] address;
    logic [63:0] data;
    logic [71:0] word;
    case (b)
      0: begin
        write = u_sto.u_bank[0].write_s1_q;
        address = u_sto.u_bank[0].addr_s1_q;
        data = u_sto.u_bank[0].wdata_s1_q;
        word = u_sto.u_bank[0].u_ram.mem[a];
      end
      1: begin
        write = u_sto.u_bank[1].write_s1_q;
        address = u_sto.u_bank[1].addr_s1_q;
        data = u_sto.u_bank[1].wdata_s1_q;
        word = u_sto.u_bank[1].u_ram.mem[a];
      end
      2: begin
        write = u_sto.u_bank[2].write_s1_q;
        address = u_sto.u_bank[2].addr_s1_q;
        data = u_sto.u_bank[2].wdata_s1_q;
        word = u_sto.u_bank[2].u_ram.mem[a];
      end
      default: begin
        write = u_sto.u_bank[3].write_s1_q;
        address = u_sto.u_bank[3].addr_s1_q;
        data = u_sto.u_bank[3].wdata_s1_q;
        word = u_sto.u_bank[3].u_ram.mem[a];
      end
    endcase
    if (write && address == AW'(a)) return tb_encode(data);
    return word;
  endfunction

  task automatic mem_flip(int b, int a, int bit0, int bit1);
    case (b)
      0: begin
        u_sto.u_bank[0].u_ram.mem[a][bit0] = ~u_sto.u_bank[0].u_ram.mem[a][bit0];
        u_sto.u_bank[0].u_ram.mem[a][bit1] = ~u_sto.u_bank[0].u_ram.mem[a][bit1];
      end
      1: begin
        u_sto.u_bank[1].u_ram.mem[a][bit0] = ~u_sto.u_bank[1].u_ram.mem[a][bit0];
        u_sto.u_bank[1].u_ram.mem[a][bit1] = ~u_sto.u_bank[1].u_ram.mem[a][bit1];
      end
      2: begin
        u_sto.u_bank[2].u_ram.mem[a][bit0] = ~u_sto.u_bank[2].u_ram.mem[a][bit0];
        u_sto.u_bank[2].u_ram.mem[a][bit1] = ~u_sto.u_bank[2].u_ram.mem[a][bit1];
      end
      default: begin
        u_sto.u_bank[3].u_ram.mem[a][bit0] = ~u_sto.u_bank[3].u_ram.mem[a][bit0];
        u_sto.u_bank[3].u_ram.mem[a][bit1] = ~u_sto.u_bank[3].u_ram.mem[a][bit1];
      end
    endcase
  endtask

  task automatic mem_flip_one(int b, int a, int bit0);
    case (b)
      0: u_sto.u_bank[0].u_ram.mem[a][bit0] = ~u_sto.u_bank[0].u_ram.mem[a][bit0];
      1: u_sto.u_bank[1].u_ram.mem[a][bit0] = ~u_sto.u_bank[1].u_ram.mem[a][bit0];
      2: u_sto.u_bank[2].u_ram.mem[a][bit0] = ~u_sto.u_bank[2].u_ram.mem[a][bit0];
      default: u_sto.u_bank[3].u_ram.mem[a][bit0] = ~u_sto.u_bank[3].u_ram.mem[a][bit0];
    endcase
  endtask

  function automatic int bank_of(int page);
    return page >> AK_PAGE_IDX_W;
  endfunction

  function automatic int word_of(int page, int slot);
    return ((page % (1 << AK_PAGE_IDX_W)) << AK_SLOT_W) | slot;
  endfunction

  // Pending record writes of the record queues
  logic [3:0] q_used[NB];
  logic [2:0] q_count[NB];
  logic [AW-1:0] q_addr[NB][4];
  logic [63:0] q_data[NB][4];
  for (genvar b = 0; b < NB; b++) begin : g_qview
    always_comb begin
      q_used[b] = dut.g_queue[b].u_queue.used_q;
      q_count[b] = dut.g_queue[b].u_queue.count_q;
      for (int s = 0; s < 4; s++) begin
        q_addr[b][s] = dut.g_queue[b].u_queue.addr_q[s];
        q_data[b][s] = dut.g_queue[b].u_queue.data_q[s];
      end
    end
  end

  // Writer state copied out so the checks loop over it without unrolling
  int n_entries = ENTRIES;
  int n_lists = 4;
  int n_slots = 8;
  logic [ENTRIES-1:0] v_open;
  logic [13:0] v_count[ENTRIES];
  logic [11:0] v_tail[ENTRIES];
  logic [11:0] v_head[ENTRIES];
  logic [3:0] v_live;
  logic [11:0] v_list_head[4];
  logic [11:0] v_list_tail[4];
  logic [12:0] v_list_count[4];
  logic [7:0] v_buf_valid;
  logic [11:0] v_buf_page[8];
  logic [63:0] v_fifo[4];
  always_comb begin
    v_open = dut.u_cache.open_q;
    for (int e = 0; e < ENTRIES; e++) begin
      v_count[e] = dut.u_cache.count_q[e];
      v_tail[e] = dut.u_cache.tail_q[e];
      v_head[e] = dut.u_cache.head_q[e];
    end
    v_live = dut.u_free.live_q;
    for (int j = 0; j < 4; j++) begin
      v_list_head[j] = dut.u_free.head_q[j];
      v_list_tail[j] = dut.u_free.tail_q[j];
      v_list_count[j] = dut.u_free.count_q[j];
    end
    v_buf_valid = dut.u_free.buf_valid_q;
    for (int i = 0; i < 8; i++) v_buf_page[i] = dut.u_free.buf_page_q[i];
    for (int i = 0; i < 4; i++) v_fifo[i] = dut.u_desc.u_fifo.mem[i][63:0];
  end

  // Page whose link the test upset, and its true link
  int upset_page = -1;
  int upset_link = 0;

  // Link of a page: a pending write of its word 0 first, then the memory
  function automatic int link_of(int page);
    int b;
    int a;
    logic [63:0] data;
    if (page == upset_page) return upset_link;
    b = bank_of(page);
    a = word_of(page, 0);
    for (int s = 0; s < n_lists; s++) begin
      if (q_used[b][s] && q_addr[b][s] == AW'(a)) return int'(q_data[b][s][11:0]);
    end
    if (dut.u_free.req_q[b] && dut.u_free.we_q[b] && dut.u_free.addr_q[b] == AW'(a))
      return int'(dut.u_free.wdata_q[b][11:0]);
    // Raw bits are enough because the checks upset only links that the writer retires
    data = mem_word(b, a)[63:0];
    return int'(data[11:0]);
  endfunction

  // Takes and splices in turn over the lists. The model keeps the list and pop order of every page
  // the manager pops. Each cycle it predicts the pick register of the next cycle from the state
  // seen in this one, with this cycle's take applied, and checks the prediction a cycle later.
  int pop_list_of[PAGES];
  longint pop_order_of[PAGES];
  bit popped_of[PAGES];
  longint n_pops = 0;
  int take_last = 3;
  int splice_last = 3;
  longint n_take_checks = 0;
  longint n_takes_wrapped = 0;
  longint n_takes_busy = 0;
  longint n_takes_read = 0;
  longint n_takes_passed_room = 0;
  longint n_takes_passed_one = 0;
  longint n_takes_rest = 0;
  longint n_pick_checks = 0;
  longint n_splice_checks = 0;
  longint takes_of_list[4] = '{0, 0, 0, 0};
  longint splices_of_list[4] = '{0, 0, 0, 0};
  int take_run = 0;
  longint take_runs[5] = '{0, 0, 0, 0, 0};

  // Prediction of the pick register, and how it was reached
  bit pred_set = 1'b0;
  int pred_page = -1;
  bit pred_moved = 1'b0;
  bit pred_read = 1'b0;
  bit pred_passed_room = 1'b0;
  bit pred_passed_one = 1'b0;
  bit pred_rest = 1'b0;

  // Free entries of a bank's record queue and whether a reader holds the bank
  function automatic int queue_free(int b);
    return 4 - int'(q_count[b]);
  endfunction

  function automatic bit bank_read(int b);
    return dut.busy_q[b];
  endfunction

  // Buffered page of a list popped first, leaving out one page, or -1
  function automatic int candidate(int list, int skip);
    int want;
    int page;
    want = -1;
    for (int i = 0; i < n_slots; i++) begin
      page = int'(v_buf_page[i]);
      if (v_buf_valid[i] && page != skip && pop_list_of[page] == list
          && (want < 0 || pop_order_of[page] < pop_order_of[want]))
        want = page;
    end
    return want;
  endfunction

  // Pick from start on: a candidate with two free queue entries in a bank no reader holds, else
  // one with two free entries anywhere
  function automatic int pick_from(int start, int skip, bit with_readers);
    int page;
    int list;
    for (int step = 0; step < n_lists; step++) begin
      list = (start + step) % n_lists;
      page = candidate(list, skip);
      if (page >= 0 && queue_free(bank_of(page)) >= 2
          && !(with_readers && bank_read(bank_of(page))))
        return page;
    end
    return -1;
  endfunction

  task automatic predict_pick(int start, int skip);
    int clear;
    int any;
    int page;
    clear = pick_from(start, skip, 1'b1);
    any = pick_from(start, skip, 1'b0);
    pred_page = (clear >= 0) ? clear : any;
    pred_moved = clear >= 0 && clear != any;
    pred_read = clear < 0 && any >= 0;
    pred_rest = skip >= 0 && pred_page >= 0 && pop_list_of[pred_page] == pop_list_of[skip];
    pred_passed_room = 1'b0;
    pred_passed_one = 1'b0;
    for (int step = 0; step < n_lists; step++) begin
      page = candidate((start + step) % n_lists, skip);
      if (page == pred_page) break;
      if (page >= 0 && queue_free(bank_of(page)) < 2) begin
        pred_passed_room = 1'b1;
        if (queue_free(bank_of(page)) == 1) pred_passed_one = 1'b1;
      end
    end
    if (!dut.u_free.ak_ready) pred_page = -1;
    pred_set = 1'b1;
  endtask

  task automatic check_turns();
    int want_list;
    int page;
    int list;
    int held_page;

    // Start both turns again with the lists of each sweep
    if (dut.u_free.sweep_q) begin
      take_last = n_lists - 1;
      splice_last = n_lists - 1;
      pred_set = 1'b0;
      return;
    end

    // Record each pop as it is issued
    if (dut.u_free.pop_fire) begin
      pop_list_of[dut.u_free.pop_page] = int'(dut.u_free.pop_list);
      pop_order_of[dut.u_free.pop_page] = n_pops++;
      popped_of[dut.u_free.pop_page] = 1'b1;
    end

    // Compare the pick register with the prediction of the previous cycle
    held_page = dut.u_free.pick_valid_q ? int'(dut.u_free.ak_pick_page) : -1;
    if (pred_set) begin
      if (held_page != pred_page)
        tb_fail($sformatf("pick register holds page %0d, expected %0d", held_page, pred_page));
      n_pick_checks++;
    end

    // Judge a take: the page is the pick, and it has been popped since it was last taken
    if (dut.u_free.take_fire) begin
      page = int'(dut.u_free.ak_pick_page);
      list = pop_list_of[page];
      if (!popped_of[page])
        tb_fail($sformatf("page %0d taken again without a free and a pop in between", page));
      popped_of[page] = 1'b0;
      if (list <= take_last) n_takes_wrapped++;
      if (pred_moved) n_takes_busy++;
      if (pred_read) n_takes_read++;
      if (pred_passed_room) n_takes_passed_room++;
      if (pred_passed_one) n_takes_passed_one++;
      if (pred_rest) n_takes_rest++;
      takes_of_list[list]++;
      take_last = list;
      n_take_checks++;
      take_run++;
      predict_pick(list + 1, page);
    end else begin
      if (take_run > 0) take_runs[(take_run < 4) ? take_run : 4]++;
      take_run = 0;
      predict_pick(take_last + 1, -1);
    end

    // Judge a splice: the next live list in turn
    if (dut.u_free.splice_fire) begin
      want_list = -1;
      for (int step = 1; step <= n_lists && want_list < 0; step++) begin
        if (v_live[(splice_last + step) % n_lists]) want_list = (splice_last + step) % n_lists;
      end
      list = int'(dut.u_free.splice_list);
      if (list != want_list)
        tb_fail($sformatf("spliced onto list %0d after list %0d, expected list %0d", list, splice_last,
                          want_list));
      splices_of_list[list]++;
      splice_last = list;
      n_splice_checks++;
    end
  endtask

  // Crossing model, indexed by the absolute crossing number of this era

  typedef struct {
    bit ticked;
    bit accepting;
    bit prog_reached;
    bit closed_seen;
    bit desc_seen;
    bit late_sent;
    bit incomplete;
    bit freed;
    bit expired;
    bit in_table;
    logic [9:0] flags;
    int sent;
    int stored;
    int close_cycle;
    int due_cycle;
    bit due_early;
    logic [63:0] desc;
    logic [51:0] records[$];
  } xing_t;

  xing_t x[int];
  int era_k = 0;
  int prog_k = -1;
  int close_k = 0;
  int desc_k = 0;
  bit resync_mode = 1'b0;
  int resync_cycle = 0;
  int n_resync_closes = 0;
  bit old_era = 1'b0;
  bit window_loose = 1'b0;
  bit restart_quiet = 1'b0;
  int n_guessed = 0;
  int n_early = 0;
  bit spread_on = 1'b0;
  int spread_takes[$];
  int spread_records[$];

  // Counts from the model and from the pulses
  longint n_sent = 0;
  longint n_late = 0;
  longint n_stored = 0;
  longint n_drops = 0;
  longint n_flag[10];
  longint p_clusters = 0;
  longint p_closed = 0;
  longint p_late = 0;
  longint p_full = 0;
  longint p_flag[10];
  longint p_retired_irq = 0;
  longint p_ecc_corr[AK_WR_ECC_W];
  longint p_ecc_unc[AK_WR_ECC_W];
  longint p_ecc_both = 0;
  longint n_fl_reads = 0;
  longint n_fl_corr = 0;
  longint n_fl_corr_pairs = 0;
  longint n_ecc_results = 0;
  longint n_ecc_logs = 0;
  longint n_dt_ecc = 0;
  int n_closed_tok_logs = 0;
  int n_incomplete_logs = 0;
  int n_retire_logs = 0;
  int exp_incomplete_logs = 0;
  int maybe_incomplete_logs = 0;
  int exp_tok_logs = 0;
  bit tok_cause_check = 1'b0;
  logic [37:0] exp_tok_entries[$];
  int open_tok_causes[16];
  int closed_tok_causes[16];
  int n_log_drops = 0;
  int log_fill_max = 0;

  // Close of each crossing after it became due, checked while the bound is not negative
  // A crossing is due at the take of the progress that reaches it or of the tick that cuts it.
  // It cannot close before the crossing ahead of it, nor during a zone stall, so the wait is
  // counted from the latest of its due cycle, the close before it and the end of the last stall.
  int close_bound = -1;
  int close_lag_worst = 0;
  int close_lag_checked = 0;
  int close_lag_early = 0;
  int close_floor = 0;
  int last_close_cycle = 0;

  // Follow the writer's stop of hits for crossings that the progress has reached
  // The reference lets the writer stop taking hits of such a crossing in any cycle before its
  // close. The writer stops them once the crossing is the oldest one open, so the model reads
  // that stop from the cache and judges hits and tokens by it.
  bit follow_arm = 1'b0;
  int n_tok_last_accept = 0;
  int n_close_tok_holds = 0;

  // Writer log queue model: fill, predicted drops and free-list entries held back
  int lq_fill = 0;
  int lq_drops = 0;
  int lq_free_waits = 0;
  int quarantined_pages = 0;
  int quarantines = 0;
  int unknown_quarantines = 0;
  bit retired_track = 1'b0;
  int expected_retired = 0;
  int retire_details[$];
  int retire_details_checked = 0;
  int max_used = 0;
  int cycle = 0;
  int full_drop_checks = 0;
  longint n_stall = 0;
  int prev_used = 0;

  function automatic int cn_of(int k);
    return ((k % CNS) + CNS) % CNS;
  endfunction

  function automatic void ensure(int k);
    if (!x.exists(k)) begin
      xing_t n;
      n.ticked = 0;
      n.accepting = 0;
      n.prog_reached = 0;
      n.closed_seen = 0;
      n.desc_seen = 0;
      n.late_sent = 0;
      n.incomplete = 0;
      n.freed = 0;
      n.expired = 0;
      n.in_table = 0;
      n.flags = '0;
      n.sent = 0;
      n.stored = 0;
      n.due_cycle = -1;
      n.due_early = 0;
      n.desc = '0;
      x[k] = n;
    end
  endfunction

  // Beats

  typedef struct {
    bit hit_valid;
    int hit_k;
    logic [AK_HIT_W-1:0] hit;
    bit tick_valid;
    int tick_k;
    logic [15:0] mask;
    bit prog_valid;
    int prog_k;
    bit tok_valid;
    int tok_first;
    int tok_last;
    logic [AK_TOK_W-1:0] tok;
    bit stale;
    bit restart;
  } beat_t;

  beat_t beats[$];
  beat_t inner_beats[$];

  function automatic beat_t empty_beat();
    beat_t b;
    b.hit_valid = 0;
    b.hit_k = 0;
    b.hit = '0;
    b.tick_valid = 0;
    b.tick_k = 0;
    b.mask = '0;
    b.prog_valid = 0;
    b.prog_k = 0;
    b.tok_valid = 0;
    b.tok_first = 0;
    b.tok_last = 0;
    b.tok = '0;
    b.stale = 0;
    b.restart = 0;
    return b;
  endfunction

  // Apply a beat to the model in stream order: cluster, token, progress, tick
  function automatic void model_beat(beat_t b);
    if (b.restart) restart_quiet = 1'b0;
    if (b.stale) return;
    if (b.hit_valid) begin
      ensure(b.hit_k);
      n_sent++;
      if (x[b.hit_k].accepting) begin
        x[b.hit_k].records.push_back(b.hit[63:12]);
        x[b.hit_k].sent++;
        if (b.hit[AK_HIT_CORR_BIT]) x[b.hit_k].flags[AK_FLAG_ECC_CORR] = 1'b1;
        if (b.hit[AK_HIT_UNC_BIT]) x[b.hit_k].flags[AK_FLAG_ECC_UNC] = 1'b1;
      end else begin
        n_late++;
        x[b.hit_k].late_sent = 1'b1;
      end
    end
    if (b.tok_valid) begin
      bit first_closed;
      for (int k = b.tok_first; k <= b.tok_last; k++) begin
        ensure(k);
        if (x[k].accepting) x[k].flags |= b.tok[AK_TOK_CAUSE_LSB+:10];
      end

      // Expect an entry when the first crossing has closed, even if later ones are open
      first_closed = !x[b.tok_first].accepting;
      if (first_closed) exp_tok_logs++;

      // Expect one entry per token on closed crossings, with the link and the lowest cause
      if (tok_cause_check) begin
        int cause;
        cause = 0;
        for (int i = 15; i >= 0; i--) if (b.tok[AK_TOK_CAUSE_LSB+i]) cause = i;
        if (!first_closed) open_tok_causes[cause]++;
        else begin
          closed_tok_causes[cause]++;
          exp_tok_entries.push_back({16'd0, 1'b0, b.tok[AK_TOK_LINK_LSB+:4], 5'(cause),
                                     12'(cn_of(b.tok_first))});
        end
      end
    end
    if (b.prog_valid) begin
      prog_k = b.prog_k;
      for (int k = b.prog_k; k >= 0 && x.exists(k) && !x[k].prog_reached; k--) begin
        x[k].prog_reached = 1'b1;
        if (x[k].accepting && x[k].due_cycle < 0) begin
          x[k].due_cycle = cycle;
          x[k].due_early = 1'b1;
        end
      end
    end
    if (b.tick_valid) begin
      int cut;
      ensure(b.tick_k);
      era_k = b.tick_k;
      x[b.tick_k].ticked = 1'b1;
      x[b.tick_k].accepting = !resync_mode;
      cut = b.tick_k - int'(cfg_window) - 1;
      if (cut >= 0) begin
        ensure(cut);
        if (x[cut].accepting) begin
          x[cut].accepting = 1'b0;
          if (x[cut].due_cycle < 0) x[cut].due_cycle = cycle;
          if (b.mask != 0) begin
            x[cut].incomplete = 1'b1;
            exp_incomplete_logs++;
          end
        end else if (window_loose && b.mask != 0 && !x[cut].closed_seen) begin
          // A repeated tick finds the crossing it names still closing, so its mask may be logged
          maybe_incomplete_logs++;
        end
      end
    end
  endfunction

  // Stimulus generator

  int period = 12;
  int hits_min = 4;
  int hits_max = 14;
  real lag_p = 0.0;
  int lag_extra = 3;
  real late_p = 0.0;
  bit late_burst = 1'b0;
  int late_span = 40;
  real tok_p = 0.0;
  real closed_tok_p = 0.0;
  bit tok_every = 1'b0;
  real tok_every_closed_p = 0.3;
  real hit_rate = 1.0;
  real corr_p = 0.02;
  bit gen_on = 1'b0;
  bit gen_ticks = 1'b1;
  bit gen_prog_on = 1'b1;
  int gen_k = 0;
  int gen_prog = -1;
  int last_tick = 0;
  int hold_until[int];
  int pend_k[$];
  int max_k = -1;

  // Random sources: the centroid stream, descriptor ready, zone-reader and trigger-unit bank use,
  // frees, descriptor table reads and the test sequence
  ak_tb_random stream_random = new("stream");
  ak_tb_random ready_random = new("desc.ready");
  ak_tb_random zrd_random = new("zrd");
  ak_tb_random l1_random = new("l1.banks");
  ak_tb_random free_random = new("free");
  ak_tb_random table_random = new("dt");
  ak_tb_random test_random = new("test");

  function automatic bit chance(ak_tb_random source, real p);
    return source.draw(1000000) < int'(p * 1_000_000.0);
  endfunction

  // Draw from lo to hi, both included, in either order like $urandom_range
  function automatic int range(ak_tb_random source, int lo, int hi);
    return (lo <= hi) ? lo + int'(source.draw(hi - lo + 1)) : hi + int'(source.draw(lo - hi + 1));
  endfunction

  // Pick a token cause, only receiver and time-stamp causes in tok_causes
  function automatic logic [15:0] token_cause();
    int picks[3] = '{AK_FLAG_CRC, AK_FLAG_ALIGN, AK_FLAG_TIMESTAMP};
    if (tok_cause_check) return 16'(1 << picks[stream_random.draw(3)]);
    return 16'(1 << stream_random.draw(5));
  endfunction

  function automatic logic [AK_HIT_W-1:0] make_hit(int k, bit flags_ok);
    logic [AK_HIT_W-1:0] h;
    logic [95:0] words;
    for (int word = 0; word < 3; word++) words[32*word+:32] = stream_random.next();
    h = AK_HIT_W'(words);
    h[AK_HIT_CN_LSB+:12] = 12'(cn_of(k));
    h[AK_HIT_CORR_BIT] = flags_ok && chance(stream_random, corr_p);
    h[AK_HIT_UNC_BIT] = flags_ok && chance(stream_random, corr_p / 2.0);
    return h;
  endfunction

  function automatic int pending_for(int k);
    int n;
    n = 0;
    foreach (pend_k[i]) if (pend_k[i] <= k) n++;
    return n;
  endfunction

  // Put a token on a beat without a tick, naming closed or cut crossings, crossings around the
  // last progress or open ones
  function automatic void add_token(ref beat_t b);
    int cut;
    int first;
    int last;
    cut = gen_k - int'(cfg_window) - 1;
    if (b.tick_valid || b.tok_valid || cut < 9) return;
    if (chance(stream_random, tok_every_closed_p)) begin
      first = range(stream_random, cut - 8, cut);
      last = first;
    end else if (gen_prog_on && gen_prog > cut && chance(stream_random, 0.5)) begin
      first = range(stream_random, gen_prog - 1, gen_prog);
      last = range(stream_random, first, (first + 2 < gen_k) ? first + 2 : gen_k);
    end else begin
      first = range(stream_random, cut + 1, gen_k);
      last = range(stream_random, first, gen_k);
    end
    b.tok_valid = 1'b1;
    b.tok_first = first;
    b.tok_last = last;
    b.tok[AK_TOK_FIRST_LSB+:12] = 12'(cn_of(first));
    b.tok[AK_TOK_LAST_LSB+:12] = 12'(cn_of(last));
    b.tok[AK_TOK_CAUSE_LSB+:16] = token_cause();
    b.tok[AK_TOK_LINK_LSB+:4] = 4'(stream_random.next());
  endfunction

  // Produce the next beat, or nothing this cycle
  function automatic void generate_beat();
    beat_t b;
    b = empty_beat();
    if (!gen_on) return;

    // Tick at every strobe
    if (gen_ticks && cycle - last_tick >= period) begin
      int cut;
      gen_k++;
      last_tick = cycle;
      b.tick_valid = 1'b1;
      b.tick_k = gen_k;
      cut = gen_k - int'(cfg_window) - 1;
      b.mask = (cut >= 0 && gen_prog < cut) ? 16'(1 + stream_random.draw(16'hFFFF)) : 16'h0;
      if (gen_k - 1 >= 0) begin
        int n;
        n = range(stream_random, hits_min, hits_max);
        for (int i = 0; i < n; i++) pend_k.push_back(gen_k - 1);
        if (chance(stream_random, lag_p)) hold_until[gen_k-1] = gen_k + int'(cfg_window) + lag_extra;
      end
      beats.push_back(b);
      return;
    end

    // Tokens on open crossings that progress has not reached
    if (chance(stream_random, tok_p) && gen_k - gen_prog >= 2) begin
      int first;
      int last;
      first = range(stream_random, gen_prog + 1, gen_k);
      last = range(stream_random, first, (first + 3 < gen_k) ? first + 3 : gen_k);
      if (first >= 0 && x.exists(first) && x.exists(last) && x[first].accepting
          && x[last].accepting) begin
        b.tok_valid = 1'b1;
        b.tok_first = first;
        b.tok_last = last;
        b.tok[AK_TOK_FIRST_LSB+:12] = 12'(cn_of(first));
        b.tok[AK_TOK_LAST_LSB+:12] = 12'(cn_of(last));
        b.tok[AK_TOK_CAUSE_LSB+:16] = token_cause();
        b.tok[AK_TOK_LINK_LSB+:4] = 4'(stream_random.next());
      end
    end else if (chance(stream_random, closed_tok_p) && close_k - 3 > 0) begin
      int first;
      first = range(stream_random, (close_k > 20) ? close_k - 20 : 0, close_k - 1);
      if (x.exists(first) && x[first].closed_seen) begin
        b.tok_valid = 1'b1;
        b.tok_first = first;
        b.tok_last = first;
        b.tok[AK_TOK_FIRST_LSB+:12] = 12'(cn_of(first));
        b.tok[AK_TOK_LAST_LSB+:12] = 12'(cn_of(first));
        b.tok[AK_TOK_CAUSE_LSB+:16] = token_cause();
        b.tok[AK_TOK_LINK_LSB+:4] = 4'(stream_random.next());
      end
    end

    // Late hits on crossings seen closed
    if ((late_burst || chance(stream_random, late_p)) && close_k > 0) begin
      int k;
      k = range(stream_random, (close_k > late_span) ? close_k - late_span : 0, close_k - 1);
      if (x.exists(k) && x[k].closed_seen) begin
        b.hit_valid = 1'b1;
        b.hit_k = k;
        b.hit = make_hit(k, 1'b0);
      end
    end else if (pend_k.size() > 0 && chance(stream_random, hit_rate)) begin
      // On-time hits, oldest first
      b.hit_valid = 1'b1;
      b.hit_k = pend_k.pop_front();
      b.hit = make_hit(b.hit_k, 1'b1);
    end

    // Progress once a crossing has sent every hit and is not held
    if (gen_prog_on && gen_prog + 1 < gen_k) begin
      int c;
      c = gen_prog + 1;
      if (pending_for(c) == 0 && !(b.hit_valid && b.hit_k > c && 0)
          && (!hold_until.exists(c) || gen_k >= hold_until[c])) begin
        b.prog_valid = 1'b1;
        b.prog_k = c;
        gen_prog = c;
      end
    end

    if (tok_every) add_token(b);
    if (b.hit_valid || b.prog_valid || b.tok_valid) beats.push_back(b);
  endfunction

  // Zone reader and trigger unit models

  real desc_ready_p = 0.8;
  real bank_busy_p = 0.03;
  bit zrd_single = 1'b0;
  bit l1_pattern = 1'b0;
  int l1_left = 0;
  logic [NB-1:0] l1_mask = '0;
  int free_delay_min = 50;
  int free_delay_max = 400;
  real quarantine_p = 0.0;
  real unknown_p = 0.0;
  bit free_unknown = 1'b0;
  bit free_hold = 1'b0;
  bit l1_on = 1'b1;
  real dt_read_p = 0.02;
  int dt_wait = 0;
  int dt_closes = 0;
  int dt_worst = 0;
  int dt_done = 0;

  typedef struct {
    int k;
    int due;
    logic [63:0] desc;
  } held_t;
  held_t held[$];
  bit free_active = 1'b0;
  held_t free_cur;
  held_t unknown_chains[$];
  bit dt_active = 1'b0;
  int dt_k;
  int dt_reads = 0;
  int zrd_hold[NB];

  // Walk a closed chain and compare it with the model
  task automatic check_chain(int k, logic [63:0] d);
    int count;
    int used;
    int p;
    int pages;
    int prev_page;
    logic [51:0] got[$];
    logic [51:0] want[$];
    count = int'(d[AK_DESC_COUNT_LSB+:AK_COUNT_W]);
    if (count == 0) return;
    p = int'(d[AK_DESC_TAIL_LSB+:12]);
    used = ((count - 1) % 4) + 1;
    pages = (count + 3) / 4;
    prev_page = p;
    for (int pg = 0; pg < pages; pg++) begin
      int link;
      for (int s = 0; s < used; s++) begin
        logic [63:0] rec;
        bit corr;
        bit unc;
        tb_decode(mem_word(bank_of(p), word_of(p, s)), rec, corr, unc);
        if (corr || unc) tb_fail($sformatf("crossing %0d: ECC error in page %0d", k, p));
        if (s == 0) link = int'(rec[11:0]);
        else if (int'(rec[11:0]) != link)
          tb_fail($sformatf("crossing %0d: records of page %0d carry different links", k, p));
        got.push_back(rec[63:12]);
      end
      if (pg == 1) prev_page = p;
      used = 4;
      if (pg + 1 < pages) p = link;
    end
    if (p != int'(d[AK_DESC_HEAD_LSB+:12]))
      tb_fail($sformatf("crossing %0d: chain ends at %0d, head %0d", k, p, d[AK_DESC_HEAD_LSB+:12]));
    if (prev_page != int'(d[AK_DESC_PREV_LSB+:12]))
      tb_fail($sformatf("crossing %0d: page before the tail %0d, descriptor %0d", k, prev_page,
                        d[AK_DESC_PREV_LSB+:12]));
    want = x[k].records;
    got.sort();
    want.sort();
    // Every stored record was sent on time, each exactly once
    begin
      int j;
      j = 0;
      foreach (got[i]) begin
        while (j < want.size() && want[j] < got[i]) j++;
        if (j >= want.size() || want[j] != got[i])
          tb_fail($sformatf("crossing %0d: stored record %h was not sent on time", k, got[i]));
        j++;
      end
    end
  endtask

  // Check one descriptor taken by the zone reader model
  task automatic take_descriptor(logic [63:0] d, logic [11:0] cn);
    int k;
    int count;
    logic [9:0] want;
    logic [9:0] got;
    k = desc_k;
    if (!x.exists(k) || !x[k].closed_seen)
      tb_fail($sformatf("descriptor for crossing %0d ahead of its close", cn));
    if (cn != 12'(cn_of(k))) tb_fail($sformatf("descriptor for crossing %0d, expected %0d", cn, cn_of(k)));
    count = int'(d[AK_DESC_COUNT_LSB+:AK_COUNT_W]);
    if (!d[AK_DESC_VALID_BIT] || d[AK_DESC_EXPIRED_BIT] || d[AK_DESC_CNHI_LSB+:2] != cn[11:10])
      tb_fail($sformatf("crossing %0d: bad descriptor header %h", k, d));
    if (count > x[k].sent)
      tb_fail($sformatf("crossing %0d: count %0d above %0d hits sent", k, count, x[k].sent));
    got = d[AK_DESC_FLAGS_LSB+:10];

    // Around a window write a crossing that a lowered window passes before its own tick stops
    // taking hits earlier than the model expects. Its hits then count as late, and it must carry
    // the incomplete flag whenever it lost one.
    if (window_loose && count < x[k].sent && !got[AK_FLAG_FULL]) begin
      n_late += x[k].sent - count;
      x[k].late_sent = 1'b1;
      x[k].sent = count;
    end
    if (count < x[k].sent && !got[AK_FLAG_FULL])
      tb_fail($sformatf("crossing %0d: count %0d below %0d sent without store full", k, count,
                        x[k].sent));
    n_drops += x[k].sent - count;
    n_stored += count;
    want = x[k].flags;
    if (x[k].incomplete) want[AK_FLAG_INCOMPLETE] = 1'b1;
    if (count < x[k].sent) want[AK_FLAG_FULL] = 1'b1;
    if (x[k].late_sent) want[AK_FLAG_LATE] = got[AK_FLAG_LATE];

    // A crossing may then also be flagged incomplete on its progress alone
    if (window_loose) begin
      if (x[k].late_sent && !got[AK_FLAG_INCOMPLETE])
        tb_fail($sformatf("crossing %0d: hits lost without the incomplete flag, flags %b", k, got));
      if (got[AK_FLAG_INCOMPLETE] && !want[AK_FLAG_INCOMPLETE]) n_guessed++;
      want[AK_FLAG_INCOMPLETE] = got[AK_FLAG_INCOMPLETE];
    end
    if (got != want) tb_fail($sformatf("crossing %0d: flags %b, expected %b", k, got, want));
    for (int f = 0; f < 10; f++) if (want[f]) n_flag[f]++;
    check_chain(k, d);
    x[k].desc = d;
    x[k].desc_seen = 1'b1;
    x[k].stored = count;
    // A crossing closed empty during a resync leaves the table alone
    if (!(resync_mode && count == 0)) begin
      x[k].in_table = 1'b1;
      if (x.exists(k - 1024)) x[k-1024].in_table = 1'b0;
    end
    if (count > 0) begin
      held_t h;
      h.k = k;
      h.desc = d;
      h.due = cycle + range(free_random, free_delay_min, free_delay_max);
      held.push_back(h);
    end
    desc_k++;
  endtask

  // Ownership check: every page in one list or the buffer, one chain, or retired

  int seen_page[PAGES];
  string seen_where[PAGES];
  int own_checks = 0;

  task automatic mark(int p, string where);
    if (p < 0 || p >= PAGES) tb_fail($sformatf("page %0d out of range in %s", p, where));
    if (seen_page[p] != 0) begin
      for (int j = 0; j < n_lists; j++)
        $display("[tb_wr] list %0d: live %b head %0d tail %0d", j, v_live[j], v_list_head[j],
                 v_list_tail[j]);
      $display("[tb_wr] retired %0d, upset page %0d", store_retired, upset_page);
    end
    if (seen_page[p] != 0)
      tb_fail($sformatf("page %0d owned twice (%s and %s)", p, seen_where[p], where));
    seen_page[p] = 1;
    seen_where[p] = where;
  endtask

  task automatic mark_chain(int count, int tail, int head, string where);
    int p;
    int pages;
    if (count == 0) return;
    pages = (count + 3) / 4;
    p = tail;
    for (int i = 0; i < pages; i++) begin
      mark(p, where);
      if (i + 1 < pages) p = link_of(p);
    end
    if (p != head) tb_fail($sformatf("%s chain ends at %0d, head %0d", where, p, head));
  endtask

  task automatic mark_desc(logic [63:0] d, string where);
    mark_chain(int'(d[AK_DESC_COUNT_LSB+:AK_COUNT_W]), int'(d[AK_DESC_TAIL_LSB+:12]),
               int'(d[AK_DESC_HEAD_LSB+:12]), where);
  endtask

  task automatic check_ownership();
    int total;
    total = 0;
    foreach (seen_page[p]) seen_page[p] = 0;

    // Free lists and the buffer, each list as long as the manager counts it
    for (int j = 0; j < n_lists; j++) begin
      if (v_live[j]) begin
        int p;
        int steps;
        p = int'(v_list_head[j]);
        steps = 0;
        forever begin
          mark(p, "list");
          if (p == int'(v_list_tail[j])) break;
          p = link_of(p);
          steps++;
          if (steps > PAGES) tb_fail($sformatf("list %0d does not reach its tail", j));
        end
        if (steps + 1 != int'(v_list_count[j]))
          tb_fail($sformatf("list %0d holds %0d pages, counted %0d", j, steps + 1, v_list_count[j]));
      end
    end
    for (int i = 0; i < n_slots; i++) if (v_buf_valid[i]) mark(int'(v_buf_page[i]), "buffer");

    // Open chains in the pointer cache
    for (int e = 0; e < n_entries; e++) begin
      if (v_open[e]) mark_chain(int'(v_count[e]), int'(v_tail[e]), int'(v_head[e]), "open entry");
    end

    // Closed chains on their way to the zone reader, held by the trigger model, or being freed
    if (dut.u_cache.ak_close_valid) mark_desc(dut.u_cache.ak_close_desc, "close stage");
    for (int i = 0; i < int'(dut.u_desc.u_fifo.count_q); i++)
      mark_desc(v_fifo[(int'(dut.u_desc.u_fifo.rd_ptr_q) + i) % 4], "descriptor FIFO");
    foreach (held[i]) mark_desc(held[i].desc, "held chain");
    if (free_active) mark_desc(free_cur.desc, "free request");
    foreach (unknown_chains[i]) mark_desc(unknown_chains[i].desc, "chain of an uncorrectable descriptor");

    foreach (seen_page[p]) total += seen_page[p];
    if (total + int'(store_retired) != PAGES)
      tb_fail($sformatf("%0d pages owned and %0d retired, expected %0d", total, store_retired,
                        PAGES));
    if (int'(store_used) != PAGES - free_pages())
      tb_fail($sformatf("STORE_USED %0d, %0d pages free", store_used, free_pages()));
    own_checks++;
  endtask

  function automatic int free_pages();
    int n;
    n = 0;
    for (int j = 0; j < n_lists; j++) begin
      if (v_live[j]) begin
        int p;
        p = int'(v_list_head[j]);
        n++;
        while (p != int'(v_list_tail[j]) && n <= PAGES) begin
          p = link_of(p);
          n++;
        end
      end
    end
    for (int i = 0; i < n_slots; i++) if (v_buf_valid[i]) n++;
    return n;
  endfunction

  // Drive and sample every cycle

  bit own_on = 1'b1;
  int own_every = 1;
  bit com_taken = 1'b0;
  bit desc_taken = 1'b0;
  bit free_taken = 1'b0;
  logic [NB-1:0] zrd_gnt_seen = '0;

  // Free take wait of the trigger unit's commands, against the bound of the interface reference
  bit free_wait_on = 1'b0;
  int free_wait = 0;
  bit free_wait_several = 1'b0;
  bit free_wait_mark = 1'b0;
  int free_wait_checked = 0;
  int free_wait_longest = 0;
  int free_wait_marks = 0;
  int free_wait_steals = 0;

  // Lists that retire, whose pages RETIRED and STORE_USED count from the cycle after the return
  logic [3:0] live_seen = '0;
  logic [12:0] retired_seen = '0;
  bit quarantine_seen = 1'b0;
  int retire_timing_checks = 0;
  event sampled;

  always begin
    @(negedge ak_clk);
    drive();
    #4;
    sample();
    ->sampled;
  end

  task automatic step();
    @(sampled);
  endtask

  task automatic drive();
    resync_close = 1'b0;
    resync_rebuild = 1'b0;
    resync_restart = 1'b0;
    peak_reset = 1'b0;
    if (!ak_rst_n) begin
      com_valid = 1'b0;
      free_valid = 1'b0;
      desc_ready = 1'b0;
      return;
    end

    // Stream
    if (com_taken) void'(beats.pop_front());
    if (beats.size() < 2) generate_beat();
    com_valid = beats.size() > 0;
    if (com_valid) begin
      com_hit_valid = beats[0].hit_valid;
      com_hit = beats[0].hit;
      com_tick_valid = beats[0].tick_valid;
      com_tick_cn = 12'(cn_of(beats[0].tick_k));
      com_tick_mask = beats[0].mask;
      com_tick_restart = beats[0].restart;
      com_prog_valid = beats[0].prog_valid;
      com_prog_cn = 12'(cn_of(beats[0].prog_k));
      com_tok_valid = beats[0].tok_valid;
      com_tok = beats[0].tok;
    end else begin
      com_hit_valid = 1'b0;
      com_tick_valid = 1'b0;
      com_prog_valid = 1'b0;
      com_tok_valid = 1'b0;
    end

    // Zone reader: descriptor ready and banks held by reads
    desc_ready = chance(ready_random, desc_ready_p);
    if (zrd_single && wr_ready && zrd_hold.sum() == 0 && chance(zrd_random, 0.03)) begin
      int bank = zrd_random.draw(NB);
      zrd_hold[bank] = 10 + zrd_random.draw(31);
    end
    for (int b = 0; b < NB; b++) begin
      if (zrd_req[b] && zrd_gnt_seen[b]) zrd_req[b] = 1'b0;
      if (zrd_hold[b] > 0) zrd_hold[b]--;
      else if (wr_ready && chance(zrd_random, bank_busy_p)) zrd_hold[b] = 1 + zrd_random.draw(40);
      zrd_bank[b] = zrd_hold[b] > 0;
      if (zrd_hold[b] > 0 && !zrd_req[b]) begin
        zrd_req[b] = 1'b1;
        zrd_addr[b*AW+:AW] = AW'(zrd_random.next());
      end
      l1_bank[b] = wr_ready && chance(l1_random, bank_busy_p / 2.0);
    end

    // Trigger-unit reads held on a set of banks for a while, all four banks at times
    if (l1_pattern && wr_ready) begin
      if (l1_left > 0) begin
        l1_left--;
      end else begin
        l1_left = 4 + l1_random.draw(27);
        l1_mask = chance(l1_random, 0.3) ? 4'b1111 : 4'(l1_random.next());
      end
      l1_bank = l1_mask;
    end

    // Trigger unit: free held chains once due
    if (free_taken) begin
      free_active = 1'b0;
      free_valid = 1'b0;
    end
    if (!free_active && l1_on && !free_hold && held.size() > 0 && cycle >= held[0].due) begin
      free_cur = held.pop_front();
      free_active = 1'b1;
      free_valid = 1'b1;
      free_head = free_cur.desc[AK_DESC_HEAD_LSB+:12];
      free_tail = free_cur.desc[AK_DESC_TAIL_LSB+:12];
      free_count = free_cur.desc[AK_DESC_COUNT_LSB+:14];
      free_quarantine = chance(free_random, quarantine_p);
      free_expire = 1'b1;
      free_cn = 12'(cn_of(free_cur.k));

      // Quarantine as the expiry engine does for an uncorrectable descriptor: no page, no count
      free_unknown = chance(free_random, unknown_p);
      if (free_unknown) begin
        free_quarantine = 1'b1;
        free_head = '0;
        free_tail = '0;
        free_count = '0;
      end
    end

    // Trigger unit: the expiry pointer passes a crossing once its chain is freed, or at
    // once while frees are held, because held chains stand for chains handed to accepts
    begin
      int k;
      k = desc_k;
      if (!free_hold && held.size() > 0 && held[0].k < k) k = held[0].k;
      if (!free_hold && free_active && free_cur.k < k) k = free_cur.k;
      if (k > expiry_k) expiry_k = k;
      expiry_cn = 12'(cn_of(expiry_k));
    end

    // Trigger unit: descriptor table reads
    if (dt_active && dt_ack) begin
      dt_active = 1'b0;
      dt_req = 1'b0;
      dt_done++;
      if (dt_wait - dt_closes > dt_worst) dt_worst = dt_wait - dt_closes;
      if (dt_wait > AK_DESC_READ_MAX + dt_closes)
        tb_fail($sformatf("descriptor read answered after %0d cycles with %0d closes", dt_wait,
                          dt_closes));
      dt_wait   = 0;
      dt_closes = 0;
      if (dt_unc) tb_fail("uncorrectable descriptor read");
      if (x.exists(dt_k) && x[dt_k].in_table && x[dt_k].desc_seen) begin
        logic [63:0] w;
        w = x[dt_k].desc;
        if ({dt_rdata[63:61], dt_rdata[49:0]} != {w[63:61], w[49:0]})
          tb_fail($sformatf("table entry of crossing %0d is %h, expected %h", dt_k, dt_rdata, w));
        dt_reads++;
      end
    end
    if (!dt_active && l1_on && chance(table_random, dt_read_p) && desc_k > 0) begin
      dt_k = range(table_random, (desc_k > 900) ? desc_k - 900 : 0, desc_k - 1);
      dt_active = 1'b1;
      dt_req = 1'b1;
      dt_we = 1'b0;
      dt_idx = 10'(cn_of(dt_k));
    end
  endtask

  // Step the log queue model with the entries offered this cycle
  // The close, the table result and the token enter in that order while there is room, the
  // oldest entry leaves in every cycle, and a free-list entry is taken only at a fill of two or less.
  task automatic model_log_queue();
    int pop;
    int room;
    int offered;
    int taken;
    int free_in;
    if (int'(dut.u_log.fill_q) != lq_fill)
      tb_fail($sformatf("writer log queue holds %0d entries, the model %0d", dut.u_log.fill_q, lq_fill));
    if (dut.u_log.ak_free_ready != (lq_fill <= 2))
      tb_fail($sformatf("free-list log entry ready %0d at a fill of %0d", dut.u_log.ak_free_ready, lq_fill));
    pop = (lq_fill != 0);
    room = LOG_DEPTH - lq_fill + pop;
    offered = int'(dut.u_log.close_new) + int'(dut.u_log.ak_desc_valid) + int'(dut.u_log.ak_tok_valid);
    taken = (offered < room) ? offered : room;
    lq_drops += offered - taken;
    if (dut.u_log.ak_free_valid && lq_fill > 2) lq_free_waits++;
    free_in = int'(dut.u_log.ak_free_valid && lq_fill <= 2);
    lq_fill = lq_fill + taken + free_in - pop;
  endtask

  // Starved requests of one bank in this cycle
  function automatic int starved_of(int b);
    case (b)
      0: return $countones(u_sto.u_bank[0].u_arb.starved_req);
      1: return $countones(u_sto.u_bank[1].u_arb.starved_req);
      2: return $countones(u_sto.u_bank[2].u_arb.starved_req);
      default: return $countones(u_sto.u_bank[3].u_arb.starved_req);
    endcase
  endfunction

  // Time a free command from its first offered cycle to its take
  // The reference bounds the take at STARVE_LIMIT + 2 cycles, and at STARVE_LIMIT + 4 while
  // several requests are starved at once in the bank of the splice. A quarantine waits for the
  // log port and is left out.
  task automatic check_free_wait();
    int bound;
    if (!free_wait_on || !free_valid || free_quarantine) begin
      free_wait = 0;
      free_wait_several = 1'b0;
      free_wait_mark = 1'b0;
      return;
    end
    free_wait++;
    if (starved_of(int'(dut.u_free.splice_bank)) > 1) free_wait_several = 1'b1;
    if (!dut.exp_ready) free_wait_mark = 1'b1;
    if (!dut.exp_ready && dut.u_free.pop_fire && dut.u_free.pop_bank == dut.u_free.splice_bank)
      free_wait_steals++;
    if (!free_taken) return;
    bound = free_wait_several ? AK_DEFAULT_STARVE + 4 : AK_DEFAULT_STARVE + 2;
    if (free_wait > bound)
      tb_fail($sformatf("free of crossing %0d taken in its cycle %0d, bound %0d (several starved %0b, mark wait %0b)",
                        free_cur.k, free_wait, bound, free_wait_several, free_wait_mark));
    if (free_wait > free_wait_longest) free_wait_longest = free_wait;
    if (free_wait_mark) free_wait_marks++;
    free_wait_checked++;
    free_wait = 0;
    free_wait_several = 1'b0;
    free_wait_mark = 1'b0;
  endtask

  // Stop the hits of reached crossings that the writer no longer accepts, and count the tokens
  // taken in a closing crossing's last accepting cycle
  // The writer takes a beat one register after its port, so the model is applied at that take.
  task automatic follow_writer_arm(beat_t b);
    int e;
    for (int k = close_k; k <= era_k; k++) begin
      e = cn_of(k) % ENTRIES;
      if (x.exists(k) && x[k].accepting && x[k].prog_reached && !dut.u_cache.accept_q[e]
          && dut.u_cache.entry_cn_q[e] == 12'(cn_of(k)))
        x[k].accepting = 1'b0;
    end
    if (b.tok_valid && dut.u_cache.close_arm && cn_of(b.tok_first) <= int'(dut.u_cache.close_cn_q)
        && int'(dut.u_cache.close_cn_q) <= cn_of(b.tok_last))
      n_tok_last_accept++;
  endtask

  task automatic sample();
    bit list_fell;
    cycle++;
    if (cycle > WATCHDOG) tb_fail("watchdog expired");
    com_taken = com_valid && com_ready;
    if (com_valid && !com_ready && wr_ready) n_stall++;

    // Time the descriptor read, less the cycles that close writes take from the table
    if (dt_active && !dt_ack) dt_wait++;
    if (dt_active && closed_valid) dt_closes++;
    desc_taken = desc_valid && desc_ready;
    free_taken = free_valid && free_ready;
    zrd_gnt_seen = zrd_gnt;
    if (!ak_rst_n) lq_fill = 0;
    if (!ak_rst_n) return;
    check_free_wait();

    // Banks of the first pages and records after a sweep or a rebuild
    if (spread_on && dut.u_free.take_fire && spread_takes.size() < 4)
      spread_takes.push_back(bank_of(int'(dut.u_free.ak_pick_page)));
    if (spread_on && dut.s2_store && spread_records.size() < 16)
      spread_records.push_back(int'(dut.s2_bank));

    // Check that a list retired at the last edge is counted at once, and compare the counters
    // with the ownership in that cycle
    list_fell = dut.u_free.ak_ready && |(live_seen & ~v_live);
    if (list_fell && !quarantine_seen) begin
      if (store_retired == retired_seen)
        tb_fail($sformatf("RETIRED %0d does not count the list retired at the last edge",
                          store_retired));
      retire_timing_checks++;
    end

    // Ownership, once the lists exist, before this cycle's handshakes
    if (own_on && dut.u_free.ak_ready && (cycle % own_every == 0 || list_fell)) check_ownership();
    live_seen = v_live;
    retired_seen = store_retired;
    quarantine_seen = free_taken && free_quarantine;
    check_turns();

    if (follow_arm && dut.u_cache.close_open && !dut.u_cache.accept_q[dut.u_cache.close_entry]
        && dut.u_cache.tok_valid_q && dut.u_cache.tok_hit_q[dut.u_cache.close_entry])
      n_close_tok_holds++;
    if (follow_arm && dut.beat_take) begin
      follow_writer_arm(inner_beats[0]);
      model_beat(inner_beats.pop_front());
    end
    if (com_taken && follow_arm) inner_beats.push_back(beats[0]);
    else if (com_taken) model_beat(beats[0]);
    if (retired_track && int'(store_retired) != expected_retired)
      tb_fail($sformatf("RETIRED %0d, expected %0d from the quarantines so far", store_retired,
                        expected_retired));
    if (free_taken) begin
      int pages;
      pages = (int'(free_count) + 3) / 4;
      if (free_quarantine) begin
        quarantined_pages += pages;
        expected_retired += pages;
        quarantines++;
        retire_details.push_back(free_unknown ? cn_of(free_cur.k) % 1024 : int'(free_head));
      end
      if (free_unknown) begin
        unknown_chains.push_back(free_cur);
        unknown_quarantines++;
      end
      x[free_cur.k].freed = 1'b1;
      x[free_cur.k].expired = 1'b1;
    end

    // The trigger unit restarts its closed pointer with the restart pulse, so from then until tick 0
    // no close may be reported to it
    if (closed_valid && restart_quiet)
      tb_fail($sformatf("crossing %0d reported closed after the restart pulse", closed_cn));

    // Closes in order
    if (closed_valid) begin
      ensure(close_k);
      if (closed_cn != 12'(cn_of(close_k)))
        tb_fail($sformatf("closed crossing %0d, expected %0d", closed_cn, cn_of(close_k)));
      if (!x[close_k].ticked) tb_fail($sformatf("crossing %0d closed ahead of its tick", close_k));
      if (x[close_k].accepting && !x[close_k].prog_reached)
        tb_fail($sformatf("crossing %0d closed early without progress", close_k));
      if (x[close_k].accepting) n_early++;
      if (close_bound >= 0 && x[close_k].due_cycle >= 0) begin
        int from;
        int lag;
        from = x[close_k].due_cycle;
        if (last_close_cycle > from) from = last_close_cycle;
        if (close_floor > from) from = close_floor;
        lag = cycle - from;
        if (lag > close_bound)
          tb_fail($sformatf("crossing %0d closed %0d cycles after it was due, bound %0d", close_k,
                            lag, close_bound));
        if (lag > close_lag_worst) close_lag_worst = lag;
        close_lag_checked++;
        if (x[close_k].due_early) close_lag_early++;
      end
      last_close_cycle = cycle;
      x[close_k].accepting = 1'b0;
      x[close_k].closed_seen = 1'b1;
      x[close_k].close_cycle = cycle;
      close_k++;
    end
    if (desc_taken) begin
      // Old crossings closed after the restart are not reported to the trigger unit
      if (old_era && x.exists(desc_k) && !x[desc_k].closed_seen && close_k == desc_k) begin
        x[desc_k].accepting = 1'b0;
        x[desc_k].closed_seen = 1'b1;
        x[desc_k].close_cycle = cycle;
        close_k++;
      end

      // Closes after the resync level carry the resync mark, and no others do
      if (desc_resync && !resync_mode)
        tb_fail($sformatf("crossing %0d marked closed by a resync outside a resync", desc_k));
      if (!desc_resync && resync_mode && x.exists(desc_k) && x[desc_k].close_cycle > resync_cycle + 2)
        tb_fail($sformatf("crossing %0d closed in the resync without the resync mark", desc_k));
      if (desc_resync) n_resync_closes++;
      take_descriptor(desc, desc_cn);
    end

    // Pulses
    p_clusters += cnt_clusters;
    p_closed += cnt_closed;
    p_late += cnt_late;
    p_full += cnt_full;
    for (int f = 0; f < 10; f++) p_flag[f] += cnt_flags[f];
    p_retired_irq += irq_retired;
    for (int s = 0; s < AK_WR_ECC_W; s++) begin
      p_ecc_corr[s] += wr_ecc_corr[s];
      p_ecc_unc[s] += wr_ecc_unc[s];
    end
    if (|wr_ecc_corr[AK_WR_ECC_DESC_BIT-1:0] && wr_ecc_corr[AK_WR_ECC_DESC_BIT]) p_ecc_both++;
    n_ecc_results += $countones(wr_ecc_corr) + $countones(wr_ecc_unc);

    // The trigger unit counts and logs its own descriptor reads
    if (dt_ack && !dt_we && (dt_corr || dt_unc)) begin
      n_dt_ecc++;
      if (wr_ecc_corr[AK_WR_ECC_DESC_BIT] || wr_ecc_unc[AK_WR_ECC_DESC_BIT])
        tb_fail($sformatf("the writer counted the trigger unit's read of descriptor %0d", dt_idx));
    end
    n_fl_reads += $countones(fl_rvalid);
    n_fl_corr += $countones(fl_rvalid & fl_corr);
    if ($countones(fl_rvalid & fl_corr) > 1) n_fl_corr_pairs++;
    if (cnt_full) begin
      // Drop only with every list at its last page and the buffer empty
      if (prev_used < PAGES - 4 - int'(store_retired))
        tb_fail($sformatf("hit dropped with %0d pages in use", prev_used));
      full_drop_checks++;
    end
    if (log_valid && log_entry[21:17] == AK_SRC_WR
        && (log_entry[16:12] == 5'(AK_FLAG_ECC_CORR) || log_entry[16:12] == 5'(AK_FLAG_ECC_UNC)))
      n_ecc_logs++;
    n_log_drops += int'(log_drop);
    if (int'(dut.u_log.fill_q) > log_fill_max) log_fill_max = int'(dut.u_log.fill_q);
    model_log_queue();
    if (log_valid) begin
      case (log_entry[16:12])
        5'(AK_FLAG_INCOMPLETE): n_incomplete_logs++;
        AK_CAUSE_RETIRED: begin
          n_retire_logs++;
          if (retired_track) check_retire_log();
        end
        default: begin
          if (log_entry[21:17] < 5'd16) begin
            n_closed_tok_logs++;
            if (tok_cause_check) begin
              int found[$];
              found = exp_tok_entries.find_first_index(e) with (e == log_entry);
              if (found.size() == 0)
                tb_fail($sformatf("token log entry %h matches no token on a closed crossing", log_entry));
              else exp_tok_entries.delete(found[0]);
            end
          end
        end
      endcase
    end
    if (int'(store_used) > max_used) max_used = int'(store_used);
    prev_used = int'(store_used);
    if (upset_page >= 0 && !v_live[1]) upset_page = -1;
    if (store_peak < store_used) tb_fail("STORE_PEAK below STORE_USED");
    if (wr_idle && !resync_mode) tb_fail("idle outside a resync");
  endtask

  // Test sequences

  task automatic reset_dut();
    ak_rst_n = 1'b0;
    repeat (3) @(posedge ak_clk);
    #2;
    ak_rst_n = 1'b1;
    step();
  endtask

  task automatic clear_model();
    x.delete();
    beats.delete();
    pend_k.delete();
    hold_until.delete();
    held.delete();
    unknown_chains.delete();
    retire_details.delete();
    expected_retired = 0;
    free_active = 1'b0;
    dt_active = 1'b0;
    dt_req = 1'b0;
    era_k = 0;
    prog_k = -1;
    close_k = 0;
    expiry_k = 0;
    desc_k = 0;
    gen_k = 0;
    gen_prog = -1;
    last_tick = cycle;
    resync_mode = 1'b0;
    ensure(0);
    x[0].ticked = 1'b1;
    x[0].accepting = 1'b1;
    n_sent = 0;
    n_late = 0;
    n_stored = 0;
    n_drops = 0;
    p_clusters = 0;
    p_closed = 0;
    p_late = 0;
    p_full = 0;
    exp_incomplete_logs = 0;
    maybe_incomplete_logs = 0;
    n_incomplete_logs = 0;
    exp_tok_logs = 0;
    n_closed_tok_logs = 0;
    n_log_drops = 0;
    lq_drops = 0;
    n_ecc_results = 0;
    n_ecc_logs = 0;
    for (int f = 0; f < 10; f++) begin
      n_flag[f] = 0;
      p_flag[f] = 0;
    end
  endtask

  task automatic wait_ready();
    int start;
    start = cycle;
    while (!wr_ready) begin
      step();
      if (cycle - start > AK_SWEEP_CYCLES + 200) tb_fail("sweep did not finish");
    end
    $display("[tb_wr] sweep done after %0d cycles", cycle - start);
    if (cycle - start < AK_SWEEP_CYCLES) tb_fail("sweep shorter than every word of a bank");
  endtask

  // Run traffic until crossing `last` has been ticked, then close and free everything
  task automatic run_crossings(int last);
    int start;
    start = cycle;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < last) begin
      step();
      if (cycle % 20000 == 0)
        $display("[tb_wr] cycle %0d: crossing %0d, %0d stored, %0d late, %0d pages in use", cycle,
                 gen_k, n_stored, n_late, store_used);
    end
    drain();
  endtask

  // Stop new hits, let every crossing close, and wait for the trigger model to free them
  task automatic drain();
    int start;
    int target;
    lag_p = 0.0;
    late_p = 0.0;
    tok_p = 0.0;
    closed_tok_p = 0.0;
    tok_every = 1'b0;
    hold_until.delete();
    hits_min = 0;
    hits_max = 0;
    start = cycle;
    target = gen_k + int'(cfg_window) + 2;
    while (close_k <= gen_k - int'(cfg_window) - 2 || gen_k < target || pend_k.size() > 0
           || beats.size() > 0) begin
      step();
      if (cycle - start > 200000) tb_fail("crossings did not close");
    end
    gen_ticks = 1'b0;
    while (beats.size() > 0 || desc_k < close_k) begin
      step();
      if (cycle - start > 300000) tb_fail("descriptors did not drain");
    end
    while (!free_hold && (held.size() > 0 || free_active)) begin
      step();
      if (cycle - start > 400000) tb_fail("chains were not freed");
    end
    repeat (20) step();
  endtask

  task automatic check_counts(string label);
    // Let the last descriptor and log entry out before counting, because a close pulses CLOSED
    // and an ECC result pulses its counter a cycle or more before either leaves the writer.
    for (int n = 0; n < 16 && (p_closed != desc_k || n_ecc_logs != n_ecc_results); n++) step();
    if (p_clusters != n_stored)
      tb_fail($sformatf("%s: CLUSTERS pulses %0d, stored %0d", label, p_clusters, n_stored));
    if (p_closed != desc_k) tb_fail($sformatf("%s: CLOSED pulses %0d, closes %0d", label, p_closed, desc_k));
    if (p_late != n_late) tb_fail($sformatf("%s: LATE_HITS pulses %0d, late hits %0d", label, p_late, n_late));
    if (p_full != n_drops) tb_fail($sformatf("%s: FULL_DROPS pulses %0d, drops %0d", label, p_full, n_drops));
    for (int f = 0; f < 10; f++) begin
      if (f != AK_FLAG_LATE && p_flag[f] != n_flag[f])
        tb_fail($sformatf("%s: FLAG_COUNT[%0d] pulses %0d, expected %0d", label, f, p_flag[f], n_flag[f]));
    end
    if (n_incomplete_logs > exp_incomplete_logs
        && n_incomplete_logs <= exp_incomplete_logs + maybe_incomplete_logs)
      exp_incomplete_logs = n_incomplete_logs;
    if (n_incomplete_logs != exp_incomplete_logs)
      tb_fail($sformatf("%s: %0d incomplete log entries, expected %0d", label, n_incomplete_logs,
                        exp_incomplete_logs));

    // Every ECC result of the writer has exactly one log entry
    if (n_ecc_logs != n_ecc_results)
      tb_fail($sformatf("%s: %0d ECC log entries for %0d ECC results of the writer", label, n_ecc_logs,
                        n_ecc_results));
    $display("[tb_wr] %s: %0d ECC results logged, %0d descriptor reads of the trigger unit with an ECC result",
             label, n_ecc_results, n_dt_ecc);

    // Every entry of the close, the table and closed-crossing tokens is sent or reported dropped
    if (n_closed_tok_logs > exp_tok_logs)
      tb_fail($sformatf("%s: %0d token log entries for %0d tokens on closed crossings", label,
                        n_closed_tok_logs, exp_tok_logs));
    if (n_log_drops != (exp_tok_logs - n_closed_tok_logs) + (exp_incomplete_logs - n_incomplete_logs)
        + int'(n_ecc_results - n_ecc_logs))
      tb_fail($sformatf("%s: %0d token, %0d incomplete and %0d ECC log entries missing, %0d reported dropped",
                        label, exp_tok_logs - n_closed_tok_logs, exp_incomplete_logs - n_incomplete_logs,
                        n_ecc_results - n_ecc_logs, n_log_drops));
    $display("[tb_wr] %s: %0d token log entries sent, %0d log entries reported dropped, log queue peak %0d",
             label, n_closed_tok_logs, n_log_drops, log_fill_max);
    if (n_log_drops != lq_drops)
      tb_fail($sformatf("%s: %0d log entries reported dropped, the queue model drops %0d", label, n_log_drops,
                        lq_drops));
    $display("[tb_wr] %s: %0d hits, %0d stored, %0d late, %0d dropped, %0d crossings closed, %0d ownership checks",
             label, n_sent, n_stored, n_late, n_drops, desc_k, own_checks);
  endtask

  // Read the descriptor table through the backdoor and compare with the descriptors seen
  task automatic check_table(string label);
    int checked;
    int start;
    checked = 0;

    // Wait for late flags that the writer has taken but not yet written
    start = cycle;
    while (!dut.u_late.ak_idle || dut.u_desc.late_q || !dut.u_desc.port_idle) begin
      step();
      if (cycle - start > 1000) tb_fail("late flags did not reach the descriptor table");
    end
    foreach (x[k]) begin
      if (x[k].desc_seen && x[k].in_table) begin
        logic [63:0] w;
        bit corr;
        bit unc;
        logic [63:0] d;
        tb_decode(dut.u_desc.u_ram.mem[cn_of(k) % 1024], w, corr, unc);
        d = x[k].desc;
        if (unc) tb_fail($sformatf("%s: table entry of crossing %0d uncorrectable", label, k));
        if ({w[63:61], w[49:0]} != {d[63:61], d[49:0]})
          tb_fail($sformatf("%s: table entry of crossing %0d is %h, expected %h", label, k, w, d));
        if (w[AK_DESC_EXPIRED_BIT] != x[k].expired)
          tb_fail($sformatf("%s: crossing %0d expired bit %b, expected %b", label, k,
                            w[AK_DESC_EXPIRED_BIT], x[k].expired));
        if (x[k].late_sent != w[AK_DESC_FLAGS_LSB+AK_FLAG_LATE])
          tb_fail($sformatf("%s: crossing %0d late flag %b in the table, late hits %b", label, k,
                            w[AK_DESC_FLAGS_LSB+AK_FLAG_LATE], x[k].late_sent));
        checked++;
      end
    end
    $display("[tb_wr] %s: %0d table entries checked", label, checked);
  endtask

  task automatic finish_checks(string label);
    check_counts(label);
    check_table(label);
    check_ownership();
  endtask

  // Steady traffic with early closes, busy banks and frees
  task automatic test_basic();
    bank_busy_p = 0.03;
    run_crossings(600);
    finish_checks("basic");
  endtask

  // Pages taken and chains spliced in turn over the lists, with readers on some banks
  task automatic test_turns();
    longint low;
    longint high;
    bank_busy_p = 0.05;
    run_crossings(800);
    $display("[tb_wr] turns: %0d takes checked, %0d wrapped to a lower list, %0d moved by a busy bank",
             n_take_checks, n_takes_wrapped, n_takes_busy);
    $display("[tb_wr] turns: %0d splices checked", n_splice_checks);
    low = takes_of_list[0];
    high = takes_of_list[0];
    for (int j = 0; j < n_lists; j++) begin
      $display("[tb_wr] turns: list %0d gave %0d pages, took %0d chains, holds %0d pages", j, takes_of_list[j],
               splices_of_list[j], v_list_count[j]);
      if (takes_of_list[j] < low) low = takes_of_list[j];
      if (takes_of_list[j] > high) high = takes_of_list[j];
      if (takes_of_list[j] == 0) tb_fail($sformatf("list %0d gave no page", j));
      if (splices_of_list[j] == 0) tb_fail($sformatf("list %0d took no chain", j));
    end
    $display("[tb_wr] turns: pages given per list from %0d to %0d", low, high);
    if (n_take_checks < 400) tb_fail($sformatf("only %0d takes checked", n_take_checks));
    if (n_takes_wrapped == 0) tb_fail("no take wrapped past the last list");
    if (n_takes_busy == 0) tb_fail("no take moved past a list whose pages were all in busy banks");
    finish_checks("turns");
  endtask

  // One hit per cycle, back to back in one crossing and alternating between two
  task automatic test_rate();
    longint stalls;
    bank_busy_p = 0.0;
    desc_ready_p = 1.0;
    hits_min = 11;
    hits_max = 11;
    run_crossings(300);
    stalls = n_stall;
    $display("[tb_wr] rate: %0d stalled cycles for %0d hits", stalls, n_sent);
    if (n_late != 0) tb_fail("late hits at one hit per cycle");
    if (stalls * 100 > n_sent) tb_fail($sformatf("%0d stalls for %0d hits", stalls, n_sent));
    finish_checks("rate");
  endtask

  // A late hit in every cycle between ticks, spread over the last six closed crossings
  task automatic test_late_burst();
    longint stalls;
    longint late_before;
    bank_busy_p = 0.0;
    desc_ready_p = 1.0;
    hits_min = 0;
    hits_max = 0;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 20) step();
    stalls = n_stall;
    late_before = n_late;
    late_burst = 1'b1;
    late_span = 6;
    while (gen_k < 220) begin
      step();
      if (cycle % 1000 == 0)
        $display("[tb_wr] late_burst: cycle %0d, crossing %0d, %0d late, %0d stalled", cycle,
                 gen_k, n_late - late_before, n_stall - stalls);
    end
    late_burst = 1'b0;
    stalls = n_stall - stalls;
    $display("[tb_wr] late_burst: %0d late hits, %0d stalled cycles", n_late - late_before, stalls);
    if (n_late - late_before < 2000) tb_fail("too few late hits in the burst");
    if (stalls != 0) tb_fail($sformatf("%0d stalled cycles during the burst", stalls));
    drain();
    finish_checks("late_burst");
  endtask

  // Late hits of forty closed crossings in every cycle while the trigger unit reads the table in
  // every cycle, so the late set fills and holds the stream
  task automatic test_late_full();
    longint stalls;
    longint late_before;
    bank_busy_p = 0.0;
    desc_ready_p = 1.0;
    dt_read_p = 1.0;
    hits_min = 0;
    hits_max = 0;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 50) step();
    stalls = n_stall;
    late_before = n_late;
    late_burst = 1'b1;
    late_span = 40;
    while (gen_k < 150) step();
    late_burst = 1'b0;
    stalls = n_stall - stalls;
    $display("[tb_wr] late_full: %0d late hits, %0d stalled cycles", n_late - late_before, stalls);
    if (n_late - late_before < 100) tb_fail("too few late hits");
    if (stalls == 0) tb_fail("the late set never held the stream");
    drain();
    finish_checks("late_full");
  endtask

  // Trigger-unit reads in every cycle against late flags of many crossings, expiry marks
  // and scrub reads
  task automatic test_starve();
    bank_busy_p = 0.0;
    dt_read_p = 1.0;
    cfg_scrub_interval = 16'd1;
    free_delay_min = 10;
    free_delay_max = 60;
    hits_min = 0;
    hits_max = 4;
    late_p = 0.5;
    late_span = 40;
    run_crossings(400);
    $display("[tb_wr] starve: %0d descriptor reads, worst %0d cycles less closes, bound %0d",
             dt_done, dt_worst, AK_DESC_READ_MAX);
    if (dt_done < 500) tb_fail("too few descriptor reads");
    if (n_late < 1000) tb_fail("too few late hits");
    finish_checks("starve");
  endtask

  // Expiry frees back to back while the descriptor table is kept busy and zone reads hold the
  // banks, so a free often waits for the expiry-mark register while pops run
  task automatic test_free_wait();
    bank_busy_p = 0.06;
    dt_read_p = 1.0;
    cfg_scrub_interval = 16'd1;
    free_delay_min = 0;
    free_delay_max = 300;
    hits_min = 4;
    hits_max = 14;
    late_p = 0.05;
    late_span = 40;
    free_wait_on = 1'b1;
    run_crossings(1500);
    $display("[tb_wr] free_wait: %0d frees checked, longest take in cycle %0d, %0d behind an expiry mark",
             free_wait_checked, free_wait_longest, free_wait_marks);
    $display("[tb_wr] free_wait: %0d pops issued into the splice bank of a free held for its expiry mark",
             free_wait_steals);
    if (free_wait_checked < 1000) tb_fail($sformatf("only %0d frees checked", free_wait_checked));
    if (free_wait_marks < 50) tb_fail($sformatf("only %0d frees waited for the expiry-mark register", free_wait_marks));
    finish_checks("free_wait");
  endtask

  // Links lag past the window, so crossings close at the latest tick with a mask
  task automatic test_latest();
    bank_busy_p = 0.02;
    lag_p = 0.4;
    lag_extra = 2;
    run_crossings(300);
    if (exp_incomplete_logs == 0) tb_fail("no crossing closed at the latest tick");
    finish_checks("latest");
  endtask

  // Hits for closed crossings are dropped, counted and flagged in the table
  task automatic test_late();
    bank_busy_p = 0.02;
    late_p = 0.08;
    lag_p = 0.2;
    run_crossings(400);
    if (n_late < 50) tb_fail("too few late hits");
    finish_checks("late");
  endtask

  // Window of one and thirty crossings
  task automatic test_window(int w);
    cfg_window = 5'(w);
    bank_busy_p = 0.02;
    lag_p = (w == 30) ? 0.5 : 0.2;
    lag_extra = 0;
    late_p = 0.02;
    run_crossings((w == 30) ? 300 : 400);
    finish_checks($sformatf("window %0d", w));
  endtask

  // Crossing numbers wrap through 4095 with the window straddling the wrap
  task automatic test_wrap();
    period = 8;
    hits_min = 0;
    hits_max = 4;
    own_every = 8;
    late_p = 0.01;
    free_delay_min = 10;
    free_delay_max = 100;
    run_crossings(CNS + 200);
    finish_checks("wrap");
  endtask

  // An enabled link sends nothing, so no progress comes from reset on and every crossing closes
  // at its latest tick with a mask, through two wraps of the crossing number
  task automatic test_prog_silent();
    period = 8;
    hits_min = 0;
    hits_max = 4;
    own_every = 8;
    free_delay_min = 10;
    free_delay_max = 100;
    gen_prog_on = 1'b0;
    run_crossings(2 * CNS + 110);
    if (prog_k != -1) tb_fail("progress was sent");
    if (n_early != 0) tb_fail($sformatf("%0d crossings closed early", n_early));
    if (exp_incomplete_logs < 2 * CNS)
      tb_fail($sformatf("only %0d crossings closed with a mask", exp_incomplete_logs));
    finish_checks("prog silent");
  endtask

  // Progress stops for more than a crossing range, then jumps to a recent crossing as it does
  // when the silent link returns
  task automatic test_prog_hold();
    int hold_k;
    period = 8;
    hits_min = 0;
    hits_max = 4;
    own_every = 8;
    free_delay_min = 10;
    free_delay_max = 100;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 100) step();

    gen_prog_on = 1'b0;
    hold_k = gen_prog;
    $display("[tb_wr] prog hold: progress held at crossing %0d from cycle %0d", hold_k, cycle);
    while (gen_k < hold_k + CNS + 120) begin
      step();
      if (cycle % 20000 == 0)
        $display("[tb_wr] cycle %0d: crossing %0d, no progress since %0d", cycle, gen_k, hold_k);
    end

    if (n_early > hold_k + 1) tb_fail($sformatf("%0d crossings closed early before the resume", n_early));
    gen_prog = gen_k - int'(cfg_window) - 3;
    gen_prog_on = 1'b1;
    $display("[tb_wr] prog hold: progress resumes at crossing %0d, crossing %0d ticked", gen_prog + 1, gen_k);
    n_early = 0;
    run_crossings(gen_k + 200);
    if (n_early < 150) tb_fail($sformatf("only %0d crossings closed early after the resume", n_early));
    finish_checks("prog hold");
    $display("[tb_wr] prog hold: %0d crossings closed early after the resume", n_early);
  endtask

  // Error and range tokens on open crossings, and on closed ones
  task automatic test_tokens();
    tok_p = 0.05;
    closed_tok_p = 0.02;
    lag_p = 0.2;
    run_crossings(300);
    if (n_closed_tok_logs != exp_tok_logs)
      tb_fail($sformatf("%0d token log entries, expected %0d", n_closed_tok_logs, exp_tok_logs));
    if (exp_tok_logs == 0) tb_fail("no token on a closed crossing");
    finish_checks("tokens");
  endtask

  // Receiver causes and time-stamp errors of the links, on open and closed crossings
  task automatic test_tok_causes();
    int causes[3] = '{AK_FLAG_CRC, AK_FLAG_ALIGN, AK_FLAG_TIMESTAMP};
    tok_cause_check = 1'b1;
    tok_p = 0.05;
    closed_tok_p = 0.02;
    lag_p = 0.2;
    run_crossings(300);
    if (n_closed_tok_logs != exp_tok_logs)
      tb_fail($sformatf("%0d token log entries, expected %0d", n_closed_tok_logs, exp_tok_logs));
    if (exp_tok_entries.size() != 0)
      tb_fail($sformatf("%0d tokens on closed crossings not logged", exp_tok_entries.size()));
    foreach (causes[i]) begin
      $display("[tb_wr] cause %0d: %0d tokens on open crossings, %0d on closed ones", causes[i],
               open_tok_causes[causes[i]], closed_tok_causes[causes[i]]);
      if (open_tok_causes[causes[i]] == 0 || closed_tok_causes[causes[i]] == 0)
        tb_fail($sformatf("cause %0d not sent on both open and closed crossings", causes[i]));
    end
    finish_checks("tok_causes");
  endtask

  // Send one token of cause CRC and wait until it has been judged
  task automatic send_token(int first, int last, int link);
    beat_t b;
    b = empty_beat();
    b.tok_valid = 1'b1;
    b.tok_first = first;
    b.tok_last = last;
    b.tok[AK_TOK_FIRST_LSB+:12] = 12'(cn_of(first));
    b.tok[AK_TOK_LAST_LSB+:12] = 12'(cn_of(last));
    b.tok[AK_TOK_CAUSE_LSB+:16] = 16'(1 << AK_FLAG_CRC);
    b.tok[AK_TOK_LINK_LSB+:4] = 4'(link);
    $display("[tb_wr] tok_long: token %0d to %0d at crossing %0d, next to close %0d", first, last,
             gen_k, close_k);
    beats.push_back(b);
    while (beats.size() > 0) step();
    repeat (20) step();
  endtask

  // Stop the ticks and let every hit and progress out
  task automatic settle_stream();
    gen_ticks = 1'b0;
    while (pend_k.size() > 0 || beats.size() > 0) step();
    repeat (50) step();
  endtask

  // Range tokens of the largest span that arrive long after their crossings closed, and tokens
  // on the newest of 31 open crossings
  task automatic test_tok_long();
    int tok_before;
    int sent_before;
    period = 8;
    hits_min = 0;
    hits_max = 2;
    own_every = 8;
    free_delay_min = 10;
    free_delay_max = 100;
    cfg_window = 5'd30;
    tok_cause_check = 1'b1;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 40) step();

    // Hold the progress until 31 crossings are open, then name the newest ones
    gen_prog_on = 1'b0;
    while (gen_k < 80) step();
    settle_stream();
    if (close_k != gen_k - 30) tb_fail($sformatf("next to close %0d at crossing %0d", close_k, gen_k));
    tok_before = exp_tok_logs;
    sent_before = n_closed_tok_logs;
    send_token(gen_k, gen_k, 1);
    send_token(close_k + 1, gen_k, 2);
    if (exp_tok_logs != tok_before || n_closed_tok_logs != sent_before)
      tb_fail($sformatf("tokens on open crossings: %0d log entries expected, %0d sent",
                        exp_tok_logs - tok_before, n_closed_tok_logs - sent_before));

    // Run past a wrap of the crossing number with the progress on
    gen_prog_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < CNS + 100) begin
      step();
      if (cycle % 20000 == 0) $display("[tb_wr] cycle %0d: crossing %0d", cycle, gen_k);
    end
    settle_stream();
    if (close_k != gen_k) tb_fail($sformatf("next to close %0d at crossing %0d", close_k, gen_k));

    // Send ranges that ended W + 2 and 1,983 crossings ago
    tok_before = exp_tok_logs;
    sent_before = n_closed_tok_logs;
    send_token(gen_k - int'(cfg_window) - 2 - 2046, gen_k - int'(cfg_window) - 2, 3);
    send_token(gen_k - 1983 - 2046, gen_k - 1983, 4);

    // Close the current crossing by progress, then send the oldest range again
    begin
      beat_t b;
      b = empty_beat();
      b.prog_valid = 1'b1;
      b.prog_k = gen_k;
      gen_prog = gen_k;
      beats.push_back(b);
      while (close_k <= gen_k) step();
    end
    send_token(gen_k - 1983 - 2046, gen_k - 1983, 5);
    $display("[tb_wr] tok_long: %0d token log entries expected, %0d sent", exp_tok_logs - tok_before,
             n_closed_tok_logs - sent_before);
    if (exp_tok_logs - tok_before != 3)
      tb_fail($sformatf("the model expects %0d log entries for 3 long ranges", exp_tok_logs - tok_before));
    if (n_closed_tok_logs - sent_before != 3)
      tb_fail($sformatf("%0d token log entries for 3 long ranges", n_closed_tok_logs - sent_before));

    run_crossings(gen_k + 40);
    if (exp_tok_entries.size() != 0)
      tb_fail($sformatf("%0d tokens on closed crossings not logged", exp_tok_entries.size()));
    finish_checks("tok_long");
  endtask

  // Fill the store, drop only at the last pages, then free and recover
  // Tokens of closed crossings in every free beat, while incomplete closes hold the log port
  task automatic test_tok_burst();
    int tok_before;
    int sent_before;
    int incomplete_before;
    int drops_before;
    hits_min = 2;
    hits_max = 6;
    lag_p = 0.5;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 20) step();
    tok_before = exp_tok_logs;
    sent_before = n_closed_tok_logs;
    incomplete_before = n_incomplete_logs;
    drops_before = n_log_drops;

    // Send the burst
    closed_tok_p = 1.0;
    while (gen_k < 220) begin
      step();
      if (cycle % 1000 == 0)
        $display("[tb_wr] tok_burst: cycle %0d, crossing %0d, %0d tokens on closed crossings, %0d logged, %0d dropped",
                 cycle, gen_k, exp_tok_logs - tok_before, n_closed_tok_logs - sent_before,
                 n_log_drops - drops_before);
    end
    closed_tok_p = 0.0;
    $display("[tb_wr] tok_burst: %0d tokens on closed crossings, %0d logged, %0d dropped, %0d incomplete closes",
             exp_tok_logs - tok_before, n_closed_tok_logs - sent_before, n_log_drops - drops_before,
             n_incomplete_logs - incomplete_before);

    // Check that the burst met incomplete closes
    if (exp_tok_logs - tok_before < 1000) tb_fail("too few tokens on closed crossings in the burst");
    if (n_incomplete_logs - incomplete_before < 50) tb_fail("too few incomplete closes in the burst");
    drain();
    finish_checks("tok_burst");
    if (n_log_drops != 0) tb_fail($sformatf("tok_burst: %0d log entries dropped", n_log_drops));
    if (n_closed_tok_logs != exp_tok_logs)
      tb_fail($sformatf("tok_burst: %0d token log entries for %0d tokens on closed crossings",
                        n_closed_tok_logs, exp_tok_logs));
  endtask

  // A token in every beat without a tick at W 8, with early and latest closes and zone stalls
  // Tick beats carry no token, as the merger sends them. A close may wait one cycle for the token
  // stage, a few cycles for the writes of its crossing and up to AK_DT_CLOSE_HOLD_MAX cycles for
  // the descriptor table port.
  task automatic test_tok_every();
    int no_token = 0;
    int tick_token = 0;
    int stall_end;
    int stalls = 0;
    bank_busy_p = 0.0;
    desc_ready_p = 1.0;
    cfg_window = 5'd8;
    hits_min = 1;
    hits_max = 6;
    tok_cause_check = 1'b1;
    follow_arm = 1'b1;
    gen_prog_on = 1'b0;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 20) step();

    // Send tokens in every beat, first with latest closes only, then with early closes too
    $display("[tb_wr] tok_every: tokens in every beat without a tick from crossing %0d", gen_k);
    close_bound = AK_DT_CLOSE_HOLD_MAX + 8;
    close_floor = cycle;
    tok_every = 1'b1;
    stall_end = -1;
    repeat (3) step();
    while (gen_k < 250) begin
      step();
      if (com_valid && !com_tick_valid && !com_tok_valid) no_token++;
      if (com_valid && com_tick_valid && com_tok_valid) tick_token++;
      if (gen_k == 120 && !gen_prog_on) begin
        $display("[tb_wr] tok_every: progress on from crossing %0d", gen_k);
        gen_prog = gen_k - 2;
        gen_prog_on = 1'b1;
      end

      // Stall the zone reader for 30 strobes at crossings 60 and 180
      if (gen_k >= 60 + 120 * stalls && stalls < 2 && stall_end < 0) begin
        $display("[tb_wr] tok_every: zone stall at crossing %0d, next to close %0d", gen_k, close_k);
        desc_ready_p = 0.0;
        stall_end = cycle + 30 * period;
        stalls++;
      end
      if (stall_end >= 0 && cycle >= stall_end) begin
        $display("[tb_wr] tok_every: zone stall ends at crossing %0d, next to close %0d", gen_k, close_k);
        desc_ready_p = 1.0;
        close_floor = cycle;
        stall_end = -1;
      end
      if (cycle % 1000 == 0)
        $display("[tb_wr] tok_every: cycle %0d, crossing %0d, next to close %0d, %0d token log entries, log queue %0d",
                 cycle, gen_k, close_k, n_closed_tok_logs, dut.u_log.fill_q);
    end
    tok_every = 1'b0;
    $display("[tb_wr] tok_every: %0d closes checked (%0d early), worst %0d cycles after due, bound %0d",
             close_lag_checked, close_lag_early, close_lag_worst, close_bound);
    $display("[tb_wr] tok_every: %0d tokens in a closing crossing's last accepting cycle, %0d closes held for them, log queue peak %0d",
             n_tok_last_accept, n_close_tok_holds, log_fill_max);
    if (no_token != 0) tb_fail($sformatf("%0d beats without a tick carried no token", no_token));
    if (tick_token != 0) tb_fail($sformatf("%0d tick beats carried a token", tick_token));
    if (close_lag_checked < 220) tb_fail($sformatf("only %0d closes checked", close_lag_checked));
    if (close_lag_early < 50) tb_fail($sformatf("only %0d early closes checked", close_lag_early));
    if (n_tok_last_accept < 10)
      tb_fail($sformatf("only %0d tokens in a closing crossing's last accepting cycle", n_tok_last_accept));
    close_bound = -1;
    drain();
    follow_arm = 1'b0;
    finish_checks("tok_every");
    if (n_log_drops != 0) tb_fail($sformatf("tok_every: %0d log entries dropped", n_log_drops));
    if (n_closed_tok_logs != exp_tok_logs)
      tb_fail($sformatf("tok_every: %0d token log entries for %0d tokens on closed crossings",
                        n_closed_tok_logs, exp_tok_logs));
    if (exp_tok_entries.size() != 0)
      tb_fail($sformatf("tok_every: %0d tokens on closed crossings not logged", exp_tok_entries.size()));
  endtask

  task automatic test_full(real busy);
    bank_busy_p = busy;
    free_hold = 1'b1;
    hits_min = 6;
    hits_max = 12;
    gen_on = 1'b1;
    while (p_full < 200) begin
      step();
      if (cycle % 5000 == 0)
        $display("[tb_wr] full: cycle %0d, crossing %0d, %0d pages in use, %0d stalled", cycle,
                 gen_k, store_used, n_stall);
      if (cycle > 400000) tb_fail("store never filled");
    end
    $display("[tb_wr] full: store full at crossing %0d, %0d pages in use", gen_k, store_used);
    free_hold = 1'b0;
    free_delay_min = 0;
    free_delay_max = 20;
    run_crossings(gen_k + 100);
    if (n_drops == 0) tb_fail("no hit dropped");
    if (full_drop_checks == 0) tb_fail("no drop checked");
    finish_checks("full");
  endtask

  // A double-bit upset in a free-list link retires the rest of that list
  task automatic test_upset();
    int p;
    int depth;
    int first_bit;
    int before_retired;
    bank_busy_p = 0.02;
    run_crossings(20);
    p = int'(dut.u_free.head_q[1]);
    depth = 3 + test_random.draw(10);
    for (int i = 0; i < depth; i++) p = link_of(p);
    upset_link = link_of(p);
    upset_page = p;
    first_bit = test_random.draw(6);
    mem_flip(bank_of(p), word_of(p, 0), first_bit, 6 + test_random.draw(6));
    $display("[tb_wr] upset: word 0 of page %0d, %0d pages behind the head of list 1", p, depth);
    hits_min = 6;
    hits_max = 12;
    run_crossings(gen_k + 200);
    if (dut.u_free.live_q[1]) tb_fail("list 1 not retired");
    if (store_retired == 0) tb_fail("RETIRED is zero");
    if (p_retired_irq != 1) tb_fail($sformatf("%0d retired interrupts", p_retired_irq));
    if (n_retire_logs != 1) tb_fail($sformatf("%0d retired log entries", n_retire_logs));
    if (retire_timing_checks != 1)
      tb_fail($sformatf("%0d retirements timed, expected 1", retire_timing_checks));
    $display("[tb_wr] upset: %0d pages retired", store_retired);
    check_ecc_together("upset");
    finish_checks("upset");
  endtask

  // Flip one check bit in every descriptor entry and in the link word of every page on a live
  // list, so that pops and table reads both return corrected errors. The data bits stay intact,
  // so the model's view of links and descriptors holds.
  task automatic flip_check_bits(string label);
    int pages;
    pages = 0;
    for (int e = 0; e < AK_DESC_DEPTH; e++) begin
      int b;
      b = AK_REC_W + test_random.draw(AK_ECC_W - AK_REC_W);
      dut.u_desc.u_ram.mem[e][b] = ~dut.u_desc.u_ram.mem[e][b];
    end
    for (int j = 0; j < n_lists; j++) begin
      if (v_live[j]) begin
        int p;
        p = int'(v_list_head[j]);
        forever begin
          mem_flip_one(bank_of(p), word_of(p, 0), AK_REC_W + test_random.draw(AK_ECC_W - AK_REC_W));
          pages++;
          if (p == int'(v_list_tail[j])) break;
          p = link_of(p);
        end
      end
    end
    $display("[tb_wr] %s: check bit flipped in %0d descriptor entries and %0d list pages", label,
             AK_DESC_DEPTH, pages);
  endtask

  task automatic check_ecc_together(string label);
    longint corr_before[AK_WR_ECC_W];
    longint unc_before[AK_WR_ECC_W];
    longint both_before;
    longint free_corr;
    longint reads_before;
    longint fl_corr_before;
    longint pairs_before;
    flip_check_bits(label);
    for (int s = 0; s < AK_WR_ECC_W; s++) begin
      corr_before[s] = p_ecc_corr[s];
      unc_before[s] = p_ecc_unc[s];
    end
    both_before = p_ecc_both;
    reads_before = n_fl_reads;
    fl_corr_before = n_fl_corr;
    pairs_before = n_fl_corr_pairs;

    // Run traffic and compare the writer's result bits with the store's corrected reads
    hits_min = 6;
    hits_max = 12;
    run_crossings(gen_k + 150);
    free_corr = 0;
    for (int s = 0; s < AK_WR_ECC_DESC_BIT; s++) free_corr += p_ecc_corr[s] - corr_before[s];
    $display("[tb_wr] %s: corrected results %0d from the free lists, %0d from the table, %0d cycles with both",
             label, free_corr, p_ecc_corr[AK_WR_ECC_DESC_BIT] - corr_before[AK_WR_ECC_DESC_BIT],
             p_ecc_both - both_before);
    $display("[tb_wr] %s: %0d free-list reads returned by the store, %0d of them corrected, %0d cycles with two or more",
             label, n_fl_reads - reads_before, n_fl_corr - fl_corr_before, n_fl_corr_pairs - pairs_before);
    if (free_corr != n_fl_corr - fl_corr_before)
      tb_fail($sformatf("%s: %0d corrected results from the free lists, the store corrected %0d of their reads",
                        label, free_corr, n_fl_corr - fl_corr_before));
    for (int s = 0; s < AK_WR_ECC_W; s++)
      if (p_ecc_unc[s] != unc_before[s])
        tb_fail($sformatf("%s: %0d uncorrectable results on writer bit %0d after single flips",
                          label, p_ecc_unc[s] - unc_before[s], s));
    if (free_corr == 0) tb_fail({label, ": no corrected result from the free lists"});
    if (p_ecc_corr[AK_WR_ECC_DESC_BIT] == corr_before[AK_WR_ECC_DESC_BIT])
      tb_fail({label, ": no corrected result from the descriptor table"});
    if (p_ecc_both == both_before)
      tb_fail({label, ": free lists and descriptor table never reported in the same cycle"});
  endtask

  // Corrected reads of several lists in one cycle are all logged, and the table leaves the
  // trigger unit's reads to the trigger unit
  task automatic test_ecc_log();
    longint pairs_before;
    longint dt_before;
    bank_busy_p = 0.02;
    dt_read_p = 0.2;
    run_crossings(20);
    pairs_before = n_fl_corr_pairs;
    dt_before = n_dt_ecc;
    check_ecc_together("ecc_log");
    if (n_fl_corr_pairs == pairs_before) tb_fail("ecc_log: no cycle with two corrected free-list reads");
    if (n_dt_ecc == dt_before) tb_fail("ecc_log: no corrected descriptor read of the trigger unit");
    finish_checks("ecc_log");
  endtask

  // Tokens of closed crossings in every free beat, with a corrected result on every table read
  // and every pop, so that the writer's log queue fills and drops
  task automatic test_log_full();
    int drops_before;
    bank_busy_p = 0.02;
    hits_min = 2;
    hits_max = 6;
    lag_p = 0.5;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 20) step();
    flip_check_bits("log_full");

    // Send the burst
    drops_before = n_log_drops;
    cfg_scrub_interval = 16'd1;
    late_p = 0.3;
    closed_tok_p = 1.0;
    while (gen_k < 120) begin
      step();
      if (cycle % 500 == 0)
        $display("[tb_wr] log_full: cycle %0d, crossing %0d, queue %0d, %0d dropped, %0d free-list waits",
                 cycle, gen_k, dut.u_log.fill_q, n_log_drops - drops_before, lq_free_waits);
    end
    closed_tok_p = 0.0;
    late_p = 0.0;
    cfg_scrub_interval = 16'd8;
    drain();
    $display("[tb_wr] log_full: queue peak %0d of %0d, %0d dropped (model %0d), %0d cycles with a free-list entry held",
             log_fill_max, LOG_DEPTH, n_log_drops, lq_drops, lq_free_waits);
    finish_checks("log_full");

    // Check that the burst filled the queue and held free-list entries back
    if (log_fill_max != LOG_DEPTH) tb_fail($sformatf("log queue peak %0d, never full", log_fill_max));
    if (n_log_drops == 0) tb_fail("no log entry dropped");
    if (lq_free_waits == 0) tb_fail("no free-list entry waited for the log queue");
  endtask

  // Upset a list link after long traffic, so the list has taken splices next to its pops
  task automatic test_upset_traffic();
    int p;
    int depth;
    int first_bit;
    bank_busy_p = 0.02;
    hits_min = 6;
    hits_max = 12;
    free_delay_min = 0;
    free_delay_max = 30;
    run_crossings(400);
    p = int'(dut.u_free.head_q[1]);
    depth = 20 + test_random.draw(41);
    for (int i = 0; i < depth; i++) p = link_of(p);
    upset_link = link_of(p);
    upset_page = p;
    first_bit = test_random.draw(6);
    mem_flip(bank_of(p), word_of(p, 0), first_bit, 6 + test_random.draw(6));
    $display("[tb_wr] upset_traffic: word 0 of page %0d, %0d pages behind the head of list 1", p,
             depth);
    hits_min = 6;
    hits_max = 12;
    run_crossings(gen_k + 300);
    if (dut.u_free.live_q[1]) tb_fail("list 1 not retired");
    if (store_retired == 0) tb_fail("RETIRED is zero");
    if (p_retired_irq != 1) tb_fail($sformatf("%0d retired interrupts", p_retired_irq));
    if (retire_timing_checks != 1)
      tb_fail($sformatf("%0d retirements timed, expected 1", retire_timing_checks));
    $display("[tb_wr] upset_traffic: %0d pages retired", store_retired);
    finish_checks("upset_traffic");
  endtask

  // Quarantined chains are retired, not spliced
  task automatic test_quarantine();
    quarantine_p = 0.2;
    run_crossings(200);
    if (quarantined_pages == 0) tb_fail("nothing quarantined");
    if (int'(store_retired) != quarantined_pages)
      tb_fail($sformatf("RETIRED %0d, quarantined %0d", store_retired, quarantined_pages));
    finish_checks("quarantine");
  endtask

  // A retired-chain entry from the writer names the head page, or the crossing id of a chain
  // whose descriptor was uncorrectable
  task automatic check_retire_log();
    int want;
    if (log_entry[21:17] != AK_SRC_WR) tb_fail($sformatf("retired-chain entry from source %0d", log_entry[21:17]));
    if (retire_details.size() == 0) tb_fail($sformatf("retired-chain entry %h with no quarantine", log_entry));
    want = retire_details.pop_front();
    if (int'(log_entry[37:22]) != want)
      tb_fail($sformatf("retired-chain entry has detail %04h, expected %04h", log_entry[37:22], want));
    retire_details_checked++;
  endtask

  // Quarantines of chains whose descriptor was uncorrectable add nothing to RETIRED, keep their
  // pages out of the lists and name the crossing id. Those by a bad link add ceil(count / 4).
  task automatic test_quarantine_unknown();
    quarantine_p = 0.15;
    unknown_p = 0.1;
    retired_track = 1'b1;
    run_crossings(300);
    repeat (20) step();
    $display("[tb_wr] quarantine_unknown: %0d quarantines, %0d of unknown chains, RETIRED %0d, STORE_USED %0d",
             quarantines, unknown_quarantines, store_retired, store_used);
    if (unknown_quarantines == 0 || quarantines == unknown_quarantines)
      tb_fail("no quarantine of each kind");
    if (int'(store_retired) != quarantined_pages)
      tb_fail($sformatf("RETIRED %0d, quarantined chains with a count hold %0d pages", store_retired,
                        quarantined_pages));
    if (p_retired_irq != quarantines)
      tb_fail($sformatf("%0d retired interrupts for %0d quarantines", p_retired_irq, quarantines));
    if (retire_details_checked != quarantines || retire_details.size() != 0)
      tb_fail($sformatf("%0d retired-chain entries checked for %0d quarantines", retire_details_checked,
                        quarantines));
    finish_checks("quarantine_unknown");
  endtask

  // Reset in mid-traffic, then traffic again from the new sweep
  task automatic test_reset();
    bank_busy_p = 0.03;
    gen_on = 1'b1;
    repeat (3000 + test_random.draw(3001)) step();
    $display("[tb_wr] reset: at crossing %0d with %0d pages in use", gen_k, store_used);
    gen_on = 1'b0;
    #(1 + test_random.draw(9));
    ak_rst_n = 1'b0;
    repeat (2) @(posedge ak_clk);
    #3;
    ak_rst_n = 1'b1;
    clear_model();
    wait_ready();
    clear_model();
    run_crossings(300);
    finish_checks("reset");
  endtask

  // Records that need a new page in consecutive cycles: one hit per crossing, held back for one
  // to five crossings and then sent back to back
  task automatic test_take_burst();
    int release_k;
    bank_busy_p = 0.02;
    hits_min = 1;
    hits_max = 1;
    hit_rate = 0.0;
    release_k = 1 + test_random.draw(5);
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 600) begin
      step();
      if (hit_rate == 0.0 && gen_k >= release_k) begin
        hit_rate = 1.0;
      end else if (hit_rate == 1.0 && pend_k.size() == 0) begin
        hit_rate = 0.0;
        release_k = gen_k + 1 + test_random.draw(5);
      end
    end
    hit_rate = 1.0;
    drain();
    $display("[tb_wr] take_burst: runs of consecutive takes: %0d of 1, %0d of 2, %0d of 3, %0d of 4 or more",
             take_runs[1], take_runs[2], take_runs[3], take_runs[4]);
    $display("[tb_wr] take_burst: %0d picks and %0d takes checked", n_pick_checks, n_take_checks);
    for (int n = 2; n <= 4; n++)
      if (take_runs[n] < 20) tb_fail($sformatf("only %0d runs of %0d consecutive takes", take_runs[n], n));
    finish_checks("take_burst");
  endtask

  // A zone reader that holds one bank at a time fills its record queue, so candidates in that
  // bank are passed over, also with one free entry left
  task automatic test_pick_full();
    bank_busy_p = 0.0;
    zrd_single = 1'b1;
    hits_min = 4;
    hits_max = 10;
    run_crossings(800);
    $display("[tb_wr] pick_full: %0d takes checked, %0d passed a candidate without two free entries, %0d with one",
             n_take_checks, n_takes_passed_room, n_takes_passed_one);
    $display("[tb_wr] pick_full: %0d takes of a list's second page right after its first", n_takes_rest);
    if (n_takes_passed_room < 20) tb_fail("too few takes past a bank whose queue lacked room");
    if (n_takes_passed_one == 0) tb_fail("no take past a bank queue with exactly one free entry");
    finish_checks("pick_full");
  endtask

  // Trigger-unit reads held on sets of banks, all four at times, so takes move past read banks
  // and drop the reader condition when every candidate is read
  task automatic test_pick_read();
    bank_busy_p = 0.0;
    l1_pattern = 1'b1;
    run_crossings(600);
    $display("[tb_wr] pick_read: %0d takes checked, %0d moved past a read bank, %0d into a read bank with every candidate read",
             n_take_checks, n_takes_busy, n_takes_read);
    if (n_takes_busy < 20) tb_fail("too few takes moved past a read bank");
    if (n_takes_read < 20) tb_fail("too few takes with the reader condition dropped");
    finish_checks("pick_read");
  endtask

  // Banks of the first four pages and the first 16 records after the sweep or a rebuild
  task automatic check_spread(string label);
    int records[4];
    int distinct;
    bit seen[4];
    records = '{0, 0, 0, 0};
    seen = '{0, 0, 0, 0};
    distinct = 0;
    if (spread_takes.size() < 4 || spread_records.size() < 16)
      tb_fail($sformatf("%s: only %0d takes and %0d records seen", label, spread_takes.size(),
                        spread_records.size()));
    foreach (spread_takes[i]) begin
      if (!seen[spread_takes[i]]) distinct++;
      seen[spread_takes[i]] = 1'b1;
    end
    foreach (spread_records[i]) records[spread_records[i]]++;
    $display("[tb_wr] %s: first pages in banks %0d %0d %0d %0d, first 16 records per bank %0d %0d %0d %0d",
             label, spread_takes[0], spread_takes[1], spread_takes[2], spread_takes[3], records[0],
             records[1], records[2], records[3]);
    if (distinct != 4) tb_fail($sformatf("%s: the first four pages lie in %0d banks", label, distinct));
    for (int b = 0; b < NB; b++)
      if (records[b] > 8) tb_fail($sformatf("%s: %0d of the first 16 records in bank %0d", label, records[b], b));
  endtask

  task automatic test_spread();
    bank_busy_p = 0.0;
    spread_on = 1'b1;
    run_crossings(40);
    spread_on = 1'b0;
    check_spread("spread after the sweep");
    spread_takes.delete();
    spread_records.delete();
    resync_rebuild_restart(1'b0);
    hits_min = 4;
    hits_max = 14;
    spread_on = 1'b1;
    run_crossings(40);
    spread_on = 1'b0;
    check_spread("spread after the resync");
    finish_checks("spread");
  endtask

  // Resync: close everything, rebuild the lists, restart at crossing 0
  task automatic test_resync();
    bank_busy_p = 0.03;
    run_crossings(100);
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    hits_min = 4;
    hits_max = 14;
    repeat (200) step();
    resync_rebuild_restart(1'b0);
    hits_min = 4;
    hits_max = 14;
    run_crossings(200);
    finish_checks("resync");
  endtask

  // Crossings keep being ticked every 8 cycles through the descriptor sweep, and the restart
  // follows the rebuild at once with ticks of the old era still in flight
  task automatic test_resync_sweep();
    bank_busy_p = 0.03;
    run_crossings(100);
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    hits_min = 4;
    hits_max = 14;
    repeat (200) step();
    period = 8;
    resync_rebuild_restart(1'b1);
    period = 12;
    hits_min = 4;
    hits_max = 14;
    run_crossings(200);
    finish_checks("resync sweep");
  endtask

  // Restart in a resync close whose old ticks still in flight wrap through crossing 0, so an old
  // tick 0 comes ahead of the merger's tick 0
  task automatic test_resync_wrap(int restart_k, int old_ticks);
    bank_busy_p = 0.03;
    own_every = 8;
    run_crossings(40);
    period = 8;
    resync_rebuild_restart(1'b0, restart_k, old_ticks);
    period = 12;
    hits_min = 4;
    hits_max = 14;
    run_crossings(100);
    finish_checks("resync wrap");
  endtask

  // An old tick taken two cycles ahead of the restart pulse, whose close is registered in the
  // pulse cycle
  task automatic test_resync_edge();
    bank_busy_p = 0.03;
    run_crossings(60);
    resync_rebuild_restart(1'b0, 0, 3, 1'b1);
    hits_min = 4;
    hits_max = 14;
    run_crossings(100);
    finish_checks("resync edge");
  endtask

  // Close every crossing, rebuild the lists and restart at crossing 0, with a tick and progress
  // of the old era still in the stream. Every crossing ticked before the restart must get its
  // resync close ahead of crossing 0. With at_once the restart comes in the cycle the rebuild is
  // reported done, while ticks keep coming, otherwise once the stream has drained.
  // A restart_k above zero ticks on through the resync up to that crossing before the restart.
  // Then old_ticks old ticks follow the pulse, or with tick_before the first of them is taken two
  // cycles ahead of it.
  task automatic resync_rebuild_restart(bit at_once, int restart_k = 0, int old_ticks = 1,
                                        bit tick_before = 1'b0);
    int start;
    int old_k;
    int swept;
    gen_on = 1'b0;
    while (beats.size() > 0) step();
    resync_close = 1'b1;
    @(negedge ak_clk);
    resync_mode = 1'b1;
    resync_cycle = cycle;
    foreach (x[k]) if (x[k].accepting) x[k].accepting = 1'b0;
    pend_k.delete();
    gen_on = 1'b1;
    hits_min = 0;
    hits_max = 0;
    start = cycle;
    while (!(wr_idle && desc_k == close_k && close_k > gen_k)) begin
      step();
      if (cycle - start > 20000) tb_fail("resync close did not finish");
    end
    own_on = 1'b0;
    l1_on = 1'b0;
    held.delete();
    free_active = 1'b0;
    free_valid = 1'b0;
    while (dt_active) step();
    foreach (x[k]) x[k].in_table = 1'b0;
    repeat (2) step();
    resync_rebuild = 1'b1;
    start = cycle;
    swept = gen_k;
    while (!rebuild_done) begin
      step();
      if (cycle - start > 5000) tb_fail("rebuild did not finish");
    end
    $display("[tb_wr] resync: rebuilt after %0d cycles, %0d crossings ticked meanwhile, %0d closed",
             cycle - start, gen_k - swept, close_k);
    if (!at_once) begin
      repeat (10) step();
      own_on = 1'b1;
      check_ownership();
      if (store_used != 0 || store_retired != 0)
        tb_fail($sformatf("after rebuild %0d used, %0d retired", store_used, store_retired));
      gen_on = 1'b0;
      while (beats.size() > 0) step();
      check_counts("resync first era");
    end
    // Tick on through the resync up to the crossing of the restart
    if (restart_k > 0) begin
      gen_on = 1'b1;
      gen_ticks = 1'b1;
      start = cycle;
      while (gen_k < restart_k) begin
        step();
        if (cycle - start > 20 * restart_k) tb_fail($sformatf("ticks stopped at crossing %0d", gen_k));
      end
      gen_on = 1'b0;
      while (beats.size() > 0) step();
      $display("[tb_wr] resync: ticked on to crossing %0d", gen_k);
    end
    gen_on = 1'b0;
    if (n_resync_closes == 0) tb_fail("no crossing marked closed by the resync");
    $display("[tb_wr] resync: %0d crossings marked closed by the resync", n_resync_closes);

    // Take the first old tick two cycles before the pulse, when asked to
    old_k = gen_k + old_ticks;
    if (tick_before) begin
      beat_t b;
      b = empty_beat();
      b.tick_valid = 1'b1;
      b.tick_k = gen_k + 1;
      beats.push_back(b);
      start = cycle;
      do begin
        step();
        if (cycle - start > 200) tb_fail("the tick before the restart was not taken");
      end while (!(dut.beat_take && dut.beat_tick_valid));
      repeat (2) step();
      $display("[tb_wr] resync: tick %0d taken two cycles before the restart pulse", cn_of(gen_k + 1));
    end
    old_era = 1'b1;
    restart_quiet = 1'b1;
    resync_restart = 1'b1;
    @(negedge ak_clk);

    // Ticks and progress of the old era still in flight, then tick 0 as the merger sends it
    begin
      beat_t b;
      for (int k = gen_k + 1 + tick_before; k <= old_k; k++) begin
        b = empty_beat();
        b.tick_valid = 1'b1;
        b.tick_k = k;
        b.prog_valid = k == gen_k + 1;
        b.prog_k = gen_k;
        beats.push_back(b);
      end
      b = empty_beat();
      b.tick_valid = 1'b1;
      b.tick_k = 0;
      b.stale = 1'b1;
      b.restart = 1'b1;
      beats.push_back(b);
    end
    gen_k = old_k;

    // Every old crossing closes without a report to the trigger unit, then tick 0 is taken
    start = cycle;
    while (desc_k <= old_k || beats.size() > 0) begin
      step();
      if (cycle - start > 2000)
        tb_fail($sformatf("crossing %0d ticked before the restart got no close, last %0d", desc_k, old_k));
    end
    old_era = 1'b0;
    repeat (2) step();
    $display("[tb_wr] resync: crossings up to %0d closed after the restart", old_k);
    own_on = 1'b1;
    check_ownership();
    if (store_used != 0 || store_retired != 0)
      tb_fail($sformatf("after rebuild %0d used, %0d retired", store_used, store_retired));
    check_counts("resync first era");
    l1_on = 1'b1;
    clear_model();
  endtask

  // WINDOW is lowered from 8 to 1 with two ticks formed under the old window still in flight,
  // then hits of the crossing that the second one now cuts and of the next one, and the
  // repeated tick of the write
  task automatic test_window_lower();
    int g;
    beat_t b;
    bank_busy_p = 0.02;
    window_loose = 1'b1;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 60) step();

    // Let the hits and progress of the ticked crossings out, crossing g stays open and empty
    gen_ticks = 1'b0;
    while (pend_k.size() > 0 || gen_prog < gen_k - 1 || beats.size() > 0) step();
    gen_on = 1'b0;
    g = gen_k;

    // Both ticks name crossing g - 8 and g - 7, complete, so their masks are zero
    cfg_window = 5'd1;
    for (int t = 1; t <= 2; t++) begin
      b = empty_beat();
      b.tick_valid = 1'b1;
      b.tick_k = g + t;
      beats.push_back(b);
    end
    for (int i = 0; i < 12; i++) begin
      b = empty_beat();
      b.hit_valid = 1'b1;
      b.hit_k = (i < 6) ? g : g + 1;
      b.hit = make_hit(b.hit_k, 1'b0);
      beats.push_back(b);
    end
    b = empty_beat();
    b.tick_valid = 1'b1;
    b.tick_k = g + 2;
    b.mask = 16'h0008;
    beats.push_back(b);
    gen_k = g + 2;
    gen_prog = g;
    last_tick = cycle;
    while (beats.size() > 0) step();

    // Crossing g lost the hits behind its cut, so it must be flagged incomplete
    while (desc_k <= g) step();
    if (!x[g].late_sent) tb_fail($sformatf("crossing %0d took the hits behind its cut", g));
    if (!x[g].desc[AK_DESC_FLAGS_LSB+AK_FLAG_INCOMPLETE])
      tb_fail($sformatf("crossing %0d lost hits without the incomplete flag, flags %b", g,
                        x[g].desc[AK_DESC_FLAGS_LSB+:10]));

    // Go on at the new window
    run_crossings(g + 80);
    finish_checks("window lower");
    $display("[tb_wr] window lower: %0d crossings flagged incomplete on their progress alone", n_guessed);
  endtask

  // WINDOW is written from 8 to 2 between two ticks and back to 8 six cycles later, with seven
  // crossings open that no progress has reached. Both writes apply from the next tick, which sees
  // 8 again, so no crossing may close in between and the hits that follow must be stored.
  task automatic test_window_blip();
    int g;
    beat_t b;
    bank_busy_p = 0.02;
    gen_on = 1'b1;
    gen_ticks = 1'b1;
    while (gen_k < 40) step();

    // Let the hits and progress of the ticked crossings out, crossing g stays open and empty
    gen_ticks = 1'b0;
    while (pend_k.size() > 0 || gen_prog < gen_k - 1 || beats.size() > 0) step();
    gen_on = 1'b0;
    g = gen_k;

    // Tick six more crossings 20 cycles apart, with no progress
    for (int t = 1; t <= 6; t++) begin
      b = empty_beat();
      b.tick_valid = 1'b1;
      b.tick_k = g + t;
      beats.push_back(b);
      while (beats.size() > 0) step();
      repeat (19) step();
    end

    $display("[tb_wr] window blip: W 2 at cycle %0d with crossings %0d to %0d open", cycle, g, g + 6);
    cfg_window = 5'd2;
    repeat (6) step();
    cfg_window = 5'd8;
    repeat (10) step();
    for (int k = g; k <= g + 6; k++) begin
      if (x[k].closed_seen) tb_fail($sformatf("crossing %0d closed between two ticks", k));
    end

    // The repeated ticks of both writes, then hits and progress of the open crossings
    for (int t = 0; t < 2; t++) begin
      b = empty_beat();
      b.tick_valid = 1'b1;
      b.tick_k = g + 6;
      beats.push_back(b);
    end
    for (int k = g; k <= g + 5; k++) begin
      for (int i = 0; i < 3; i++) begin
        b = empty_beat();
        b.hit_valid = 1'b1;
        b.hit_k = k;
        b.hit = make_hit(k, 1'b0);
        beats.push_back(b);
      end
    end
    b = empty_beat();
    b.prog_valid = 1'b1;
    b.prog_k = g + 5;
    beats.push_back(b);
    gen_k = g + 6;
    gen_prog = g + 5;
    last_tick = cycle;
    while (beats.size() > 0) step();

    // Go on at W 8
    run_crossings(g + 60);
    finish_checks("window blip");
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "basic";
    $display("[tb_wr] test %s", name);
    for (int b = 0; b < NB; b++) zrd_hold[b] = 0;
    clear_model();
    reset_dut();
    wait_ready();
    clear_model();
    case (name)
      "basic": test_basic();
      "rate": test_rate();
      "turns": test_turns();
      "latest": test_latest();
      "late": test_late();
      "late_burst": test_late_burst();
      "late_full": test_late_full();
      "starve": test_starve();
      "free_wait": test_free_wait();
      "window1": test_window(1);
      "window30": test_window(30);
      "wrap": test_wrap();
      "prog_silent": test_prog_silent();
      "prog_hold": test_prog_hold();
      "tokens": test_tokens();
      "tok_burst": test_tok_burst();
      "tok_causes": test_tok_causes();
      "tok_long": test_tok_long();
      "tok_every": test_tok_every();
      "log_full": test_log_full();
      "full": test_full(0.0);
      "full_busy": test_full(0.08);
      "upset": test_upset();
      "upset_traffic": test_upset_traffic();
      "ecc_log": test_ecc_log();
      "quarantine": test_quarantine();
      "quarantine_unknown": test_quarantine_unknown();
      "reset": test_reset();
      "resync": test_resync();
      "resync_sweep": test_resync_sweep();
      "window_lower": test_window_lower();
      "window_blip": test_window_blip();
      "resync_wrap": test_resync_wrap(CNS - 3, 4);
      "resync_wrap_one": test_resync_wrap(CNS - 1, 1);
      "resync_edge": test_resync_edge();
      "take_burst": test_take_burst();
      "pick_full": test_pick_full();
      "pick_read": test_pick_read();
      "spread": test_spread();
      default: tb_fail({"unknown test ", name});
    endcase
    $display("[tb_wr] %0d cycles, %0d stalled, peak %0d pages in use", cycle, n_stall, max_used);
    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
