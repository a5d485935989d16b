// ak_fifo_sva: checker bound into every ak_fifo (bind at the end).
//   no push when full, no pop when empty, ak_count/flag consistency, data order
//   (scoreboard), ak_out_data stable while ak_out_valid && !ak_out_ready.
module ak_fifo_sva #(parameter int WIDTH = 8, parameter int DEPTH = 4) (
  input logic                       ak_clk,
  input logic                       ak_rst_n,
  input logic                       ak_in_valid,
  input logic                       ak_in_ready,
  input logic [WIDTH-1:0]           ak_in_data,
  input logic                       ak_out_valid,
  input logic                       ak_out_ready,
  input logic [WIDTH-1:0]           ak_out_data,
  input logic [$clog2(DEPTH+1)-1:0] ak_count
);
  default clocking @(posedge ak_clk); endclocking
  default disable iff (!ak_rst_n);

  a_no_push_full:  assert property (ak_count == DEPTH |-> !ak_in_ready);
  a_no_pop_empty:  assert property (ak_count == 0 |-> !ak_out_valid);
  a_count_range:   assert property (ak_count <= DEPTH);
  a_ready_flag:    assert property (ak_in_ready == (ak_count != DEPTH));
  a_valid_flag:    assert property (ak_out_valid == (ak_count != 0));
  a_stable_stall:  assert property (ak_out_valid && !ak_out_ready |=> ak_out_valid && $stable(ak_out_data));

  logic [WIDTH-1:0] sb[$];
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      sb.delete();
    end else begin
      if (ak_out_valid && ak_out_ready) begin
        a_order: assert (sb.size() > 0 && ak_out_data == sb[0])
          else $error("ak_fifo_sva: popped %h, expected %h", ak_out_data, sb.size() > 0 ? sb[0] : '0);
        if (sb.size() > 0) void'(sb.pop_front());
      end
      if (ak_in_valid && ak_in_ready) sb.push_back(ak_in_data);
    end
  end
  always @(posedge ak_clk) begin
    if (ak_rst_n) a_sb_count: assert (ak_count == sb.size())
      else $error("ak_fifo_sva: ak_count %0d, scoreboard holds %0d", ak_count, sb.size());
  end
endmodule

bind ak_fifo ak_fifo_sva #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_ak_fifo_sva (
  .ak_clk(ak_clk), .ak_rst_n(ak_rst_n), .ak_in_valid(ak_in_valid), .ak_in_ready(ak_in_ready), .ak_in_data(ak_in_data),
  .ak_out_valid(ak_out_valid), .ak_out_ready(ak_out_ready), .ak_out_data(ak_out_data), .ak_count(ak_count));
