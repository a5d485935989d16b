// Descriptor table checker
module ak_wr_desc_sva #(
    parameter integer WAIT_MAX = 12,
    parameter integer READ_MAX = 15
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic port_free,
    input logic [4:0] request,
    input logic [4:0] pick,
    input logic [4:0] busy,
    input logic l1_read,
    input logic l1_ack
);

  // Count the cycles in which each requester waits while the port is free
  int waited[5];
  int read_wait;
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int r = 0; r < 5; r++) waited[r] <= 0;
      read_wait <= 0;
    end else begin
      for (int r = 0; r < 5; r++) begin
        if (!request[r] || pick[r] || busy[r]) waited[r] <= 0;
        else if (port_free) waited[r] <= waited[r] + 1;
      end
      if (!l1_read || l1_ack) read_wait <= 0;
      else if (port_free) read_wait <= read_wait + 1;
    end
  end

  // The scrubber takes idle turns only, so the bound covers the other four
  for (genvar r = 0; r < 4; r++) begin : g_request
    a_desc_starve :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) waited[r] <= WAIT_MAX)
    else $error("ak_wr_desc: requester %0d waited %0d cycles", r, waited[r]);

    c_desc_wait :
    cover property (@(posedge ak_clk) disable iff (!ak_rst_n) waited[r] >= WAIT_MAX - 3);
  end

  // A trigger-unit read is answered within the bound of the interface reference
  a_desc_read :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) read_wait <= READ_MAX)
  else $error("ak_wr_desc: trigger-unit read waited %0d cycles", read_wait);

  // One operation at a time
  a_desc_pick :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) $onehot0(pick))
  else $error("ak_wr_desc: two requesters picked in one cycle");

endmodule

bind ak_wr_desc ak_wr_desc_sva #(
    .WAIT_MAX(AK_DESC_WAIT_MAX),
    .READ_MAX(AK_DESC_READ_MAX)
) u_ak_wr_desc_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .port_free(port_free),
    .request({scrub_req, apb_req, exp_q, l1_req, late_q}),
    .pick({pick_scrub, pick_apb, pick_exp, pick_l1, pick_late}),
    .busy({
      state_q != ST_IDLE && kind_q == KIND_SCRUB,
      state_q != ST_IDLE && kind_q == KIND_APB,
      1'b0,
      state_q != ST_IDLE && kind_q == KIND_L1,
      1'b0
    }),
    .l1_read(ak_l1_dt_req && !ak_l1_dt_we),
    .l1_ack(ak_l1_dt_ack)
);
