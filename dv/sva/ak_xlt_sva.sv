// Translator checker
module ak_xlt_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_resync_hold,
    input logic ak_mrg_valid,
    input logic ak_mrg_ready,
    input logic ak_mrg_clu_valid,
    input logic [57:0] ak_mrg_clu,
    input logic ak_mrg_tick_valid,
    input logic [11:0] ak_mrg_tick_cn,
    input logic [15:0] ak_mrg_tick_mask,
    input logic ak_mrg_tick_restart,
    input logic ak_mrg_prog_valid,
    input logic [11:0] ak_mrg_prog_cn,
    input logic ak_mrg_tok_valid,
    input logic [43:0] ak_mrg_tok,
    input logic ak_xlt_valid,
    input logic ak_xlt_ready,
    input logic ak_xlt_clu_valid,
    input logic [57:0] ak_xlt_clu,
    input logic [63:0] ak_xlt_entry,
    input logic [3:0] ak_xlt_zone,
    input logic ak_xlt_tick_valid,
    input logic [11:0] ak_xlt_tick_cn,
    input logic [15:0] ak_xlt_tick_mask,
    input logic ak_xlt_tick_restart,
    input logic ak_xlt_prog_valid,
    input logic [11:0] ak_xlt_prog_cn,
    input logic ak_xlt_tok_valid,
    input logic [43:0] ak_xlt_tok,
    input logic ak_swap_req,
    input logic ak_swap_pending,
    input logic ak_swap_done,
    input logic ak_tbl_req,
    input logic ak_tbl_we,
    input logic [2:0] ak_tbl_sel,
    input logic [23:0] ak_tbl_idx,
    input logic [63:0] ak_tbl_wdata,
    input logic ak_tbl_ack,
    input logic ak_tbl_corr,
    input logic ak_tbl_unc,
    input logic ak_xlt_sweep_done,
    input logic ak_xlt_ecc_corr,
    input logic ak_xlt_ecc_unc,
    input logic ak_xlt_log_valid,
    input logic ak_xlt_idle,
    input logic table_wait,
    input logic table_go,
    input logic table_write,
    input logic table_copy,
    input logic write_s1,
    input logic write_copy_s1,
    input logic [1:0] scrub_go,
    input logic lookup_s1,
    input logic copy_s1,
    input logic wait_q,
    input logic new_in,
    input logic swap_finish,
    input logic read_slot,
    input logic sweep_write,
    input logic [1:0] ram_enable,
    input logic [1:0] ram_write,
    input logic [2:0] occupancy,
    input logic fifo_push,
    input logic fifo_in_ready
);

  `include "ak_pdc_defs.vh"

  localparam int CAPACITY = 5;
  localparam int ORDER_DEPTH = 8;
  localparam int SIDE_W = 88;
  localparam int FLAGS_MASK_W = AK_CLU_W;
  localparam logic [FLAGS_MASK_W-1:0] ECC_FLAGS = (58'd1 << AK_CLU_CORR_BIT) | (58'd1 << AK_CLU_UNC_BIT);

  wire [SIDE_W-1:0] side_in = {
    ak_mrg_tok_valid,
    ak_mrg_tok,
    ak_mrg_prog_valid,
    ak_mrg_prog_cn,
    ak_mrg_tick_restart,
    ak_mrg_tick_valid,
    ak_mrg_tick_cn,
    ak_mrg_tick_mask
  };
  wire [SIDE_W-1:0] side_out = {
    ak_xlt_tok_valid,
    ak_xlt_tok,
    ak_xlt_prog_valid,
    ak_xlt_prog_cn,
    ak_xlt_tick_restart,
    ak_xlt_tick_valid,
    ak_xlt_tick_cn,
    ak_xlt_tick_mask
  };
  wire [AK_CLU_W:0] cluster_in = {ak_mrg_clu_valid, ak_mrg_clu};
  wire [AK_CLU_W+AK_ZONE_W+64:0] cluster_out = {
    ak_xlt_clu_valid, ak_xlt_clu, ak_xlt_entry, ak_xlt_zone
  };
  wire push = ak_mrg_valid && ak_mrg_ready;
  wire pop = ak_xlt_valid && ak_xlt_ready;

  // Stream handshakes
  a_in_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_mrg_valid && !ak_mrg_ready |=> ak_mrg_valid && $stable(
      cluster_in
  ) && $stable(
      side_in
  ));
  a_out_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_xlt_valid && !ak_xlt_ready |=> ak_xlt_valid && $stable(
      cluster_out
  ) && $stable(
      side_out
  ));
  a_out_known :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_xlt_valid |-> !$isunknown(
      {ak_xlt_clu_valid, side_out}
  ));
  a_cluster_known :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_xlt_valid && ak_xlt_clu_valid |-> !$isunknown(
      {ak_xlt_clu, ak_xlt_entry, ak_xlt_zone}
  ));

  // Check from the second edge in reset
  // A reset that is already low when simulation starts gives the unit's
  // registers no falling edge, so they take their reset values only at the
  // first clock edge, where silicon clears them at once.
  bit reset_edge_seen;
  always @(posedge ak_clk) reset_edge_seen <= !ak_rst_n;

  always @(posedge ak_clk) begin
    if (!ak_rst_n && reset_edge_seen) begin
      a_reset_quiet : assert (!ak_xlt_valid && !ak_mrg_ready && !ak_tbl_ack && !ak_swap_pending);
    end
  end

  // Table port handshake
  a_tbl_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_tbl_req && !ak_tbl_ack |=> ak_tbl_req && $stable(
      {ak_tbl_we, ak_tbl_sel, ak_tbl_idx, ak_tbl_wdata}
  ));
  a_tbl_ack_pulse :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_tbl_ack |=> !ak_tbl_ack);
  a_tbl_ack_requested :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_tbl_ack |-> ak_tbl_req);
  a_tbl_flags :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    (ak_tbl_corr || ak_tbl_unc) |-> ak_tbl_ack && !(ak_tbl_corr && ak_tbl_unc));

  // Sweep, swap and memory slot
  a_sweep_first :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) table_go |-> ak_xlt_sweep_done);
  a_sweep_stays :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_xlt_sweep_done |=> ak_xlt_sweep_done);
  a_write_refused :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_swap_pending |-> !table_write);
  a_no_crossing_wait :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_tbl_req && !$past(ak_tbl_req) && ak_xlt_sweep_done |-> ##[1:21] ak_tbl_ack);
  a_swap_done :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_swap_done |-> !ak_swap_pending && $past(
      ak_swap_pending
  ));
  a_swap_starts :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    !ak_swap_pending && ak_swap_req |=> ak_swap_pending);
  a_one_access :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ram_enable == 2'b11 |-> sweep_write && ram_write == 2'b11 || write_s1);
  a_one_encode :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    write_s1 |-> $onehot(ram_write));
  a_write_apart :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    write_s1 && lookup_s1 |-> copy_s1 != write_copy_s1);
  a_wait_judged :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    wait_q && $past(ak_rst_n) && !$past(swap_finish) |-> new_in == $past(new_in));
  a_write_no_scrub :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    write_s1 |-> !scrub_go[write_copy_s1]);
  a_write_granted :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    table_go && table_write |=> write_s1 && !ak_tbl_ack ##1 ak_tbl_ack);

  // Shadow writes take no lookup slot, and a read takes exactly one
  a_write_no_wait :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) table_wait && ak_tbl_we |-> table_go);
  a_read_waits :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    table_wait && !ak_tbl_we |-> ##[0:18] table_go);
  a_read_gap :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) read_slot |=> !read_slot [* 15]);
  a_read_slot_used :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    read_slot |-> ##2 table_go && !ak_tbl_we);
  a_ready_for_read :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    $past(ak_rst_n) && !ak_mrg_ready && occupancy < CAPACITY |-> $past(ak_tbl_req && !ak_tbl_we));
  a_ready_one_drop :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    $past(ak_rst_n) && !ak_mrg_ready && occupancy < CAPACITY |=> ak_mrg_ready || occupancy == CAPACITY);
  a_sweep_alone :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) sweep_write |-> ram_enable == 2'b11);

  // Events
  a_log_matches :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_xlt_log_valid == (ak_xlt_ecc_corr || ak_xlt_ecc_unc) && !(ak_xlt_ecc_corr && ak_xlt_ecc_unc));

  // Occupancy and FIFO room
  a_capacity :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) occupancy <= CAPACITY);
  a_fifo_room :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) fifo_push |-> fifo_in_ready);

  // Beats in order, side bands unchanged, only ECC flags added
  logic [SIDE_W+AK_CLU_W:0] order[ORDER_DEPTH];
  int unsigned head;
  int unsigned tail;
  int unsigned fill;
  int unsigned work_fill;
  logic [SIDE_W+AK_CLU_W:0] expected;
  wire push_work = push && (ak_mrg_clu_valid || ak_mrg_tok_valid);
  wire pop_work = pop && (ak_xlt_clu_valid || ak_xlt_tok_valid);

  assign expected = order[head%ORDER_DEPTH];

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      head <= 0;
      tail <= 0;
      fill <= 0;
      work_fill <= 0;
    end else begin
      if (push) begin
        order[tail%ORDER_DEPTH] <= {side_in, cluster_in};
        tail <= tail + 1;
      end
      if (pop) head <= head + 1;
      fill <= fill + (push ? 1 : 0) - (pop ? 1 : 0);
      work_fill <= work_fill + (push_work ? 1 : 0) - (pop_work ? 1 : 0);
    end
  end

  a_no_underflow :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) pop |-> fill > 0);
  a_fill :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) fill <= CAPACITY);
  a_side_order :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    pop |-> side_out == expected[AK_CLU_W+1+:SIDE_W] && ak_xlt_clu_valid == expected[AK_CLU_W]);
  a_cluster_order :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    pop && ak_xlt_clu_valid |-> (ak_xlt_clu & ~ECC_FLAGS) == (expected[AK_CLU_W-1:0] & ~ECC_FLAGS)
        && (ak_xlt_clu & expected[AK_CLU_W-1:0] & ECC_FLAGS) == (expected[AK_CLU_W-1:0] & ECC_FLAGS));

  // Idle only with the hold seen and no cluster or token held, and raised then
  a_idle_empty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_xlt_idle |-> work_fill == 0 && $past(ak_resync_hold));
  a_idle_raised :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    $past(ak_rst_n) && $past(ak_resync_hold) && work_fill == 0 |-> ak_xlt_idle);

endmodule

bind ak_xlt ak_xlt_sva u_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_resync_hold(ak_resync_hold),
    .ak_mrg_valid(ak_mrg_valid),
    .ak_mrg_ready(ak_mrg_ready),
    .ak_mrg_clu_valid(ak_mrg_clu_valid),
    .ak_mrg_clu(ak_mrg_clu),
    .ak_mrg_tick_valid(ak_mrg_tick_valid),
    .ak_mrg_tick_cn(ak_mrg_tick_cn),
    .ak_mrg_tick_mask(ak_mrg_tick_mask),
    .ak_mrg_tick_restart(ak_mrg_tick_restart),
    .ak_mrg_prog_valid(ak_mrg_prog_valid),
    .ak_mrg_prog_cn(ak_mrg_prog_cn),
    .ak_mrg_tok_valid(ak_mrg_tok_valid),
    .ak_mrg_tok(ak_mrg_tok),
    .ak_xlt_valid(ak_xlt_valid),
    .ak_xlt_ready(ak_xlt_ready),
    .ak_xlt_clu_valid(ak_xlt_clu_valid),
    .ak_xlt_clu(ak_xlt_clu),
    .ak_xlt_entry(ak_xlt_entry),
    .ak_xlt_zone(ak_xlt_zone),
    .ak_xlt_tick_valid(ak_xlt_tick_valid),
    .ak_xlt_tick_cn(ak_xlt_tick_cn),
    .ak_xlt_tick_mask(ak_xlt_tick_mask),
    .ak_xlt_tick_restart(ak_xlt_tick_restart),
    .ak_xlt_prog_valid(ak_xlt_prog_valid),
    .ak_xlt_prog_cn(ak_xlt_prog_cn),
    .ak_xlt_tok_valid(ak_xlt_tok_valid),
    .ak_xlt_tok(ak_xlt_tok),
    .ak_swap_req(ak_swap_req),
    .ak_swap_pending(ak_swap_pending),
    .ak_swap_done(ak_swap_done),
    .ak_tbl_req(ak_tbl_req),
    .ak_tbl_we(ak_tbl_we),
    .ak_tbl_sel(ak_tbl_sel),
    .ak_tbl_idx(ak_tbl_idx),
    .ak_tbl_wdata(ak_tbl_wdata),
    .ak_tbl_ack(ak_tbl_ack),
    .ak_tbl_corr(ak_tbl_corr),
    .ak_tbl_unc(ak_tbl_unc),
    .ak_xlt_sweep_done(ak_xlt_sweep_done),
    .ak_xlt_ecc_corr(ak_xlt_ecc_corr),
    .ak_xlt_ecc_unc(ak_xlt_ecc_unc),
    .ak_xlt_log_valid(ak_xlt_log_valid),
    .ak_xlt_idle(ak_xlt_idle),
    .table_wait(table_wait),
    .table_go(table_go),
    .table_write(table_write),
    .table_copy(table_copy),
    .write_s1(write_s1),
    .write_copy_s1(write_copy_s1),
    .scrub_go(scrub_go),
    .lookup_s1(lookup_s1),
    .copy_s1(copy_s1),
    .wait_q(wait_q),
    .new_in(new_in),
    .swap_finish(swap_finish),
    .read_slot(read_slot),
    .sweep_write(sweep_write),
    .ram_enable(ram_enable),
    .ram_write(ram_write),
    .occupancy(occupancy),
    .fifo_push(valid_s3),
    .fifo_in_ready(fifo_in_ready)
);
