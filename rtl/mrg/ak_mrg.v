// Cluster merger
module ak_mrg (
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
    ak_resync_hold,
    ak_rx_fill,
    ak_cfg_mrg_busy,
    ak_mrg_busy,
    ak_mrg_valid,
    ak_mrg_ready,
    ak_mrg_clu_valid,
    ak_mrg_clu,
    ak_mrg_tick_valid,
    ak_mrg_tick_cn,
    ak_mrg_tick_mask,
    ak_mrg_tick_restart,
    ak_mrg_prog_valid,
    ak_mrg_prog_cn,
    ak_mrg_tok_valid,
    ak_mrg_tok,
    ak_mrg_idle
);
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  parameter integer QUEUE_DEPTH = 4;
  parameter integer LEVELS = 31;

  localparam integer FILL_W = 7;
  localparam integer TYPE_W = 2;
  localparam [AK_CN_W-1:0] CN_ONE = 1;
  localparam [AK_CN_W-1:0] PTR_AGE_MAX = 12'h800;
  // Count waiting ticks in 48 bits, as far as the writer lag is counted
  localparam integer COUNT_W = 48;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] TICK_FAR = 1 << (AK_CN_W - 1);
  localparam integer OWED_W = 6;
  localparam [OWED_W-1:0] OWED_ONE = 1;
  localparam [OWED_W-1:0] OWED_MAX = {OWED_W{1'b1}};

  // Output beat fields, cluster first
  localparam integer BEAT_MASK_LSB = 0;
  localparam integer BEAT_TICK_CN_LSB = BEAT_MASK_LSB + AK_LINKS;
  localparam integer BEAT_TICK_BIT = BEAT_TICK_CN_LSB + AK_CN_W;
  localparam integer BEAT_RESTART_BIT = BEAT_TICK_BIT + 1;
  localparam integer BEAT_PROG_CN_LSB = BEAT_RESTART_BIT + 1;
  localparam integer BEAT_PROG_BIT = BEAT_PROG_CN_LSB + AK_CN_W;
  localparam integer BEAT_TOK_LSB = BEAT_PROG_BIT + 1;
  localparam integer BEAT_TOK_BIT = BEAT_TOK_LSB + AK_TOK_W;
  localparam integer BEAT_CLU_LSB = BEAT_TOK_BIT + 1;
  localparam integer BEAT_CLU_BIT = BEAT_CLU_LSB + AK_CLU_W;
  localparam integer BEAT_W = BEAT_CLU_BIT + 1;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_LINKS-1:0] ak_lb_valid;
  output wire [AK_LINKS-1:0] ak_lb_ready;
  input wire [AK_LINKS*AK_LBEAT_W-1:0] ak_lb_data;
  input wire ak_strobe;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire [AK_WINDOW_W-1:0] ak_cfg_window;
  input wire [AK_LINKS-1:0] ak_cfg_link_enable;
  input wire ak_resync_restart;
  input wire ak_resync_hold;
  input wire [AK_LINKS*FILL_W-1:0] ak_rx_fill;
  input wire [FILL_W-1:0] ak_cfg_mrg_busy;
  output reg ak_mrg_busy;
  output wire ak_mrg_valid;
  input wire ak_mrg_ready;
  output wire ak_mrg_clu_valid;
  output wire [AK_CLU_W-1:0] ak_mrg_clu;
  output wire ak_mrg_tick_valid;
  output wire [AK_CN_W-1:0] ak_mrg_tick_cn;
  output wire [AK_LINKS-1:0] ak_mrg_tick_mask;
  output wire ak_mrg_tick_restart;
  output wire ak_mrg_prog_valid;
  output wire [AK_CN_W-1:0] ak_mrg_prog_cn;
  output wire ak_mrg_tok_valid;
  output wire [AK_TOK_W-1:0] ak_mrg_tok;
  output wire ak_mrg_idle;

  // Shared input registers
  reg run_q;
  reg strobe_q;
  reg restart_q;
  reg [AK_CN_W-1:0] cn_q;
  wire cn_step;
  reg [AK_LINKS-1:0] enable_q;

  // Link heads
  wire [AK_LINKS-1:0] head_valid;
  wire [AK_LINKS-1:0] link_empty;
  wire [AK_LINKS*AK_LBEAT_W-1:0] head_data;
  wire [AK_LINKS*AK_CN_W-1:0] head_age;
  wire [AK_LINKS-1:0] head_elig;
  wire [AK_LINKS*LEVELS-1:0] head_level;
  reg [LEVELS-1:0] level_max;
  wire [AK_LINKS-1:0] head_oldest;
  wire [AK_LINKS-1:0] head_pop;
  wire oldest_valid;
  wire [AK_CN_W-1:0] oldest_cn;

  wire [AK_LINKS-1:0] head_cluster;
  wire [AK_LINKS-1:0] head_frame_end;
  wire [AK_LINKS-1:0] head_error;
  wire [AK_LINKS-1:0] head_range;
  wire [AK_LINKS*AK_CN_W-1:0] head_cn;

  // Grant and the granted cluster
  wire [AK_LINKS-1:0] grant_req;
  wire [AK_LINKS-1:0] grant_arb;
  wire [AK_LINKS-1:0] grant;
  wire grant_enable;
  wire [AK_LINKS*AK_CLU_W-1:0] grant_terms;
  wire [AK_LINKS*AK_LINK_W-1:0] link_terms;
  reg [AK_CLU_W-1:0] grant_clu;
  reg [AK_LINK_W-1:0] grant_link;
  reg clu_valid_s2;
  reg [AK_CLU_W-1:0] clu_s2;
  reg [AK_LINK_W-1:0] clu_link_s2;

  // Tokens
  wire [AK_LINKS-1:0] token_blocked;
  wire [AK_LINKS-1:0] token_req;
  wire [AK_LINKS-1:0] token_gnt;
  wire token_window;
  wire [AK_LINKS-1:0] frame_end_take;
  wire [AK_LINKS-1:0] token_take;
  wire [AK_LINKS*AK_TOK_W-1:0] token_terms;
  reg [AK_TOK_W-1:0] token_out;

  // Completion pointers
  reg [AK_LINKS*AK_CN_W-1:0] ptr_q;
  wire [AK_LINKS*AK_CN_W-1:0] ptr_age;

  // Progress
  wire tree_valid;
  wire [AK_CN_W-1:0] tree_cn;
  wire [AK_CN_W-1:0] prog_cand;
  reg [AK_CN_W-1:0] prog_q;
  reg [1:0] prog_wait_q;
  wire [AK_LINKS-1:0] ptr_reload;
  wire prog_advance;
  wire prog_window;
  wire prog_take;

  // Ticks
  reg [COUNT_W-1:0] tick_count_q;
  reg tick_pending_q;
  reg tick_last_q;
  reg tick_far_q;
  reg [AK_CN_W-1:0] tick_cn_q;
  reg [COUNT_W-1:0] old_count_q;
  reg old_pending_q;
  reg old_last_q;
  wire [COUNT_W-1:0] tick_count_next;
  wire [COUNT_W-1:0] old_count_next;
  reg [AK_CN_W-1:0] last_tick_q;
  reg started_q;
  reg restart_tick_q;
  reg [AK_WINDOW_W-1:0] window_seen_q;
  reg [OWED_W-1:0] owed_q;
  wire tick_pending;
  wire tick_old;
  wire tick_restart;
  wire tick_far;
  wire tick_take;
  wire repeat_take;
  wire [AK_CN_W-1:0] tick_out_cn;
  wire [AK_CN_W-1:0] close_base;
  wire [AK_CN_W-1:0] close_room;
  wire window_wraps;
  wire [AK_LINKS-1:0] tick_mask;
  wire [AK_LINKS-1:0] busy_terms;

  // Beat insertion
  wire [AK_CN_W-1:0] clu_tick_gap;
  wire clu_before_tick;
  wire clu_take;
  wire beat_valid;
  wire beat_ready;
  wire [BEAT_W-1:0] beat;
  wire [BEAT_W-1:0] out_beat;

  genvar g;

  // Register the shared inputs
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      run_q <= 1'b0;
      strobe_q <= 1'b0;
      restart_q <= 1'b0;
      cn_q <= {AK_CN_W{1'b0}};
      enable_q <= {AK_LINKS{1'b0}};
    end else begin
      run_q <= 1'b1;
      strobe_q <= ak_strobe;
      restart_q <= ak_resync_restart;
      cn_q <= ak_cn;
      enable_q <= ak_cfg_link_enable;
    end
  end

  // Flag a crossing step, which the counter makes by one at most outside a restart
  assign cn_step = ak_cn != cn_q;

  // Queue each link, aged against the registered crossing
  // Every head sees a crossing step one cycle late and all heads see it together, which leaves
  // their order as it was.
  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_link
      ak_mrg_link #(
          .QUEUE_DEPTH(QUEUE_DEPTH),
          .LEVELS(LEVELS)
      ) u_link (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_run(run_q),
          .ak_lb_valid(ak_lb_valid[g]),
          .ak_lb_ready(ak_lb_ready[g]),
          .ak_lb_data(ak_lb_data[g*AK_LBEAT_W+:AK_LBEAT_W]),
          .ak_cn(cn_q),
          .ak_oldest_valid(oldest_valid),
          .ak_oldest_cn(oldest_cn),
          .ak_pop(head_pop[g]),
          .ak_head_valid(head_valid[g]),
          .ak_head_data(head_data[g*AK_LBEAT_W+:AK_LBEAT_W]),
          .ak_head_age(head_age[g*AK_CN_W+:AK_CN_W]),
          .ak_head_level(head_level[g*LEVELS+:LEVELS]),
          .ak_head_elig(head_elig[g]),
          .ak_empty(link_empty[g])
      );
    end
  endgenerate

  // Decode the heads
  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_head
      wire [TYPE_W-1:0] head_type = head_data[g*AK_LBEAT_W+AK_LBEAT_TYPE_LSB+:TYPE_W];
      assign head_cluster[g] = head_valid[g] && head_type == AK_LBEAT_CLUSTER;
      assign head_frame_end[g] = head_valid[g] && head_type == AK_LBEAT_FRAME_END;
      assign head_error[g] = head_valid[g] && head_type == AK_LBEAT_ERROR;
      assign head_range[g] = head_valid[g] && head_type == AK_LBEAT_RANGE;
      assign head_cn[g*AK_CN_W+:AK_CN_W] = head_range[g] ?
          head_data[g*AK_LBEAT_W+AK_TOK_LAST_LSB+:AK_CN_W] :
          head_data[g*AK_LBEAT_W+AK_TOK_FIRST_LSB+:AK_CN_W];
    end
  endgenerate

  // Track the oldest cluster head for ages past the top level, two stages behind the heads
  ak_mrg_oldest u_oldest (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_valid(head_cluster),
      .ak_age(head_age),
      .ak_cn(head_cn),
      .ak_oldest_valid(oldest_valid),
      .ak_oldest_cn(oldest_cn)
  );

  // Find the oldest class of cluster heads exactly up to the top level
  integer level_link;
  always @* begin
    level_max = {LEVELS{1'b0}};
    for (level_link = 0; level_link < AK_LINKS; level_link = level_link + 1)
    if (head_cluster[level_link]) level_max = level_max | head_level[level_link*LEVELS+:LEVELS];
  end

  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_class
      assign head_oldest[g] = head_cluster[g] && &(head_level[g*LEVELS+:LEVELS] | ~level_max);
    end
  endgenerate

  // Order the heads past the top level by the tree, a few cycles late
  assign grant_req = (|(head_oldest & head_elig)) ? (head_oldest & head_elig) : head_oldest;
  assign grant_enable = !clu_valid_s2 || clu_take;

  ak_rr_arb #(
      .N(AK_LINKS)
  ) u_grant_arb (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_req(grant_req),
      .ak_advance(grant_enable),
      .ak_gnt(grant_arb)
  );

  assign grant = grant_enable ? grant_arb : {AK_LINKS{1'b0}};

  // Select the granted cluster and the granted token
  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_select
      assign grant_terms[g*AK_CLU_W+:AK_CLU_W] = grant_arb[g] ?
          head_data[g*AK_LBEAT_W+:AK_CLU_W] : {AK_CLU_W{1'b0}};
      assign token_terms[g*AK_TOK_W+:AK_TOK_W] = token_gnt[g] ?
          {g[AK_LINK_W-1:0], head_data[g*AK_LBEAT_W+:AK_TOK_LINK_LSB]} : {AK_TOK_W{1'b0}};
      assign link_terms[g*AK_LINK_W+:AK_LINK_W] = grant_arb[g] ?
          g[AK_LINK_W-1:0] : {AK_LINK_W{1'b0}};
    end
  endgenerate

  integer term;
  always @* begin
    grant_clu  = {AK_CLU_W{1'b0}};
    grant_link = {AK_LINK_W{1'b0}};
    token_out  = {AK_TOK_W{1'b0}};
    for (term = 0; term < AK_LINKS; term = term + 1) begin
      grant_clu  = grant_clu | grant_terms[term*AK_CLU_W+:AK_CLU_W];
      grant_link = grant_link | link_terms[term*AK_LINK_W+:AK_LINK_W];
      token_out  = token_out | token_terms[term*AK_TOK_W+:AK_TOK_W];
    end
  end

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) clu_valid_s2 <= 1'b0;
    else if (grant_enable) clu_valid_s2 <= |grant_arb;
  end

  // Stamp the link on the record
  always @(posedge ak_clk) begin
    if (grant_enable) begin
      clu_s2 <= {grant_link, grant_clu[AK_CLU_LINK_LSB-1:0]};
      clu_link_s2 <= grant_link;
    end
  end

  // Send error and range tokens one per beat, and only when every strobe is ticked
  assign token_window = beat_ready && !tick_pending && !strobe_q && owed_q == {OWED_W{1'b0}};
  assign token_req = (head_error | head_range) & ~token_blocked & {AK_LINKS{token_window}};

  ak_rr_arb #(
      .N(AK_LINKS)
  ) u_token_arb (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_req(token_req),
      .ak_advance(1'b1),
      .ak_gnt(token_gnt)
  );

  assign frame_end_take = head_frame_end & ~token_blocked;
  assign token_take = token_gnt;
  assign head_pop = grant | frame_end_take | token_take;

  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_ptr
      wire [AK_CN_W-1:0] ptr = ptr_q[g*AK_CN_W+:AK_CN_W];
      wire [AK_CN_W-1:0] token_cn = head_cn[g*AK_CN_W+:AK_CN_W];
      wire [AK_CN_W-1:0] token_age = cn_q - token_cn;
      wire [AK_CN_W-1:0] step_age = ptr_age[g*AK_CN_W+:AK_CN_W] + CN_ONE;
      wire reload = ptr_reload[g];
      wire take = (frame_end_take[g] || (token_take[g] && head_range[g])) &&
          token_age < ptr_age[g*AK_CN_W+:AK_CN_W];

      // Drag a pointer that falls half the crossing range behind, so its age never wraps
      // Both outcomes come from the registered crossing and the late step picks one. The keep
      // stops synthesis from folding the step back into the compare.
      (* keep *) wire drag_hold = ptr_age[g*AK_CN_W+:AK_CN_W] > PTR_AGE_MAX;
      (* keep *) wire drag_step = step_age > PTR_AGE_MAX;
      wire drag = cn_step ? drag_step : drag_hold;

      // Age the pointer against the registered crossing
      assign ptr_age[g*AK_CN_W+:AK_CN_W] = cn_q - ptr;
      assign ptr_reload[g] = restart_q || (ak_cfg_link_enable[g] && !enable_q[g]);

      // Hold a token while a cluster of its link is still ahead of the insertion point
      assign token_blocked[g] = clu_valid_s2 && clu_link_s2 == g[AK_LINK_W-1:0];

      // Move the pointer forward at the insertion point, reload it at enable and restart
      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) ptr_q[g*AK_CN_W+:AK_CN_W] <= {AK_CN_W{1'b0}};
        else if (reload) ptr_q[g*AK_CN_W+:AK_CN_W] <= ak_cn - CN_ONE;
        else if (take) ptr_q[g*AK_CN_W+:AK_CN_W] <= token_cn;
        else if (drag) ptr_q[g*AK_CN_W+:AK_CN_W] <= ak_cn - PTR_AGE_MAX;
      end

      // Mark the link incomplete when its pointer has not reached the crossing the tick closes
      // The pointer age exceeds close_base plus the window exactly when its distance past
      // close_base exceeds the window, except where one of the two sums wraps the crossing range
      // and the other does not. Only 5-bit compares of the late window input reach the beat.
      wire [AK_CN_W-1:0] past_base = tick_out_cn - ptr - CN_ONE;
      wire past_wraps = close_base != {AK_CN_W{1'b0}} && past_base >= close_room;
      wire past_window = past_base[AK_CN_W-1:AK_WINDOW_W] != {(AK_CN_W - AK_WINDOW_W) {1'b0}} ||
          past_base[AK_WINDOW_W-1:0] > ak_cfg_window;
      wire age_over = past_wraps == window_wraps ? past_window : !past_wraps;
      assign tick_mask[g] = enable_q[g] && age_over && !(tick_pending && (tick_old || tick_far));

      assign busy_terms[g] = ak_cfg_link_enable[g] &&
          ak_rx_fill[g*FILL_W+:FILL_W] > ak_cfg_mrg_busy;
    end
  endgenerate

  // Find the oldest pointer over the enabled links
  ak_mrg_oldest u_progress (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_valid(enable_q),
      .ak_age(ptr_age),
      .ak_cn(ptr_q),
      .ak_oldest_valid(tree_valid),
      .ak_oldest_cn(tree_cn)
  );

  assign prog_cand = tree_valid ? tree_cn : cn_q - CN_ONE;
  assign prog_advance = (cn_q - prog_cand) < (cn_q - prog_q);
  assign prog_take = prog_advance && prog_window;

  // Send no progress for two cycles after a pointer reload
  // The tree's two stages still hold the pointers of before the reload. After a restart an old
  // pointer of crossing 0 would pass for an advance on the reloaded progress, and after an
  // enable the new link is missing from the tree. A reset counts as a reload.
  assign prog_window = token_window && prog_wait_q == 2'b00;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) prog_wait_q <= 2'b11;
    else prog_wait_q <= {prog_wait_q[0], |ptr_reload};
  end

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) prog_q <= {AK_CN_W{1'b0}};
    else if (!run_q || restart_q) prog_q <= ak_cn - CN_ONE;
    else if (prog_take) prog_q <= prog_cand;
  end

  // Count the ticks waiting for a beat
  // Ticks of the old crossing range still waiting at a restart go out ahead of tick 0, so the
  // writer closes every crossing ticked before the restart. They carry no mask, since the
  // completion pointers have been reloaded.
  assign tick_pending = tick_pending_q;
  assign tick_take = tick_pending && beat_ready;
  assign tick_old = old_pending_q;

  // Flag a head tick half the crossing range old or more
  // Crossing numbers of such a tick compare wrongly. The waiting ticks run up to the current
  // crossing, so the head is at least the count less one crossings old, and every completion
  // pointer, dragged at PTR_AGE_MAX, is newer than the crossing that the tick closes.
  assign tick_far = tick_far_q;

  // Step both counts, adding the strobe and taking the head tick
  // The old ticks are those waiting at the marked strobe, and tick 0 comes after them.
  wire restart_strobe = restart_q && strobe_q;
  wire [COUNT_W-1:0] tick_count_up = tick_count_q + COUNT_ONE;
  wire [COUNT_W-1:0] tick_count_left = tick_take ? tick_count_q - COUNT_ONE : tick_count_q;
  assign tick_count_next = strobe_q ? (tick_take ? tick_count_q : tick_count_up) : tick_count_left;
  assign old_count_next = restart_strobe ? tick_count_left :
      tick_take && tick_old ? old_count_q - COUNT_ONE : old_count_q;

  // Keep the compares of the counts in registers, out of the beat selection
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tick_count_q <= {COUNT_W{1'b0}};
      tick_pending_q <= 1'b0;
      tick_last_q <= 1'b0;
      tick_far_q <= 1'b0;
      old_count_q <= {COUNT_W{1'b0}};
      old_pending_q <= 1'b0;
      old_last_q <= 1'b0;
    end else begin
      tick_count_q <= tick_count_next;
      tick_pending_q <= tick_count_next != {COUNT_W{1'b0}};
      tick_last_q <= tick_count_next == COUNT_ONE;
      tick_far_q <= tick_count_next >= TICK_FAR;
      old_count_q <= old_count_next;
      old_pending_q <= old_count_next != {COUNT_W{1'b0}};
      old_last_q <= old_count_next == COUNT_ONE;
    end
  end

  // Follow the crossing of the head tick, the new tick once none is left
  wire none_left = !tick_pending || (tick_take && tick_last_q);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) tick_cn_q <= {AK_CN_W{1'b0}};
    else if (restart_strobe) begin
      if (none_left) tick_cn_q <= ak_cn;
      else tick_cn_q <= tick_cn_q + {{(AK_CN_W - 1) {1'b0}}, tick_take};
    end else begin
      if (strobe_q && none_left) tick_cn_q <= ak_cn;
      else if (tick_take && old_last_q) tick_cn_q <= {AK_CN_W{1'b0}};
      else if (tick_take) tick_cn_q <= tick_cn_q + CN_ONE;
    end
  end

  // Repeat the last tick after each window write
  // Ticks formed before the write carry masks of the old window. The writer takes the repeated
  // tick as the sign that every later tick was formed with the new one.
  wire window_write = started_q && ak_cfg_window != window_seen_q;
  assign repeat_take = owed_q != {OWED_W{1'b0}} && !tick_pending && beat_ready;
  assign tick_out_cn = tick_pending ? tick_cn_q : last_tick_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      last_tick_q <= {AK_CN_W{1'b0}};
      started_q <= 1'b0;
      window_seen_q <= AK_DEFAULT_WINDOW;
      owed_q <= {OWED_W{1'b0}};
    end else begin
      started_q <= 1'b1;
      window_seen_q <= ak_cfg_window;
      if (tick_take) last_tick_q <= tick_cn_q;
      if (window_write && !repeat_take)
        owed_q <= owed_q + {{(OWED_W - 1) {1'b0}}, owed_q != OWED_MAX};
      else if (repeat_take && !window_write) owed_q <= owed_q - OWED_ONE;
    end
  end

  // Mark tick 0 of a restart, which follows the old ticks
  // The writer cannot tell it by number, because old ticks of crossing 0 may still be waiting.
  assign tick_restart = tick_take && restart_tick_q && !tick_old;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) restart_tick_q <= 1'b0;
    else if (restart_q && strobe_q) restart_tick_q <= 1'b1;
    else if (tick_restart) restart_tick_q <= 1'b0;
  end

  // Age the crossing that a waiting tick closes, close_base plus the window
  // The window input arrives late in the cycle, so the masks compare it only with values formed
  // from registers. close_room is how far close_base is from wrapping the crossing range.
  assign close_base = cn_q - tick_out_cn + CN_ONE;
  assign close_room = {AK_CN_W{1'b0}} - close_base;
  assign window_wraps = close_base != {AK_CN_W{1'b0}} &&
      close_room[AK_CN_W-1:AK_WINDOW_W] == {(AK_CN_W - AK_WINDOW_W) {1'b0}} &&
      ak_cfg_window >= close_room[AK_WINDOW_W-1:0];

  // Let a cluster ride ahead of a waiting tick only when it is older than the tick
  // Every cluster after a restart belongs to the new run, so it waits behind the old ticks too.
  assign clu_tick_gap = tick_cn_q - clu_s2[AK_CLU_CN_LSB+:AK_CN_W];
  assign clu_before_tick = clu_tick_gap != {AK_CN_W{1'b0}} && !clu_tick_gap[AK_CN_W-1] && !tick_far;
  assign clu_take = clu_valid_s2 && beat_ready && (!tick_pending || (clu_before_tick && !tick_old));

  // Form the beat
  wire tick_out = tick_take || repeat_take;
  assign beat_valid = clu_take || (|token_take) || prog_take || tick_out;
  assign beat = {
    clu_take,
    clu_s2,
    |token_take,
    token_out,
    prog_take,
    prog_cand,
    tick_restart,
    tick_out,
    tick_out_cn,
    tick_mask
  };

  ak_pipe_reg #(
      .WIDTH(BEAT_W)
  ) u_out (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(beat_valid),
      .ak_in_ready(beat_ready),
      .ak_in_data(beat),
      .ak_out_valid(ak_mrg_valid),
      .ak_out_ready(ak_mrg_ready),
      .ak_out_data(out_beat)
  );

  assign ak_mrg_clu_valid = ak_mrg_valid && out_beat[BEAT_CLU_BIT];
  assign ak_mrg_clu = out_beat[BEAT_CLU_LSB+:AK_CLU_W];
  assign ak_mrg_tok_valid = ak_mrg_valid && out_beat[BEAT_TOK_BIT];
  assign ak_mrg_tok = out_beat[BEAT_TOK_LSB+:AK_TOK_W];
  assign ak_mrg_prog_valid = ak_mrg_valid && out_beat[BEAT_PROG_BIT];
  assign ak_mrg_prog_cn = out_beat[BEAT_PROG_CN_LSB+:AK_CN_W];
  assign ak_mrg_tick_valid = ak_mrg_valid && out_beat[BEAT_TICK_BIT];
  assign ak_mrg_tick_cn = out_beat[BEAT_TICK_CN_LSB+:AK_CN_W];
  assign ak_mrg_tick_mask = out_beat[BEAT_MASK_LSB+:AK_LINKS];
  assign ak_mrg_tick_restart = ak_mrg_tick_valid && out_beat[BEAT_RESTART_BIT];

  // Count the beats with a cluster, token or progress in the output slice
  wire slice_in = beat_valid && beat_ready && (clu_take || (|token_take) || prog_take);
  wire slice_out = ak_mrg_valid && ak_mrg_ready &&
      (out_beat[BEAT_CLU_BIT] || out_beat[BEAT_TOK_BIT] || out_beat[BEAT_PROG_BIT]);
  reg [1:0] slice_count_q;
  reg hold_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      slice_count_q <= 2'd0;
      hold_q <= 1'b0;
    end else begin
      slice_count_q <= slice_count_q + {1'b0, slice_in} - {1'b0, slice_out};
      hold_q <= ak_resync_hold;
    end
  end

  // Report idle once the hold is seen and only ticks are left
  assign ak_mrg_idle = hold_q && (&link_empty) && !clu_valid_s2 && slice_count_q == 2'd0;

  // Flag a link whose frame FIFO fills past the threshold
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) ak_mrg_busy <= 1'b0;
    else ak_mrg_busy <= |busy_terms;
  end
endmodule
