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
    ak_mrg_drop,
    ak_mrg_idle
);
  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  parameter integer QUEUE_DEPTH = 4;
  parameter integer LEVELS = 31;
  parameter integer HEAD_AGE_MAX = 1984;

  localparam integer FILL_W = 7;
  localparam integer TYPE_W = 2;
  localparam [AK_CN_W-1:0] CN_ONE = 1;
  // Count waiting ticks in 48 bits, as far as the writer lag is counted
  localparam integer COUNT_W = 48;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FAR = 1 << (AK_CN_W - 1);
  // Pointer distances behind the last tick, signed, one bit wider than the count
  localparam integer DIST_W = COUNT_W + 1;
  localparam [DIST_W-1:0] DIST_ONE = 1;
  localparam integer HIGH_W = DIST_W - AK_CN_W;
  localparam [HIGH_W-1:0] HIGH_ONE = 1;
  localparam [AK_CN_W-1:0] AGE_OLD = HEAD_AGE_MAX[AK_CN_W-1:0];
  // A crossing is closed at the writer once the tick this many crossings newer has gone out,
  // whatever the window
  localparam [AK_CN_W:0] CLOSE_TICKS = AK_WINDOW_MAX[AK_CN_W:0] + 1'b1;
  localparam [AK_CN_W:0] STALE_AGE = 1 << (AK_CN_W - 1);
  localparam [AK_WINDOW_W-1:0] FLOOR = AK_WINDOW_MAX[AK_WINDOW_W-1:0] + 1'b1;
  localparam integer GROUPS = AK_LINKS / 4;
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
  output reg ak_mrg_drop;
  output wire ak_mrg_idle;

  // Shared input registers
  reg run_q;
  reg strobe_q;
  reg restart_q;
  reg [AK_CN_W-1:0] cn_q;
  reg [AK_LINKS-1:0] enable_q;
  reg [AK_LINKS-1:0] enable_s2;

  // Link heads
  wire [AK_LINKS-1:0] head_valid;
  wire [AK_LINKS-1:0] link_empty;
  wire [AK_LINKS*AK_LBEAT_W-1:0] head_data;
  wire [AK_LINKS*AK_CN_W-1:0] head_age;
  wire [AK_LINKS*AK_CN_W-1:0] head_cn_age;
  wire [AK_LINKS-1:0] head_elig;
  wire [AK_LINKS-1:0] head_old;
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

  // Drops at the age limit
  wire [AK_LINKS-1:0] head_stuck;
  wire [AK_LINKS-1:0] drop_request;
  wire [AK_LINKS-1:0] drop_grant;
  wire [AK_LINKS-1:0] head_drop;
  // Read only by the bound flow checker
  // verilator lint_off UNUSEDSIGNAL
  wire [AK_LINKS-1:0] clu_drop;
  // verilator lint_on UNUSEDSIGNAL
  wire s2_old;
  wire s2_drop;

  // Tokens
  wire [AK_LINKS-1:0] token_blocked;
  wire [AK_LINKS-1:0] token_want;
  wire token_window;
  reg token_turn_q;
  wire [AK_LINKS-1:0] token_req;
  wire [AK_LINKS-1:0] token_gnt;
  wire [AK_LINKS-1:0] token_ticked;
  wire [AK_LINKS-1:0] frame_end_take;
  wire [AK_LINKS-1:0] token_take;
  wire [AK_LINKS*AK_TOK_W-1:0] token_terms;
  reg [AK_TOK_W-1:0] token_out;

  // Completion pointers, their distances behind the last tick and the dropped crossings
  reg [AK_LINKS*AK_CN_W-1:0] ptr_q;
  reg [AK_LINKS-1:0] ptr_far_q;
  reg [AK_LINKS*DIST_W-1:0] dist_q;
  reg [AK_LINKS-1:0] bar_q;
  reg [AK_LINKS-1:0] bar_stale_q;
  reg [AK_LINKS*AK_CN_W-1:0] bar_cn_q;
  wire [AK_LINKS*5-1:0] behind;
  wire [AK_LINKS-1:0] link_on;

  // Progress
  reg [GROUPS*5-1:0] group_behind_s1;
  reg [AK_CN_W-1:0] last_tick_s1;
  reg cap_s1;
  reg [AK_CN_W-1:0] prog_s2;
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
  reg [AK_CN_W-1:0] tick_cn_q;
  reg [COUNT_W-1:0] old_count_q;
  reg old_pending_q;
  reg old_last_q;
  wire [COUNT_W-1:0] tick_count_next;
  wire [COUNT_W-1:0] old_count_next;
  reg [COUNT_W-1:0] new_count_q;
  reg new_pending_q;
  reg new_far_q;
  wire [COUNT_W-1:0] new_count_next;
  wire tick_step;
  wire [AK_CN_W-1:0] sent_cn;
  wire [DIST_W-1:0] sent_back;
  wire [HIGH_W-1:0] sent_back_high1;
  wire [AK_CN_W:0] sent_close;
  reg [AK_CN_W-1:0] last_tick_q;
  reg started_q;
  reg restart_tick_q;
  reg [AK_WINDOW_W-1:0] window_seen_q;
  reg [OWED_W-1:0] owed_q;
  wire tick_pending;
  wire owed_pending;
  wire tick_old;
  wire tick_restart;
  wire tick_take;
  wire repeat_take;
  wire [AK_CN_W-1:0] tick_out_cn;
  wire [AK_LINKS-1:0] tick_mask;
  wire [AK_LINKS-1:0] busy_terms;

  // Beat insertion
  wire [AK_CN_W-1:0] clu_age;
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
      enable_s2 <= {AK_LINKS{1'b0}};
    end else begin
      run_q <= 1'b1;
      strobe_q <= ak_strobe;
      restart_q <= ak_resync_restart;
      cn_q <= ak_cn;
      enable_q <= ak_cfg_link_enable;
      enable_s2 <= enable_q;
    end
  end

  // Queue each link, aged against the registered crossing
  // Every head sees a crossing step one cycle late and all heads see it together, which leaves
  // their order as it was.
  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_link
      ak_mrg_link #(
          .QUEUE_DEPTH(QUEUE_DEPTH),
          .LEVELS(LEVELS),
          .HEAD_AGE_MAX(HEAD_AGE_MAX)
      ) u_link (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_run(run_q),
          .ak_lb_valid(ak_lb_valid[g]),
          .ak_lb_ready(ak_lb_ready[g]),
          .ak_lb_data(ak_lb_data[g*AK_LBEAT_W+:AK_LBEAT_W]),
          .ak_cn(cn_q),
          .ak_cn_next(ak_cn),
          .ak_oldest_valid(oldest_valid),
          .ak_oldest_cn(oldest_cn),
          .ak_pop(head_pop[g]),
          .ak_head_valid(head_valid[g]),
          .ak_head_data(head_data[g*AK_LBEAT_W+:AK_LBEAT_W]),
          .ak_head_age(head_age[g*AK_CN_W+:AK_CN_W]),
          .ak_head_cn_age(head_cn_age[g*AK_CN_W+:AK_CN_W]),
          .ak_head_level(head_level[g*LEVELS+:LEVELS]),
          .ak_head_elig(head_elig[g]),
          .ak_head_old(head_old[g]),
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
    else if (s2_drop) clu_valid_s2 <= 1'b0;
  end

  // Stamp the link on the record
  always @(posedge ak_clk) begin
    if (grant_enable) begin
      clu_s2 <= {grant_link, grant_clu[AK_CLU_LINK_LSB-1:0]};
      clu_link_s2 <= grant_link;
    end
  end

  // Drop the held cluster or a head once its age reaches HEAD_AGE_MAX
  // The held cluster is ahead of its link's head, so that head waits for it. At most one cluster
  // is dropped per cycle, which keeps the late-hit count at one event.
  assign clu_age = cn_q - clu_s2[AK_CLU_CN_LSB+:AK_CN_W];
  assign s2_old = clu_valid_s2 && clu_age >= AGE_OLD;
  assign s2_drop = s2_old && !clu_take;
  assign head_stuck = head_valid & head_old & ~token_blocked & ~grant & ~frame_end_take &
      ~token_take;
  assign drop_request = head_stuck & head_cluster & {AK_LINKS{!s2_old}};
  assign drop_grant = drop_request & (~drop_request + {{(AK_LINKS - 1) {1'b0}}, 1'b1});
  assign head_drop = (head_stuck & ~head_cluster) | drop_grant;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) ak_mrg_drop <= 1'b0;
    else ak_mrg_drop <= s2_drop || (|drop_grant);
  end

  // Send an error or range token once the tick of its last crossing has gone out
  // A tick beat carries no token, so tokens go in the beats that ticks and repeats leave free.
  assign token_want = (head_error | (head_range & ~bar_q)) & ~token_blocked & token_ticked;
  assign token_window = beat_ready && (token_turn_q || (!tick_pending_q && !owed_pending));
  assign token_req = token_want & {AK_LINKS{token_window}};

  ak_rr_arb #(
      .N(AK_LINKS)
  ) u_token_arb (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_req(token_req),
      .ak_advance(1'b1),
      .ak_gnt(token_gnt)
  );

  assign frame_end_take = head_frame_end & ~token_blocked & ~bar_q;
  assign token_take = token_gnt;
  assign head_pop = grant | frame_end_take | token_take | head_drop;

  // Place a crossing behind the last tick sent, from its age and the new-run ticks waiting
  // The age of the last tick sent is exactly the number of new-run ticks still waiting, and a
  // tick going out moves it one crossing on. The high part of a sum takes one of two shared
  // values, so each link adds only 12 bits. tick_step comes from registers alone.
  assign sent_cn = cn_q - new_count_q[AK_CN_W-1:0];
  assign sent_back = {DIST_W{1'b0}} - {1'b0, new_count_q};
  assign sent_back_high1 = sent_back[DIST_W-1:AK_CN_W] + HIGH_ONE;
  assign sent_close = CLOSE_TICKS + {1'b0, new_count_q[AK_CN_W-1:0]};

  generate
    for (g = 0; g < AK_LINKS; g = g + 1) begin : g_ptr
      wire [AK_CN_W-1:0] ptr = ptr_q[g*AK_CN_W+:AK_CN_W];
      wire [AK_CN_W-1:0] ptr_age = cn_q - ptr;
      wire [AK_CN_W-1:0] token_cn = head_cn[g*AK_CN_W+:AK_CN_W];
      wire [AK_CN_W-1:0] token_age = head_cn_age[g*AK_CN_W+:AK_CN_W];
      wire [DIST_W-1:0] gap = dist_q[g*DIST_W+:DIST_W];
      wire reload = ptr_reload[g];
      wire forward = ptr_far_q[g] || token_age < ptr_age;
      wire take = (frame_end_take[g] || (token_take[g] && head_range[g])) && forward;

      // Reload a link in the cycle after its enable rises
      // The registered enable keeps the port off the load select of the distance and pointer. The
      // crossing before the one current at the enable is then cn_q less one, and the link stays
      // out of the mask and the progress until its reloaded distance is in place.
      wire enable_rise = enable_q[g] && !enable_s2[g];
      assign ptr_reload[g] = restart_q || enable_rise;
      assign link_on[g] = enable_q[g] && enable_s2[g];
      assign token_ticked[g] = !new_far_q && new_count_q[AK_CN_W-1:0] <= token_age;

      // Hold a token while a cluster of its link is still ahead of the insertion point
      assign token_blocked[g] = clu_valid_s2 && clu_link_s2 == g[AK_LINK_W-1:0];

      // Move the pointer forward at the insertion point, reload it at enable and restart
      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) ptr_q[g*AK_CN_W+:AK_CN_W] <= {AK_CN_W{1'b0}};
        else if (restart_q) ptr_q[g*AK_CN_W+:AK_CN_W] <= ak_cn - CN_ONE;
        else if (reload) ptr_q[g*AK_CN_W+:AK_CN_W] <= cn_q - CN_ONE;
        else if (take) ptr_q[g*AK_CN_W+:AK_CN_W] <= token_cn;
      end

      // Mark a pointer half the crossing range old, whose 12-bit age no longer compares
      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) ptr_far_q[g] <= 1'b0;
        else if (reload || take) ptr_far_q[g] <= 1'b0;
        else if (ptr_age[AK_CN_W-1]) ptr_far_q[g] <= 1'b1;
      end

      // Count how far the pointer is behind the last tick sent
      // A distance of 32 or more is held, because only the take after it can change the mask.
      // Ahead of the last tick the distance is exact however many ticks wait.
      wire dist_neg = gap[DIST_W-1];
      wire dist_big = !dist_neg && (|gap[DIST_W-2:AK_WINDOW_W]);
      // A restart places the crossing before the next one, of age 1 before a strobe and 0 after
      wire [AK_CN_W-1:0] place_age = restart_q ? {{(AK_CN_W - 1) {1'b0}}, !strobe_q} :
          reload ? CN_ONE : token_age;
      wire [AK_CN_W:0] take_low = {1'b0, place_age} + {1'b0, sent_back[AK_CN_W-1:0]} +
          {{AK_CN_W{1'b0}}, tick_step};
      wire [DIST_W-1:0] take_dist = {
        take_low[AK_CN_W] ? sent_back_high1 : sent_back[DIST_W-1:AK_CN_W], take_low[AK_CN_W-1:0]
      };

      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) dist_q[g*DIST_W+:DIST_W] <= {DIST_W{1'b0}};
        else if (restart_q) dist_q[g*DIST_W+:DIST_W] <= {DIST_W{1'b0}};
        else if (reload || take) dist_q[g*DIST_W+:DIST_W] <= take_dist;
        else if (tick_step && !dist_big) dist_q[g*DIST_W+:DIST_W] <= gap + DIST_ONE;
      end

      // Mark the link incomplete when its pointer has not reached the crossing the tick closes
      // A waiting tick is one crossing newer than the last tick sent and a repeated tick is the
      // last one. Only 5-bit compares of the late window input reach the beat.
      wire [AK_WINDOW_W-1:0] dist_low = gap[AK_WINDOW_W-1:0];
      wire [AK_WINDOW_W-1:0] dist_low1 = dist_low - {{(AK_WINDOW_W - 1) {1'b0}}, 1'b1};
      wire over_next = dist_big || dist_low > ak_cfg_window;
      wire over_last = dist_big || (dist_low != {AK_WINDOW_W{1'b0}} && dist_low1 > ak_cfg_window);
      assign tick_mask[g] = link_on[g] && !dist_neg &&
          (tick_pending ? over_next && !tick_old : over_last);

      // Offer the distance to the progress, no further back than FLOOR
      assign behind[g*5+:5] = !link_on[g] || dist_neg ? 5'd0 : dist_big ? FLOOR : dist_low;

      // Bar frame ends and range tokens behind a drop until the tick that closes it has gone out
      // A dropped crossing that turns half the crossing range old is held as that age, so the bar
      // then waits for the last tick sent to be that young.
      wire [AK_CN_W-1:0] bar_age = cn_q - bar_cn_q[g*AK_CN_W+:AK_CN_W];
      wire s2_here = s2_drop && clu_link_s2 == g[AK_LINK_W-1:0];
      wire drop_here = head_drop[g] || s2_here;
      wire [AK_CN_W-1:0] drop_cn = head_drop[g] ? token_cn : clu_s2[AK_CLU_CN_LSB+:AK_CN_W];
      // Compare both ages ahead of the drop select, which settles late
      wire head_newer = token_age < bar_age;
      wire s2_newer = clu_age < bar_age;
      wire drop_newer = !bar_q[g] || bar_stale_q[g] || (head_drop[g] ? head_newer : s2_newer);
      wire [AK_CN_W:0] lift_age = bar_stale_q[g] ? STALE_AGE : {1'b0, bar_age};
      wire bar_lift = !new_far_q && sent_close <= lift_age;

      assign clu_drop[g] = drop_grant[g] || s2_here;

      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          bar_q[g] <= 1'b0;
          bar_stale_q[g] <= 1'b0;
        end else if (reload) begin
          bar_q[g] <= 1'b0;
          bar_stale_q[g] <= 1'b0;
        end else if (drop_here) begin
          bar_q[g] <= 1'b1;
          if (drop_newer) bar_stale_q[g] <= 1'b0;
        end else if (bar_q[g] && bar_lift) begin
          bar_q[g] <= 1'b0;
        end else if (bar_q[g] && bar_age[AK_CN_W-1]) begin
          bar_stale_q[g] <= 1'b1;
        end
      end

      always @(posedge ak_clk) begin
        if (!reload && drop_here && drop_newer) bar_cn_q[g*AK_CN_W+:AK_CN_W] <= drop_cn;
      end

      assign busy_terms[g] = ak_cfg_link_enable[g] &&
          ak_rx_fill[g*FILL_W+:FILL_W] > ak_cfg_mrg_busy;
    end
  endgenerate

  // Find how far the oldest pointer is behind the last tick sent, in two stages
  // The progress is sent no further back than FLOOR, a crossing that every window has closed, and
  // no further forward than the last tick sent, so the writer's 12-bit compares hold.
  function automatic [4:0] farther(input [4:0] a, input [4:0] b);
    farther = a > b ? a : b;
  endfunction

  integer group;
  reg [4:0] group_behind[0:GROUPS-1];
  always @* begin
    for (group = 0; group < GROUPS; group = group + 1)
    group_behind[group] = farther(
        farther(behind[(4*group)*5+:5], behind[(4*group+1)*5+:5]),
        farther(behind[(4*group+2)*5+:5], behind[(4*group+3)*5+:5])
    );
  end

  wire [4:0] all_behind = farther(
      farther(farther(group_behind_s1[0+:5], group_behind_s1[5+:5]),
              farther(group_behind_s1[10+:5], group_behind_s1[15+:5])),
      {4'd0, cap_s1}
  );

  integer stage;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      group_behind_s1 <= {GROUPS * 5{1'b0}};
      last_tick_s1 <= {AK_CN_W{1'b0}};
      cap_s1 <= 1'b1;
      prog_s2 <= {AK_CN_W{1'b1}};
    end else begin
      for (stage = 0; stage < GROUPS; stage = stage + 1)
        group_behind_s1[stage*5+:5] <= group_behind[stage];
      last_tick_s1 <= sent_cn;
      cap_s1 <= !new_pending_q;
      prog_s2 <= last_tick_s1 - {{(AK_CN_W - 5) {1'b0}}, all_behind};
    end
  end

  assign prog_cand = prog_s2;
  assign prog_advance = (sent_cn - prog_cand) < (sent_cn - prog_q);
  assign prog_take = prog_advance && prog_window;

  // Send no progress for two cycles after a pointer reload
  // The two stages still hold the distances of before the reload. After a restart an old
  // pointer of crossing 0 would pass for an advance on the reloaded progress, and after an
  // enable the new link is missing from the stages. A reset counts as a reload.
  assign prog_window = beat_ready && prog_wait_q == 2'b00;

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
  // completion pointers have been reloaded. The new-run ticks are counted apart as well.
  assign tick_pending = tick_pending_q;
  assign tick_take = tick_pending && beat_ready && !token_turn_q;
  assign tick_old = old_pending_q;
  assign tick_step = tick_take && !tick_old;

  // Step the counts, adding the strobe and taking the head tick
  // The old ticks are those waiting at the marked strobe, and tick 0 comes after them.
  wire restart_strobe = restart_q && strobe_q;
  wire [COUNT_W-1:0] tick_count_up = tick_count_q + COUNT_ONE;
  wire [COUNT_W-1:0] tick_count_left = tick_take ? tick_count_q - COUNT_ONE : tick_count_q;
  assign tick_count_next = strobe_q ? (tick_take ? tick_count_q : tick_count_up) : tick_count_left;
  assign old_count_next = restart_strobe ? tick_count_left :
      tick_take && tick_old ? old_count_q - COUNT_ONE : old_count_q;
  wire [COUNT_W-1:0] new_count_up = new_count_q + COUNT_ONE;
  wire [COUNT_W-1:0] new_count_left = tick_step ? new_count_q - COUNT_ONE : new_count_q;
  assign new_count_next = restart_strobe ? COUNT_ONE :
      strobe_q ? (tick_step ? new_count_q : new_count_up) : new_count_left;

  // Keep the compares of the counts in registers, out of the beat selection
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tick_count_q <= {COUNT_W{1'b0}};
      tick_pending_q <= 1'b0;
      tick_last_q <= 1'b0;
      old_count_q <= {COUNT_W{1'b0}};
      old_pending_q <= 1'b0;
      old_last_q <= 1'b0;
      new_count_q <= {COUNT_W{1'b0}};
      new_pending_q <= 1'b0;
      new_far_q <= 1'b0;
    end else begin
      tick_count_q <= tick_count_next;
      tick_pending_q <= tick_count_next != {COUNT_W{1'b0}};
      tick_last_q <= tick_count_next == COUNT_ONE;
      old_count_q <= old_count_next;
      old_pending_q <= old_count_next != {COUNT_W{1'b0}};
      old_last_q <= old_count_next == COUNT_ONE;
      new_count_q <= new_count_next;
      new_pending_q <= new_count_next != {COUNT_W{1'b0}};
      new_far_q <= new_count_next >= COUNT_FAR;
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
  assign owed_pending = owed_q != {OWED_W{1'b0}};
  assign repeat_take = owed_pending && !tick_pending && beat_ready && !token_turn_q;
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

  // Let a cluster ride ahead of a waiting tick only when it is older than the tick
  // The head tick is one crossing newer than the last tick sent, and a tick half the crossing
  // range old is older than every item. Every cluster after a restart belongs to the new run,
  // so it waits behind the old ticks too.
  assign clu_before_tick = !new_far_q && clu_age >= new_count_q[AK_CN_W-1:0];
  assign clu_take = clu_valid_s2 && beat_ready && (!tick_pending || (clu_before_tick && !tick_old));

  // Give the next beat to a token that waited in a tick beat
  // Ticks that back up in a zone stall leave in every beat, and a token would otherwise hold its
  // link for the whole drain. Ticks and repeats are held in the token's beat, so a tick waits
  // one beat at most for each tick ahead of it.
  wire tick_out = tick_take || repeat_take;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) token_turn_q <= 1'b0;
    else if (beat_ready) token_turn_q <= tick_out && (|token_want);
  end

  // Form the beat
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
