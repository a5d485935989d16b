// ak_fifo_sva: checker bound into every ak_fifo (bind at the end).
//   no push when full, no pop when empty, count/flag consistency, data order
//   (scoreboard), out_data stable while out_valid && !out_ready.
module ak_fifo_sva #(parameter int WIDTH = 8, parameter int DEPTH = 4) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       in_valid,
  input logic                       in_ready,
  input logic [WIDTH-1:0]           in_data,
  input logic                       out_valid,
  input logic                       out_ready,
  input logic [WIDTH-1:0]           out_data,
  input logic [$clog2(DEPTH+1)-1:0] count
);
  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  a_no_push_full:  assert property (count == DEPTH |-> !in_ready);
  a_no_pop_empty:  assert property (count == 0 |-> !out_valid);
  a_count_range:   assert property (count <= DEPTH);
  a_ready_flag:    assert property (in_ready == (count != DEPTH));
  a_valid_flag:    assert property (out_valid == (count != 0));
  a_stable_stall:  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  logic [WIDTH-1:0] sb[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb.delete();
    end else begin
      if (out_valid && out_ready) begin
        a_order: assert (sb.size() > 0 && out_data == sb[0])
          else $error("ak_fifo_sva: popped %h, expected %h", out_data, sb.size() > 0 ? sb[0] : '0);
        if (sb.size() > 0) void'(sb.pop_front());
      end
      if (in_valid && in_ready) sb.push_back(in_data);
    end
  end
  always @(posedge clk) begin
    if (rst_n) a_sb_count: assert (count == sb.size())
      else $error("ak_fifo_sva: count %0d, scoreboard holds %0d", count, sb.size());
  end
endmodule

bind ak_fifo ak_fifo_sva #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_ak_fifo_sva (
  .clk(clk), .rst_n(rst_n), .in_valid(in_valid), .in_ready(in_ready), .in_data(in_data),
  .out_valid(out_valid), .out_ready(out_ready), .out_data(out_data), .count(count));
