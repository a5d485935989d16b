// Trigger unit reset miter
module ak_l1_miter (
    input wire ak_clk,
    input wire ak_rst_n,
    input wire ak_l1a_valid,
    input wire [9:0] ak_l1a_crossing,
    input wire [11:0] ak_cn,
    input wire ak_strobe,
    input wire ak_ready,
    input wire [9:0] ak_cfg_latency,
    input wire [5:0] ak_cfg_l1_busy,
    input wire ak_resync_hold,
    input wire ak_resync_restart,
    input wire [11:0] ak_wr_cn,
    input wire ak_wr_closed_valid,
    input wire [11:0] ak_wr_closed_cn,
    input wire ak_zrd_done_valid,
    input wire [11:0] ak_zrd_done_cn,
    input wire ak_zrd_badlink_valid,
    input wire ak_l1_dt_ack,
    input wire [63:0] ak_l1_dt_rdata,
    input wire ak_l1_dt_corr,
    input wire ak_l1_dt_unc,
    input wire ak_l1_free_ready,
    input wire [3:0] ak_l1_gnt,
    input wire [3:0] ak_l1_rvalid,
    input wire [255:0] ak_l1_rdata,
    input wire [3:0] ak_l1_corr,
    input wire [3:0] ak_l1_unc,
    input wire ak_ro_tready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = AK_L1_QUEUE_DEPTH;
  localparam integer OUT_DEPTH = 16;
  localparam integer LOG_W = 16 + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam [2:0] ST_WALK = 3'd2;

  // Outputs of one copy, in port order
  localparam integer OUT_W = 471 + LOG_W;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;

  // Gold and mutated unit on shared inputs
  ak_l1 gold (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_l1a_valid(ak_l1a_valid),
      .ak_l1a_crossing(ak_l1a_crossing),
      .ak_cn(ak_cn),
      .ak_strobe(ak_strobe),
      .ak_ready(ak_ready),
      .ak_cfg_latency(ak_cfg_latency),
      .ak_cfg_l1_busy(ak_cfg_l1_busy),
      .ak_resync_hold(ak_resync_hold),
      .ak_resync_restart(ak_resync_restart),
      .ak_wr_cn(ak_wr_cn),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_zrd_done_valid(ak_zrd_done_valid),
      .ak_zrd_done_cn(ak_zrd_done_cn),
      .ak_zrd_badlink_valid(ak_zrd_badlink_valid),
      .ak_l1_dt_req(gold_out[0]),
      .ak_l1_dt_idx(gold_out[1+:10]),
      .ak_l1_dt_ack(ak_l1_dt_ack),
      .ak_l1_dt_rdata(ak_l1_dt_rdata),
      .ak_l1_dt_corr(ak_l1_dt_corr),
      .ak_l1_dt_unc(ak_l1_dt_unc),
      .ak_l1_free_valid(gold_out[11]),
      .ak_l1_free_ready(ak_l1_free_ready),
      .ak_l1_free_head(gold_out[12+:12]),
      .ak_l1_free_tail(gold_out[24+:12]),
      .ak_l1_free_quarantine(gold_out[36]),
      .ak_l1_free_expire(gold_out[37]),
      .ak_l1_free_cn(gold_out[38+:12]),
      .ak_l1_free_count(gold_out[50+:14]),
      .ak_l1_expiry_cn(gold_out[64+:12]),
      .ak_l1_expiry_frozen(gold_out[76]),
      .ak_l1_req(gold_out[77+:4]),
      .ak_l1_we(gold_out[81+:4]),
      .ak_l1_addr(gold_out[85+:48]),
      .ak_l1_wdata(gold_out[133+:256]),
      .ak_l1_gnt(ak_l1_gnt),
      .ak_l1_rvalid(ak_l1_rvalid),
      .ak_l1_rdata(ak_l1_rdata),
      .ak_l1_corr(ak_l1_corr),
      .ak_l1_unc(ak_l1_unc),
      .ak_l1_bank(gold_out[389+:4]),
      .ak_ro_tvalid(gold_out[393]),
      .ak_ro_tready(ak_ro_tready),
      .ak_ro_tdata(gold_out[394+:64]),
      .ak_ro_tlast(gold_out[458]),
      .ak_l1_busy(gold_out[459]),
      .ak_l1_idle(gold_out[460]),
      .ak_l1_cnt_accept(gold_out[461]),
      .ak_l1_cnt_event(gold_out[462]),
      .ak_l1_cnt_flag(gold_out[463+:3]),
      .ak_l1_ecc_corr(gold_out[466]),
      .ak_l1_ecc_unc(gold_out[467]),
      .ak_l1_log_valid(gold_out[468]),
      .ak_l1_log(gold_out[469+:LOG_W]),
      .ak_l1_cnt_lost(gold_out[469+LOG_W]),
      .ak_l1_log_drop(gold_out[470+LOG_W])
  );

  ak_l1_mut gate (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_l1a_valid(ak_l1a_valid),
      .ak_l1a_crossing(ak_l1a_crossing),
      .ak_cn(ak_cn),
      .ak_strobe(ak_strobe),
      .ak_ready(ak_ready),
      .ak_cfg_latency(ak_cfg_latency),
      .ak_cfg_l1_busy(ak_cfg_l1_busy),
      .ak_resync_hold(ak_resync_hold),
      .ak_resync_restart(ak_resync_restart),
      .ak_wr_cn(ak_wr_cn),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_zrd_done_valid(ak_zrd_done_valid),
      .ak_zrd_done_cn(ak_zrd_done_cn),
      .ak_zrd_badlink_valid(ak_zrd_badlink_valid),
      .ak_l1_dt_req(gate_out[0]),
      .ak_l1_dt_idx(gate_out[1+:10]),
      .ak_l1_dt_ack(ak_l1_dt_ack),
      .ak_l1_dt_rdata(ak_l1_dt_rdata),
      .ak_l1_dt_corr(ak_l1_dt_corr),
      .ak_l1_dt_unc(ak_l1_dt_unc),
      .ak_l1_free_valid(gate_out[11]),
      .ak_l1_free_ready(ak_l1_free_ready),
      .ak_l1_free_head(gate_out[12+:12]),
      .ak_l1_free_tail(gate_out[24+:12]),
      .ak_l1_free_quarantine(gate_out[36]),
      .ak_l1_free_expire(gate_out[37]),
      .ak_l1_free_cn(gate_out[38+:12]),
      .ak_l1_free_count(gate_out[50+:14]),
      .ak_l1_expiry_cn(gate_out[64+:12]),
      .ak_l1_expiry_frozen(gate_out[76]),
      .ak_l1_req(gate_out[77+:4]),
      .ak_l1_we(gate_out[81+:4]),
      .ak_l1_addr(gate_out[85+:48]),
      .ak_l1_wdata(gate_out[133+:256]),
      .ak_l1_gnt(ak_l1_gnt),
      .ak_l1_rvalid(ak_l1_rvalid),
      .ak_l1_rdata(ak_l1_rdata),
      .ak_l1_corr(ak_l1_corr),
      .ak_l1_unc(ak_l1_unc),
      .ak_l1_bank(gate_out[389+:4]),
      .ak_ro_tvalid(gate_out[393]),
      .ak_ro_tready(ak_ro_tready),
      .ak_ro_tdata(gate_out[394+:64]),
      .ak_ro_tlast(gate_out[458]),
      .ak_l1_busy(gate_out[459]),
      .ak_l1_idle(gate_out[460]),
      .ak_l1_cnt_accept(gate_out[461]),
      .ak_l1_cnt_event(gate_out[462]),
      .ak_l1_cnt_flag(gate_out[463+:3]),
      .ak_l1_ecc_corr(gate_out[466]),
      .ak_l1_ecc_unc(gate_out[467]),
      .ak_l1_log_valid(gate_out[468]),
      .ak_l1_log(gate_out[469+:LOG_W]),
      .ak_l1_cnt_lost(gate_out[469+LOG_W]),
      .ak_l1_log_drop(gate_out[470+LOG_W])
  );

  // Start both copies in reset
  reg first_q = 1'b1;

  always @(posedge ak_clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!ak_rst_n);
  end

  // Every output equal
  always @(*) begin
    a_outputs: assert (gold_out == gate_out);
  end

  // Unit registers equal
  always @(*) begin
    a_resync: assert (gold.resync_q == gate.resync_q);
    a_acc_s1: assert ({gold.acc_valid_s1, gold.acc_id_s1} == {gate.acc_valid_s1, gate.acc_id_s1});
    a_num: assert ({gold.num_q, gold.renum_q} == {gate.num_q, gate.renum_q});
    a_acc_s2: assert ({gold.acc_valid_s2, gold.acc_cn_s2, gold.acc_age_s2, gold.acc_resync_s2,
                       gold.acc_num_s2, gold.acc_renum_s2, gold.ak_l1_cnt_accept}
                      == {gate.acc_valid_s2, gate.acc_cn_s2, gate.acc_age_s2, gate.acc_resync_s2,
                          gate.acc_num_s2, gate.acc_renum_s2, gate.ak_l1_cnt_accept});
    a_closed: assert (gold.closed_q == gate.closed_q);
    a_dt: assert ({gold.dt_owner_q, gold.dt_last_q, gold.dt_cn_q}
                  == {gate.dt_owner_q, gate.dt_last_q, gate.dt_cn_q});
    a_dtlog: assert ({gold.dtlog_valid_q, gold.dtlog_q} == {gate.dtlog_valid_q, gate.dtlog_q});
    a_qlog: assert ({gold.qlog_valid_q, gold.qlog_q} == {gate.qlog_valid_q, gate.qlog_q});
    a_lostlog: assert ({gold.lostlog_valid_q, gold.lostlog_q} == {gate.lostlog_valid_q, gate.lostlog_q});
    a_run: assert (gold.run_q == gate.run_q);
    a_held: assert (gold.held_q == gate.held_q);
    a_owed: assert ({gold.owed_q, gold.owed_old_q} == {gate.owed_q, gate.owed_old_q});
    a_lag: assert ({gold.restart_q, gold.lag_q, gold.lag_up_q, gold.lag_down_q, gold.lag_wrapped_q,
                    gold.lag_wraps_q, gold.lag_block_q, gold.lag_busy_q}
                   == {gate.restart_q, gate.lag_q, gate.lag_up_q, gate.lag_down_q, gate.lag_wrapped_q,
                       gate.lag_wraps_q, gate.lag_block_q, gate.lag_busy_q});
  end

  // Queue registers equal
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(*) begin
        a_entry: assert ({gold.u_queue.valid_q[entry], gold.u_queue.kind_q[entry],
                          gold.u_queue.cn_q[entry], gold.u_queue.num_q[entry],
                          gold.u_queue.ovf_q[entry], gold.u_queue.break_q[entry],
                          gold.u_queue.split_q[entry], gold.u_queue.copied_q[entry],
                          gold.u_queue.stat_q[entry], gold.u_queue.duty_q[entry],
                          gold.u_queue.quar_q[entry], gold.u_queue.page_q[entry],
                          gold.u_queue.tail_q[entry], gold.u_queue.prev_q[entry],
                          gold.u_queue.count_q[entry], gold.u_queue.flags_q[entry]}
                         == {gate.u_queue.valid_q[entry], gate.u_queue.kind_q[entry],
                             gate.u_queue.cn_q[entry], gate.u_queue.num_q[entry],
                             gate.u_queue.ovf_q[entry], gate.u_queue.break_q[entry],
                             gate.u_queue.split_q[entry], gate.u_queue.copied_q[entry],
                             gate.u_queue.stat_q[entry], gate.u_queue.duty_q[entry],
                             gate.u_queue.quar_q[entry], gate.u_queue.page_q[entry],
                             gate.u_queue.tail_q[entry], gate.u_queue.prev_q[entry],
                             gate.u_queue.count_q[entry], gate.u_queue.flags_q[entry]});
      end
    end
  endgenerate

  always @(*) begin
    a_fill: assert (gold.u_queue.fill_q == gate.u_queue.fill_q);
  end

  // Expiry engine registers equal
  always @(*) begin
    a_expiry: assert ({gold.u_expiry.state_q, gold.u_expiry.expiry_q, gold.u_expiry.done_q,
                       gold.u_expiry.desc_q, gold.u_expiry.corr_q, gold.u_expiry.unc_q,
                       gold.u_expiry.bad_q, gold.u_expiry.age_q, gold.u_expiry.up_q,
                       gold.u_expiry.down_q, gold.u_expiry.wrapped_q, gold.u_expiry.wraps_q}
                      == {gate.u_expiry.state_q, gate.u_expiry.expiry_q, gate.u_expiry.done_q,
                          gate.u_expiry.desc_q, gate.u_expiry.corr_q, gate.u_expiry.unc_q,
                          gate.u_expiry.bad_q, gate.u_expiry.age_q, gate.u_expiry.up_q,
                          gate.u_expiry.down_q, gate.u_expiry.wrapped_q, gate.u_expiry.wraps_q});
  end

  // Reader registers equal, ev_cn_q and the ECC report aside
  always @(*) begin
    a_reader_event: assert ({gold.u_reader.state_q, gold.u_reader.res_valid_q, gold.u_reader.res_q,
                             gold.u_reader.res_corr_q, gold.u_reader.res_unc_q,
                             gold.u_reader.ev_flags_q, gold.u_reader.sent_q,
                             gold.u_reader.walk_corr_q, gold.u_reader.walk_unc_q,
                             gold.u_reader.cut_q, gold.u_reader.ovf_left_q,
                             gold.u_reader.ovf_num_q, gold.u_reader.ovf_break_q,
                             gold.u_reader.ovf_split_q, gold.u_reader.ak_bad_valid,
                             gold.u_reader.ak_bad_cn}
                            == {gate.u_reader.state_q, gate.u_reader.res_valid_q,
                                gate.u_reader.res_q, gate.u_reader.res_corr_q,
                                gate.u_reader.res_unc_q, gate.u_reader.ev_flags_q,
                                gate.u_reader.sent_q, gate.u_reader.walk_corr_q,
                                gate.u_reader.walk_unc_q, gate.u_reader.cut_q,
                                gate.u_reader.ovf_left_q, gate.u_reader.ovf_num_q,
                                gate.u_reader.ovf_break_q, gate.u_reader.ovf_split_q,
                                gate.u_reader.ak_bad_valid, gate.u_reader.ak_bad_cn});
    a_reader_beat: assert ({gold.u_reader.p_valid_q, gold.u_reader.p_kind_q,
                            gold.u_reader.p_data_q, gold.u_reader.crc_q, gold.u_reader.used_q}
                           == {gate.u_reader.p_valid_q, gate.u_reader.p_kind_q,
                               gate.u_reader.p_data_q, gate.u_reader.crc_q,
                               gate.u_reader.used_q});
    a_reader_pos: assert ({gold.u_reader.pos_valid_q, gold.u_reader.pos_page_q,
                           gold.u_reader.pos_prev_q, gold.u_reader.pos_tail_q,
                           gold.u_reader.pos_need_link_q, gold.u_reader.pos_slot_q,
                           gold.u_reader.pos_last_slot_q, gold.u_reader.pos_rem_q,
                           gold.u_reader.rem_step_q, gold.u_reader.pos_rem_one_q,
                           gold.u_reader.pos_rem_many_q}
                          == {gate.u_reader.pos_valid_q, gate.u_reader.pos_page_q,
                              gate.u_reader.pos_prev_q, gate.u_reader.pos_tail_q,
                              gate.u_reader.pos_need_link_q, gate.u_reader.pos_slot_q,
                              gate.u_reader.pos_last_slot_q, gate.u_reader.pos_rem_q,
                              gate.u_reader.rem_step_q, gate.u_reader.pos_rem_one_q,
                              gate.u_reader.pos_rem_many_q});
    a_reader_issue: assert ({gold.u_reader.issue_valid_q, gold.u_reader.issue_link_q,
                             gold.u_reader.issue_bank_q, gold.u_reader.issue_addr_q,
                             gold.u_reader.link_valid_q, gold.u_reader.link_page_q,
                             gold.u_reader.link_bad_q}
                            == {gate.u_reader.issue_valid_q, gate.u_reader.issue_link_q,
                                gate.u_reader.issue_bank_q, gate.u_reader.issue_addr_q,
                                gate.u_reader.link_valid_q, gate.u_reader.link_page_q,
                                gate.u_reader.link_bad_q});
    a_reader_tags: assert ({gold.u_reader.tag_s1_valid_q, gold.u_reader.tag_s2_valid_q,
                            gold.u_reader.tag_s3_valid_q}
                           == {gate.u_reader.tag_s1_valid_q, gate.u_reader.tag_s2_valid_q,
                               gate.u_reader.tag_s3_valid_q});
    a_reader_count: assert ({gold.u_reader.ak_ecc_valid, gold.u_reader.ak_ecc_corr,
                             gold.u_reader.ak_cnt_event, gold.u_reader.ak_cnt_flag}
                            == {gate.u_reader.ak_ecc_valid, gate.u_reader.ak_ecc_corr,
                                gate.u_reader.ak_cnt_event, gate.u_reader.ak_cnt_flag});
  end

  // Tags are not reset, so they match only while their stage holds a read
  always @(*) begin
    if (gold.u_reader.tag_s1_valid_q)
      a_tag_s1: assert ({gold.u_reader.tag_s1_link_q, gold.u_reader.tag_s1_q}
                        == {gate.u_reader.tag_s1_link_q, gate.u_reader.tag_s1_q});
    if (gold.u_reader.tag_s2_valid_q)
      a_tag_s2: assert ({gold.u_reader.tag_s2_link_q, gold.u_reader.tag_s2_q}
                        == {gate.u_reader.tag_s2_link_q, gate.u_reader.tag_s2_q});
    if (gold.u_reader.tag_s3_valid_q)
      a_tag_s3: assert ({gold.u_reader.tag_s3_link_q, gold.u_reader.tag_s3_q}
                        == {gate.u_reader.tag_s3_link_q, gate.u_reader.tag_s3_q});
  end

  // The event's crossing matches from the walk until its last read returns
  wire gold_reading = gold.u_reader.state_q == ST_WALK || gold.u_reader.issue_valid_q
      || gold.u_reader.tag_s1_valid_q || gold.u_reader.tag_s2_valid_q
      || gold.u_reader.tag_s3_valid_q;

  always @(*) begin
    if (gold_reading) a_ev_cn: assert (gold.u_reader.ev_cn_q == gate.u_reader.ev_cn_q);
    if (gold.u_reader.ak_ecc_valid)
      a_ecc_report: assert ({gold.u_reader.ak_ecc_cn, gold.u_reader.ak_ecc_detail}
                            == {gate.u_reader.ak_ecc_cn, gate.u_reader.ak_ecc_detail});
  end

  // Readout FIFO pointers agree with the count, and held beats match
  wire [3:0] gold_rd_ptr = gold.u_reader.u_out.rd_ptr_q;
  wire [3:0] gold_wr_ptr = gold.u_reader.u_out.wr_ptr_q;
  wire [4:0] gold_count = gold.u_reader.u_out.count_q;

  always @(*) begin
    a_fifo_regs: assert ({gold.u_reader.u_out.wr_ptr_q, gold.u_reader.u_out.rd_ptr_q,
                          gold.u_reader.u_out.count_q, gold.u_reader.u_out.in_ready_q,
                          gold.u_reader.u_out.out_valid_q}
                         == {gate.u_reader.u_out.wr_ptr_q, gate.u_reader.u_out.rd_ptr_q,
                             gate.u_reader.u_out.count_q, gate.u_reader.u_out.in_ready_q,
                             gate.u_reader.u_out.out_valid_q});
    a_fifo_count: assert (gold_count <= OUT_DEPTH);
    a_fifo_ptr: assert (gold_wr_ptr == gold_rd_ptr + gold_count[3:0]);
    a_fifo_valid: assert (gold.u_reader.u_out.out_valid_q == (gold_count != 0));
    a_fifo_ready: assert (gold.u_reader.u_out.in_ready_q == (gold_count != OUT_DEPTH));
  end

  genvar slot;
  generate
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin : g_slot
      localparam [3:0] INDEX = slot;
      wire [3:0] offset = INDEX - gold_rd_ptr;
      always @(*) begin
        if ({1'b0, offset} < gold_count)
          a_fifo_beat: assert (gold.u_reader.u_out.mem[slot] == gate.u_reader.u_out.mem[slot]);
      end
    end
  endgenerate

endmodule
