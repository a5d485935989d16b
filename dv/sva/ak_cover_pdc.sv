// Top-level cover points of the test plan
module ak_cover_pdc (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_core_rst_n,
    input logic ak_ready,
    input logic ak_strobe,
    input logic [7:0] ak_zone_tvalid,
    input logic [7:0] ak_zone_tready,
    input logic ak_ro_tvalid,
    input logic ak_ro_tready,
    input logic ak_busy,
    input logic ak_irq,
    input logic ak_psel,
    input logic ak_penable,
    input logic ak_pwrite,
    input logic [15:0] ak_link_valid,
    input logic [15:0] ak_cfg_link_enable,
    input logic ak_swap_done,
    input logic ak_resync_hold,
    input logic ak_resync_restart,
    input logic ak_mrg_idle,
    input logic ak_mrg_tick_valid,
    input logic [15:0] ak_mrg_tick_mask,
    input logic ak_hmap_swap_evt,
    input logic [15:0] ak_discard_evt,
    input logic [15:0] ak_masked_any,
    input logic ak_desc_read,
    input logic ak_wr_closed_valid,
    input logic ak_l1_free_valid,
    input logic ak_l1_free_ready,
    input logic ak_l1_free_quarantine,
    input logic ak_l1_free_expire,
    input logic ak_wr_cnt_late,
    input logic ak_wr_cnt_full,
    input logic [3:0] ak_zrd_req,
    input logic ak_sto_ecc_corr,
    input logic ak_sto_ecc_unc,
    input logic ak_xlt_ecc_corr,
    input logic ak_xlt_ecc_unc,
    input logic ak_mask_ecc_corr,
    input logic ak_mask_ecc_unc,
    input logic ak_desc_ecc_corr,
    input logic ak_desc_ecc_unc,
    input logic ak_link_ecc_corr,
    input logic ak_link_ecc_unc,
    input logic ak_zrd_badlink_valid
);

  default clocking @(posedge ak_clk);
  endclocking

  // Zones and readout; the coverage file merges the points of a generate loop, so each zone is written out
  wire [7:0] zone_beat = ak_zone_tvalid & ak_zone_tready;
  zone_0_beat: cover property (disable iff (!ak_core_rst_n) zone_beat[0]);
  zone_1_beat: cover property (disable iff (!ak_core_rst_n) zone_beat[1]);
  zone_2_beat: cover property (disable iff (!ak_core_rst_n) zone_beat[2]);
  zone_3_beat: cover property (disable iff (!ak_core_rst_n) zone_beat[3]);
  zone_4_beat: cover property (disable iff (!ak_core_rst_n) zone_beat[4]);
  zone_5_beat: cover property (disable iff (!ak_core_rst_n) zone_beat[5]);
  zone_6_beat: cover property (disable iff (!ak_core_rst_n) zone_beat[6]);
  zone_7_beat: cover property (disable iff (!ak_core_rst_n) zone_beat[7]);
  event_during_zone_read: cover property (disable iff (!ak_core_rst_n)
      ak_ro_tvalid && ak_ro_tready && |(ak_zone_tvalid & ak_zone_tready));
  busy_raised: cover property (disable iff (!ak_core_rst_n) $rose(ak_busy));
  busy_lowered: cover property (disable iff (!ak_core_rst_n) $fell(ak_busy));

  // Count cycles with counters rather than long sequences, which cost a thread per attempt
  logic [6:0] since_strobe;
  logic [5:0] merger_idle;
  logic [1:0] since_restart;
  // Start the release count at 1 and hold it in reset, so it reads edge n at edge n after the release edge
  logic [12:0] since_release;
  logic links_seen;
  always_ff @(posedge ak_clk or negedge ak_core_rst_n) begin
    if (!ak_core_rst_n) begin
      since_strobe <= '1;
      merger_idle <= '0;
      since_restart <= '0;
      since_release <= 13'd1;
      links_seen <= 1'b0;
    end else begin
      since_strobe <= ak_strobe ? 7'd1 : since_strobe + {6'd0, since_strobe != '1};
      merger_idle <= ak_mrg_idle ? merger_idle + {5'd0, merger_idle != '1} : '0;
      since_restart <= {since_restart[0], ak_resync_restart};
      since_release <= since_release + {12'd0, since_release != '1};
      links_seen <= links_seen || |ak_link_valid;
    end
  end

  // Strobe periods of 8 and 64 cycles, and an idle merger between ticks
  period_8: cover property (disable iff (!ak_core_rst_n) ak_strobe && since_strobe == 7'd8);
  period_64: cover property (disable iff (!ak_core_rst_n) ak_strobe && since_strobe == 7'd64);
  merger_idle_gap: cover property (disable iff (!ak_core_rst_n) merger_idle == 6'd48);

  // Closes and links
  tick_incomplete: cover property (disable iff (!ak_core_rst_n) ak_mrg_tick_valid && ak_mrg_tick_mask != '0);
  tick_link_disabled: cover property (disable iff (!ak_core_rst_n)
      ak_mrg_tick_valid && ak_cfg_link_enable != '1 && ak_link_valid != '0);
  discard_every_link: cover property (disable iff (!ak_core_rst_n) &ak_discard_evt);
  masked_every_link: cover property (disable iff (!ak_core_rst_n) &ak_masked_any);
  late_hit: cover property (disable iff (!ak_core_rst_n) ak_wr_cnt_late);

  // Store, expiry and free lists
  store_full_in_zone_read: cover property (disable iff (!ak_core_rst_n)
      ak_wr_cnt_full && ak_zrd_req != '0 && ak_l1_free_valid);
  chain_expired: cover property (disable iff (!ak_core_rst_n) ak_l1_free_valid && ak_l1_free_ready && ak_l1_free_expire);
  zone_walk_cut: cover property (disable iff (!ak_core_rst_n) ak_zrd_badlink_valid);
  chain_quarantined: cover property (disable iff (!ak_core_rst_n)
      ak_l1_free_valid && ak_l1_free_ready && ak_l1_free_quarantine);

  // SECDED reports of every memory
  store_corrected: cover property (disable iff (!ak_core_rst_n) ak_sto_ecc_corr);
  store_uncorrectable: cover property (disable iff (!ak_core_rst_n) ak_sto_ecc_unc);
  translator_corrected: cover property (disable iff (!ak_core_rst_n) ak_xlt_ecc_corr);
  translator_uncorrectable: cover property (disable iff (!ak_core_rst_n) ak_xlt_ecc_unc);
  mask_corrected: cover property (disable iff (!ak_core_rst_n) ak_mask_ecc_corr);
  mask_uncorrectable: cover property (disable iff (!ak_core_rst_n) ak_mask_ecc_unc);
  descriptor_corrected: cover property (disable iff (!ak_core_rst_n) ak_desc_ecc_corr);
  descriptor_uncorrectable: cover property (disable iff (!ak_core_rst_n) ak_desc_ecc_unc);
  free_link_corrected: cover property (disable iff (!ak_core_rst_n) ak_link_ecc_corr);
  free_link_uncorrectable: cover property (disable iff (!ak_core_rst_n) ak_link_ecc_unc);

  // Tables, swap and hit map
  swap_done: cover property (disable iff (!ak_core_rst_n) ak_swap_done);
  desc_read_at_close: cover property (disable iff (!ak_core_rst_n) ak_desc_read && ak_wr_closed_valid);
  hmap_swap: cover property (disable iff (!ak_core_rst_n) ak_hmap_swap_evt);

  // Resets, sweep and resync
  reset_in_event: cover property ($fell(ak_rst_n) && $past(ak_ro_tvalid));
  reset_in_zone_walk: cover property ($fell(ak_rst_n) && $past(|ak_zone_tvalid));
  reset_in_frames: cover property ($fell(ak_rst_n) && $past(|ak_link_valid));
  apb_after_release: cover property (ak_psel && !ak_penable && ak_pwrite && ak_core_rst_n && !$past(ak_core_rst_n));
  write_in_sweep: cover property (disable iff (!ak_core_rst_n) !ak_ready && ak_psel && ak_penable && ak_pwrite);
  first_link_word_at_edge_4090: cover property (disable iff (!ak_core_rst_n)
      |ak_link_valid && !links_seen && since_release == 13'd4090);
  resync_in_event: cover property (disable iff (!ak_core_rst_n) $rose(ak_resync_hold) && ak_ro_tvalid);
  resync_done_irq: cover property (disable iff (!ak_core_rst_n) $rose(ak_irq) && since_restart != '0);

endmodule

bind ak_pdc ak_cover_pdc u_ak_cover_pdc (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_core_rst_n(ak_core_rst_n),
    .ak_ready(ak_ready),
    .ak_strobe(ak_strobe),
    .ak_zone_tvalid(ak_zone_tvalid_o),
    .ak_zone_tready(ak_zone_tready_i),
    .ak_ro_tvalid(ak_ro_tvalid_o),
    .ak_ro_tready(ak_ro_tready_i),
    .ak_busy(ak_busy_o),
    .ak_irq(ak_irq_o),
    .ak_psel(ak_psel_i),
    .ak_penable(ak_penable_i),
    .ak_pwrite(ak_pwrite_i),
    .ak_link_valid(ak_link_valid_i),
    .ak_cfg_link_enable(ak_cfg_link_enable),
    .ak_swap_done(ak_swap_done),
    .ak_resync_hold(ak_resync_hold),
    .ak_resync_restart(ak_resync_restart),
    .ak_mrg_idle(ak_mrg_idle),
    .ak_mrg_tick_valid(ak_mrg_tick_valid),
    .ak_mrg_tick_mask(ak_mrg_tick_mask),
    .ak_hmap_swap_evt(ak_hmap_swap_evt),
    .ak_discard_evt(ak_lrx_discard_evt),
    .ak_masked_any({
      |ak_clu_masked_evt[45+:3], |ak_clu_masked_evt[42+:3], |ak_clu_masked_evt[39+:3], |ak_clu_masked_evt[36+:3],
      |ak_clu_masked_evt[33+:3], |ak_clu_masked_evt[30+:3], |ak_clu_masked_evt[27+:3], |ak_clu_masked_evt[24+:3],
      |ak_clu_masked_evt[21+:3], |ak_clu_masked_evt[18+:3], |ak_clu_masked_evt[15+:3], |ak_clu_masked_evt[12+:3],
      |ak_clu_masked_evt[9+:3], |ak_clu_masked_evt[6+:3], |ak_clu_masked_evt[3+:3], |ak_clu_masked_evt[0+:3]
    }),
    .ak_desc_read(ak_tbl_req[OWNER_DESC] && !ak_tbl_we),
    .ak_wr_closed_valid(ak_wr_closed_valid),
    .ak_l1_free_valid(ak_l1_free_valid),
    .ak_l1_free_ready(ak_l1_free_ready),
    .ak_l1_free_quarantine(ak_l1_free_quarantine),
    .ak_l1_free_expire(ak_l1_free_expire),
    .ak_wr_cnt_late(ak_wr_cnt_late),
    .ak_wr_cnt_full(ak_wr_cnt_full),
    .ak_zrd_req(ak_zrd_req),
    .ak_sto_ecc_corr(ak_sto_ecc_corr),
    .ak_sto_ecc_unc(ak_sto_ecc_unc),
    .ak_xlt_ecc_corr(ak_xlt_ecc_corr),
    .ak_xlt_ecc_unc(ak_xlt_ecc_unc),
    .ak_mask_ecc_corr(|ak_mask_corr_evt),
    .ak_mask_ecc_unc(|ak_mask_unc_evt),
    .ak_desc_ecc_corr(ak_wr_ecc_corr[AK_WR_ECC_DESC_BIT]),
    .ak_desc_ecc_unc(ak_wr_ecc_unc[AK_WR_ECC_DESC_BIT]),
    .ak_link_ecc_corr(|ak_wr_ecc_corr[AK_WR_ECC_DESC_BIT-1:0]),
    .ak_link_ecc_unc(|ak_wr_ecc_unc[AK_WR_ECC_DESC_BIT-1:0]),
    .ak_zrd_badlink_valid(ak_zrd_badlink_valid)
);

module ak_cover_csr (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic counter_clear,
    input logic errlog_clear,
    input logic closed_evt,
    input logic event_evt
);

  default clocking @(posedge ak_clk);
  endclocking

  // Clears, alone and while crossings close and events leave
  counter_clear_alone: cover property (disable iff (!ak_rst_n) counter_clear && !closed_evt && !event_evt);
  counter_clear_at_close: cover property (disable iff (!ak_rst_n) counter_clear && closed_evt);
  counter_clear_at_event: cover property (disable iff (!ak_rst_n) counter_clear && event_evt);
  errlog_clear_done: cover property (disable iff (!ak_rst_n) errlog_clear);

endmodule

// Take the close and event counts at their places in the event vector of ak_pdc
bind ak_csr ak_cover_csr u_ak_cover_csr (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .counter_clear(counter_clear),
    .errlog_clear(errlog_clear),
    .closed_evt(ak_cnt_evt[23]),
    .event_evt(ak_cnt_evt[18])
);

module ak_cover_csr_apb (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic shadow_write_refused
);

  default clocking @(posedge ak_clk);
  endclocking

  // Shadow translator write during a pending swap, answered with PSLVERR
  shadow_write_refused_in_swap: cover property (disable iff (!ak_rst_n) shadow_write_refused);

endmodule

bind ak_csr_apb ak_cover_csr_apb u_ak_cover_csr_apb (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .shadow_write_refused(capture && ak_pwrite_i && addr == AK_REG_TBL_WDATA_HI && tbl_table_q == AK_TBL_XLT_SHADOW
                          && ak_swap_pending && write_error)
);

module ak_cover_hmap (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic idle_read
);

  default clocking @(posedge ak_clk);
  endclocking

  // Table read of the idle hit-map buffer
  idle_buffer_read: cover property (disable iff (!ak_rst_n) idle_read);

endmodule

bind ak_mon_hmap ak_cover_hmap u_ak_cover_hmap (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .idle_read(tbl_issue)
);
