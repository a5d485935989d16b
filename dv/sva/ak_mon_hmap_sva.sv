// Hit map checker
module ak_mon_hmap_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_strobe,
    input logic ak_tbl_req,
    input logic ak_tbl_ack,
    input logic [63:0] ak_tbl_rdata,
    input logic ak_hmap_idle,
    input logic ak_hmap_swap_evt,
    input logic ak_hmap_drop_evt,
    input logic ak_hmap_log_valid,
    input logic [2:0] count_q,
    input logic pop,
    input logic alloc,
    input logic merge,
    input logic drop,
    input logic eng_en,
    input logic eng_buf,
    input logic tbl_issue,
    input logic [2047:0] valid0_q,
    input logic [2047:0] valid1_q
);

  localparam int QUEUE_DEPTH = 4;

  // Queue bounds and drops only when full
  a_queue_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) count_q <= QUEUE_DEPTH);
  a_drop_when_full :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) drop |-> count_q == QUEUE_DEPTH && !pop);
  a_one_outcome :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) $onehot0({alloc, merge, drop}));
  a_drop_reported :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    drop |=> ak_hmap_drop_evt && ak_hmap_log_valid);

  // Each buffer has one user per cycle
  a_port_free :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    tbl_issue && eng_en |-> eng_buf != ak_hmap_idle);

  // Swap at a strobe, the new active buffer empty
  a_swap_at_strobe :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_hmap_swap_evt |-> $past(ak_strobe));
  a_swap_flips :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_hmap_swap_evt |-> ak_hmap_idle != $past(
      ak_hmap_idle
  ));
  a_new_active_empty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_hmap_swap_evt |-> (ak_hmap_idle ? valid0_q : valid1_q) == '0);

  // Table port handshake
  a_ack_pulse :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_tbl_ack |=> !ak_tbl_ack);
  a_ack_requested :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_tbl_ack |-> ak_tbl_req);
  a_rdata_known :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_tbl_ack |-> !$isunknown(
      ak_tbl_rdata
  ));

endmodule

bind ak_mon_hmap ak_mon_hmap_sva u_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_strobe(ak_strobe),
    .ak_tbl_req(ak_tbl_req),
    .ak_tbl_ack(ak_tbl_ack),
    .ak_tbl_rdata(ak_tbl_rdata),
    .ak_hmap_idle(ak_hmap_idle),
    .ak_hmap_swap_evt(ak_hmap_swap_evt),
    .ak_hmap_drop_evt(ak_hmap_drop_evt),
    .ak_hmap_log_valid(ak_hmap_log_valid),
    .count_q(count_q),
    .pop(pop),
    .alloc(alloc),
    .merge(merge),
    .drop(drop),
    .eng_en(eng_en),
    .eng_buf(eng_buf),
    .tbl_issue(tbl_issue),
    .valid0_q(valid0_q),
    .valid1_q(valid1_q)
);
