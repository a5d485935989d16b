// ak_pipe_reg_sva: checker bound into every ak_pipe_reg (bind at the end).
//   ak_out_valid held until ak_out_ready, ak_out_data stable while stalled, and
//   ak_in_ready high whenever the slice does not hold two words.
module ak_pipe_reg_sva #(parameter int WIDTH = 1) (
  input logic             ak_clk,
  input logic             ak_rst_n,
  input logic             ak_in_valid,
  input logic             ak_in_ready,
  input logic [WIDTH-1:0] ak_in_data,
  input logic             ak_out_valid,
  input logic             ak_out_ready,
  input logic [WIDTH-1:0] ak_out_data
);
  default clocking @(posedge ak_clk); endclocking
  default disable iff (!ak_rst_n);

  a_valid_held:   assert property (ak_out_valid && !ak_out_ready |=> ak_out_valid);
  a_data_stable:  assert property (ak_out_valid && !ak_out_ready |=> $stable(ak_out_data));
  a_ready_free:   assert property (!ak_out_valid |-> ak_in_ready);
  a_no_drop:      assert property (ak_in_valid && ak_in_ready |=> ak_out_valid);

  logic [WIDTH-1:0] sb[$];
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      sb.delete();
    end else begin
      if (ak_out_valid && ak_out_ready) begin
        a_order: assert (sb.size() > 0 && ak_out_data == sb[0])
          else $error("ak_pipe_reg_sva: out %h, expected %h", ak_out_data, sb.size() > 0 ? sb[0] : '0);
        if (sb.size() > 0) void'(sb.pop_front());
      end
      if (ak_in_valid && ak_in_ready) sb.push_back(ak_in_data);
      a_capacity: assert (sb.size() <= 2);
    end
  end
endmodule

bind ak_pipe_reg ak_pipe_reg_sva #(.WIDTH(WIDTH)) u_ak_pipe_reg_sva (
  .ak_clk(ak_clk), .ak_rst_n(ak_rst_n), .ak_in_valid(ak_in_valid), .ak_in_ready(ak_in_ready), .ak_in_data(ak_in_data),
  .ak_out_valid(ak_out_valid), .ak_out_ready(ak_out_ready), .ak_out_data(ak_out_data));
