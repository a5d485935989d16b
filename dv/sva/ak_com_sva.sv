// Centroid checker
module ak_com_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_resync_hold,
    input logic ak_xlt_valid,
    input logic ak_xlt_ready,
    input logic ak_xlt_clu_valid,
    input logic [57:0] ak_xlt_clu,
    input logic [63:0] ak_xlt_entry,
    input logic [3:0] ak_xlt_zone,
    input logic ak_xlt_tick_valid,
    input logic [11:0] ak_xlt_tick_cn,
    input logic [15:0] ak_xlt_tick_mask,
    input logic ak_xlt_tick_restart,
    input logic ak_xlt_prog_valid,
    input logic [11:0] ak_xlt_prog_cn,
    input logic ak_xlt_tok_valid,
    input logic [43:0] ak_xlt_tok,
    input logic ak_com_valid,
    input logic ak_com_ready,
    input logic ak_com_hit_valid,
    input logic [69:0] ak_com_hit,
    input logic ak_com_tick_valid,
    input logic [11:0] ak_com_tick_cn,
    input logic [15:0] ak_com_tick_mask,
    input logic ak_com_tick_restart,
    input logic ak_com_prog_valid,
    input logic [11:0] ak_com_prog_cn,
    input logic ak_com_tok_valid,
    input logic [43:0] ak_com_tok,
    input logic ak_com_idle,
    input logic advance,
    input logic [5:0] stage_valid
);

  `include "ak_pdc_defs.vh"

  // Six stages and the two words of the output slice
  localparam int CAPACITY = 8;
  localparam int ORDER_DEPTH = 16;
  localparam int SIDE_W = 88;

  typedef struct packed {
    logic [SIDE_W-1:0] side;
    logic clu_valid;
    logic [AK_CN_W-1:0] cn;
    logic [AK_LINK_W-1:0] link;
    logic [AK_PHS_W-1:0] heights;
    logic [2:0] flags;
    logic [AK_ZONE_W-1:0] zone;
    logic z;
  } beat_t;

  wire [SIDE_W-1:0] side_in = {
    ak_xlt_tok_valid,
    ak_xlt_tok,
    ak_xlt_prog_valid,
    ak_xlt_prog_cn,
    ak_xlt_tick_restart,
    ak_xlt_tick_valid,
    ak_xlt_tick_cn,
    ak_xlt_tick_mask
  };
  wire [SIDE_W-1:0] side_out = {
    ak_com_tok_valid,
    ak_com_tok,
    ak_com_prog_valid,
    ak_com_prog_cn,
    ak_com_tick_restart,
    ak_com_tick_valid,
    ak_com_tick_cn,
    ak_com_tick_mask
  };
  wire [AK_CLU_W+AK_ZONE_W+64:0] payload_in = {
    ak_xlt_clu_valid, ak_xlt_clu, ak_xlt_entry, ak_xlt_zone
  };
  wire [AK_HIT_W:0] payload_out = {ak_com_hit_valid, ak_com_hit};
  wire push = ak_xlt_valid && ak_xlt_ready;
  wire pop = ak_com_valid && ak_com_ready;

  // Handshakes
  a_in_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_xlt_valid && !ak_xlt_ready |=> ak_xlt_valid && $stable(
      payload_in
  ) && $stable(
      side_in
  ));
  a_out_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_com_valid && !ak_com_ready |=> ak_com_valid && $stable(
      payload_out
  ) && $stable(
      side_out
  ));
  a_out_known :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_com_valid |-> !$isunknown(
      {ak_com_hit_valid, side_out}
  ));
  a_hit_known :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_com_valid && ak_com_hit_valid |-> !$isunknown(
      ak_com_hit
  ));
  a_stall_holds :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !advance |=> $stable(stage_valid));

  // Check from the second edge in reset
  // A reset that is already low when simulation starts gives the unit's
  // registers no falling edge, so they take their reset values only at the
  // first clock edge, where silicon clears them at once.
  bit reset_edge_seen;
  always @(posedge ak_clk) reset_edge_seen <= !ak_rst_n;

  always @(posedge ak_clk) begin
    if (!ak_rst_n && reset_edge_seen) begin
      a_reset_quiet : assert (!ak_com_valid);
    end
  end

  // Beats in order, side bands unchanged
  beat_t order[ORDER_DEPTH];
  int unsigned head;
  int unsigned tail;
  int unsigned fill;
  int unsigned work_fill;
  beat_t expected;
  wire push_work = push && (ak_xlt_clu_valid || ak_xlt_tok_valid);
  wire pop_work = pop && (ak_com_hit_valid || ak_com_tok_valid);
  beat_t observed;

  assign expected = order[head%ORDER_DEPTH];
  assign observed = '{
          side: side_out,
          clu_valid: ak_com_hit_valid,
          cn: ak_com_hit[AK_HIT_CN_LSB+:AK_CN_W],
          link: ak_com_hit[AK_HIT_LINK_LSB+:AK_LINK_W],
          heights: ak_com_hit[AK_HIT_PH_LSB+:AK_PHS_W],
          flags: ak_com_hit[AK_HIT_CUT_BIT+:3],
          zone: ak_com_hit[AK_HIT_ZONE_LSB+:AK_ZONE_W],
          z: ak_com_hit[AK_HIT_Z_BIT]
      };

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      head <= 0;
      tail <= 0;
      fill <= 0;
      work_fill <= 0;
    end else begin
      if (push) begin
        order[tail%ORDER_DEPTH] <= '{
            side: side_in,
            clu_valid: ak_xlt_clu_valid,
            cn: ak_xlt_clu[AK_CLU_CN_LSB+:AK_CN_W],
            link: ak_xlt_clu[AK_CLU_LINK_LSB+:AK_LINK_W],
            heights: ak_xlt_clu[AK_CLU_PH_LSB+:AK_PHS_W],
            flags: ak_xlt_clu[AK_CLU_CUT_BIT+:3],
            zone: ak_xlt_zone,
            z: ak_xlt_entry[AK_XLT_Z_BIT]
        };
        tail <= tail + 1;
      end
      if (pop) head <= head + 1;
      fill <= fill + (push ? 1 : 0) - (pop ? 1 : 0);
      work_fill <= work_fill + (push_work ? 1 : 0) - (pop_work ? 1 : 0);
    end
  end

  a_capacity :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) fill <= CAPACITY);
  a_no_underflow :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) pop |-> fill > 0);
  a_side_order :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    pop |-> observed.side == expected.side && observed.clu_valid == expected.clu_valid);
  a_hit_fields :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    pop && expected.clu_valid |-> observed == expected);

  // Idle only with the hold seen and no cluster or token held, and raised then
  a_idle_empty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    ak_com_idle |-> work_fill == 0 && $past(ak_resync_hold));
  a_idle_raised :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
    $past(ak_rst_n) && $past(ak_resync_hold) && work_fill == 0 |-> ak_com_idle);

endmodule

bind ak_com ak_com_sva u_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_resync_hold(ak_resync_hold),
    .ak_xlt_valid(ak_xlt_valid),
    .ak_xlt_ready(ak_xlt_ready),
    .ak_xlt_clu_valid(ak_xlt_clu_valid),
    .ak_xlt_clu(ak_xlt_clu),
    .ak_xlt_entry(ak_xlt_entry),
    .ak_xlt_zone(ak_xlt_zone),
    .ak_xlt_tick_valid(ak_xlt_tick_valid),
    .ak_xlt_tick_cn(ak_xlt_tick_cn),
    .ak_xlt_tick_mask(ak_xlt_tick_mask),
    .ak_xlt_tick_restart(ak_xlt_tick_restart),
    .ak_xlt_prog_valid(ak_xlt_prog_valid),
    .ak_xlt_prog_cn(ak_xlt_prog_cn),
    .ak_xlt_tok_valid(ak_xlt_tok_valid),
    .ak_xlt_tok(ak_xlt_tok),
    .ak_com_valid(ak_com_valid),
    .ak_com_ready(ak_com_ready),
    .ak_com_hit_valid(ak_com_hit_valid),
    .ak_com_hit(ak_com_hit),
    .ak_com_tick_valid(ak_com_tick_valid),
    .ak_com_tick_cn(ak_com_tick_cn),
    .ak_com_tick_mask(ak_com_tick_mask),
    .ak_com_tick_restart(ak_com_tick_restart),
    .ak_com_prog_valid(ak_com_prog_valid),
    .ak_com_prog_cn(ak_com_prog_cn),
    .ak_com_tok_valid(ak_com_tok_valid),
    .ak_com_tok(ak_com_tok),
    .ak_com_idle(ak_com_idle),
    .advance(advance),
    .stage_valid({valid_s6, valid_s5, valid_s4, valid_s3, valid_s2, valid_s1})
);
