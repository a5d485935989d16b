// Writer log port checker
module ak_wr_log_sva #(
    parameter integer DEPTH = 16,
    parameter integer LOG_W = 38,
    parameter integer FILL_W = 5
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_desc_valid,
    input logic [LOG_W-1:0] ak_desc_log,
    input logic ak_tok_valid,
    input logic [LOG_W-1:0] ak_tok_log,
    input logic ak_free_valid,
    input logic ak_free_ready,
    input logic [LOG_W-1:0] ak_free_log,
    input logic ak_log_valid,
    input logic [LOG_W-1:0] ak_log,
    input logic [1:0] ak_log_drop,
    input logic close_new,
    input logic [LOG_W-1:0] close_log,
    input logic close_in,
    input logic desc_in,
    input logic tok_in,
    input logic [FILL_W-1:0] fill_q
);

  // Entries admitted and not yet sent, in order
  logic [LOG_W-1:0] held[$];
  int dropped;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      held.delete();
    end else begin
      if (ak_log_valid) begin
        a_log_expected : assert (held.size() != 0)
        else $error("ak_wr_log: entry sent with none admitted");
        if (held.size() != 0) begin
          a_log_order : assert (ak_log == held[0])
          else $error("ak_wr_log: sent %h, expected %h", ak_log, held[0]);
          void'(held.pop_front());
        end
      end
      if (close_in) held.push_back(close_log);
      if (desc_in) held.push_back(ak_desc_log);
      if (tok_in) held.push_back(ak_tok_log);
      if (ak_free_valid && ak_free_ready) held.push_back(ak_free_log);
    end
  end

  // Drop only with the queue full, and count every drop
  int admitted;
  int room;
  always_comb begin
    dropped = int'(close_new && !close_in) + int'(ak_desc_valid && !desc_in)
        + int'(ak_tok_valid && !tok_in);
    admitted = int'(close_in) + int'(desc_in) + int'(tok_in);
    room = DEPTH - int'(fill_q) + int'(fill_q != 0);
  end

  a_drop_full :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) dropped != 0 |-> admitted == room);
  a_drop_counted :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ##1 ak_log_drop == 2'($past(dropped)));
  a_free_room :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_free_ready |-> fill_q <= 2);
  a_fill_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) fill_q <= DEPTH);
  a_send_when_held :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ##1 ak_log_valid == ($past(fill_q) != 0));
  a_free_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_free_valid && !ak_free_ready |=> ak_free_valid);

  c_full :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) fill_q == DEPTH);

endmodule

bind ak_wr_log ak_wr_log_sva #(
    .DEPTH (DEPTH),
    .LOG_W (LOG_W),
    .FILL_W(FILL_W)
) u_ak_wr_log_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_desc_valid(ak_desc_valid),
    .ak_desc_log(ak_desc_log),
    .ak_tok_valid(ak_tok_valid),
    .ak_tok_log(ak_tok_log),
    .ak_free_valid(ak_free_valid),
    .ak_free_ready(ak_free_ready),
    .ak_free_log(ak_free_log),
    .ak_log_valid(ak_log_valid),
    .ak_log(ak_log),
    .ak_log_drop(ak_log_drop),
    .close_new(close_new),
    .close_log(close_log),
    .close_in(close_in),
    .desc_in(desc_in),
    .tok_in(tok_in),
    .fill_q(fill_q)
);
