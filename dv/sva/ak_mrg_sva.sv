// Merger assertions
module ak_mrg_sva (
    ak_clk,
    ak_rst_n,
    ak_lb_valid,
    ak_lb_ready,
    ak_lb_data,
    ak_strobe,
    ak_cn,
    ak_cfg_window,
    ak_cfg_link_enable,
    ak_resync_restart,
    ak_mrg_valid,
    ak_mrg_ready,
    ak_mrg_clu_valid,
    ak_mrg_clu,
    ak_mrg_tick_valid,
    ak_mrg_tick_cn,
    ak_mrg_tick_mask,
    ak_mrg_prog_valid,
    ak_mrg_prog_cn,
    ak_mrg_tok_valid,
    ak_mrg_tok,
    ak_resync_hold,
    ak_mrg_idle,
    link_empty,
    clu_valid_s2,
    slice_count_q,
    head_valid,
    head_pop,
    tick_take,
    repeat_take,
    tick_old,
    ak_mrg_tick_restart,
    head_cn,
    head_cn_age,
    cn_q,
    clu_s2_cn,
    clu_link_s2,
    s2_drop,
    clu_drop,
    head_frame_end,
    head_range,
    head_drop
);
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_LINKS-1:0] ak_lb_valid;
  input wire [AK_LINKS-1:0] ak_lb_ready;
  input wire [AK_LINKS*AK_LBEAT_W-1:0] ak_lb_data;
  input wire ak_strobe;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire [AK_WINDOW_W-1:0] ak_cfg_window;
  input wire [AK_LINKS-1:0] ak_cfg_link_enable;
  input wire ak_resync_restart;
  input wire ak_mrg_valid;
  input wire ak_mrg_ready;
  input wire ak_mrg_clu_valid;
  input wire [AK_CLU_W-1:0] ak_mrg_clu;
  input wire ak_mrg_tick_valid;
  input wire [AK_CN_W-1:0] ak_mrg_tick_cn;
  input wire [AK_LINKS-1:0] ak_mrg_tick_mask;
  input wire ak_mrg_prog_valid;
  input wire [AK_CN_W-1:0] ak_mrg_prog_cn;
  input wire ak_mrg_tok_valid;
  input wire [AK_TOK_W-1:0] ak_mrg_tok;
  input wire ak_resync_hold;
  input wire ak_mrg_idle;
  input wire [AK_LINKS-1:0] link_empty;
  input wire clu_valid_s2;
  input wire [1:0] slice_count_q;
  input wire [AK_LINKS-1:0] head_valid;
  input wire [AK_LINKS-1:0] head_pop;
  input wire tick_take;
  input wire repeat_take;
  input wire tick_old;
  input wire ak_mrg_tick_restart;
  input wire [AK_LINKS*AK_CN_W-1:0] head_cn;
  input wire [AK_LINKS*AK_CN_W-1:0] head_cn_age;
  input wire [AK_CN_W-1:0] cn_q;
  input wire [AK_CN_W-1:0] clu_s2_cn;
  input wire [AK_LINK_W-1:0] clu_link_s2;
  input wire s2_drop;
  input wire [AK_LINKS-1:0] clu_drop;
  input wire [AK_LINKS-1:0] head_frame_end;
  input wire [AK_LINKS-1:0] head_range;
  input wire [AK_LINKS-1:0] head_drop;

  // Cycles a head may wait at a ready output with nothing moving: the strobe cycle and the tick
  localparam integer GRANT_BOUND = 4;
  // A crossing number after the merger names one crossing only within half the crossing range
  localparam longint HALF_RANGE = 1 << (AK_CN_W - 1);
  // The progress stages run two cycles behind the last tick, one tick per cycle at most
  // The bound counts from the last tick out before the progress beat, since a tick in that beat
  // comes after the progress.
  localparam longint PROG_LAG_MAX = AK_WINDOW_MAX + 1 + 2;

  // Crossings are numbered from reset without wrapping: crossing n of the counter is the one
  // whose age is (ak_cn - n) mod 4096, and the number of ak_cn is the count of strobes seen.
  // Every beat inside the merger is younger than half the crossing range, so its number is
  // exact when it is accepted or dropped.

  // A cluster is checked against ticks only while its link keeps the epoch it was accepted in,
  // and only if no claim of its own link already covered it at the input.
  typedef struct packed {
    logic [31:0] epoch;
    logic conforming;
    longint number;
  } tag_t;

  tag_t tags[AK_LINKS][$];
  logic [31:0] epoch[AK_LINKS];
  longint claim[AK_LINKS];
  logic declared[AK_LINKS];
  longint declared_number[AK_LINKS];

  // Strobes without a tick, counted as runs of consecutive crossings, since any number of them
  // may wait. Strobes are numbered from reset, and each link keeps the first strobe whose tick
  // may declare it complete after its last enable change.
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  typedef struct {
    logic [AK_CN_W-1:0] first;
    longint count;
  } run_t;
  run_t tick_runs[$];
  longint strobes_seen;
  longint head_strobe;
  longint declare_from[AK_LINKS];
  logic [AK_LINKS-1:0] enable_moved;
  typedef struct packed {
    logic repeated;
    logic old;
    logic [AK_WINDOW_W-1:0] window;
  } formed_t;
  formed_t tick_formed[$];
  logic strobe_seen;
  logic restart_seen;
  logic [AK_LINKS-1:0] enable_prev;
  longint last_tick_number;
  logic [AK_CN_W-1:0] last_tick_cn;
  logic run_ticked;

  wire out_fire = ak_mrg_valid && ak_mrg_ready;
  wire [AK_LINK_W-1:0] clu_link = ak_mrg_clu[AK_CLU_LINK_LSB+:AK_LINK_W];
  wire [AK_CN_W-1:0] clu_cn = ak_mrg_clu[AK_CLU_CN_LSB+:AK_CN_W];

  function automatic logic [AK_CN_W-1:0] age(input logic [AK_CN_W-1:0] crossing);
    return ak_cn - crossing;
  endfunction

  wire [63:0] cn_number = strobes_seen + longint'(strobe_seen);

  function automatic longint number(input logic [AK_CN_W-1:0] crossing);
    return cn_number - longint'(age(crossing));
  endfunction

  // Look up whether the cluster on the output is covered by a tick or still waits for one
  logic clu_declared;
  logic clu_ahead_of_tick;
  tag_t clu_tag;
  always_comb begin
    clu_declared = 1'b0;
    clu_ahead_of_tick = 1'b0;
    clu_tag = '0;
    if (ak_mrg_clu_valid && tags[clu_link].size() != 0) begin
      clu_tag = tags[clu_link][0];
      clu_declared = clu_tag.conforming && clu_tag.epoch == epoch[clu_link] &&
          declared[clu_link] && clu_tag.number <= declared_number[clu_link];
      clu_ahead_of_tick = clu_tag.number > head_strobe;
    end
  end

  // Number the token's last crossing and the progress against the last tick sent
  wire [AK_CN_W-1:0] tok_last = ak_mrg_tok[AK_TOK_LAST_LSB+:AK_CN_W];
  wire [AK_CN_W-1:0] prog_behind = last_tick_cn - ak_mrg_prog_cn;

  // Look up the crossing of the oldest strobe whose tick has not left
  logic tick_expected;
  logic [AK_CN_W-1:0] tick_expected_cn;
  always_comb begin
    tick_expected = 1'b0;
    tick_expected_cn = '0;
    if (tick_formed.size() != 0 && !tick_formed[0].repeated && tick_runs.size() != 0) begin
      tick_expected = 1'b1;
      tick_expected_cn = tick_runs[0].first;
    end
  end

  // Track accepted beats, epochs, strobes and declaring ticks
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int l = 0; l < AK_LINKS; l++) begin
        tags[l].delete();
        epoch[l] <= 0;
        declared[l] <= 1'b0;
        claim[l] <= -1;
        declare_from[l] <= 0;
      end
      tick_runs.delete();
      strobes_seen <= 0;
      head_strobe <= 0;
      enable_moved <= '0;
      tick_formed.delete();
      strobe_seen <= 1'b0;
      restart_seen <= 1'b0;
      enable_prev <= '0;
      last_tick_number <= 0;
      last_tick_cn <= '0;
      run_ticked <= 1'b1;
    end else begin
      strobe_seen <= ak_strobe;
      restart_seen <= ak_resync_restart;
      enable_prev <= ak_cfg_link_enable;
      enable_moved <= ak_cfg_link_enable ^ enable_prev;

      // The old crossing range keeps its waiting ticks ahead of tick 0 at a restart
      if (strobe_seen) begin
        int last;
        last = tick_runs.size() - 1;
        if (last >= 0 && AK_CN_W'(tick_runs[last].first + AK_CN_W'(tick_runs[last].count)) == ak_cn)
          tick_runs[last].count++;
        else tick_runs.push_back('{ak_cn, 1});
        strobes_seen <= strobes_seen + 1;
      end

      // Note the window each tick is formed with, and whether it repeats the last one
      if (tick_take || repeat_take) begin
        tick_formed.push_back('{repeat_take, tick_take && tick_old, ak_cfg_window});
      end

      for (int l = 0; l < AK_LINKS; l++) begin
        logic [AK_LBEAT_W-1:0] beat;
        logic [AK_CN_W-1:0] first;
        logic [AK_CN_W-1:0] last;
        beat  = ak_lb_data[l*AK_LBEAT_W+:AK_LBEAT_W];
        first = beat[AK_TOK_FIRST_LSB+:AK_CN_W];
        last  = beat[AK_TOK_LAST_LSB+:AK_CN_W];
        // A tick declares the link only if its strobe came two cycles after the change or later
        if (enable_moved[l]) declare_from[l] <= strobes_seen + longint'(strobe_seen);
        if (ak_cfg_link_enable[l] != enable_prev[l]) declare_from[l] <= NEVER;
        if (ak_lb_valid[l] && ak_lb_ready[l]) begin
          case (beat[AK_LBEAT_TYPE_LSB+:2])
            AK_LBEAT_CLUSTER:
            tags[l].push_back('{epoch[l], number(first) > claim[l], number(first)});
            AK_LBEAT_FRAME_END: if (number(first) > claim[l]) claim[l] <= number(first);
            AK_LBEAT_RANGE: if (number(last) > claim[l]) claim[l] <= number(last);
            default: ;
          endcase
        end
        if (restart_seen || (ak_cfg_link_enable[l] && !enable_prev[l])) begin
          epoch[l] <= epoch[l] + 1;
          declared[l] <= 1'b0;
          claim[l] <= cn_number - 1;
        end

        // Forget a cluster dropped at the age limit, the oldest of its crossing not yet out
        if (clu_drop[l]) begin
          longint dropped;
          int found;
          dropped = number(s2_drop && clu_link_s2 == AK_LINK_W'(l) ? clu_s2_cn :
                           head_cn[l*AK_CN_W+:AK_CN_W]);
          found = -1;
          foreach (tags[l][i]) if (found < 0 && tags[l][i].number == dropped) found = i;
          if (found >= 0) tags[l].delete(found);
        end
      end

      if (out_fire && ak_mrg_clu_valid && tags[clu_link].size() != 0)
        void'(tags[clu_link].pop_front());

      // Follow the last tick of the run, which the progress and the tokens are measured against
      if (restart_seen && strobe_seen) run_ticked <= 1'b0;
      if (out_fire && ak_mrg_tick_valid && !(tick_formed.size() != 0 && tick_formed[0].repeated)
          && !(tick_formed.size() != 0 && tick_formed[0].old)) begin
        last_tick_number <= head_strobe + 1;
        last_tick_cn <= ak_mrg_tick_cn;
        if (ak_mrg_tick_restart) run_ticked <= 1'b1;
      end

      if (out_fire && ak_mrg_tick_valid) begin
        longint strobed;
        formed_t formed;
        formed = tick_formed.size() != 0 ? tick_formed[0] : '{1'b0, 1'b0, ak_cfg_window};
        if (tick_formed.size() != 0) void'(tick_formed.pop_front());
        strobed = tick_runs.size() != 0 ? head_strobe : strobes_seen;
        if (!formed.repeated && tick_runs.size() != 0) begin
          tick_runs[0].first++;
          tick_runs[0].count--;
          if (tick_runs[0].count == 0) void'(tick_runs.pop_front());
          head_strobe <= head_strobe + 1;
        end
        for (int l = 0; l < AK_LINKS; l++) begin
          if (!formed.old && !ak_mrg_tick_mask[l] && ak_cfg_link_enable[l]
              && strobed >= declare_from[l]) begin
            declared[l] <= 1'b1;
            declared_number[l] <= (formed.repeated ? last_tick_number : head_strobe + 1) -
                longint'(formed.window) - 1;
          end
        end
      end
    end
  end

  // Completion pointers and the frame-end wait after a drop
  // A crossing is closed under any window once the tick this many crossings newer is out. A bar
  // whose dropped crossing turns half the range old lifts once the newest tick out is at most
  // HALF_RANGE - CLOSE_TICKS old.
  localparam longint CLOSE_TICKS = AK_WINDOW_MAX + 1;
  localparam longint STALE_TICK_AGE = HALF_RANGE - CLOSE_TICKS;

  longint pointer[AK_LINKS];
  logic [AK_LINKS-1:0] barred;
  logic [AK_LINKS-1:0] bar_stale;
  longint bar_number[AK_LINKS];
  longint ticks_taken;
  longint sent_number;

  // Age the bars against the crossing of the cycle before, as the merger does
  wire [63:0] held_cn_number = strobes_seen;

  logic [AK_LINKS-1:0] reload;
  logic [AK_LINKS-1:0] pointer_take;
  logic [AK_LINKS-1:0] bar_lift;
  always_comb begin
    for (int l = 0; l < AK_LINKS; l++) begin
      reload[l] = restart_seen || (ak_cfg_link_enable[l] && !enable_prev[l]);
      pointer_take[l] = head_pop[l] && !head_drop[l] && (head_frame_end[l] || head_range[l]);
      bar_lift[l] = bar_stale[l] ? held_cn_number - sent_number <= STALE_TICK_AGE :
          sent_number >= bar_number[l] + CLOSE_TICKS;
    end
  end

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int l = 0; l < AK_LINKS; l++) begin
        pointer[l] <= -1;
        bar_number[l] <= 0;
      end
      barred <= '0;
      bar_stale <= '0;
      ticks_taken <= 0;
      sent_number <= 0;
    end else begin
      // Count ticks where they enter the output register, not at the port
      // A beat held in the register waits with the writer and every later tick and mask follows
      // it, so the wait after a drop ends when tick D + 31 is taken into the beat. Old ticks are
      // counted too, since every strobe gets one.
      if (tick_take) begin
        ticks_taken <= ticks_taken + 1;
        if (!tick_old) sent_number <= ticks_taken + 1;
      end

      for (int l = 0; l < AK_LINKS; l++) begin
        logic s2_here;
        longint dropped;
        longint taken;
        s2_here = s2_drop && clu_link_s2 == AK_LINK_W'(l);
        dropped = number(head_drop[l] ? head_cn[l*AK_CN_W+:AK_CN_W] : clu_s2_cn);
        taken = number(head_cn[l*AK_CN_W+:AK_CN_W]);

        // Reload at enable and restart, which also ends the wait
        if (reload[l]) begin
          pointer[l] <= cn_number - 1;
          barred[l] <= 1'b0;
          bar_stale[l] <= 1'b0;
        end else begin
          if (pointer_take[l] && taken > pointer[l]) pointer[l] <= taken;

          // Keep the newest dropped crossing, and mark it once it turns half the range old
          if (head_drop[l] || s2_here) begin
            barred[l] <= 1'b1;
            if (!barred[l] || dropped > bar_number[l]) begin
              bar_number[l] <= dropped;
              bar_stale[l] <= 1'b0;
            end
          end else if (barred[l] && bar_lift[l]) begin
            barred[l] <= 1'b0;
          end else if (barred[l] && held_cn_number - bar_number[l] >= HALF_RANGE) begin
            bar_stale[l] <= 1'b1;
          end
        end
      end
    end
  end

  // Handshakes
  a_out_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_mrg_valid && !ak_mrg_ready |=> ak_mrg_valid && $stable(
      {ak_mrg_clu_valid, ak_mrg_clu, ak_mrg_tick_valid, ak_mrg_tick_cn, ak_mrg_tick_mask,
       ak_mrg_prog_valid, ak_mrg_prog_cn, ak_mrg_tok_valid, ak_mrg_tok}
  ))
  else $error("ak_mrg_sva: output beat changed while stalled");

  a_out_nonempty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_mrg_valid |-> ak_mrg_clu_valid || ak_mrg_tick_valid || ak_mrg_prog_valid || ak_mrg_tok_valid)
  else $error("ak_mrg_sva: empty output beat");

  a_side_valid :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_mrg_clu_valid || ak_mrg_tick_valid || ak_mrg_prog_valid || ak_mrg_tok_valid |-> ak_mrg_valid)
  else $error("ak_mrg_sva: side band valid without beat valid");

  // Check from the second edge in reset
  // A reset that is already low when simulation starts gives the unit's
  // registers no falling edge, so they take their reset values only at the
  // first clock edge, where silicon clears them at once.
  bit reset_edge_seen;
  always @(posedge ak_clk) reset_edge_seen <= !ak_rst_n;

  a_reset_quiet :
  assert property (@(posedge ak_clk) !ak_rst_n && reset_edge_seen |-> !ak_mrg_valid && ak_lb_ready == '0)
  else $error("ak_mrg_sva: output or input active in reset");

  genvar g;
  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_link
      a_in_hold :
      assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
          ak_lb_valid[g] && !ak_lb_ready[g] |=> ak_lb_valid[g] && $stable(
          ak_lb_data[g*AK_LBEAT_W+:AK_LBEAT_W]
      ))
      else $error("ak_mrg_sva: link %0d beat changed while stalled", g);
    end
  endgenerate

  // Ordering against ticks
  a_no_cluster_after_complete :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) out_fire && ak_mrg_clu_valid |-> !clu_declared)
  else
    $error(
        "ak_mrg_sva: cluster of crossing %0d on link %0d follows a tick that declared the link complete through %0d",
        clu_cn,
        clu_link,
        AK_CN_W'(declared_number[clu_link])
    );

  a_no_cluster_before_tick :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) out_fire && ak_mrg_clu_valid |-> !clu_ahead_of_tick)
  else $error("ak_mrg_sva: cluster of crossing %0d passes its own tick", clu_cn);

  // Every cluster leaves less than half the crossing range behind the last tick sent before it
  a_cluster_in_range :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      out_fire && ak_mrg_clu_valid && tags[clu_link].size() != 0 |->
      last_tick_number - clu_tag.number < HALF_RANGE)
  else
    $error(
        "ak_mrg_sva: cluster of crossing %0d on link %0d leaves %0d crossings behind the last tick",
        clu_cn,
        clu_link,
        last_tick_number - clu_tag.number
    );

  // A token goes out after the tick of its last crossing
  a_token_after_tick :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      out_fire && ak_mrg_tok_valid && run_ticked |-> number(tok_last) <= last_tick_number)
  else $error("ak_mrg_sva: token of last crossing %0d ahead of its tick", tok_last);

  // A tick beat, strobe tick or repeat, carries no token
  a_no_token_with_tick :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_mrg_valid |-> !(ak_mrg_tick_valid && ak_mrg_tok_valid))
  else $error("ak_mrg_sva: token of link %0d in the beat of tick %0d",
              ak_mrg_tok[AK_TOK_LINK_LSB+:AK_LINK_W], ak_mrg_tick_cn);

  // The progress lies within the crossings that the last tick sent has left open to the writer
  a_prog_in_range :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      out_fire && ak_mrg_prog_valid && run_ticked |-> longint'(prog_behind) <= PROG_LAG_MAX)
  else $error("ak_mrg_sva: progress %0d is %0d behind the last tick %0d", ak_mrg_prog_cn,
              prog_behind, last_tick_cn);

  // Number the progress from the last tick sent before its beat
  wire [63:0] prog_number = last_tick_number - longint'(prog_behind);
  wire prog_checked = out_fire && ak_mrg_prog_valid && run_ticked &&
      longint'(prog_behind) <= PROG_LAG_MAX;

  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_pointer
      // No frame end or range token moves the pointer past a dropped crossing before it closes
      a_drop_holds_pointer :
      assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
          pointer_take[g] && barred[g] && !bar_lift[g] && !reload[g] |->
          number(head_cn[g*AK_CN_W+:AK_CN_W]) <= bar_number[g])
      else
        $error(
            "ak_mrg_sva: link %0d takes a token of crossing %0d past dropped crossing %0d, last tick sent %0d",
            g,
            head_cn[g*AK_CN_W+:AK_CN_W],
            AK_CN_W'(bar_number[g]),
            AK_CN_W'(sent_number)
        );

      // The progress claims no crossing an enabled link has not completed, unless a tick out closed it
      a_prog_within_pointer :
      assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
          prog_checked && ak_cfg_link_enable[g] && enable_prev[g] |->
          prog_number <= pointer[g] || last_tick_number - prog_number >= CLOSE_TICKS)
      else
        $error(
            "ak_mrg_sva: progress %0d ahead of link %0d, complete through %0d, last tick %0d",
            ak_mrg_prog_cn,
            g,
            AK_CN_W'(pointer[g]),
            last_tick_cn
        );
    end
  endgenerate

  // Every strobe gets its own tick, in order, however many wait
  a_tick_in_order :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      out_fire && ak_mrg_tick_valid && tick_expected |-> ak_mrg_tick_cn == tick_expected_cn)
  else
    $error(
        "ak_mrg_sva: tick %0d on the output, the oldest strobe without a tick is of crossing %0d",
        ak_mrg_tick_cn,
        tick_expected_cn
    );

  // Count the cycles in which a head waits, the output is ready and neither a head nor a tick moves
  logic [3:0] stuck_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) stuck_q <= 4'd0;
    else if ((|head_valid) && ak_mrg_ready && !(|head_pop) && !tick_take && !repeat_take)
      stuck_q <= stuck_q + {3'd0, stuck_q != 4'hF};
    else stuck_q <= 4'd0;
  end

  a_grant_bound :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) stuck_q < 4'(GRANT_BOUND))
  else $error("ak_mrg_sva: a head waited %0d cycles at a ready output with nothing taken", stuck_q);

  // Keep the registered head age exact against the registered crossing
  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_head_age
      a_head_cn_age :
      assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
          head_valid[g] |-> head_cn_age[g*AK_CN_W+:AK_CN_W] == cn_q - head_cn[g*AK_CN_W+:AK_CN_W])
      else $error("ak_mrg_sva: registered head age on link %0d is not its crossing's age", g);
    end
  endgenerate

  // Idle only in the hold, with no beat but ticks inside
  wire out_data = ak_mrg_valid && (ak_mrg_clu_valid || ak_mrg_tok_valid || ak_mrg_prog_valid);

  a_slice_count :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      slice_count_q <= 2'd2 && (slice_count_q != 2'd0 || !out_data))
  else $error("ak_mrg_sva: output slice count %0d disagrees with the output", slice_count_q);

  a_idle_empty :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_mrg_idle |-> $past(ak_resync_hold) && (&link_empty) && !clu_valid_s2 && !out_data)
  else $error("ak_mrg_sva: idle with beats inside");

  a_idle_reached :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      $past(ak_resync_hold) && (&link_empty) && !clu_valid_s2 && slice_count_q == 2'd0 |-> ak_mrg_idle)
  else $error("ak_mrg_sva: empty in the hold but not idle");
endmodule

bind ak_mrg ak_mrg_sva u_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_lb_valid(ak_lb_valid),
    .ak_lb_ready(ak_lb_ready),
    .ak_lb_data(ak_lb_data),
    .ak_strobe(ak_strobe),
    .ak_cn(ak_cn),
    .ak_cfg_window(ak_cfg_window),
    .ak_cfg_link_enable(ak_cfg_link_enable),
    .ak_resync_restart(ak_resync_restart),
    .ak_mrg_valid(ak_mrg_valid),
    .ak_mrg_ready(ak_mrg_ready),
    .ak_mrg_clu_valid(ak_mrg_clu_valid),
    .ak_mrg_clu(ak_mrg_clu),
    .ak_mrg_tick_valid(ak_mrg_tick_valid),
    .ak_mrg_tick_cn(ak_mrg_tick_cn),
    .ak_mrg_tick_mask(ak_mrg_tick_mask),
    .ak_mrg_prog_valid(ak_mrg_prog_valid),
    .ak_mrg_prog_cn(ak_mrg_prog_cn),
    .ak_mrg_tok_valid(ak_mrg_tok_valid),
    .ak_mrg_tok(ak_mrg_tok),
    .ak_resync_hold(ak_resync_hold),
    .ak_mrg_idle(ak_mrg_idle),
    .link_empty(link_empty),
    .clu_valid_s2(clu_valid_s2),
    .slice_count_q(slice_count_q),
    .head_valid(head_valid),
    .head_pop(head_pop),
    .tick_take(tick_take),
    .repeat_take(repeat_take),
    .tick_old(tick_old),
    .ak_mrg_tick_restart(ak_mrg_tick_restart),
    .head_cn(head_cn),
    .head_cn_age(head_cn_age),
    .cn_q(cn_q),
    .clu_s2_cn(clu_s2[AK_CLU_CN_LSB+:AK_CN_W]),
    .clu_link_s2(clu_link_s2),
    .s2_drop(s2_drop),
    .clu_drop(clu_drop),
    .head_frame_end(head_frame_end),
    .head_range(head_range),
    .head_drop(head_drop)
);
