// Hit-map bank checker
module ak_mon_hmap_bank_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_idle,
    input logic ak_clear,
    input logic ak_tbl_read,
    input logic ak_idle_pending,
    input logic [2:0] count_q,
    input logic pop,
    input logic alloc,
    input logic merge,
    input logic drop,
    input logic eng_en,
    input logic eng_buf,
    input logic [255:0] valid0_q,
    input logic [255:0] valid1_q
);

  localparam int QUEUE_DEPTH = 6;

  // Queue bounds and drops only when full
  a_queue_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) count_q <= QUEUE_DEPTH);
  a_drop_when_full :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) drop |-> count_q == QUEUE_DEPTH && !pop);
  a_one_outcome :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) $onehot0({alloc, merge, drop}));

  // Each RAM has one user per cycle
  a_read_when_drained :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_tbl_read |-> !ak_idle_pending);
  a_port_free :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_tbl_read && eng_en |-> eng_buf != ak_idle);

  // The new active buffer reads as empty once it is cleared
  a_new_active_empty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_clear |=> (ak_idle ? valid0_q : valid1_q) == '0);

endmodule

bind ak_mon_hmap_bank ak_mon_hmap_bank_sva u_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_idle(ak_idle),
    .ak_clear(ak_clear),
    .ak_tbl_read(ak_tbl_read),
    .ak_idle_pending(ak_idle_pending),
    .count_q(count_q),
    .pop(pop),
    .alloc(alloc),
    .merge(merge),
    .drop(drop),
    .eng_en(eng_en),
    .eng_buf(eng_buf),
    .valid0_q(valid0_q),
    .valid1_q(valid1_q)
);
