// Writer window proof wrapper
module ak_wr_window_formal #(
    parameter integer WINDOW_MAX = 30
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [4:0] ak_cfg_window,
    input logic ak_cfg_scrub_enable,
    input logic [15:0] ak_cfg_scrub_interval,
    input logic ak_com_valid,
    input logic ak_com_hit_valid,
    input logic [69:0] ak_com_hit,
    input logic ak_com_tick_valid,
    input logic [11:0] ak_com_tick_cn,
    input logic [15:0] ak_com_tick_mask,
    input logic ak_com_prog_valid,
    input logic [11:0] ak_com_prog_cn,
    input logic ak_com_tok_valid,
    input logic [43:0] ak_com_tok,
    input logic [3:0] ak_zrd_bank,
    input logic [3:0] ak_l1_bank,
    input logic [3:0] ak_wrq_gnt,
    input logic [3:0] ak_wrq_rvalid,
    input logic [255:0] ak_wrq_rdata,
    input logic [3:0] ak_wrq_corr,
    input logic [3:0] ak_wrq_unc,
    input logic [3:0] ak_fl_gnt,
    input logic [3:0] ak_fl_rvalid,
    input logic [255:0] ak_fl_rdata,
    input logic [3:0] ak_fl_corr,
    input logic [3:0] ak_fl_unc,
    input logic ak_desc_ready,
    input logic ak_l1_dt_req,
    input logic ak_l1_dt_we,
    input logic [2:0] ak_l1_dt_idx,
    input logic [63:0] ak_l1_dt_wdata,
    input logic ak_l1_free_valid,
    input logic [2:0] ak_l1_free_head,
    input logic [2:0] ak_l1_free_tail,
    input logic ak_l1_free_quarantine,
    input logic ak_l1_free_expire,
    input logic [5:0] ak_l1_free_cn,
    input logic [13:0] ak_l1_free_count,
    input logic [5:0] ak_l1_expiry_cn,
    input logic ak_l1_expiry_frozen,
    input logic ak_tbl_req,
    input logic ak_tbl_we,
    input logic [2:0] ak_tbl_sel,
    input logic [23:0] ak_tbl_idx,
    input logic [63:0] ak_tbl_wdata,
    input logic ak_resync_close,
    input logic ak_store_peak_reset
);

  localparam integer CN_W = 6;
  localparam integer CNS = 1 << CN_W;
  localparam integer ENTRY_W = 5;
  localparam integer ENTRIES = 1 << ENTRY_W;

  logic ak_com_ready;
  logic [3:0] ak_wrq_req;
  logic [3:0] ak_wrq_we;
  logic [11:0] ak_wrq_addr;
  logic [255:0] ak_wrq_wdata;
  logic [3:0] ak_fl_req;
  logic [3:0] ak_fl_we;
  logic [11:0] ak_fl_addr;
  logic [255:0] ak_fl_wdata;
  logic ak_desc_valid;
  logic [63:0] ak_desc;
  logic [5:0] ak_desc_cn;
  logic ak_desc_resync;
  logic ak_l1_dt_ack;
  logic [63:0] ak_l1_dt_rdata;
  logic ak_l1_dt_corr;
  logic ak_l1_dt_unc;
  logic ak_l1_free_ready;
  logic ak_tbl_ack;
  logic [63:0] ak_tbl_rdata;
  logic ak_tbl_corr;
  logic ak_tbl_unc;
  logic ak_rebuild_done;
  logic ak_wr_idle;
  logic ak_wr_ready;
  logic [5:0] ak_wr_cn;
  logic ak_wr_closed_valid;
  logic [5:0] ak_wr_closed_cn;
  logic [3:0] ak_store_used;
  logic [3:0] ak_store_peak;
  logic [3:0] ak_store_retired;
  logic ak_wr_cnt_clusters;
  logic ak_wr_cnt_closed;
  logic ak_wr_cnt_late;
  logic ak_wr_cnt_full;
  logic [9:0] ak_wr_cnt_flags;
  logic [4:0] ak_wr_ecc_corr;
  logic [4:0] ak_wr_ecc_unc;
  logic ak_wr_irq_retired;
  logic ak_wr_log_valid;
  logic [37:0] ak_wr_log;
  logic [1:0] ak_wr_log_drop;

  ak_wr #(
      .PAGES(8),
      .CN_W (CN_W),
      .CID_W(3)
  ) u_wr (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cfg_window(ak_cfg_window),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_com_valid(ak_com_valid),
      .ak_com_hit_valid(ak_com_hit_valid),
      .ak_com_hit(ak_com_hit),
      .ak_com_tick_valid(ak_com_tick_valid),
      .ak_com_tick_cn(ak_com_tick_cn),
      .ak_com_tick_mask(ak_com_tick_mask),
      .ak_com_tick_restart(1'b0),
      .ak_com_prog_valid(ak_com_prog_valid),
      .ak_com_prog_cn(ak_com_prog_cn),
      .ak_com_tok_valid(ak_com_tok_valid),
      .ak_com_tok(ak_com_tok),
      .ak_zrd_bank(ak_zrd_bank),
      .ak_l1_bank(ak_l1_bank),
      .ak_wrq_gnt(ak_wrq_gnt),
      .ak_wrq_rvalid(ak_wrq_rvalid),
      .ak_wrq_rdata(ak_wrq_rdata),
      .ak_wrq_corr(ak_wrq_corr),
      .ak_wrq_unc(ak_wrq_unc),
      .ak_fl_gnt(ak_fl_gnt),
      .ak_fl_rvalid(ak_fl_rvalid),
      .ak_fl_rdata(ak_fl_rdata),
      .ak_fl_corr(ak_fl_corr),
      .ak_fl_unc(ak_fl_unc),
      .ak_desc_ready(ak_desc_ready),
      .ak_l1_dt_req(ak_l1_dt_req),
      .ak_l1_dt_we(ak_l1_dt_we),
      .ak_l1_dt_idx(ak_l1_dt_idx),
      .ak_l1_dt_wdata(ak_l1_dt_wdata),
      .ak_l1_free_valid(ak_l1_free_valid),
      .ak_l1_free_head(ak_l1_free_head),
      .ak_l1_free_tail(ak_l1_free_tail),
      .ak_l1_free_quarantine(ak_l1_free_quarantine),
      .ak_l1_free_expire(ak_l1_free_expire),
      .ak_l1_free_cn(ak_l1_free_cn),
      .ak_l1_free_count(ak_l1_free_count),
      .ak_l1_expiry_cn(ak_l1_expiry_cn),
      .ak_l1_expiry_frozen(ak_l1_expiry_frozen),
      .ak_tbl_req(ak_tbl_req),
      .ak_tbl_we(ak_tbl_we),
      .ak_tbl_sel(ak_tbl_sel),
      .ak_tbl_idx(ak_tbl_idx),
      .ak_tbl_wdata(ak_tbl_wdata),
      .ak_resync_close(ak_resync_close),
      .ak_resync_rebuild(1'b0),
      .ak_resync_restart(1'b0),
      .ak_store_peak_reset(ak_store_peak_reset),
      .ak_com_ready(ak_com_ready),
      .ak_wrq_req(ak_wrq_req),
      .ak_wrq_we(ak_wrq_we),
      .ak_wrq_addr(ak_wrq_addr),
      .ak_wrq_wdata(ak_wrq_wdata),
      .ak_fl_req(ak_fl_req),
      .ak_fl_we(ak_fl_we),
      .ak_fl_addr(ak_fl_addr),
      .ak_fl_wdata(ak_fl_wdata),
      .ak_desc_valid(ak_desc_valid),
      .ak_desc(ak_desc),
      .ak_desc_cn(ak_desc_cn),
      .ak_desc_resync(ak_desc_resync),
      .ak_l1_dt_ack(ak_l1_dt_ack),
      .ak_l1_dt_rdata(ak_l1_dt_rdata),
      .ak_l1_dt_corr(ak_l1_dt_corr),
      .ak_l1_dt_unc(ak_l1_dt_unc),
      .ak_l1_free_ready(ak_l1_free_ready),
      .ak_tbl_ack(ak_tbl_ack),
      .ak_tbl_rdata(ak_tbl_rdata),
      .ak_tbl_corr(ak_tbl_corr),
      .ak_tbl_unc(ak_tbl_unc),
      .ak_rebuild_done(ak_rebuild_done),
      .ak_wr_idle(ak_wr_idle),
      .ak_wr_ready(ak_wr_ready),
      .ak_wr_cn(ak_wr_cn),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_store_used(ak_store_used),
      .ak_store_peak(ak_store_peak),
      .ak_store_retired(ak_store_retired),
      .ak_wr_cnt_clusters(ak_wr_cnt_clusters),
      .ak_wr_cnt_closed(ak_wr_cnt_closed),
      .ak_wr_cnt_late(ak_wr_cnt_late),
      .ak_wr_cnt_full(ak_wr_cnt_full),
      .ak_wr_cnt_flags(ak_wr_cnt_flags),
      .ak_wr_ecc_corr(ak_wr_ecc_corr),
      .ak_wr_ecc_unc(ak_wr_ecc_unc),
      .ak_wr_irq_retired(ak_wr_irq_retired),
      .ak_wr_log_valid(ak_wr_log_valid),
      .ak_wr_log(ak_wr_log),
      .ak_wr_log_drop(ak_wr_log_drop)
  );

  // Start in reset
  logic first_q = 1'b1;
  always @(posedge ak_clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!ak_rst_n);
  end

  // Hold the window from reset
  logic [4:0] window_q;
  always @(posedge ak_clk) window_q <= ak_cfg_window;

  always @(*) begin
    assume (ak_cfg_window >= 5'd1 && ak_cfg_window <= 5'(WINDOW_MAX));
    if (!first_q) assume (ak_cfg_window == window_q);
  end

  // Beats as the writer takes them from its input slice
  wire beat_take = u_wr.beat_take;
  wire beat_hit = u_wr.beat_valid && u_wr.beat_hit_valid;
  wire [CN_W-1:0] hit_cn = u_wr.beat_hit[CN_W-1:0];
  wire beat_tick = u_wr.beat_valid && u_wr.beat_tick_valid;
  wire [CN_W-1:0] tick_cn = u_wr.beat_tick_cn;
  wire [CN_W-1:0] cut_cn = tick_cn - CN_W'(ak_cfg_window) - CN_W'(1);

  // Ghost window: crossing n opens at tick n and closes at tick n + W + 1 or at its close
  logic [CNS-1:0] open_q;
  logic [CN_W-1:0] cur_q;
  logic s1_ok_q;
  logic s2_ok_q;

  // Ticks come in crossing order
  always @(*) begin
    if (beat_tick) assume (tick_cn == cur_q + CN_W'(1));
  end

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      open_q <= {{(CNS - 1) {1'b0}}, 1'b1};
      cur_q <= '0;
      s1_ok_q <= 1'b0;
      s2_ok_q <= 1'b0;
    end else begin
      logic [CNS-1:0] open;
      open = open_q;
      if (u_wr.close_valid) open[u_wr.close_cn] = 1'b0;
      if (beat_take && beat_tick) begin
        open[cut_cn] = 1'b0;
        open[tick_cn] = 1'b1;
        cur_q <= tick_cn;
      end
      open_q <= open;
      if (u_wr.s1_free && beat_take && beat_hit) s1_ok_q <= open_q[hit_cn];
      if (u_wr.s2_free && u_wr.s1_move && !u_wr.s1_late) s2_ok_q <= s1_ok_q;
    end
  end

  // Property: a stored hit was inside its crossing's window when the writer took it
  always @(*) begin
    if (ak_rst_n) a_window_store: assert (!(u_wr.s2_store && !s2_ok_q));
  end

  // Invariants that tie the ghost to the pointer cache and the hit pipeline
  wire [CN_W-1:0] close_cn = u_wr.u_cache.close_cn_q;
  wire nonempty = u_wr.u_cache.open_q[close_cn[ENTRY_W-1:0]]
      && u_wr.u_cache.entry_cn_q[close_cn[ENTRY_W-1:0]] == close_cn;
  logic err_inv;
  always_comb begin
    logic [ENTRY_W-1:0] offset;
    logic [CN_W-1:0] entry_cn;
    err_inv = 1'b0;
    if (u_wr.u_cache.cur_q != cur_q || u_wr.u_cache.restart_wait_q) err_inv = 1'b1;
    if (u_wr.close_valid && u_wr.close_cn != close_cn - CN_W'(1)) err_inv = 1'b1;

    // Open crossings run from the next to close up to the current one, one per entry
    if (nonempty ? cur_q - close_cn >= CN_W'(ENTRIES) : close_cn != cur_q + CN_W'(1)) err_inv = 1'b1;
    for (int c = 0; c < CNS; c++) begin
      if (open_q[c] && cur_q - CN_W'(c) > CN_W'(ak_cfg_window)) err_inv = 1'b1;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      offset = ENTRY_W'(e) - close_cn[ENTRY_W-1:0];
      entry_cn = close_cn + CN_W'(offset);
      if (u_wr.u_cache.open_q[e] != (nonempty && entry_cn - close_cn <= cur_q - close_cn)) err_inv = 1'b1;
      if (u_wr.u_cache.open_q[e] && u_wr.u_cache.entry_cn_q[e] != entry_cn) err_inv = 1'b1;
      if (u_wr.u_cache.accept_q[e] && (!u_wr.u_cache.open_q[e] || !open_q[entry_cn])) err_inv = 1'b1;
    end
    if (u_wr.s1_valid_q && !u_wr.s1_late_q && !s1_ok_q) err_inv = 1'b1;
    if (u_wr.s2_valid_q && !s2_ok_q) err_inv = 1'b1;
  end

  always @(*) begin
    if (ak_rst_n) a_inv_window: assert (!err_inv);
  end

endmodule
