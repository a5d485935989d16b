// Merger cover points of the test plan
module ak_cover_mrg (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [15:0] grant_req,
    input logic grant_enable,
    input logic clu_valid_s2,
    input logic clu_take
);

  default clocking @(posedge ak_clk);
  endclocking

  // Count clusters sent in blocks of 100 cycles
  logic [6:0] cycle;
  logic [6:0] sent;
  logic [6:0] sent_last;
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      cycle <= '0;
      sent <= '0;
      sent_last <= '0;
    end else begin
      cycle <= (cycle == 7'd99) ? '0 : cycle + 7'd1;
      sent <= ((cycle == 7'd99) ? 7'd0 : sent) + {6'd0, clu_valid_s2 && clu_take};
      if (cycle == 7'd99) sent_last <= sent;
    end
  end

  equal_age_round_robin: cover property (disable iff (!ak_rst_n) grant_enable && $countones(grant_req) >= 2);
  rate_084: cover property (disable iff (!ak_rst_n) cycle == 7'd0 && sent_last >= 7'd84);

endmodule

bind ak_mrg ak_cover_mrg u_ak_cover_mrg (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .grant_req(grant_req),
    .grant_enable(grant_enable),
    .clu_valid_s2(clu_valid_s2),
    .clu_take(clu_take)
);
