// Store subsystem proof wrapper
module ak_store_formal #(
    parameter integer PAGES = 8,
    parameter integer CN_W = 4,
    parameter integer CID_W = 2,
    parameter integer LATENCY_W = 2,
    parameter integer L1_QUEUE_DEPTH = 4,
    parameter integer PERIOD_MIN = 8,
    parameter integer PERIOD_FIXED = 0,
    parameter integer WINDOW_MAX = 2
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_bx_strobe,
    input logic [4:0] ak_cfg_window,
    input logic [LATENCY_W-1:0] ak_cfg_latency,
    input logic [5:0] ak_cfg_l1_busy,
    input logic ak_cfg_scrub_enable,
    input logic [15:0] ak_cfg_scrub_interval,
    input logic ak_com_valid,
    input logic ak_com_hit_valid,
    input logic [3:0] ak_com_hit_zone,
    input logic [1:0] ak_com_hit_age,
    input logic ak_com_tick_valid,
    input logic ak_com_prog_valid,
    input logic ak_l1a_valid,
    input logic [CID_W-1:0] ak_l1a_crossing,
    input logic [7:0] ak_zone_tready,
    input logic ak_ro_tready
);

  localparam integer USED_W = $clog2(PAGES) + 1;

  logic ak_com_ready;
  logic [7:0] ak_zone_tvalid;
  logic [8*64-1:0] ak_zone_tdata;
  logic [7:0] ak_zone_tlast;
  logic ak_ro_tvalid;
  logic [63:0] ak_ro_tdata;
  logic ak_ro_tlast;
  logic ak_ready;
  logic [CN_W-1:0] ak_cn;
  logic [USED_W-1:0] ak_store_used;
  logic [USED_W-1:0] ak_store_retired;

  // Start in reset
  logic first_q = 1'b1;
  always @(posedge ak_clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!ak_rst_n);
  end

  // Hold the configuration from reset, in the ranges the tests use
  logic [4:0] window_q;
  logic [LATENCY_W-1:0] latency_q;
  logic [5:0] busy_q;
  logic scrub_q;
  logic [15:0] interval_q;
  always @(posedge ak_clk) begin
    window_q <= ak_cfg_window;
    latency_q <= ak_cfg_latency;
    busy_q <= ak_cfg_l1_busy;
    scrub_q <= ak_cfg_scrub_enable;
    interval_q <= ak_cfg_scrub_interval;
  end

  always @(*) begin
    assume (ak_cfg_window >= 5'd1 && ak_cfg_window <= 5'(WINDOW_MAX));
    assume ({27'd0, ak_cfg_latency} > {27'd0, ak_cfg_window});
    assume (ak_cfg_scrub_interval >= 16'd8);
    if (!first_q) begin
      assume (ak_cfg_window == window_q && ak_cfg_latency == latency_q && ak_cfg_l1_busy == busy_q);
      assume (ak_cfg_scrub_enable == scrub_q && ak_cfg_scrub_interval == interval_q);
    end
  end

  // Strobes at least PERIOD_MIN cycles apart
  logic [7:0] gap_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) gap_q <= 8'd0;
    else if (ak_bx_strobe) gap_q <= 8'd1;
    else if (gap_q != 8'hFF && gap_q != 8'd0) gap_q <= gap_q + 8'd1;
  end

  always @(*) begin
    if (ak_bx_strobe && gap_q != 8'd0) assume (gap_q >= 8'(PERIOD_MIN));
    if (PERIOD_FIXED != 0 && ak_ready) begin
      if (gap_q == 8'(PERIOD_FIXED) || gap_q == 8'd0) assume (ak_bx_strobe);
      else assume (!ak_bx_strobe);
    end
  end

  // Stream from the centroid unit after the sweep: ticks follow strobes in order once the counter
  // has moved, a hit names a crossing already ticked and not yet claimed by progress, progress
  // names the crossing before the last tick, and a stalled beat is held
  logic [CN_W-1:0] tick_q;
  logic [1:0] owed_q;
  logic [1:0] strobe_q;
  logic [CN_W-1:0] prog_q;
  logic held_q;
  logic [72:0] beat_q;
  wire com_fire = ak_com_valid && ak_com_ready;
  wire tick_take = com_fire && ak_com_tick_valid;
  wire prog_take = com_fire && ak_com_prog_valid;

  // Keep the zone code of a hit and fix its other record bits, which no property reads
  logic [69:0] com_hit;
  always @(*) begin
    com_hit = '0;
    com_hit[CN_W-1:0] = tick_q - CN_W'(ak_com_hit_age);
    com_hit[46:43] = ak_com_hit_zone;
  end
  wire [11:0] com_tick_cn = 12'(tick_q + CN_W'(1));
  wire [11:0] com_prog_cn = 12'(tick_q - CN_W'(1));
  wire [72:0] beat = {ak_com_hit_valid, com_hit, ak_com_tick_valid, ak_com_prog_valid};

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tick_q <= '0;
      owed_q <= '0;
      strobe_q <= '0;
      prog_q <= {CN_W{1'b1}};
      held_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (tick_take) tick_q <= tick_q + CN_W'(1);
      if (prog_take) prog_q <= tick_q - CN_W'(1);
      strobe_q <= {strobe_q[0], ak_bx_strobe};
      owed_q <= owed_q + 2'(strobe_q[1]) - 2'(tick_take);
      held_q <= ak_com_valid && !ak_com_ready;
      beat_q <= beat;
    end
  end

  always @(*) begin
    assume (ak_ready || (!ak_bx_strobe && !ak_com_valid));
    assume (!ak_com_valid || ak_com_hit_valid || ak_com_tick_valid || ak_com_prog_valid);
    assume (!ak_com_tick_valid || owed_q != 2'd0);
    assume (owed_q != 2'd3);
    assume (ak_com_hit_age <= 2'(WINDOW_MAX + 1));
    assume (!ak_com_hit_valid || CN_W'(ak_com_hit_age) < CN_W'(tick_q - prog_q));
    if (held_q) assume (ak_com_valid && beat == beat_q);
  end

  ak_store_harness #(
      .PAGES(PAGES),
      .CN_W(CN_W),
      .CID_W(CID_W),
      .LATENCY_W(LATENCY_W),
      .L1_QUEUE_DEPTH(L1_QUEUE_DEPTH)
  ) u_harness (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_bx_strobe(ak_bx_strobe),
      .ak_cfg_window(ak_cfg_window),
      .ak_cfg_latency(ak_cfg_latency),
      .ak_cfg_starve(8'd16),
      .ak_cfg_l1_busy(ak_cfg_l1_busy),
      .ak_cfg_scrub_enable(ak_cfg_scrub_enable),
      .ak_cfg_scrub_interval(ak_cfg_scrub_interval),
      .ak_com_valid(ak_com_valid),
      .ak_com_ready(ak_com_ready),
      .ak_com_hit_valid(ak_com_hit_valid),
      .ak_com_hit(com_hit),
      .ak_com_tick_valid(ak_com_tick_valid),
      .ak_com_tick_cn(com_tick_cn),
      .ak_com_tick_mask(16'd0),
      .ak_com_prog_valid(ak_com_prog_valid),
      .ak_com_prog_cn(com_prog_cn),
      .ak_com_tok_valid(1'b0),
      .ak_com_tok(44'd0),
      .ak_l1a_valid(ak_l1a_valid),
      .ak_l1a_crossing(ak_l1a_crossing),
      .ak_zone_tvalid(ak_zone_tvalid),
      .ak_zone_tready(ak_zone_tready),
      .ak_zone_tdata(ak_zone_tdata),
      .ak_zone_tlast(ak_zone_tlast),
      .ak_ro_tvalid(ak_ro_tvalid),
      .ak_ro_tready(ak_ro_tready),
      .ak_ro_tdata(ak_ro_tdata),
      .ak_ro_tlast(ak_ro_tlast),
      .ak_ready(ak_ready),
      .ak_cn(ak_cn),
      .ak_store_used(ak_store_used),
      .ak_store_retired(ak_store_retired),
      .ak_resync_hold(1'b0),
      .ak_resync_close(1'b0),
      .ak_unit_idle()
  );

`ifdef AK_LIFE_PROBE
  // Find the shortest page lives: any splice, and a splice after an event sent a record
  logic record_sent_q;
  wire splice_write = |(u_harness.ak_fl_req & u_harness.ak_fl_gnt & u_harness.ak_fl_we)
      && u_harness.u_ak_store_harness_sva.popped_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) record_sent_q <= 1'b0;
    else if (ak_ro_tvalid && ak_ro_tready && u_harness.u_ak_store_harness_sva.in_event_q
             && !ak_ro_tlast) record_sent_q <= 1'b1;
  end

  always @(*) begin
    if (ak_rst_n) begin
      a_life_splice: assert (!splice_write);
      a_life_probe: assert (!(splice_write && record_sent_q));
    end
  end
`endif

endmodule
