// Zone reader checker
module ak_zrd_sva #(
    parameter integer ADDR_W = 12,
    parameter integer T_W = 40,
    parameter integer T_REC = 0,
    parameter integer T_BANK_LSB = 4
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_desc_valid,
    input logic ak_desc_ready,
    input logic [63:0] ak_desc,
    input logic [11:0] ak_desc_cn,
    input logic [3:0] ak_zrd_req,
    input logic [4*ADDR_W-1:0] ak_zrd_addr,
    input logic [3:0] ak_zrd_gnt,
    input logic [3:0] ak_zrd_rvalid,
    input logic [7:0] ak_zone_tvalid,
    input logic [7:0] ak_zone_tready,
    input logic [8*64-1:0] ak_zone_tdata,
    input logic [7:0] ak_zone_tlast,
    input logic [8*5-1:0] fill,
    input logic [3:0] res_q,
    input logic tag_s3_valid_q,
    input logic [T_W-1:0] tag_s3_q,
    input logic ak_resync_close,
    input logic ak_resync_finish,
    input logic done_valid_q,
    input logic ak_zrd_idle
);

  localparam int DEPTH = 16;

  // Descriptors hold until taken
  a_desc_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_desc_valid && !ak_desc_ready |=> ak_desc_valid && $stable(
      ak_desc
  ) && $stable(
      ak_desc_cn
  ))
  else $error("ak_zrd: descriptor dropped or changed before it was taken");

  // Count the crossings taken before the step 4 level was seen and not yet finished
  int unsigned owed;
  int unsigned flight;
  logic finish_seen;
  wire take = ak_desc_valid && ak_desc_ready;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      owed <= 0;
      flight <= 0;
      finish_seen <= 1'b0;
    end else begin
      owed <= owed + (take && !finish_seen ? 1 : 0) - (done_valid_q && owed != 0 ? 1 : 0);
      flight <= flight + (take ? 1 : 0) - (done_valid_q ? 1 : 0);
      finish_seen <= ak_resync_finish;
    end
  end

  // The unit's 4-bit count of crossings in flight never wraps
  a_flight_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) flight <= 15)
  else $error("ak_zrd: %0d crossings in flight", flight);

  // Idle exactly once both levels are seen and those crossings have finished, with no store
  // read in flight, because no crossing with records is closed after step 3
  a_idle :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_zrd_idle == (ak_resync_close && $past(ak_resync_close) && finish_seen && owed == 0))
  else $error("ak_zrd: idle %b with %0d crossings of step 3 unfinished", ak_zrd_idle, owed);

  a_idle_no_read :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_zrd_idle |-> ak_zrd_req == 4'b0 && !(tag_s3_valid_q && tag_s3_q[T_REC]))
  else $error("ak_zrd: idle with a store read in flight");

  c_idle :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_zrd_idle);

  // One request at a time, held until granted
  a_one_request :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) $onehot0(ak_zrd_req))
  else $error("ak_zrd: requests on several banks %b", ak_zrd_req);

  a_request_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      (ak_zrd_req & ~ak_zrd_gnt) != 4'b0 |=> $stable(
      ak_zrd_req
  ) && $stable(
      ak_zrd_addr
  ))
  else $error("ak_zrd: request withdrawn or changed before its grant");

  // Data returns exactly when the tag expects it
  a_return :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      tag_s3_valid_q && tag_s3_q[T_REC] |-> ak_zrd_rvalid[tag_s3_q[T_BANK_LSB+:2]])
  else $error("ak_zrd: store read did not return after 3 cycles");

  a_no_stray_return :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_zrd_rvalid != 4'b0 |-> tag_s3_valid_q && tag_s3_q[T_REC])
  else $error("ak_zrd: store return without a request");

  for (genvar z = 0; z < 8; z++) begin : g_zone
    // AXI4-Stream beats hold until taken
    a_axis_hold :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_zone_tvalid[z] && !ak_zone_tready[z] |=> ak_zone_tvalid[z]
        && $stable(
        ak_zone_tdata[z*64+:64]
    ) && $stable(
        ak_zone_tlast[z]
    ))
    else $error("ak_zrd: zone %0d beat changed while stalled", z);

    a_tlast :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_zone_tvalid[z] |-> ak_zone_tlast[z] == (ak_zone_tdata[z*64+62+:2] == 2'b10))
    else $error("ak_zrd: zone %0d TLAST not on the end marker", z);

    a_beat_type :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_zone_tvalid[z] |-> ak_zone_tdata[z*64+62+:2] inside {2'b01, 2'b10})
    else $error("ak_zrd: zone %0d beat of unknown type", z);

    // FIFO bounds, counting what is still in flight
    a_fifo_bound :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        32'(fill[z*5+:5]) + 32'(res_q) <= DEPTH)
    else
      $error(
          "ak_zrd: zone %0d FIFO could overflow (%0d held, %0d reserved)", z, fill[z*5+:5], res_q
      );
  end

endmodule

bind ak_zrd ak_zrd_sva #(
    .ADDR_W(ADDR_W),
    .T_W(T_W),
    .T_REC(T_REC),
    .T_BANK_LSB(T_BANK_LSB)
) u_ak_zrd_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_desc_valid(ak_desc_valid),
    .ak_desc_ready(ak_desc_ready),
    .ak_desc(ak_desc),
    .ak_desc_cn(ak_desc_cn),
    .ak_zrd_req(ak_zrd_req),
    .ak_zrd_addr(ak_zrd_addr),
    .ak_zrd_gnt(ak_zrd_gnt),
    .ak_zrd_rvalid(ak_zrd_rvalid),
    .ak_zone_tvalid(ak_zone_tvalid),
    .ak_zone_tready(ak_zone_tready),
    .ak_zone_tdata(ak_zone_tdata),
    .ak_zone_tlast(ak_zone_tlast),
    .fill(fill),
    .res_q(res_q),
    .tag_s3_valid_q(tag_s3_valid_q),
    .tag_s3_q(tag_s3_q),
    .ak_resync_close(ak_resync_close),
    .ak_resync_finish(ak_resync_finish),
    .done_valid_q(done_valid_q),
    .ak_zrd_idle(ak_zrd_idle)
);
