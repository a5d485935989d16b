// Hit map checker
module ak_mon_hmap_sva #(
    parameter int CHIPS = 64,
    parameter int BANKS = 8
) (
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
    input logic swap,
    input logic drop,
    input logic tbl_issue,
    input logic [BANKS-1:0] bank_drop,
    input logic [BANKS-1:0] bank_pending
);

  // Chips held by the map (HMAP_CHIPS of ak_mon) must be a power of two from 8 to 64. The build runs
  // with -Wno-fatal, which turns the elaboration task into a warning, so the same check also stops the
  // simulation at time 0.
  if (CHIPS < 8 || CHIPS > 64 || (CHIPS & (CHIPS - 1)) != 0) begin : g_chips_range
    $fatal(1, "ak_mon_hmap: HMAP_CHIPS %0d is not a power of two from 8 to 64", CHIPS);
    initial $fatal(1, "ak_mon_hmap: HMAP_CHIPS %0d is not a power of two from 8 to 64", CHIPS);
  end

  localparam int QUEUE_DEPTH = 6;
  // A full queue, the update registered before the swap, and the write in flight
  localparam int DRAIN_MAX = 2 * (QUEUE_DEPTH + 1) + 1;

  // One update per cycle, so at most one drop
  a_one_drop :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) $onehot0(bank_drop));
  a_drop_reported :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    drop |=> ak_hmap_drop_evt && ak_hmap_log_valid);

  // Updates of the period just finished drain within a bounded time
  a_idle_drains :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    swap |-> ##[1:DRAIN_MAX] bank_pending == '0);

  // Swap at a strobe
  a_swap_at_strobe :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_hmap_swap_evt |-> $past(ak_strobe));
  a_swap_flips :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_hmap_swap_evt |-> ak_hmap_idle != $past(
      ak_hmap_idle
  ));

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

bind ak_mon_hmap ak_mon_hmap_sva #(
    .CHIPS(CHIPS),
    .BANKS(BANKS)
) u_sva (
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
    .swap(swap),
    .drop(drop),
    .tbl_issue(tbl_issue),
    .bank_drop(bank_drop),
    .bank_pending(bank_pending)
);
