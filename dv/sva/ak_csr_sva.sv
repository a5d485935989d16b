// Control unit checker
module ak_csr_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_psel_i,
    input logic ak_penable_i,
    input logic ak_pready_o,
    input logic ak_pslverr_o,
    input logic [31:0] ak_prdata_o,
    input logic ak_irq_o,
    input logic ak_busy_o,
    input logic ak_ready,
    input logic ak_strobe,
    input logic [11:0] ak_cn,
    input logic ak_resync_hold,
    input logic ak_resync_close,
    input logic ak_resync_rebuild,
    input logic ak_resync_restart,
    input logic [3:0] ak_tbl_req,
    input logic ak_tbl_we,
    input logic [2:0] ak_tbl_sel,
    input logic [23:0] ak_tbl_idx,
    input logic [63:0] ak_tbl_wdata,
    input logic [3:0] ak_tbl_ack,
    input logic [5:0] log_fill,
    input logic log_pop,
    input logic log_evt,
    input logic [15:0] log_lost
);

  localparam int LOG_DEPTH = 32;

  // Reset outputs, from the second edge in reset
  logic in_reset_q = 1'b0;
  always @(posedge ak_clk) in_reset_q <= !ak_rst_n;

  always @(posedge ak_clk) begin
    if (!ak_rst_n && in_reset_q) begin
      a_reset_outputs :
      assert (!ak_pready_o && !ak_pslverr_o && ak_prdata_o == 32'd0 && !ak_irq_o && ak_busy_o &&
              ak_tbl_req == 4'd0 && !ak_resync_hold && !ak_resync_restart);
    end
  end

  // APB4 answers only in the access phase
  a_ready_in_access :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_pready_o |-> ak_psel_i && ak_penable_i);
  a_error_with_ready :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_pslverr_o |-> ak_pready_o);
  a_ready_one_cycle :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_pready_o |=> !ak_pready_o);
  a_data_only_with_ready :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !ak_pready_o |-> ak_prdata_o == 32'd0);

  // Table port handshake
  a_tbl_one_owner :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) $onehot0(ak_tbl_req));
  a_tbl_after_sweep :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_tbl_req != 4'd0 |-> ak_ready);
  a_tbl_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_tbl_req != 4'd0 && (ak_tbl_ack & ak_tbl_req) == 4'd0 |=>
      $stable(
      ak_tbl_req
  ) && $stable(
      {ak_tbl_we, ak_tbl_sel, ak_tbl_idx, ak_tbl_wdata}
  ));
  a_tbl_release :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    (ak_tbl_ack & ak_tbl_req) != 4'd0 |=> ak_tbl_req == 4'd0);
  a_tbl_held_in_access :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_tbl_req != 4'd0 |-> ak_psel_i && !ak_pready_o);

  // Error log bounds
  a_log_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) log_fill <= LOG_DEPTH);
  a_log_step :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ##1 (log_fill == $past(
      log_fill
  ) + 6'(($past(
      log_evt
  ))) - 6'(($past(
      log_pop && log_fill != 0
  )))) || log_fill == 6'd0);
  a_log_push_room :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    log_evt |-> log_fill < LOG_DEPTH || log_pop);
  a_lost_monotonic :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ##1 log_lost >= $past(
      log_lost
  ) || log_lost == 16'd0);

  // Sweep, busy and resync levels
  a_ready_sticky :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_ready |=> ak_ready);
  a_busy_in_sweep :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !ak_ready |-> ak_busy_o);
  a_close_in_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_resync_close |-> ak_resync_hold);
  a_rebuild_in_close :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_resync_rebuild |-> ak_resync_close);
  a_restart_on_strobe :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_resync_restart |-> ak_strobe && ak_resync_close && !ak_resync_rebuild);
  a_restart_zero :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_resync_restart |=> ak_cn == 12'd0);
  a_cn_step :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_strobe && !ak_resync_restart |=> ak_cn == $past(
      ak_cn
  ) + 12'd1);
  a_cn_still :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !ak_strobe |=> $stable(ak_cn));

endmodule

bind ak_csr ak_csr_sva u_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_psel_i(ak_psel_i),
    .ak_penable_i(ak_penable_i),
    .ak_pready_o(ak_pready_o),
    .ak_pslverr_o(ak_pslverr_o),
    .ak_prdata_o(ak_prdata_o),
    .ak_irq_o(ak_irq_o),
    .ak_busy_o(ak_busy_o),
    .ak_ready(ak_ready),
    .ak_strobe(ak_strobe),
    .ak_cn(ak_cn),
    .ak_resync_hold(ak_resync_hold),
    .ak_resync_close(ak_resync_close),
    .ak_resync_rebuild(ak_resync_rebuild),
    .ak_resync_restart(ak_resync_restart),
    .ak_tbl_req(ak_tbl_req),
    .ak_tbl_we(ak_tbl_we),
    .ak_tbl_sel(ak_tbl_sel),
    .ak_tbl_idx(ak_tbl_idx),
    .ak_tbl_wdata(ak_tbl_wdata),
    .ak_tbl_ack(ak_tbl_ack),
    .log_fill(log_fill),
    .log_pop(log_pop),
    .log_evt(log_evt),
    .log_lost(log_lost)
);
