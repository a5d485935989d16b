// Trigger unit checker
module ak_l1_sva #(
    parameter integer DEPTH = 32,
    parameter integer CN_W = 12,
    parameter integer CID_W = 10,
    parameter integer FILL_W = 6,
    parameter integer NUM_W = 8
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_ro_tvalid,
    input logic ak_ro_tready,
    input logic [63:0] ak_ro_tdata,
    input logic ak_ro_tlast,
    input logic acc_valid_s1,
    input logic [NUM_W-1:0] acc_num,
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
    input logic [DEPTH-1:0] q_valid,
    input logic [1:0] q_kind[DEPTH],
    input logic [CN_W-1:0] q_cn[DEPTH],
    input logic [DEPTH-1:0] q_copied,
    input logic [1:0] q_stat[DEPTH],
    input logic ak_l1_dt_req,
    input logic ak_l1_dt_ack,
    input logic [CID_W-1:0] ak_l1_dt_idx,
    input logic [3:0] ak_l1_req,
    input logic ak_resync_hold,
    input logic reader_busy,
    input logic ak_l1_idle
);

  localparam logic [1:0] KIND_LIVE = 2'd0;
  localparam logic [1:0] STAT_OK = 2'd0;
  localparam int NUMS = 1024;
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
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ovf_inc |-> held_ref == DEPTH && fill != '0)
  else $error("ak_l1: accept overflowed with %0d entries held and %0d queued", held_ref, fill);

  a_fifo_room :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) p_valid |-> fifo_in_ready)
  else $error("ak_l1: readout FIFO pushed while full");

  // One event per accept, in accept order
  logic [NUM_W-1:0] num_of[NUMS];
  int unsigned accepts;
  int unsigned headers;
  logic in_event;
  wire beat = ak_ro_tvalid && ak_ro_tready;
  wire header = beat && !in_event;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      accepts <= 0;
      headers <= 0;
      in_event <= 1'b0;
    end else begin
      if (acc_valid_s1) begin
        num_of[accepts%NUMS] <= acc_num;
        accepts <= accepts + 1;
      end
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
  else $error("ak_l1: event %0d carries number %0d, its accept had %0d", headers, ak_ro_tdata[19:12],
              num_of[headers%NUMS]);

  a_accepts_bounded :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) accepts - headers <= NUMS)
  else $error("ak_l1: checker window too small for %0d open accepts", accepts - headers);

  // No free while a queued entry still owns the crossing
  logic [DEPTH-1:0] needs;
  always_comb begin
    for (int i = 0; i < DEPTH; i++)
      needs[i] = q_valid[i] && q_kind[i] == KIND_LIVE && q_cn[i] == ak_l1_free_cn
          && (!q_copied[i] || q_stat[i] == STAT_OK);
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
    .NUM_W(NUM_W)
) u_ak_l1_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_ro_tvalid(ak_ro_tvalid),
    .ak_ro_tready(ak_ro_tready),
    .ak_ro_tdata(ak_ro_tdata),
    .ak_ro_tlast(ak_ro_tlast),
    .acc_valid_s1(acc_valid_s1),
    .acc_num(acc_num),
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
    .q_valid(u_queue.valid_q),
    .q_kind(u_queue.kind_q),
    .q_cn(u_queue.cn_q),
    .q_copied(u_queue.copied_q),
    .q_stat(u_queue.stat_q),
    .ak_l1_dt_req(ak_l1_dt_req),
    .ak_l1_dt_ack(ak_l1_dt_ack),
    .ak_l1_dt_idx(ak_l1_dt_idx),
    .ak_l1_req(ak_l1_req),
    .ak_resync_hold(ak_resync_hold),
    .reader_busy(reader_busy),
    .ak_l1_idle(ak_l1_idle)
);
