// ak_pipe_reg_sva: checker bound into every ak_pipe_reg (bind at the end).
//   out_valid held until out_ready, out_data stable while stalled, and
//   in_ready high whenever the slice does not hold two words.
module ak_pipe_reg_sva #(parameter int WIDTH = 1) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic             in_ready,
  input logic [WIDTH-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [WIDTH-1:0] out_data
);
  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  a_valid_held:   assert property (out_valid && !out_ready |=> out_valid);
  a_data_stable:  assert property (out_valid && !out_ready |=> $stable(out_data));
  a_ready_free:   assert property (!out_valid |-> in_ready);
  a_no_drop:      assert property (in_valid && in_ready |=> out_valid);

  logic [WIDTH-1:0] sb[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb.delete();
    end else begin
      if (out_valid && out_ready) begin
        a_order: assert (sb.size() > 0 && out_data == sb[0])
          else $error("ak_pipe_reg_sva: out %h, expected %h", out_data, sb.size() > 0 ? sb[0] : '0);
        if (sb.size() > 0) void'(sb.pop_front());
      end
      if (in_valid && in_ready) sb.push_back(in_data);
      a_capacity: assert (sb.size() <= 2);
    end
  end
endmodule

bind ak_pipe_reg ak_pipe_reg_sva #(.WIDTH(WIDTH)) u_ak_pipe_reg_sva (
  .clk(clk), .rst_n(rst_n), .in_valid(in_valid), .in_ready(in_ready), .in_data(in_data),
  .out_valid(out_valid), .out_ready(out_ready), .out_data(out_data));
