// Chain return and trigger-unit wait checker
module ak_pdc_chain_sva #(
    parameter integer BANKS = 4,
    parameter integer TRAILS = 64,
    parameter integer CN_W = 12,
    parameter integer EVENT_FIXED = 96
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_ready,
    input logic ak_resync_hold,
    input logic [7:0] ak_cfg_starve,
    input logic [1:0] expiry_state,
    input logic expiry_due,
    input logic commit_valid,
    input logic cmd_valid,
    input logic cmd_quar,
    input logic duty_free,
    input logic head_quar,
    input logic ak_l1_free_valid,
    input logic ak_l1_free_ready,
    input logic splice_fire,
    input logic [1:0] splice_bank,
    input logic [BANKS-1:0] ak_zrd_req,
    input logic [BANKS-1:0] ak_zrd_gnt,
    input logic [BANKS-1:0] ak_wrq_req,
    input logic [BANKS-1:0] ak_wrq_gnt,
    input logic [BANKS-1:0] ak_fl_req,
    input logic [BANKS-1:0] ak_fl_we,
    input logic [BANKS-1:0] ak_fl_gnt,
    input logic [BANKS-1:0] ak_l1_req,
    input logic [BANKS-1:0] ak_l1_gnt,
    input logic trailer_push,
    input logic ak_ro_tvalid,
    input logic ak_ro_tready,
    input logic ak_ro_tlast,
    input logic ecc_report,
    input logic ak_l1a_valid,
    input logic lost,
    input logic resync,
    input logic ak_l1_free_quarantine,
    input logic [CN_W-1:0] ak_l1_free_cn,
    input logic head_valid,
    input logic [1:0] head_kind,
    input logic head_copied,
    input logic head_closed,
    input logic [2:0] reader_state,
    input logic reader_res_valid,
    input logic [9:0] reader_ovf_left,
    input logic [4:0] reader_used,
    input logic p_valid
);

  localparam logic [1:0] FROM_NONE = 2'd0;
  localparam logic [1:0] FROM_DUE = 2'd1;
  localparam logic [1:0] FROM_TRAILER = 2'd2;

  // Bounds of the reference for a wait, from the largest STARVE_LIMIT held during it and from whether
  // several requests of one bank were starved at once during it
  function automatic int due_bound(int starve, bit many);
    return many ? 52 + 4 * starve : 44 + 4 * starve;
  endfunction

  function automatic int handed_bound(int starve, bit many);
    return many ? 2 * starve + 7 : 2 * starve + 3;
  endfunction

  function automatic int take_bound(int starve, bit many);
    return many ? starve + 4 : starve + 2;
  endfunction

  function automatic int pass_bound(int starve, bit many);
    return many ? 44 + 2 * starve : 40 + 2 * starve;
  endfunction

  function automatic int event_bound(int starve, bit many, int records);
    return many ? EVENT_FIXED + 2 + (starve + 3) * records : EVENT_FIXED + (starve + 1) * records;
  endfunction

  // Count refusals in a row of every store request. A request counts as starved once they reach the
  // smaller of this cycle's and the last cycle's limit, so that a write of the limit never hides one.
  wire [BANKS-1:0] port_req[4];
  wire [BANKS-1:0] port_gnt[4];
  assign port_req[0] = ak_zrd_req;
  assign port_gnt[0] = ak_zrd_gnt;
  assign port_req[1] = ak_wrq_req;
  assign port_gnt[1] = ak_wrq_gnt;
  assign port_req[2] = ak_fl_req;
  assign port_gnt[2] = ak_fl_gnt;
  assign port_req[3] = ak_l1_req;
  assign port_gnt[3] = ak_l1_gnt;

  int limit;
  logic [7:0] limit_last;
  int unsigned refused[BANKS][4];
  logic several;
  assign limit = int'(ak_cfg_starve);

  always_comb begin
    several = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      int starved;
      starved = 0;
      for (int p = 0; p < 4; p++)
        if (port_req[p][b] && refused[b][p] >= (limit_last < ak_cfg_starve ? limit_last : ak_cfg_starve)) starved++;
      if (starved > 1) several = 1'b1;
    end
  end

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      limit_last <= 8'hFF;
      for (int b = 0; b < BANKS; b++) for (int p = 0; p < 4; p++) refused[b][p] <= 0;
    end else begin
      limit_last <= ak_cfg_starve;
      for (int b = 0; b < BANKS; b++)
        for (int p = 0; p < 4; p++) refused[b][p] <= port_req[p][b] && !port_gnt[p][b] ? refused[b][p] + 1 : 0;
    end
  end

  // Count cycles and trailers, pushed into the readout FIFO and transferred
  longint unsigned now;
  int unsigned trail_pushed;
  int unsigned trail_sent;
  longint unsigned sent_at[TRAILS];
  wire trail_take = ak_ro_tvalid && ak_ro_tready && ak_ro_tlast;

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      now <= 0;
      trail_pushed <= 0;
      trail_sent <= 0;
    end else begin
      now <= now + 1;
      trail_pushed <= trail_pushed + int'(trailer_push);
      if (trail_take) begin
        sent_at[trail_sent%TRAILS] <= now;
        trail_sent <= trail_sent + 1;
      end
    end
  end

  // Follow each chain from the expiry engine's due edge, or from its event's trailer, through
  // the free command to the grant of its splice write. The free command register holds one
  // command, and each bank holds one splice write.
  wire quiet = !ak_ready || ak_resync_hold;
  wire due_idle = expiry_state == 2'd0 && !expiry_due;
  wire free_take = ak_l1_free_valid && ak_l1_free_ready;
  wire [BANKS-1:0] splice_grant = ak_fl_req & ak_fl_we & ak_fl_gnt;

  longint unsigned due_at;
  logic [1:0] cmd_from;
  longint unsigned cmd_due_at;
  int unsigned cmd_trailer;
  logic [1:0] bank_from[BANKS];
  longint unsigned bank_due_at[BANKS];
  int unsigned bank_trailer[BANKS];

  // Largest limit and several starved, since the due clock's start, the command's load and the hand-over
  int due_limit_now;
  logic due_several_now;
  int cmd_limit_now;
  logic cmd_several_now;
  int bank_limit_now[BANKS];
  logic bank_several_now[BANKS];
  wire cmd_due = commit_valid && cmd_valid;

  ak_pdc_wait_sva u_due_wait (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .limit(limit),
      .several(several),
      .restart(commit_valid || due_idle || quiet),
      .load(1'b0),
      .load_limit(0),
      .load_several(1'b0),
      .step(1'b0),
      .count(),
      .limit_now(due_limit_now),
      .several_now(due_several_now)
  );

  ak_pdc_wait_sva u_cmd_wait (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .limit(limit),
      .several(several),
      .restart(1'b0),
      .load(!quiet && (cmd_due || duty_free)),
      .load_limit(cmd_due ? due_limit_now : limit),
      .load_several(cmd_due ? due_several_now : several),
      .step(1'b0),
      .count(),
      .limit_now(cmd_limit_now),
      .several_now(cmd_several_now)
  );

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ak_pdc_wait_sva u_bank_wait (
        .ak_clk(ak_clk),
        .ak_rst_n(ak_rst_n),
        .limit(limit),
        .several(several),
        .restart(1'b0),
        .load(!quiet && splice_fire && splice_bank == 2'(b) && free_take),
        .load_limit(cmd_limit_now),
        .load_several(cmd_several_now),
        .step(1'b0),
        .count(),
        .limit_now(bank_limit_now[b]),
        .several_now(bank_several_now[b])
    );
  end

  int late_bound;
  logic ecc_seen;
  int unsigned returns_due;
  int unsigned returns_handed;
  int unsigned worst_due;
  int worst_handed;
  logic late_due;
  logic late_handed;
  longint unsigned late_took;

  // Cycles since the transfer of the trailer that a bank's splice waits for, zero before it
  function automatic longint unsigned since_trailer(int b);
    return trail_sent > bank_trailer[b] ? now - sent_at[bank_trailer[b]%TRAILS] : 0;
  endfunction

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      due_at <= 0;
      cmd_from <= FROM_NONE;
      late_bound <= 0;
      for (int b = 0; b < BANKS; b++) bank_from[b] <= FROM_NONE;
      ecc_seen <= 1'b0;
      returns_due <= 0;
      returns_handed <= 0;
      worst_due <= 0;
      worst_handed <= 0;
      late_due <= 1'b0;
      late_handed <= 1'b0;
      late_took <= 0;
    end else begin
      late_due <= 1'b0;
      late_handed <= 1'b0;
      if (ecc_report) ecc_seen <= 1'b1;

      // Restart the due clock at every pass and while nothing is due
      if (commit_valid || due_idle || quiet) due_at <= now + 1;

      // Load the free command
      if (quiet) begin
        cmd_from <= FROM_NONE;
      end else if (cmd_due) begin
        cmd_from <= cmd_quar ? FROM_NONE : FROM_DUE;
        cmd_due_at <= due_at;
      end else if (duty_free) begin
        cmd_from <= head_quar ? FROM_NONE : FROM_TRAILER;
        cmd_trailer <= trail_pushed;
      end else if (free_take) begin
        cmd_from <= FROM_NONE;
      end

      // Hand a taken command to the bank of its splice write, and check it at the grant
      for (int b = 0; b < BANKS; b++) begin
        if (quiet) begin
          bank_from[b] <= FROM_NONE;
        end else begin
          if (splice_grant[b] && bank_from[b] == FROM_DUE) begin
            returns_due <= returns_due + 1;
            if (now - bank_due_at[b] > worst_due) worst_due <= int'(now - bank_due_at[b]);
            if (now - bank_due_at[b] > due_bound(bank_limit_now[b], bank_several_now[b])) begin
              late_due <= 1'b1;
              late_took <= now - bank_due_at[b];
              late_bound <= due_bound(bank_limit_now[b], bank_several_now[b]);
            end
          end
          if (splice_grant[b] && bank_from[b] == FROM_TRAILER) begin
            returns_handed <= returns_handed + 1;
            if (trail_sent > bank_trailer[b] || (trail_take && trail_sent == bank_trailer[b])) begin
              if (int'(since_trailer(b)) > worst_handed) worst_handed <= int'(since_trailer(b));
              if (since_trailer(b) > handed_bound(bank_limit_now[b], bank_several_now[b])) begin
                late_handed <= 1'b1;
                late_took <= since_trailer(b);
                late_bound <= handed_bound(bank_limit_now[b], bank_several_now[b]);
              end
            end
          end
          if (splice_grant[b]) bank_from[b] <= FROM_NONE;
          if (splice_fire && splice_bank == 2'(b) && free_take) begin
            bank_from[b] <= ecc_seen ? FROM_NONE : cmd_from;
            bank_due_at[b] <= cmd_due_at;
            bank_trailer[b] <= cmd_trailer;
          end
        end
      end
    end
  end

  a_due_return :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !late_due)
  else $error("ak_pdc: expired chain in a free list %0d cycles after its due edge, bound %0d", late_took, late_bound);

  a_handed_return :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !late_handed)
  else $error("ak_pdc: handed-over chain in a free list %0d cycles after its trailer, bound %0d", late_took,
              late_bound);

  // Event bound: cycles with the readout ready, from the later of the accept, the previous
  // trailer and the close of a crossing that a live head waits for, up to the trailer
  localparam logic [1:0] KIND_LIVE = 2'd0;
  localparam logic [2:0] RD_IDLE = 3'd0;
  localparam logic [2:0] RD_OTRAIL = 3'd4;
  int unsigned port_accepts;
  int unsigned trailers;
  int unsigned accepts_lost;
  logic in_event;
  int unsigned event_wait;
  int unsigned event_records;
  int unsigned event_wait_max;
  int event_margin_min;
  int event_limit_now;
  logic event_several_now;
  wire beat = ak_ro_tvalid && ak_ro_tready;
  wire record_beat = beat && in_event && !ak_ro_tlast;
  wire overflow_next = reader_ovf_left != '0 || reader_state == RD_OTRAIL;
  wire wait_open = !overflow_next && reader_used == '0 && !p_valid && head_valid && head_kind == KIND_LIVE
      && !head_copied && !head_closed && reader_state == RD_IDLE && !reader_res_valid;
  wire event_pending = port_accepts > trailers + accepts_lost || ak_l1a_valid;
  wire [31:0] event_bound_now = event_bound(event_limit_now, event_several_now, event_records);

  ak_pdc_wait_sva u_event_wait (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .limit(limit),
      .several(several),
      .restart(trail_take || wait_open || resync),
      .load(1'b0),
      .load_limit(0),
      .load_several(1'b0),
      .step(event_pending && ak_ro_tready),
      .count(event_wait),
      .limit_now(event_limit_now),
      .several_now(event_several_now)
  );

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      port_accepts <= 0;
      trailers <= 0;
      accepts_lost <= 0;
      in_event <= 1'b0;
      event_records <= 0;
      event_wait_max <= 0;
      event_margin_min <= EVENT_FIXED;
    end else begin
      port_accepts <= port_accepts + int'(ak_l1a_valid);
      trailers <= trailers + int'(trail_take);
      accepts_lost <= accepts_lost + int'(lost);
      if (beat) in_event <= !ak_ro_tlast;
      if (trail_take) begin
        event_records <= 0;
        if (event_wait > event_wait_max) event_wait_max <= event_wait;
        if (int'(event_bound_now) - int'(event_wait) < event_margin_min)
          event_margin_min <= int'(event_bound_now) - int'(event_wait);
      end else if (record_beat) begin
        event_records <= event_records + 1;
      end
    end
  end

  a_event_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) trail_take |-> event_wait <= event_bound_now)
  else $error("ak_pdc: event of %0d records ended %0d ready cycles after its start, bound %0d", event_records,
              event_wait, event_bound_now);

  // Expiry bound: after the sweep, a due crossing is passed within the pass bound of the later of its
  // due cycle and the passing of the crossing before it
  int unsigned pass_wait;
  int unsigned pass_wait_max;
  int pass_limit_now;
  logic pass_several_now;
  wire [31:0] pass_bound_now = pass_bound(pass_limit_now, pass_several_now);

  ak_pdc_wait_sva u_pass_wait (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .limit(limit),
      .several(several),
      .restart(commit_valid || resync || !ak_ready || due_idle),
      .load(1'b0),
      .load_limit(0),
      .load_several(1'b0),
      .step(1'b1),
      .count(pass_wait),
      .limit_now(pass_limit_now),
      .several_now(pass_several_now)
  );

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) pass_wait_max <= 0;
    else if (commit_valid && pass_wait + 1 > pass_wait_max) pass_wait_max <= pass_wait + 1;
  end

  a_expiry_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) pass_wait < pass_bound_now)
  else $error("ak_pdc: expiry engine has not passed a due crossing after %0d cycles, bound %0d", pass_wait,
              pass_bound_now);

  // The writer takes a free command within the take bound, except a quarantine, which waits for
  // its log port
  int unsigned take_wait;
  int unsigned take_wait_max;
  int take_limit_now;
  logic take_several_now;
  wire [31:0] take_bound_now = take_bound(take_limit_now, take_several_now);

  ak_pdc_wait_sva u_take_wait (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .limit(limit),
      .several(several),
      .restart(!ak_l1_free_valid || ak_l1_free_ready || ak_l1_free_quarantine || !ak_ready),
      .load(1'b0),
      .load_limit(0),
      .load_several(1'b0),
      .step(1'b1),
      .count(take_wait),
      .limit_now(take_limit_now),
      .several_now(take_several_now)
  );

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) take_wait_max <= 0;
    else if (free_take && take_wait + 1 > take_wait_max) take_wait_max <= take_wait + 1;
  end

  a_free_taken :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) take_wait < take_bound_now)
  else $error("ak_pdc: free command of crossing %03h waited %0d cycles for the writer, bound %0d", ak_l1_free_cn,
              take_wait, take_bound_now);

  final begin
    $display("[ak_pdc_chain_sva] %0d expired chains returned, worst %0d cycles after the due edge", returns_due,
             worst_due);
    $display("[ak_pdc_chain_sva] %0d handed-over chains returned, worst %0d cycles after the trailer",
             returns_handed, worst_handed);
    if (ecc_seen) $display("[ak_pdc_chain_sva] chains freed after the first ECC report were not checked");
    $display("[ak_pdc_chain_sva] longest event %0d ready cycles, smallest margin to its bound %0d",
             event_wait_max, event_margin_min);
    $display("[ak_pdc_chain_sva] longest expiry pass %0d cycles, longest free take %0d cycles", pass_wait_max,
             take_wait_max);
  end

endmodule

bind ak_pdc ak_pdc_chain_sva u_ak_pdc_chain_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_core_rst_n),
    .ak_ready(ak_ready),
    .ak_resync_hold(ak_resync_hold),
    .ak_cfg_starve(ak_cfg_starve),
    .expiry_state(u_l1.u_expiry.state_q),
    .expiry_due(u_l1.u_expiry.due),
    .commit_valid(u_l1.commit_valid),
    .cmd_valid(u_l1.cmd_valid),
    .cmd_quar(u_l1.cmd_quar),
    .duty_free(u_l1.duty_free),
    .head_quar(u_l1.head_quar),
    .ak_l1_free_valid(ak_l1_free_valid),
    .ak_l1_free_ready(ak_l1_free_ready),
    .splice_fire(u_wr.u_free.splice_fire),
    .splice_bank(u_wr.u_free.splice_bank),
    .ak_zrd_req(ak_zrd_req),
    .ak_zrd_gnt(ak_zrd_gnt),
    .ak_wrq_req(ak_wrq_req),
    .ak_wrq_gnt(ak_wrq_gnt),
    .ak_fl_req(ak_fl_req),
    .ak_fl_we(ak_fl_we),
    .ak_fl_gnt(ak_fl_gnt),
    .ak_l1_req(ak_l1_req),
    .ak_l1_gnt(ak_l1_gnt),
    .trailer_push(u_l1.u_reader.p_valid_q && u_l1.u_reader.p_kind_q == 2'd2),
    .ak_ro_tvalid(ak_ro_tvalid_o),
    .ak_ro_tready(ak_ro_tready_i),
    .ak_ro_tlast(ak_ro_tlast_o),
    .ecc_report(ak_sto_ecc_corr || ak_sto_ecc_unc || (|ak_wr_ecc_corr) || (|ak_wr_ecc_unc) || ak_l1_ecc_corr
        || ak_l1_ecc_unc),
    .ak_l1a_valid(ak_l1a_valid_i),
    .lost(u_l1.lost),
    .resync(u_l1.resync),
    .ak_l1_free_quarantine(ak_l1_free_quarantine),
    .ak_l1_free_cn(ak_l1_free_cn),
    .head_valid(u_l1.head_valid),
    .head_kind(u_l1.head_kind),
    .head_copied(u_l1.head_copied),
    .head_closed(u_l1.head_closed),
    .reader_state(u_l1.u_reader.state_q),
    .reader_res_valid(u_l1.u_reader.res_valid_q),
    .reader_ovf_left(u_l1.u_reader.ovf_left_q),
    .reader_used(u_l1.u_reader.used_q),
    .p_valid(u_l1.u_reader.p_valid_q)
);
