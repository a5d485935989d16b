// Trigger unit checker
module ak_l1_sva #(
    parameter integer DEPTH = 32,
    parameter integer CN_W = 12,
    parameter integer CID_W = 10,
    parameter integer FILL_W = 6,
    parameter integer PAGE_W = 12,
    parameter integer LAG_MAX = 1984,
    parameter integer DT_READ_MAX = 12 + 3
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_ro_tvalid,
    input logic ak_ro_tready,
    input logic [63:0] ak_ro_tdata,
    input logic ak_ro_tlast,
    input logic ak_l1a_valid,
    input logic [CN_W-1:0] ak_cn,
    input logic [CN_W-1:0] ak_wr_cn,
    input logic acc_valid_s1,
    input logic acc_valid_s2,
    input logic ovf_add,
    input logic [FILL_W-1:0] fill,
    input logic push,
    input logic pop,
    input logic ovf_inc,
    input logic [FILL_W-1:0] held,
    input logic p_valid,
    input logic fifo_in_ready,
    input logic ak_l1_free_valid,
    input logic ak_l1_free_ready,
    input logic [CN_W-1:0] ak_l1_free_cn,
    input logic [13:0] ak_l1_free_count,
    input logic ak_l1_free_expire,
    input logic ak_l1_free_quarantine,
    input logic [PAGE_W-1:0] ak_l1_free_head,
    input logic [PAGE_W-1:0] ak_l1_free_tail,
    input logic lost,
    input logic ak_l1_cnt_lost,
    input logic [DEPTH-1:0] q_valid,
    input logic [1:0] q_kind[DEPTH],
    input logic [CN_W-1:0] q_cn[DEPTH],
    input logic [DEPTH-1:0] q_copied,
    input logic [1:0] q_stat[DEPTH],
    input logic [PAGE_W-1:0] q_tail[DEPTH],
    input logic [13:0] q_count[DEPTH],
    input logic ak_l1_dt_req,
    input logic ak_l1_dt_ack,
    input logic [CID_W-1:0] ak_l1_dt_idx,
    input logic [3:0] ak_l1_req,
    input logic ak_resync_hold,
    input logic reader_busy,
    input logic ak_l1_idle,
    input logic resync,
    input logic resync_restart,
    input logic ak_ready,
    input logic [2:0] reader_state,
    input logic reader_ovf_break,
    input logic [DEPTH-1:0] q_break,
    input logic [4:0] reader_used,
    input logic [4:0] reader_fifo_count,
    input logic [3:0] reader_reads,
    input logic reader_pos_valid,
    input logic reader_ev_trig,
    input logic lag_block,
    input logic lag_busy
);

  localparam logic [1:0] KIND_LIVE = 2'd0;
  localparam logic [1:0] STAT_OK = 2'd0;
  // Every entry and the reader can each answer 1,023 overflowed accepts
  localparam int NUMS = (DEPTH + 2) * 1024;
  localparam int TRAIL_TRIG_BIT = 42;

  // Readout follows AXI4-Stream
  a_ro_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_ro_tvalid && !ak_ro_tready |=> ak_ro_tvalid && $stable(ak_ro_tdata) && $stable(ak_ro_tlast))
  else $error("ak_l1: readout beat changed or dropped before it moved");

  // Descriptor reads hold until acknowledged
  a_dt_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_l1_dt_req && !ak_l1_dt_ack |=> ak_l1_dt_req && $stable(ak_l1_dt_idx))
  else $error("ak_l1: descriptor read withdrawn before its ack");

  // Idle only after the resync hold was seen, with no read, walk or free in flight
  logic hold_seen;
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) hold_seen <= 1'b0;
    else if (ak_resync_hold) hold_seen <= 1'b1;
  end

  a_idle :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_l1_idle |-> hold_seen && !reader_busy && !ak_l1_dt_req && !ak_l1_free_valid
      && ak_l1_req == 4'b0)
  else $error("ak_l1: idle with a read or free in flight, or before any resync");

  c_idle :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_l1_idle);

  // Check that a restart finds no count still broken by the restart before it
  a_restart_unbroken :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      resync_restart |-> (q_break & q_valid) == '0 && !reader_ovf_break)
  else $error("ak_l1: restart while a count holds an earlier restart's break (entries %b, reader %b)",
              q_break & q_valid, reader_ovf_break);

  // Queue bounds
  a_fill :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) fill <= FILL_W'(DEPTH))
  else $error("ak_l1: queue holds %0d entries", fill);

  a_pop_nonempty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) pop |-> fill != '0)
  else $error("ak_l1: pop from an empty queue");

  a_push_room :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) push |-> fill != FILL_W'(DEPTH))
  else $error("ak_l1: push into a full queue");

  // Entries are held from their push until their trailers leave, at most DEPTH of them
  int unsigned held_ref;
  wire entry_sent = ak_ro_tvalid && ak_ro_tready && ak_ro_tlast && !ak_ro_tdata[TRAIL_TRIG_BIT];

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) held_ref <= 0;
    else held_ref <= held_ref + int'(push) - int'(entry_sent);
  end

  a_held_max :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) held_ref <= DEPTH)
  else $error("ak_l1: %0d entries held", held_ref);

  a_held_count :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) held == FILL_W'(held_ref))
  else $error("ak_l1: held count %0d, %0d entries pushed and not yet sent", held, held_ref);

  a_overflow_full :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ovf_inc |-> (held_ref == DEPTH || lag_limit_q) && fill != '0)
  else $error("ak_l1: accept overflowed with %0d entries held and %0d queued", held_ref, fill);

  // An accept at the port in cycle e overflows exactly when the 32 entries are still held
  // after edge e + 1, or when the writer's lag in cycle e + 1 is at its limit. The lag is
  // followed as a 64-bit integer from the steps of both counters, past the 48 bits that the
  // unit counts.
  logic lag_limit_q;
  logic lag_busy_ref_q;
  logic restart_prev;
  logic [CN_W-1:0] cn_prev;
  logic [CN_W-1:0] wr_prev;
  longint lag_true;
  longint lag_now;
  wire lag_fresh = resync || resync_restart || restart_prev;
  wire [CN_W-1:0] cn_step = ak_cn - cn_prev;
  wire [CN_W-1:0] wr_step = ak_wr_cn - wr_prev;
  assign lag_now = lag_fresh ? longint'(CN_W'(ak_cn - ak_wr_cn)) : lag_true + longint'(cn_step) - longint'(wr_step);
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      lag_limit_q <= 1'b0;
      lag_busy_ref_q <= 1'b0;
      restart_prev <= 1'b0;
      cn_prev <= '0;
      wr_prev <= '0;
      lag_true <= 0;
    end else begin
      restart_prev <= resync_restart;
      cn_prev <= ak_cn;
      wr_prev <= ak_wr_cn;
      lag_true <= lag_now;
      lag_limit_q <= lag_now >= LAG_MAX;
      lag_busy_ref_q <= lag_now >= LAG_MAX / 2;
    end
  end

  // Check both levels of the unit against the lag followed here, in every cycle
  a_lag_levels :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      lag_block == lag_limit_q && lag_busy == lag_busy_ref_q)
  else $error("ak_l1: lag levels limit %0d busy %0d, lag %0d crossings gives limit %0d busy %0d", lag_block,
              lag_busy, lag_true, lag_limit_q, lag_busy_ref_q);

  a_lag_step :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      !lag_fresh |-> cn_step <= CN_W'(1) && wr_step <= CN_W'(1))
  else $error("ak_l1: crossing counter or writer crossing moved by more than one");

  // Check the lag steps that the unit relies on, a resync included. The lag moves by at most
  // one per cycle, and in the cycle after a restart it is below the busy level.
  wire [CN_W-1:0] lag_unit = ak_cn - ak_wr_cn;
  wire [CN_W-1:0] lag_move = lag_unit - (cn_prev - wr_prev);

  a_lag_move :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      !restart_prev |-> lag_move == '0 || lag_move == CN_W'(1) || lag_move == '1)
  else $error("ak_l1: writer lag moved by %0d in one cycle", lag_move);

  a_lag_restart :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) restart_prev |-> lag_unit < CN_W'(LAG_MAX / 2))
  else $error("ak_l1: writer lag %0d in the cycle after a restart", lag_unit);

  a_overflow_rule :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      acc_valid_s2 |-> (ovf_inc || ovf_add || lost) == (held_ref == DEPTH || lag_limit_q))
  else $error("ak_l1: accept overflow %0d with %0d entries held and lag limit %0d", ovf_inc || ovf_add,
              held_ref, lag_limit_q);

  a_refused_takes_no_entry :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) acc_valid_s2 && lag_limit_q |-> !push)
  else $error("ak_l1: accept queued with the writer at its lag limit");

  a_fifo_room :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) p_valid |-> fifo_in_ready)
  else $error("ak_l1: readout FIFO pushed while full");

  // Number each accept at the port, from zero after reset. The accept in stage 1 when the
  // restart is seen is the first one counted after it, so it is numbered 0 again, and every
  // accept takes a number whether it gets an event or not.
  localparam int EVENT_NUM_W = 8;
  localparam int RUN_MAX = 1023;
  logic port_s1;
  logic port_s2;
  logic [EVENT_NUM_W-1:0] port_next;
  logic [EVENT_NUM_W-1:0] port_num_s2;
  int unsigned run_ref;
  wire [EVENT_NUM_W-1:0] port_num = resync_restart ? '0 : port_next;
  wire no_entry_ref = held_ref == DEPTH || lag_limit_q;
  wire lost_ref = port_s2 && no_entry_ref && run_ref == RUN_MAX;

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      port_s1 <= 1'b0;
      port_s2 <= 1'b0;
      port_next <= '0;
      port_num_s2 <= '0;
      run_ref <= 0;
    end else begin
      port_s1 <= ak_l1a_valid;
      port_s2 <= port_s1;
      port_next <= port_num + EVENT_NUM_W'(port_s1);
      port_num_s2 <= port_num;
      if (port_s2 && !no_entry_ref) run_ref <= 0;
      else if (port_s2 && !lost_ref) run_ref <= run_ref + 1;
    end
  end

  a_accept_stages :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      acc_valid_s1 == port_s1 && acc_valid_s2 == port_s2)
  else $error("ak_l1: accept stages %0d%0d, accepts sampled one and two edges ago %0d%0d", acc_valid_s1,
              acc_valid_s2, port_s1, port_s2);

  // Lose an accept only after 1,023 in a row were answered without an entry
  a_lost_rule :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) lost == lost_ref)
  else $error("ak_l1: lost %0d for an accept behind %0d answered without an entry, expected %0d", lost,
              run_ref, lost_ref);

  // One event per accept that is not lost, in accept order, with the accept's port number
  logic [EVENT_NUM_W-1:0] num_of[NUMS];
  int unsigned accepts;
  int unsigned accepts_lost;
  int unsigned headers;
  logic in_event;
  wire beat = ak_ro_tvalid && ak_ro_tready;
  wire header = beat && !in_event;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      accepts <= 0;
      accepts_lost <= 0;
      headers <= 0;
      in_event <= 1'b0;
    end else begin
      if (port_s2 && !lost_ref) begin
        num_of[accepts%NUMS] <= port_num_s2;
        accepts <= accepts + 1;
      end
      if (lost) accepts_lost <= accepts_lost + 1;
      if (header) headers <= headers + 1;
      if (beat) in_event <= !ak_ro_tlast;
    end
  end

  a_event_has_accept :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) header |-> headers < accepts)
  else $error("ak_l1: event %0d without an accept", headers);

  a_event_order :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      header |-> ak_ro_tdata[63:60] == 4'hE && ak_ro_tdata[19:12] == num_of[headers%NUMS])
  else $error("ak_l1: event %0d carries number %0d, its accept was numbered %0d at the port", headers,
              ak_ro_tdata[19:12], num_of[headers%NUMS]);

  a_accepts_bounded :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) accepts - headers <= NUMS)
  else $error("ak_l1: checker window too small for %0d open accepts", accepts - headers);

  // Descriptor reads: granted within AK_DT_WAIT_MAX cycles of the request and returned 3
  // cycles later, which the event and expiry bounds of the block are built on
  int unsigned dt_wait;
  int unsigned dt_wait_max;
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      dt_wait <= 0;
      dt_wait_max <= 0;
    end else if (!ak_l1_dt_req || ak_l1_dt_ack || !ak_ready) begin
      dt_wait <= 0;
      if (ak_l1_dt_ack && dt_wait + 1 > dt_wait_max) dt_wait_max <= dt_wait + 1;
    end else begin
      dt_wait <= dt_wait + 1;
    end
  end

  a_dt_read_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) dt_wait < DT_READ_MAX)
  else $error("ak_l1: descriptor read of entry %03h not returned %0d cycles after its request", ak_l1_dt_idx,
              dt_wait);

  // Reader state: reads in flight only during a walk, the overflow flag only on overflow
  // events, and the room count made of the FIFO, the beat stage, the trailer still owed by
  // an open event and every record read in flight
  localparam logic [2:0] RD_WALK = 3'd2;
  localparam logic [2:0] RD_TRAIL = 3'd3;
  localparam logic [2:0] RD_OTRAIL = 3'd4;
  wire reader_open = reader_state == RD_WALK || reader_state == RD_TRAIL || reader_state == RD_OTRAIL;
  wire [4:0] reader_owed = reader_fifo_count + 5'(p_valid) + 5'(reader_open) + 5'($countones(reader_reads));

  a_reader_state :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) reader_state <= RD_OTRAIL)
  else $error("ak_l1: reader in state %0d", reader_state);

  a_reader_reads :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      reader_state != RD_WALK |-> reader_reads == '0 && !reader_pos_valid)
  else $error("ak_l1: store reads %b in flight outside a walk", reader_reads);

  a_reader_overflow_flag :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      reader_open |-> reader_ev_trig == (reader_state == RD_OTRAIL))
  else $error("ak_l1: trigger-overflow flag %0d in reader state %0d", reader_ev_trig, reader_state);

  a_reader_room :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) reader_used == reader_owed)
  else $error("ak_l1: room count %0d, %0d beats held or owed", reader_used, reader_owed);

  final $display("[ak_l1_sva] longest descriptor read %0d cycles", dt_wait_max);

  // No free while a queued entry still owns the crossing
  // An entry without a copy needs the chain that the engine frees when it passes the crossing,
  // and one with a copy needs the copied chain, known by its tail page. The crossing number alone
  // cannot tell them apart from the entries of a crossing 4,096 later.
  logic [DEPTH-1:0] needs;
  always_comb begin
    for (int i = 0; i < DEPTH; i++)
      needs[i] = q_valid[i] && q_kind[i] == KIND_LIVE && q_cn[i] == ak_l1_free_cn
          && (q_copied[i] ? q_stat[i] == STAT_OK && q_count[i] != '0 && q_tail[i] == ak_l1_free_tail
              : ak_l1_free_expire);
  end

  a_free_owner :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_l1_free_valid && ak_l1_free_ready && ak_l1_free_count != '0 |-> needs == '0)
  else $error("ak_l1: chain of crossing %03h freed while queue entries %b still need it", ak_l1_free_cn,
              needs);

  // Check that a command of count zero, an expired mark only, carries the mark
  a_mark_only :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_l1_free_valid && ak_l1_free_count == '0 |-> ak_l1_free_expire)
  else $error("ak_l1: free command of count zero for crossing %03h without the expired mark", ak_l1_free_cn);

  // Check that a quarantine of count zero, whose descriptor was uncorrectable, names no page
  a_unknown_pages :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_l1_free_valid && ak_l1_free_quarantine && ak_l1_free_count == '0
      |-> ak_l1_free_head == '0 && ak_l1_free_tail == '0)
  else $error("ak_l1: quarantine of crossing %03h without a count names head %03h and tail %03h",
              ak_l1_free_cn, ak_l1_free_head, ak_l1_free_tail);

  // Check that only an accept without an entry is lost, and that each is counted
  a_lost_overflow :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) lost |-> !push && !ovf_inc && !ovf_add)
  else $error("ak_l1: accept lost although it took an entry or an overflow event");

  a_lost_counted :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_l1_cnt_lost == $past(lost))
  else $error("ak_l1: ACCEPTS_LOST pulse without a lost accept, or a lost accept not counted");

  a_free_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_l1_free_valid && !ak_l1_free_ready |=> ak_l1_free_valid && $stable(ak_l1_free_cn))
  else $error("ak_l1: free command withdrawn before it was taken");

endmodule

bind ak_l1 ak_l1_sva #(
    .DEPTH(QUEUE_DEPTH),
    .CN_W(CN_W),
    .CID_W(CID_W),
    .FILL_W(FILL_W),
    .PAGE_W(PAGE_W),
    .LAG_MAX(LAG_MAX)
) u_ak_l1_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_ro_tvalid(ak_ro_tvalid),
    .ak_ro_tready(ak_ro_tready),
    .ak_ro_tdata(ak_ro_tdata),
    .ak_ro_tlast(ak_ro_tlast),
    .ak_l1a_valid(ak_l1a_valid),
    .ak_cn(ak_cn),
    .ak_wr_cn(ak_wr_cn),
    .acc_valid_s1(acc_valid_s1),
    .acc_valid_s2(acc_valid_s2),
    .ovf_add(ovf_add),
    .fill(u_queue.fill_q),
    .push(push),
    .pop(pop),
    .ovf_inc(ovf_inc),
    .held(held_q),
    .p_valid(u_reader.p_valid_q),
    .fifo_in_ready(u_reader.unused_fifo_in_ready),
    .ak_l1_free_valid(ak_l1_free_valid),
    .ak_l1_free_ready(ak_l1_free_ready),
    .ak_l1_free_cn(ak_l1_free_cn),
    .ak_l1_free_count(ak_l1_free_count),
    .ak_l1_free_expire(ak_l1_free_expire),
    .ak_l1_free_quarantine(ak_l1_free_quarantine),
    .ak_l1_free_head(ak_l1_free_head),
    .ak_l1_free_tail(ak_l1_free_tail),
    .lost(lost),
    .ak_l1_cnt_lost(ak_l1_cnt_lost),
    .q_valid(u_queue.valid_q),
    .q_kind(u_queue.kind_q),
    .q_cn(u_queue.cn_q),
    .q_copied(u_queue.copied_q),
    .q_stat(u_queue.stat_q),
    .q_tail(u_queue.tail_q),
    .q_count(u_queue.count_q),
    .ak_l1_dt_req(ak_l1_dt_req),
    .ak_l1_dt_ack(ak_l1_dt_ack),
    .ak_l1_dt_idx(ak_l1_dt_idx),
    .ak_l1_req(ak_l1_req),
    .ak_resync_hold(ak_resync_hold),
    .reader_busy(reader_busy),
    .ak_l1_idle(ak_l1_idle),
    .resync(resync),
    .resync_restart(ak_resync_restart),
    .ak_ready(ak_ready),
    .reader_state(u_reader.state_q),
    .reader_ovf_break(u_reader.ovf_break_q),
    .q_break(u_queue.break_q),
    .reader_used(u_reader.used_q),
    .reader_fifo_count(u_reader.unused_fifo_count),
    .reader_reads({u_reader.issue_valid_q, u_reader.tag_s1_valid_q, u_reader.tag_s2_valid_q, u_reader.tag_s3_valid_q}),
    .reader_pos_valid(u_reader.pos_valid_q),
    .reader_ev_trig(u_reader.ev_flags_q[AK_FLAG_TRIG_OVERFLOW]),
    .lag_block(lag_block_q),
    .lag_busy(lag_busy_q)
);
