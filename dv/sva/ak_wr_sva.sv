// Store writer checker
module ak_wr_sva #(
    parameter integer PAGE_W = 12,
    parameter integer CN_W = 12,
    parameter integer CID_W = 10,
    parameter integer ENTRY_W = 5
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_desc_valid,
    input logic ak_desc_ready,
    input logic [63:0] ak_desc,
    input logic [CN_W-1:0] ak_desc_cn,
    input logic ak_l1_free_valid,
    input logic ak_l1_free_ready,
    input logic [3:0] ak_wrq_req,
    input logic [3:0] ak_wrq_gnt,
    input logic [4*PAGE_W-1:0] ak_wrq_addr,
    input logic [4*64-1:0] ak_wrq_wdata,
    input logic [3:0] ak_fl_req,
    input logic [3:0] ak_fl_we,
    input logic [3:0] ak_fl_gnt,
    input logic [4*PAGE_W-1:0] ak_fl_addr,
    input logic ak_take,
    input logic [PAGE_W-1:0] ak_pick_page,
    input logic s1_valid,
    input logic s1_late,
    input logic [ENTRY_W-1:0] s1_entry,
    input logic s2_valid,
    input logic s2_store,
    input logic s2_need_page,
    input logic [ENTRY_W-1:0] s2_entry,
    input logic [CN_W-1:0] s2_cn,
    input logic [PAGE_W-1:0] s2_page,
    input logic [13:0] s2_count,
    input logic tick_take,
    input logic [ENTRY_W-1:0] tick_entry,
    input logic close_go,
    input logic [ENTRY_W-1:0] close_entry,
    input logic [13:0] close_count,
    input logic [(1 << ENTRY_W)-1:0] tok_hit,
    input logic restart,
    input logic [3:0] head_valid,
    input logic [4*ENTRY_W-1:0] head_entry,
    input logic [7:0] buf_valid,
    input logic ak_wr_idle,
    input logic resync,
    input logic open_any,
    input logic [CN_W-1:0] close_cn,
    input logic [CN_W-1:0] expiry_cn,
    input logic expiry_frozen,
    input logic ak_l1_dt_ack,
    input logic ak_l1_dt_we,
    input logic ak_l1_dt_corr,
    input logic ak_l1_dt_unc,
    input logic desc_ecc_corr,
    input logic desc_ecc_unc,
    input logic desc_log_valid,
    input logic free_log_valid,
    input logic free_log_ready,
    input logic ak_wr_log_valid,
    input logic [37:0] ak_wr_log,
    input logic [1:0] ak_wr_log_drop,
    input logic [4:0] ak_cfg_window,
    input logic beat_take,
    input logic beat_hit,
    input logic [CN_W-1:0] beat_hit_cn,
    input logic tick_window,
    input logic [CN_W-1:0] tick_cn,
    input logic s1_free,
    input logic s2_load,
    input logic close_done,
    input logic [CN_W-1:0] close_done_cn
);

  localparam integer ENTRIES = 1 << ENTRY_W;
  localparam integer PAGES = 1 << PAGE_W;

  // Descriptor stream holds until taken
  a_desc_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_desc_valid && !ak_desc_ready |=> ak_desc_valid && $stable(
      ak_desc
  ) && $stable(
      ak_desc_cn
  ))
  else $error("ak_wr: descriptor dropped or changed before it was taken");

  // Store requests hold until granted
  for (genvar b = 0; b < 4; b++) begin : g_bank
    a_wrq_hold :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_wrq_req[b] && !ak_wrq_gnt[b] |=> ak_wrq_req[b]
        && $stable(
        ak_wrq_addr[b*PAGE_W+:PAGE_W]
    ) && $stable(
        ak_wrq_wdata[b*64+:64]
    ))
    else $error("ak_wr: record write on bank %0d dropped or changed", b);

    a_fl_hold :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_fl_req[b] && !ak_fl_gnt[b] |=> ak_fl_req[b] && $stable(
        ak_fl_addr[b*PAGE_W+:PAGE_W]
    ))
    else $error("ak_wr: free-list access on bank %0d dropped or changed", b);
  end

  // Buffer below four pages in the previous cycle
  logic buf_low_q;
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) buf_low_q <= 1'b1;
    else buf_low_q <= $countones(buf_valid) < 4;
  end

  // Pops go ahead of new record writes of their bank while the buffer is low
  for (genvar b = 0; b < 4; b++) begin : g_pop_first
    wire pop_first = buf_low_q && ak_fl_req[b] && !ak_fl_we[b];

    a_pop_first :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        pop_first && !$past(ak_wrq_req[b] && !ak_wrq_gnt[b]) |-> !ak_wrq_req[b])
    else $error("ak_wr: record write raised on bank %0d ahead of a waiting pop", b);

    a_wrq_raised :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        head_valid[b] && !pop_first |-> ak_wrq_req[b])
    else $error("ak_wr: record write on bank %0d held back with no pop waiting", b);

    c_pop_first :
    cover property (@(posedge ak_clk) disable iff (!ak_rst_n)
        pop_first && head_valid[b] && ak_fl_gnt[b]);
  end

  // Owner of each page taken from the buffer, and the checker's own count per entry
  logic [CN_W-1:0] owner_cn[PAGES];
  logic owned[PAGES];
  int records[ENTRIES];
  int granted[ENTRIES];

  function automatic int grants(int e);
    int n;
    n = 0;
    for (int b = 0; b < 4; b++) begin
      if (ak_wrq_req[b] && ak_wrq_gnt[b] && head_entry[b*ENTRY_W+:ENTRY_W] == ENTRY_W'(e)) n++;
    end
    return n;
  endfunction

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int p = 0; p < PAGES; p++) owned[p] <= 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        records[e] <= 0;
        granted[e] <= 0;
      end
    end else begin
      if (ak_take) begin
        owned[ak_pick_page] <= 1'b1;
        owner_cn[ak_pick_page] <= s2_cn;
      end
      if (s2_store) records[s2_entry] <= records[s2_entry] + 1;
      for (int e = 0; e < ENTRIES; e++) granted[e] <= granted[e] + grants(e);
      if (tick_take) begin
        records[tick_entry] <= 0;
        granted[tick_entry] <= 0;
      end
      if (restart) begin
        records[0] <= 0;
        granted[0] <= 0;
      end
    end
  end

  // Records go only to pages that their crossing took
  a_owned_page :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      s2_store && !s2_need_page |-> owned[s2_page] && owner_cn[s2_page] == s2_cn)
  else
    $error(
        "ak_wr: record of crossing %0d written to page %0d that it does not own", s2_cn, s2_page
    );

  // The read-modify-write sees every earlier record of its crossing, through the bypass too
  a_bypass :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      s2_store |-> int'(s2_count) == records[s2_entry])
  else
    $error(
        "ak_wr: entry %0d count %0d, %0d records before it", s2_entry, s2_count, records[s2_entry]
    );

  c_bypass :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n)
      s2_store && s1_valid && !s1_late && s1_entry == s2_entry);

  // A crossing closes only once every one of its writes has been granted
  a_close_granted :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      close_go |-> int'(close_count) == granted[close_entry])
  else
    $error(
        "ak_wr: entry %0d closed with %0d of %0d writes granted",
        close_entry,
        granted[close_entry],
        close_count
    );

  a_close_not_pending :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      close_go |-> !(s2_valid && s2_entry == close_entry) && !(s1_valid && s1_entry == close_entry))
  else $error("ak_wr: entry %0d closed with a hit in the pipeline", close_entry);

  // A close never reads its flags while a token that flags it waits to write them
  a_close_tok_flags :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) close_go |-> !tok_hit[close_entry])
  else $error("ak_wr: entry %0d closed before the flags of its token", close_entry);

  // Idle only in a resync, with no open crossing, request, descriptor or hit left
  a_idle :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_wr_idle |-> resync && !open_any && ak_wrq_req == 4'b0 && ak_fl_req == 4'b0
      && !ak_desc_valid && !s1_valid && !s2_valid)
  else $error("ak_wr: idle with work in flight or outside a resync");

  c_idle :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_wr_idle);

  // A close writes its descriptor entry only after the expiry engine has passed the
  // crossing one table size (1024 entries at full size) before it
  a_close_gate :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      close_go && !resync && !expiry_frozen |->
      (CN_W + 1)'(CN_W'(close_cn - expiry_cn)) < (CN_W + 1)'(1 << CID_W))
  else $error("ak_wr: crossing %0d closed before the expiry engine passed it less %0d", close_cn, 1 << CID_W);

  // The table leaves a trigger-unit read to the trigger unit
  a_desc_l1_report :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_l1_dt_ack && !ak_l1_dt_we && (ak_l1_dt_corr || ak_l1_dt_unc)
      |-> !desc_log_valid && !desc_ecc_corr && !desc_ecc_unc);

  // Free-list log entries wait until taken, a newer entry of a lower list may be offered first
  a_free_log_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      free_log_valid && !free_log_ready |=> free_log_valid);

  c_free_log_wait :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) free_log_valid && !free_log_ready);

  c_log_drop :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_wr_log_drop != 2'd0);

  // Window of each crossing in stream order: open from tick n to tick n + W + 1 or its close
  logic [(1 << CN_W)-1:0] window_open_q;
  logic s1_in_window_q;
  logic s2_in_window_q;
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      window_open_q <= {{((1 << CN_W) - 1) {1'b0}}, 1'b1};
      s1_in_window_q <= 1'b0;
      s2_in_window_q <= 1'b0;
    end else begin
      logic [(1 << CN_W)-1:0] open;
      open = window_open_q;
      if (close_done) open[close_done_cn] = 1'b0;
      if (beat_take && tick_window) begin
        open[tick_cn-CN_W'(ak_cfg_window)-CN_W'(1)] = 1'b0;
        open[tick_cn] = 1'b1;
      end
      if (restart) open = {{((1 << CN_W) - 1) {1'b0}}, 1'b1};
      window_open_q <= open;
      if (s1_free && beat_take && beat_hit) s1_in_window_q <= window_open_q[beat_hit_cn];
      if (s2_load) s2_in_window_q <= s1_in_window_q;
    end
  end

  // A stored hit was inside its crossing's window when the writer took it
  a_window_store :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) s2_store |-> s2_in_window_q)
  else $error("ak_wr: hit of crossing %0d stored outside its window", s2_cn);

  // Frees are only taken when ready
  c_free :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_l1_free_valid && ak_l1_free_ready);

endmodule

bind ak_wr ak_wr_sva #(
    .PAGE_W (PAGE_W),
    .CN_W   (CN_W),
    .CID_W  (CID_W),
    .ENTRY_W(ENTRY_W)
) u_ak_wr_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_desc_valid(ak_desc_valid),
    .ak_desc_ready(ak_desc_ready),
    .ak_desc(ak_desc),
    .ak_desc_cn(ak_desc_cn),
    .ak_l1_free_valid(ak_l1_free_valid),
    .ak_l1_free_ready(ak_l1_free_ready),
    .ak_wrq_req(ak_wrq_req),
    .ak_wrq_gnt(ak_wrq_gnt),
    .ak_wrq_addr(ak_wrq_addr),
    .ak_wrq_wdata(ak_wrq_wdata),
    .ak_fl_req(ak_fl_req),
    .ak_fl_we(ak_fl_we),
    .ak_fl_gnt(ak_fl_gnt),
    .ak_fl_addr(ak_fl_addr),
    .ak_take(s2_valid_q && s2_need_page && pick_valid),
    .ak_pick_page(pick_page),
    .s1_valid(s1_valid_q),
    .s1_late(s1_late_q),
    .s1_entry(s1_entry),
    .s2_valid(s2_valid_q),
    .s2_store(s2_store),
    .s2_need_page(s2_need_page),
    .s2_entry(s2_entry),
    .s2_cn(s2_hit_q[CN_W-1:0]),
    .s2_page(s2_page),
    .s2_count(s2_count_q),
    .tick_take(u_cache.tick_take && !u_cache.tick_repeat),
    .tick_entry(u_cache.tick_entry),
    .close_go(u_cache.close_go),
    .close_entry(close_entry),
    .close_count(u_cache.close_count),
    .tok_hit(u_cache.tok_hit),
    .restart(ak_resync_restart),
    .head_valid({
      g_queue[3].u_queue.used_q[g_queue[3].u_queue.rd_ptr_q],
      g_queue[2].u_queue.used_q[g_queue[2].u_queue.rd_ptr_q],
      g_queue[1].u_queue.used_q[g_queue[1].u_queue.rd_ptr_q],
      g_queue[0].u_queue.used_q[g_queue[0].u_queue.rd_ptr_q]
    }),
    .head_entry({
      g_queue[3].u_queue.entry_q[g_queue[3].u_queue.rd_ptr_q],
      g_queue[2].u_queue.entry_q[g_queue[2].u_queue.rd_ptr_q],
      g_queue[1].u_queue.entry_q[g_queue[1].u_queue.rd_ptr_q],
      g_queue[0].u_queue.entry_q[g_queue[0].u_queue.rd_ptr_q]
    }),
    .buf_valid(u_free.buf_valid_q),
    .ak_wr_idle(ak_wr_idle),
    .resync(u_cache.resync_q),
    .open_any(|u_cache.open_q),
    .close_cn(u_cache.close_cn_q),
    .expiry_cn(ak_l1_expiry_cn),
    .expiry_frozen(ak_l1_expiry_frozen),
    .ak_l1_dt_ack(ak_l1_dt_ack),
    .ak_l1_dt_we(ak_l1_dt_we),
    .ak_l1_dt_corr(ak_l1_dt_corr),
    .ak_l1_dt_unc(ak_l1_dt_unc),
    .desc_ecc_corr(desc_ecc_corr),
    .desc_ecc_unc(desc_ecc_unc),
    .desc_log_valid(desc_log_valid),
    .free_log_valid(free_log_valid),
    .free_log_ready(free_log_ready),
    .ak_wr_log_valid(ak_wr_log_valid),
    .ak_wr_log(ak_wr_log),
    .ak_wr_log_drop(ak_wr_log_drop),
    .ak_cfg_window(ak_cfg_window),
    .beat_take(beat_take),
    .beat_hit(beat_hit_valid),
    .beat_hit_cn(beat_hit[CN_W-1:0]),
    .tick_window(u_cache.tick_valid),
    .tick_cn(beat_tick_cn),
    .s1_free(s1_free),
    .s2_load(s2_free && s1_move && !s1_late),
    .close_done(close_valid),
    .close_done_cn(close_cn)
);
