// Merger unit testbench
module tb_ak_mrg;

  import ak_tb_pkg::ak_tb_random;
  import ak_tb_pkg::print_random;

  // verilator lint_off UNUSEDPARAM
  `include "ak_pdc_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int FILL_W = 7;
  localparam int LINKS = AK_LINKS;
  localparam int BEAT_W = AK_LBEAT_W;
  localparam logic [AK_CN_W-1:0] CN_MASK = '1;
  localparam int HALF_RANGE = 1 << (AK_CN_W - 1);
  // Head age limit of the merger (interface reference, Long stalls)
  localparam int HEAD_AGE_MAX = 1984;

  // Bounds that the merger's pipelining is allowed to use. Once a head has been at the front
  // of its link for SETTLE cycles, the clusters already granted ahead of it may still pass it.
  // Past AGE_EXACT crossings the merger orders heads a few cycles late, so it gets more slack.
  // A head of equal age may wait for 15 grants plus the same slack.
  localparam int SETTLE = 2;
  localparam int AGE_EXACT = 31;
  localparam int OVERTAKE_MAX = 4;
  localparam int OVERTAKE_LATE_MAX = 16;
  // After a hold with traffic on every link, every link's head is past the exact ages at once
  localparam int OVERTAKE_HOLD_MAX = 32;
  localparam int FAIR_MAX = 15 + OVERTAKE_MAX;
  // A claim that became due this many cycles before a strobe must show in that tick's mask
  localparam int LIVE_DELAY = 4;
  localparam int ENABLE_SETTLE = 200;
  // Cycles from a link beat's acceptance to its cluster at the output: queue, head, grant
  // register and output slice. Once the beat ahead has left, the next head needs one more
  // cycle behind a cluster, two behind a token and three behind a frame end, which holds
  // the head while a cluster of its own link is in the grant register.
  localparam int ACCEPT_LATENCY = 4;
  localparam int AFTER_CLUSTER = 1;
  localparam int AFTER_TOKEN = 2;
  localparam int AFTER_FRAME_END = 3;
  // Cycles after the last beat has left the model before the merger must report idle
  localparam int IDLE_LATENCY = 8;
  // Cycles for the oldest-crossing tree and the eligibility registers to see a head
  localparam int TREE_SETTLE = 6;
  // At most one grant in this many passes an older head when heads past the exact ages compete
  localparam int TREE_PASS_RATIO = 8;
  // Ticks that may be strobed or in the output slice when a token leaves after every tick
  localparam int TOKEN_EARLY = 4;
  // The progress runs two cycles behind the last tick and no further back than the crossing
  // that every window has closed
  localparam int PROG_BACK_MAX = AK_WINDOW_MAX + 1 + 2;

  // Test case configuration
  string case_name;
  int seed;
  int period;
  int window;
  int hot_link;
  real link_rate;
  real hot_factor;
  int bp_pct;
  int err_pct;
  int loss_pct;
  int stall_link;
  int hold_cycles;
  int hold_every;
  int long_hold_from;
  int long_hold_len;
  bit hold_traffic;
  int bar_link;
  logic [LINKS-1:0] cluster_links;
  int stall_from;
  int stall_len;
  int stall_link2;
  int stall_len2;
  bit toggle_enable;
  int restarts;
  bit restart_stall;
  bit zero_stops;
  int resets;
  int drain_reset_delay;
  bit throughput;
  bit fe_strobe;
  bit rand_init;
  bit mixed;
  bit idle_case;
  bit window_writes;
  bit token_flood;
  int run_crossings;
  int watchdog;
  bit verbose;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [LINKS-1:0] lb_valid;
  wire [LINKS-1:0] lb_ready;
  logic [LINKS*BEAT_W-1:0] lb_data;
  logic strobe;
  logic [AK_CN_W-1:0] cn;
  logic [AK_WINDOW_W-1:0] cfg_window;
  logic [LINKS-1:0] cfg_enable;
  logic restart;
  logic hold;
  wire mrg_idle;
  logic [LINKS*FILL_W-1:0] rx_fill;
  logic [FILL_W-1:0] cfg_busy;
  wire mrg_busy;
  wire mrg_valid;
  logic mrg_ready;
  wire mrg_clu_valid;
  wire [AK_CLU_W-1:0] mrg_clu;
  wire mrg_tick_valid;
  wire [AK_CN_W-1:0] mrg_tick_cn;
  wire [LINKS-1:0] mrg_tick_mask;
  wire mrg_tick_restart;
  wire mrg_prog_valid;
  wire [AK_CN_W-1:0] mrg_prog_cn;
  wire mrg_tok_valid;
  wire [AK_TOK_W-1:0] mrg_tok;
  wire mrg_drop;

  ak_mrg u_dut (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_lb_valid(lb_valid),
      .ak_lb_ready(lb_ready),
      .ak_lb_data(lb_data),
      .ak_strobe(strobe),
      .ak_cn(cn),
      .ak_cfg_window(cfg_window),
      .ak_cfg_link_enable(cfg_enable),
      .ak_resync_restart(restart),
      .ak_resync_hold(hold),
      .ak_rx_fill(rx_fill),
      .ak_cfg_mrg_busy(cfg_busy),
      .ak_mrg_busy(mrg_busy),
      .ak_mrg_valid(mrg_valid),
      .ak_mrg_ready(mrg_ready),
      .ak_mrg_clu_valid(mrg_clu_valid),
      .ak_mrg_clu(mrg_clu),
      .ak_mrg_tick_valid(mrg_tick_valid),
      .ak_mrg_tick_cn(mrg_tick_cn),
      .ak_mrg_tick_mask(mrg_tick_mask),
      .ak_mrg_tick_restart(mrg_tick_restart),
      .ak_mrg_prog_valid(mrg_prog_valid),
      .ak_mrg_prog_cn(mrg_prog_cn),
      .ak_mrg_tok_valid(mrg_tok_valid),
      .ak_mrg_tok(mrg_tok),
      .ak_mrg_drop(mrg_drop),
      .ak_mrg_idle(mrg_idle)
  );

  always #5 clk = ~clk;

  // Model records
  // Crossings are numbered from the start without wrapping (see number), so that the model stays
  // exact however long ticks wait. An item takes the number of its crossing when it is accepted.
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [31:0] cycle;
    longint number;
    longint order;
  } item_t;

  typedef struct packed {
    logic [AK_CN_W-1:0] crossing;
    longint number;
    logic [31:0] cycle;
    logic [31:0] stalls;
    logic [31:0] strobe;
    logic [31:0] ahead;
    logic [31:0] token_beats;
    logic [LINKS-1:0] must_clear;
    logic restart;
  } tick_t;

  typedef struct packed {
    longint number;
    logic [31:0] due;
  } claim_t;

  // Upstream of each link: beats scheduled by the frame generator, then presented one by one
  item_t sched[LINKS][$];
  item_t upstream[LINKS][$];
  // Beats accepted by the merger and not yet resolved at its output
  item_t inq[LINKS][$];
  // Expected ticks, oldest first
  tick_t ticks[$];
  // Claims that will show in the pointer after their due cycle
  claim_t pending_claims[LINKS][$];

  longint upper[LINKS];
  longint lower[LINKS];
  // Links whose frame ends behind a dropped item, in link order after bar_order, wait until the
  // tick of bar_until has gone out
  bit barred[LINKS];
  longint bar_until[LINKS];
  longint bar_order[LINKS];
  longint accepted[LINKS];
  logic [AK_CN_W-1:0] gen_claim[LINKS];
  int gen_lost[LINKS];
  bit gen_pending[LINKS];
  logic [31:0] fe_free[LINKS];
  logic [31:0] front_since[LINKS];
  int front_delay[LINKS];
  int overtakes[LINKS];
  int equal_waits[LINKS];
  logic [31:0] enable_change[LINKS];
  logic [31:0] last_release[LINKS];
  logic [AK_CN_W-1:0] last_prog;
  longint last_prog_number;
  longint last_claim_prog;
  bit prog_seen;
  longint cn_number;

  longint cycle;
  int strobe_count;
  int period_count;
  int stall_count;
  int restart_pending;
  int stop_strobe;
  longint restart_release;
  bit generate_on;
  bit in_reset;
  bit busy_prev;
  bit rst_prev;

  // Statistics and check counters
  longint n_in_clusters;
  longint n_out_clusters;
  longint n_out_tokens;
  longint n_ticks;
  int n_window_writes;
  int n_repeats;
  int repeats_owed;
  longint window_write_cycle;
  logic [AK_CN_W-1:0] last_out_tick;
  bit out_tick_seen;
  longint last_tick_number;
  bit run_ticked;
  longint n_drop_events;
  longint n_dropped_clusters;
  longint n_dropped_others;
  longint n_bar_releases;
  longint n_tokens_early;
  longint n_token_beats;
  int max_token_turns;
  longint flood_cycles;
  longint flood_tokens;
  longint flood_ticks;
  longint n_held_masks;
  longint n_tree_grants;
  longint n_tree_passes;
  logic [BEAT_W-1:0] head_seen[LINKS];
  int head_steady[LINKS];
  int popped_age[TREE_SETTLE];
  longint n_progress;
  longint n_older_checks;
  longint n_equal_checks;
  int max_overtake;
  int max_equal_wait;
  longint n_mask_set;
  longint n_mask_clear;
  longint n_mask_forced;
  longint n_range_moves;
  int n_restarts;
  int n_restart_ticks;
  int n_restart_meets;
  int n_zero_restarts;
  int n_resets;
  int n_drain_resets;
  bit drain_release_strobe;
  int drain_reset_beats;
  int n_enable_rises;
  int max_tick_delay;
  int max_ticks_waiting;
  longint n_far_ticks;
  longint tp_window;
  longint tp_clusters;
  longint n_fe_clear;
  longint n_fe_set;
  longint n_busy_checks;
  longint mixed_cycles;
  longint mixed_waiting;
  longint mixed_granted;
  longint n_idle_seen;
  int quiet_cycles;
  bit hold_prev;

  function automatic logic [AK_CN_W-1:0] age(input logic [AK_CN_W-1:0] crossing);
    return cn - crossing;
  endfunction

  // Number a crossing younger than half the range, and name the crossing of a number
  function automatic longint number(input logic [AK_CN_W-1:0] crossing);
    return cn_number - longint'(age(crossing));
  endfunction

  function automatic logic [AK_CN_W-1:0] crossing_of(input longint n);
    return AK_CN_W'(longint'(cn) - (cn_number - n));
  endfunction

  function automatic longint newer(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  function automatic bit reached(input longint pointer, input longint crossing);
    return pointer >= crossing;
  endfunction

  // Number of the crossing that a beat is ordered by: the last of a range token, else the first
  function automatic logic [AK_CN_W-1:0] beat_cn(input logic [BEAT_W-1:0] beat);
    return beat[AK_LBEAT_TYPE_LSB+:2] == AK_LBEAT_RANGE ? beat[AK_TOK_LAST_LSB+:AK_CN_W] :
        beat[AK_TOK_FIRST_LSB+:AK_CN_W];
  endfunction

  function automatic logic [1:0] beat_type(input logic [BEAT_W-1:0] beat);
    return beat[AK_LBEAT_TYPE_LSB+:2];
  endfunction

  // Random sources: frames, resets and enable toggles, fill levels, output ready and the configuration
  ak_tb_random frame_random = new("frames");
  ak_tb_random event_random = new("events");
  ak_tb_random fill_random = new("fill");
  ak_tb_random ready_random = new("ready");
  ak_tb_random test_random = new("test");

  task automatic fail(input string reason);
    print_random();
    $display("TEST FAILED: %s (cycle %0d, crossing %0d)", reason, cycle, cn);
    $fatal(1, reason);
  endtask

  // Beat builders
  function automatic logic [BEAT_W-1:0] make_cluster(input int link,
                                                     input logic [AK_CN_W-1:0] crossing);
    logic [BEAT_W-1:0] beat;
    beat = frame_random.next64();
    beat[AK_LBEAT_TYPE_LSB+:2] = AK_LBEAT_CLUSTER;
    beat[AK_CLU_CN_LSB+:AK_CN_W] = crossing;
    beat[AK_CLU_LINK_LSB+:AK_LINK_W] = link[AK_LINK_W-1:0];
    return beat;
  endfunction

  function automatic logic [BEAT_W-1:0] make_token(
      input logic [1:0] kind, input int link, input logic [AK_CN_W-1:0] first,
      input logic [AK_CN_W-1:0] last, input logic [15:0] cause);
    logic [BEAT_W-1:0] beat;
    beat = '0;
    beat[AK_LBEAT_TYPE_LSB+:2] = kind;
    beat[AK_TOK_FIRST_LSB+:AK_CN_W] = first;
    beat[AK_TOK_LAST_LSB+:AK_CN_W] = last;
    beat[AK_TOK_CAUSE_LSB+:16] = kind == AK_LBEAT_FRAME_END ? 16'h0 : cause;
    beat[AK_TOK_LINK_LSB+:AK_LINK_W] = link[AK_LINK_W-1:0];
    return beat;
  endfunction

  function automatic int poisson_count(input real mean);
    real limit;
    real product;
    int  count;
    limit   = $exp(-mean);
    product = 1.0;
    count   = -1;
    do begin
      count++;
      product = product * (frame_random.draw(1000001) / 1000000.0);
    end while (product > limit && count < 62);
    return count;
  endfunction

  // Frames around a long output hold carry no cluster unless the case holds traffic. Until the
  // ticks have drained, only link 0 sends clusters, which must wait behind the ticks older than
  // themselves, so the other links' heads are not overtaken past the oldest-first bound.
  localparam int HOLD_MARGIN = 20;

  function automatic bit in_long_hold(input int margin);
    return long_hold_len != 0 && strobe_count >= long_hold_from - margin &&
        strobe_count < long_hold_from + long_hold_len;
  endfunction

  // Schedule the frame of crossing n on one link, like the parser would send it
  task automatic schedule_frame(input int link, input logic [AK_CN_W-1:0] n, input longint due);
    int clusters;
    real mean;
    item_t item;
    if (age(n) >= age(gen_claim[link])) return;
    item.cycle = due > last_release[link] ? 32'(due) : last_release[link];
    last_release[link] = item.cycle;
    mean = link == hot_link ? link_rate * hot_factor : link_rate;
    if (throughput) clusters = upstream[link].size() + sched[link].size() > 24 ? 0 : 5;
    else if (fe_strobe && link == 5) clusters = 1;
    else clusters = poisson_count(mean);
    if (!hold_traffic && (in_long_hold(HOLD_MARGIN) ||
        (link != 0 && long_hold_len != 0 && ticks.size() > 8)))
      clusters = 0;
    if (bar_link >= 0) clusters = link == bar_link && strobe_count == long_hold_from + 2 ? 1 : 0;
    if (!cluster_links[link]) clusters = 0;

    // Lose frames: an error token on the expected crossing, a range token at the next good marker
    if (gen_lost[link] > 0) begin
      gen_lost[link]--;
      return;
    end
    if (loss_pct != 0 && frame_random.draw(100) < loss_pct) begin
      gen_lost[link] = frame_random.draw(3);
      gen_pending[link] = 1;
      item.data = make_token(
          AK_LBEAT_ERROR,
          link,
          gen_claim[link] + 1'b1,
          gen_claim[link] + 1'b1,
          16'h1 << frame_random.draw(3)
      );
      sched[link].push_back(item);
      return;
    end

    for (int i = 0; i < clusters; i++) begin
      logic [AK_CN_W-1:0] crossing;
      crossing = n;
      if (frame_random.draw(4) == 0 && age(gen_claim[link]) > age(n) + 1) crossing = n - 1'b1;
      item.data = make_cluster(link, crossing);
      sched[link].push_back(item);
      if (err_pct != 0 && frame_random.draw(100) < err_pct) begin
        item.data =
            make_token(AK_LBEAT_ERROR, link, gen_claim[link] + 1'b1, gen_claim[link] + 1'b1, 16'h8);
        sched[link].push_back(item);
      end
    end
    if (gen_pending[link] && age(gen_claim[link] + 1'b1) > age(n)) begin
      item.data = make_token(AK_LBEAT_RANGE, link, gen_claim[link] + 1'b1, n - 1'b1, 16'h3);
      sched[link].push_back(item);
    end
    gen_pending[link] = 0;
    item.data = make_token(AK_LBEAT_FRAME_END, link, n, n, 16'h0);
    sched[link].push_back(item);
    gen_claim[link] = n;
  endtask

  // Forget everything that a reset clears, upstream included
  task automatic model_reset();
    for (int l = 0; l < LINKS; l++) begin
      sched[l].delete();
      upstream[l].delete();
      inq[l].delete();
      pending_claims[l].delete();
      overtakes[l] = 0;
      equal_waits[l] = 0;
      fe_free[l] = 0;
      last_release[l] = 0;
      gen_lost[l] = 0;
      gen_pending[l] = 0;
    end
    ticks.delete();
    prog_seen = 0;
    for (int l = 0; l < LINKS; l++) barred[l] = 0;
  endtask

  // Set a link's pointer bounds to the crossing before the one the merger sees next
  task automatic reload(input int link, input logic [AK_CN_W-1:0] next_cn,
                        input longint next_number);
    upper[link] = next_number - 1;
    lower[link] = next_number - 1;
    barred[link] = 0;
    pending_claims[link].delete();
    gen_claim[link] = next_cn - 1'b1;
    gen_pending[link] = 0;
    gen_lost[link] = 0;
  endtask

  // Resolve frame ends that reached the front of a link, one per cycle for the lower bound
  // A frame end behind a dropped item waits until the tick that closes the dropped crossing.
  task automatic settle(input int link);
    while (inq[link].size() != 0 && !(barred[link] && inq[link][0].order > bar_order[link]) &&
        beat_type(inq[link][0].data) == AK_LBEAT_FRAME_END) begin
      claim_t claim;
      claim.number = inq[link][0].number;
      fe_free[link] = (fe_free[link] > cycle ? fe_free[link] : 32'(cycle)) + 1;
      claim.due = fe_free[link];
      upper[link] = newer(upper[link], claim.number);
      pending_claims[link].push_back(claim);
      void'(inq[link].pop_front());
      front_since[link] = 32'(cycle);
      front_delay[link] = AFTER_FRAME_END;
    end
  endtask

  // Check a cluster against the heads that it overtook
  task automatic check_order(input int link, input logic [AK_CN_W-1:0] crossing);
    for (int j = 0; j < LINKS; j++) begin
      if (j == link || inq[j].size() == 0) continue;
      if (beat_type(inq[j][0].data) != AK_LBEAT_CLUSTER) continue;
      if (cycle - front_since[j] < SETTLE) continue;
      if (age(inq[j][0].data[AK_CLU_CN_LSB+:AK_CN_W]) > age(crossing)) begin
        overtakes[j]++;
        n_older_checks++;
        if (overtakes[j] > max_overtake) max_overtake = overtakes[j];
        if (overtakes[j] > (age(
                inq[j][0].data[AK_CLU_CN_LSB+:AK_CN_W]
            ) > AGE_EXACT ? (hold_traffic ? OVERTAKE_HOLD_MAX : OVERTAKE_LATE_MAX) : OVERTAKE_MAX))
          fail($sformatf(
               "link %0d head of crossing %0d overtaken %0d times by younger clusters",
               j,
               inq[j][0].data[AK_CLU_CN_LSB+:AK_CN_W],
               overtakes[j]
               ));
      end else if (age(inq[j][0].data[AK_CLU_CN_LSB+:AK_CN_W]) == age(crossing)) begin
        equal_waits[j]++;
        n_equal_checks++;
        if (equal_waits[j] > max_equal_wait) max_equal_wait = equal_waits[j];
        if (equal_waits[j] > FAIR_MAX)
          fail($sformatf("link %0d waited %0d grants among heads of equal age", j, equal_waits[j]));
      end
    end
  endtask

  // Output side of the model, in beat order: cluster, token, progress, tick
  task automatic take_output();
    int link;
    if (mrg_tok_valid && mrg_tick_valid)
      fail($sformatf("token of link %0d in the beat of tick %0d", mrg_tok[AK_TOK_LINK_LSB+:AK_LINK_W],
                     mrg_tick_cn));
    if (mrg_tok_valid) n_token_beats++;
    if (mrg_clu_valid) begin
      logic [BEAT_W-1:0] expect_beat;
      link = mrg_clu[AK_CLU_LINK_LSB+:AK_LINK_W];
      settle(link);
      if (inq[link].size() == 0) fail($sformatf("unexpected cluster on link %0d", link));
      expect_beat = inq[link][0].data;
      if (beat_type(expect_beat) != AK_LBEAT_CLUSTER)
        fail($sformatf("cluster on link %0d ahead of a token of its link", link));
      if (mrg_clu !== expect_beat[AK_CLU_W-1:0])
        fail($sformatf(
             "cluster on link %0d is %h, expected %h", link, mrg_clu, expect_beat[AK_CLU_W-1:0]));
      if (ticks.size() != 0 && inq[link][0].number >= ticks[0].number)
        fail($sformatf("cluster of crossing %0d ahead of its tick",
                       mrg_clu[AK_CLU_CN_LSB+:AK_CN_W]));
      // A crossing number names one crossing only within half the range of the last tick
      if (run_ticked && last_tick_number - inq[link][0].number >= HALF_RANGE)
        fail($sformatf(
             "cluster of crossing %0d on link %0d leaves %0d crossings behind the last tick %0d",
             mrg_clu[AK_CLU_CN_LSB+:AK_CN_W],
             link,
             last_tick_number - inq[link][0].number,
             last_out_tick
             ));
      if (prog_seen && cfg_enable[link] && cycle - enable_change[link] > ENABLE_SETTLE && reached(
              last_claim_prog, inq[link][0].number
          ))
        fail($sformatf(
             "cluster of crossing %0d on link %0d behind progress %0d",
             mrg_clu[AK_CLU_CN_LSB+:AK_CN_W],
             link,
             crossing_of(last_claim_prog)
             ));
      if (verbose)
        $display(
            "[tb] %0d out link %0d crossing %0d (age %0d)",
            cycle,
            link,
            mrg_clu[AK_CLU_CN_LSB+:AK_CN_W],
            age(
                mrg_clu[AK_CLU_CN_LSB+:AK_CN_W]
            )
        );
      check_order(link, mrg_clu[AK_CLU_CN_LSB+:AK_CN_W]);
      void'(inq[link].pop_front());
      front_since[link] = 32'(cycle);
      front_delay[link] = AFTER_CLUSTER;
      overtakes[link]   = 0;
      equal_waits[link] = 0;
      settle(link);
      n_out_clusters++;
    end

    if (mrg_tok_valid) begin
      logic [BEAT_W-1:0] expect_beat;
      link = mrg_tok[AK_TOK_LINK_LSB+:AK_LINK_W];
      settle(link);
      if (inq[link].size() == 0) fail($sformatf("unexpected token on link %0d", link));
      expect_beat = inq[link][0].data;
      if (beat_type(expect_beat) == AK_LBEAT_CLUSTER)
        fail($sformatf("token on link %0d ahead of a cluster of its link", link));
      if (mrg_tok !== expect_beat[AK_TOK_W-1:0])
        fail($sformatf(
             "token on link %0d is %h, expected %h", link, mrg_tok, expect_beat[AK_TOK_W-1:0]));
      // A token goes out once the tick of its last crossing has, so it does not wait for younger
      // ticks
      if (run_ticked && inq[link][0].number > last_tick_number)
        fail($sformatf("token of crossing %0d on link %0d ahead of its tick",
                       expect_beat[AK_TOK_LAST_LSB+:AK_CN_W], link));
      if (ticks.size() > TOKEN_EARLY) n_tokens_early++;
      if (beat_type(expect_beat) == AK_LBEAT_RANGE) begin
        claim_t claim;
        if (barred[link] && inq[link][0].order > bar_order[link])
          fail($sformatf("range token on link %0d taken behind a dropped item", link));
        claim.number = inq[link][0].number;
        claim.due = 32'(cycle) + 1;
        if (claim.number > upper[link]) n_range_moves++;
        upper[link] = newer(upper[link], claim.number);
        pending_claims[link].push_back(claim);
      end
      void'(inq[link].pop_front());
      front_since[link] = 32'(cycle);
      front_delay[link] = AFTER_TOKEN;
      overtakes[link]   = 0;
      equal_waits[link] = 0;
      settle(link);
      n_out_tokens++;
    end

    // The progress lies no further back than PROG_BACK_MAX behind the last tick sent. A value
    // that some link has not reached names a crossing that every window has closed.
    if (mrg_prog_valid) begin
      logic [AK_CN_W-1:0] p;
      logic [AK_CN_W-1:0] back;
      longint pn;
      bit claims;
      p = mrg_prog_cn;
      back = last_out_tick - p;
      pn = run_ticked ? last_tick_number - longint'(back) : number(p);
      if (run_ticked && back > PROG_BACK_MAX)
        fail($sformatf("progress %0d is %0d behind the last tick %0d", p, back, last_out_tick));
      if (pn >= cn_number) fail($sformatf("progress %0d names the current crossing", p));
      if (prog_seen && pn <= last_prog_number)
        fail($sformatf("progress %0d does not advance from %0d", p, last_prog));
      claims = 1;
      for (int l = 0; l < LINKS; l++)
      if (cfg_enable[l] && cycle - enable_change[l] > ENABLE_SETTLE && !reached(upper[l], pn)) begin
        claims = 0;
        if (!run_ticked || last_tick_number - pn <= longint'(AK_WINDOW_MAX))
          fail($sformatf(
               "progress %0d ahead of link %0d, complete through %0d at most", p, l,
               crossing_of(upper[l])));
      end
      last_prog = p;
      last_prog_number = pn;
      if (claims) last_claim_prog = pn;
      prog_seen = 1;
      n_progress++;
    end

    // A window write owes one repeat of the last tick, which no strobe asked for
    if (mrg_tick_valid && repeats_owed > 0 && out_tick_seen && mrg_tick_cn == last_out_tick) begin
      if (mrg_tick_restart) fail($sformatf("repeated tick %0d carries the restart flag", mrg_tick_cn));
      repeats_owed--;
      n_repeats++;
    end else if (mrg_tick_valid) begin
      tick_t expected;
      longint closes;
      int delay;
      bit far;
      if (ticks.size() == 0) fail($sformatf("tick %0d without a strobe", mrg_tick_cn));
      expected = ticks.pop_front();
      if (mrg_tick_cn != expected.crossing)
        fail($sformatf("tick %0d of strobe %0d, expected %0d", mrg_tick_cn, expected.strobe,
                       expected.crossing));
      if (mrg_tick_restart !== expected.restart)
        fail($sformatf(
             "tick %0d has restart flag %0b, expected %0b", mrg_tick_cn, mrg_tick_restart,
             expected.restart));
      if (mrg_tick_restart) n_restart_ticks++;
      delay = int'(cycle - expected.cycle) - int'(stall_count - expected.stalls);
      // After a long hold the ticks leave one per beat, so each also waits for those ahead of it.
      // A token that waited in a tick beat takes the next one, which holds a tick by one beat for
      // each tick ahead of it at most.
      if (long_hold_len != 0) begin
        int turns;
        turns = int'(32'(n_token_beats) - expected.token_beats);
        if (turns > int'(expected.ahead)) turns = int'(expected.ahead);
        if (turns > max_token_turns) max_token_turns = turns;
        delay -= int'(expected.ahead) + turns;
      end
      far = strobe_count - int'(expected.strobe) + int'(cfg_window) + 1 >= HALF_RANGE;
      if (far) n_far_ticks++;
      if (expected.restart) run_ticked = 1;
      last_tick_number = expected.number;
      if (delay > max_tick_delay) max_tick_delay = delay;
      if (delay > AK_TICK_DELAY_MAX)
        fail($sformatf("tick %0d arrived %0d unstalled cycles after its strobe", mrg_tick_cn, delay
             ));
      closes = expected.number - longint'(cfg_window) - 1;
      last_out_tick = mrg_tick_cn;
      out_tick_seen = 1;
      for (int l = 0; l < LINKS; l++) begin
        bit steady;
        // A tick strobed before the last window write may carry the mask of the old window
        steady = enable_change[l] + 2 < expected.cycle
            && window_write_cycle + 2 < longint'(expected.cycle);
        if (!steady) continue;
        if (!cfg_enable[l]) begin
          if (mrg_tick_mask[l]) fail($sformatf("tick %0d marks disabled link %0d", mrg_tick_cn, l));
          continue;
        end
        if (!mrg_tick_mask[l] && !reached(upper[l], closes))
          fail($sformatf(
               "tick %0d declares link %0d complete through %0d, it is complete through %0d at most",
               mrg_tick_cn,
               l,
               crossing_of(closes),
               crossing_of(upper[l])
               ));
        if (mrg_tick_mask[l] && expected.must_clear[l])
          fail($sformatf(
               "tick %0d marks link %0d incomplete though it was complete through %0d",
               mrg_tick_cn,
               l,
               crossing_of(closes)
               ));
        if (mrg_tick_mask[l] && far) n_held_masks++;
        if (mrg_tick_mask[l]) n_mask_set++;
        else n_mask_clear++;
        if (expected.must_clear[l]) n_mask_forced++;
        if (fe_strobe && l == 5) begin
          if (mrg_tick_mask[l]) n_fe_set++;
          else n_fe_clear++;
        end
      end
      n_ticks++;

      // Release the frame ends behind a drop once the tick that closes it under any window is out
      for (int l = 0; l < LINKS; l++) begin
        if (barred[l] && run_ticked && last_tick_number >= bar_until[l]) begin
          barred[l] = 0;
          if (inq[l].size() != 0 && beat_type(inq[l][0].data) == AK_LBEAT_FRAME_END &&
              inq[l][0].order > bar_order[l])
            n_bar_releases++;
          settle(l);
        end
      end
    end
  endtask

  // Follow the merger's drops at the age limit, before the output of the cycle is taken
  // The dropped beat is found by its data, since clusters of its link may still be in the output
  // slice ahead of it. It must have reached the age limit.
  task automatic drop_item(input int link, input logic [BEAT_W-1:0] data, input bit cluster);
    int found;
    found = -1;
    foreach (inq[link][i]) begin
      if (found < 0 && (cluster ? inq[link][i].data[AK_CLU_W-1:0] == data[AK_CLU_W-1:0] :
                        inq[link][i].data == data))
        found = i;
    end
    if (found < 0) fail($sformatf("link %0d dropped a beat it does not hold", link));
    if (cn_number - inq[link][found].number < HEAD_AGE_MAX)
      fail($sformatf("link %0d dropped a beat of crossing %0d at age %0d", link,
                     beat_cn(inq[link][found].data), cn_number - inq[link][found].number));
    if (beat_type(inq[link][found].data) == AK_LBEAT_CLUSTER) n_dropped_clusters++;
    else n_dropped_others++;
    if (!barred[link] || inq[link][found].number + longint'(AK_WINDOW_MAX) + 1 > bar_until[link])
      bar_until[link] = inq[link][found].number + longint'(AK_WINDOW_MAX) + 1;
    barred[link] = !(run_ticked && last_tick_number >= bar_until[link]);
    if (inq[link][found].order > bar_order[link]) bar_order[link] = inq[link][found].order;
    if (verbose)
      $display("[tb] %0d link %0d dropped crossing %0d, bar until %0d", cycle, link,
               beat_cn(inq[link][found].data), crossing_of(bar_until[link]));
    inq[link].delete(found);
    front_since[link] = 32'(cycle);
    front_delay[link] = AFTER_CLUSTER;
    overtakes[link] = 0;
    equal_waits[link] = 0;
  endtask

  task automatic take_drops();
    if (mrg_drop) n_drop_events++;
    if (u_dut.s2_drop) drop_item(int'(u_dut.clu_link_s2), {2'b00, u_dut.clu_s2}, 1);
    for (int l = 0; l < LINKS; l++)
    if (u_dut.head_drop[l])
      drop_item(l, u_dut.head_data[l*BEAT_W+:BEAT_W],
                u_dut.head_data[l*BEAT_W+AK_LBEAT_TYPE_LSB+:2] == AK_LBEAT_CLUSTER);
  endtask

  // Order heads past the exact ages by the oldest-crossing tree once it has seen them
  // A cluster head that has stood for TREE_SETTLE cycles and is more than LEVELS - 1 crossings
  // old is never passed by a grant of a younger head, unless an older head left in those cycles
  // and the tree may still name it.
  task automatic check_tree();
    int popped;
    int left;
    left = 0;
    for (int i = 0; i < TREE_SETTLE; i++) if (popped_age[i] > left) left = popped_age[i];
    popped = 0;
    for (int l = 0; l < LINKS; l++)
    if (u_dut.head_pop[l] && u_dut.head_cluster[l] &&
        int'(u_dut.head_age[l*AK_CN_W+:AK_CN_W]) > popped)
      popped = int'(u_dut.head_age[l*AK_CN_W+:AK_CN_W]);
    for (int i = TREE_SETTLE - 1; i > 0; i--) popped_age[i] = popped_age[i-1];
    popped_age[0] = popped;
    for (int l = 0; l < LINKS; l++) begin
      logic [BEAT_W-1:0] data;
      data = u_dut.head_data[l*BEAT_W+:BEAT_W];
      head_steady[l] = u_dut.head_valid[l] && data == head_seen[l] ? head_steady[l] + 1 : 0;
      head_seen[l] = data;
    end
    for (int l = 0; l < LINKS; l++) begin
      int granted;
      bit passed;
      passed = 0;
      if (!u_dut.grant[l]) continue;
      granted = int'(u_dut.head_age[l*AK_CN_W+:AK_CN_W]);
      for (int j = 0; j < LINKS; j++) begin
        int other;
        other = int'(u_dut.head_age[j*AK_CN_W+:AK_CN_W]);
        if (j != l && u_dut.head_cluster[j] && other > granted && other >= AGE_EXACT &&
            granted >= AGE_EXACT && !passed)
          passed = 1;
        if (j != l && u_dut.head_cluster[j] && head_steady[j] >= TREE_SETTLE && other > granted &&
            other >= AGE_EXACT && left < other) begin
          fail($sformatf("grant of link %0d at age %0d passes link %0d's head of age %0d", l,
                         granted, j, other));
        end
      end
      if (granted >= AGE_EXACT) n_tree_grants++;
      if (passed) n_tree_passes++;
    end
  endtask

  // Fill every cycle in which a cluster waits that no tick holds back
  task automatic check_grant();
    bit waiting;
    waiting = 0;
    for (int l = 0; l < LINKS; l++) begin
      logic [AK_CN_W-1:0] crossing;
      bit blocked;
      settle(l);
      if (inq[l].size() == 0 || beat_type(inq[l][0].data) != AK_LBEAT_CLUSTER) continue;
      crossing = inq[l][0].data[AK_CLU_CN_LSB+:AK_CN_W];
      if (cycle < inq[l][0].cycle + ACCEPT_LATENCY || cycle < front_since[l] + 32'(front_delay[l])) continue;
      blocked = 0;
      foreach (ticks[i]) if (age(crossing) <= age(ticks[i].crossing)) blocked = 1;
      if (!blocked) waiting = 1;
    end
    mixed_cycles++;
    if (waiting && mrg_ready) begin
      mixed_waiting++;
      if (mrg_valid && mrg_clu_valid) mixed_granted++;
      else
        fail($sformatf("no cluster at the output while one waits (%0d of %0d filled)", mixed_granted,
                       mixed_waiting));
    end
  endtask

  // Idle only in the hold with no beat inside, and idle soon after the last beat has left
  task automatic check_idle();
    bit quiet;
    if (mrg_idle) begin
      if (!hold && !hold_prev) fail("idle outside the resync hold");
      for (int l = 0; l < LINKS; l++) begin
        settle(l);
        if (inq[l].size() != 0) fail($sformatf("idle with %0d beats of link %0d inside", inq[l].size(), l));
      end
      n_idle_seen++;
    end
    if (!idle_case) return;
    quiet = hold && hold_prev && lb_valid == '0 &&
        !(mrg_valid && (mrg_clu_valid || mrg_tok_valid || mrg_prog_valid));
    for (int l = 0; l < LINKS; l++) begin
      settle(l);
      if (inq[l].size() != 0 || upstream[l].size() != 0 || sched[l].size() != 0) quiet = 0;
    end
    quiet_cycles = quiet ? quiet_cycles + 1 : 0;
    if (quiet_cycles > IDLE_LATENCY && !mrg_idle)
      fail($sformatf("not idle %0d cycles after the last beat left in the hold", quiet_cycles));
    hold_prev = hold;
  endtask

  // Record a strobe and the claims its tick must reflect
  task automatic record_strobe(input logic [AK_CN_W-1:0] new_cn, input longint new_number,
                               input bit marked);
    tick_t entry;
    longint closes;
    entry.crossing = new_cn;
    entry.number = new_number;
    entry.restart = marked;
    entry.cycle = 32'(cycle);
    entry.stalls = 32'(stall_count);
    entry.strobe = 32'(strobe_count);
    entry.ahead = 32'(ticks.size());
    entry.token_beats = 32'(n_token_beats);
    if (ticks.size() > max_ticks_waiting) max_ticks_waiting = ticks.size();
    entry.must_clear = '0;
    closes = new_number - longint'(cfg_window) - 1;
    for (int l = 0; l < LINKS; l++) begin
      // Compare against the crossing the merger will see, one cycle on
      if (cfg_enable[l] && lower[l] >= closes) entry.must_clear[l] = 1'b1;
    end
    ticks.push_back(entry);
  endtask

  // Stop the front end for a resync at evenly spaced strobes, or just after the frames of crossing
  // 0 have been generated
  function automatic bit stop_due(input logic [AK_CN_W-1:0] next_cn);
    if (!zero_stops) return strobe_count == (n_restarts + 1) * (run_crossings / (restarts + 1));
    return strobe && !restart && next_cn == 1 && (n_restarts != 0 || strobe_count > 1 << AK_CN_W);
  endfunction

  // Read the configuration of the case
  task automatic configure();
    if (!$value$plusargs("case=%s", case_name)) case_name = "hot";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    period = 12;
    window = 8;
    hot_link = 3;
    link_rate = 9.0 / 16.0;
    hot_factor = 3.0;
    bp_pct = 0;
    err_pct = 0;
    loss_pct = 0;
    stall_link = -1;
    stall_from = 0;
    stall_len = 0;
    stall_link2 = -1;
    stall_len2 = 0;
    toggle_enable = 0;
    restarts = 0;
    restart_stall = 0;
    zero_stops = 0;
    resets = 0;
    drain_reset_delay = -1;
    throughput = 0;
    mixed = 0;
    idle_case = 0;
    window_writes = 0;
    token_flood = 0;
    n_window_writes = 0;
    n_repeats = 0;
    repeats_owed = 0;
    window_write_cycle = -1000;
    out_tick_seen = 0;
    fe_strobe = 0;
    rand_init = 0;
    run_crossings = 400;
    hold_cycles = 0;
    hold_every = 1;
    long_hold_from = 0;
    long_hold_len = 0;
    hold_traffic = 0;
    bar_link = -1;
    cluster_links = '1;
    case (case_name)
      "hot": ;
      "lag": begin
        stall_link = 9;
        stall_from = 40;
        stall_len = 25;
        bp_pct = 12;
        run_crossings = 300;
      end
      "old_order": begin
        // Two links lag by about 60 and 45 crossings, past the exact ages, and catch up together,
        // so the tree orders their heads. Only they send clusters, so each is alone in its group.
        stall_link = 9;
        stall_link2 = 2;
        cluster_links = 16'h0204;
        stall_from = 40;
        stall_len = 60;
        stall_len2 = 45;
        link_rate = 3.0;
        hot_link = -1;
        run_crossings = 300;
      end
      "backpressure": begin
        bp_pct  = 15;
        err_pct = 2;
      end
      "fe_strobe": begin
        fe_strobe = 1;
        window = 1;
        bp_pct = 5;
        link_rate = 0.3;
        hot_link = -1;
        run_crossings = 300;
      end
      "range": begin
        loss_pct = 8;
        err_pct  = 3;
        window   = 4;
        bp_pct   = 5;
      end
      "enable": begin
        toggle_enable = 1;
        err_pct = 2;
        bp_pct = 5;
        run_crossings = 500;
      end
      "tick_queue": begin
        period = 8;
        hold_cycles = 3 * period + 2;
        hold_every = 97;
        bp_pct = 5;
        link_rate = 0.25;
        hot_link = -1;
        run_crossings = 400;
      end
      "long_hold": begin
        // Hold the output for more strobes than the crossing range, then drain every tick
        period = 8;
        long_hold_from = 60;
        long_hold_len = 4200;
        bp_pct = 5;
        link_rate = 0.25;
        hot_link = -1;
        run_crossings = long_hold_from + long_hold_len + 800;
      end
      "resync": begin
        restarts = 3;
        run_crossings = 400;
      end
      "restart_zero": begin
        // Stop the front end right after the frames of crossing 0, once after the counter has
        // wrapped and once after the first restart, so every pointer of the old run stands at the
        // number of the new crossing 0 at each restart
        restarts = 2;
        zero_stops = 1;
        period = 8;
        link_rate = 0.4;
        hot_link = -1;
        bp_pct = 5;
        run_crossings = (1 << AK_CN_W) + 200;
      end
      "long_stall": begin
        // Hold the output for more than 65,535 strobes, then drain every tick
        period = 8;
        long_hold_from = 60;
        long_hold_len = 65600;
        bp_pct = 5;
        link_rate = 0.25;
        hot_link = -1;
        run_crossings = long_hold_from + long_hold_len + 12000;
      end
      "stall_hold": begin
        // Hold the output past half the crossing range with traffic on every link, so heads reach
        // the age limit and held pointers fall far behind the waiting ticks
        period = 8;
        window = 4;
        long_hold_from = 4;
        long_hold_len = 2600;
        hold_traffic = 1;
        link_rate = 0.15;
        hot_link = -1;
        run_crossings = long_hold_from + long_hold_len + 1500;
      end
      "stall_wrap": begin
        // As stall_hold, past the whole crossing range
        period = 8;
        window = 4;
        long_hold_from = 4;
        long_hold_len = 4300;
        hold_traffic = 1;
        link_rate = 0.15;
        hot_link = -1;
        run_crossings = long_hold_from + long_hold_len + 1500;
      end
      "fe_bar": begin
        // One cluster on link 6 at the start of a hold of 2,100 strobes, empty frames elsewhere:
        // the cluster and the frame ends behind it reach the age limit, and a later frame end
        // waits for the tick that closes the newest dropped crossing
        period = 8;
        window = 4;
        long_hold_from = 20;
        long_hold_len = 2100;
        hold_traffic = 1;
        bar_link = 6;
        hot_link = -1;
        run_crossings = long_hold_from + long_hold_len + 400;
      end
      "token_wait": begin
        // Error tokens among clusters through a hold of 300 strobes, so tokens meet waiting ticks
        period = 8;
        window = 4;
        long_hold_from = 50;
        long_hold_len = 300;
        hold_traffic = 1;
        link_rate = 0.3;
        err_pct = 5;
        hot_link = -1;
        run_crossings = long_hold_from + long_hold_len + 600;
      end
      "restart_stall": begin
        // Hold the output from four strobes before each mark to the frames of crossing 0, so old
        // ticks still wait when new-run clusters reach the merger
        restarts = 3;
        restart_stall = 1;
        run_crossings = 400;
      end
      "reset": begin
        resets = 3;
        bp_pct = 10;
        run_crossings = 400;
      end
      "reset_drain": begin
        // Two resets in traffic, then one a few cycles into the drain, released with a strobe and
        // with no frame after it
        resets = 2;
        drain_reset_delay = 5;
        bp_pct = 10;
        run_crossings = 400;
      end
      "rand_init": begin
        rand_init = 1;
        period = 8 + test_random.draw(57);
        window = 1 + test_random.draw(30);
        bp_pct = test_random.draw(21);
        err_pct = test_random.draw(6);
        loss_pct = test_random.draw(6);
        link_rate = (1.0 + test_random.draw(9)) / 16.0 * period / 12.0;
        run_crossings = 200;
      end
      "mixed": begin
        // Target load with bursts: frames of every link released within half a period
        mixed = 1;
        err_pct = 1;
        run_crossings = 2000;
      end
      "window": begin
        window_writes = 1;
        bp_pct = 10;
        run_crossings = 400;
      end
      "token_flood": begin
        // Keep an error token waiting on every link in every cycle, with window writes, so tokens
        // meet every strobe tick and every repeated tick
        token_flood = 1;
        window_writes = 1;
        link_rate = 0.4;
        hot_link = -1;
        run_crossings = 400;
      end
      "idle": begin
        idle_case = 1;
        bp_pct = 10;
        err_pct = 2;
        run_crossings = 300;
      end
      "throughput": begin
        // Five clusters a frame per link outrun the merger, so every input stays full of clusters
        throughput = 1;
        period = 64;
        hot_link = -1;
        run_crossings = 200;
      end
      default: begin
        $display("TEST FAILED: unknown case %s", case_name);
        $fatal(1, "unknown case");
      end
    endcase
    watchdog = (run_crossings + 60) * period * 4 + 20000;
    $display(
        "[tb] case %s seed %0d: period %0d, W %0d, hot link %0d, rate %0.3f, backpressure %0d%%",
        case_name, seed, period, window, hot_link, link_rate, bp_pct);
  endtask

  // Cycle loop: model the output, accept link beats, then drive the next inputs
  int drain_crossings;
  bit draining;
  longint drain_cycle;
  int reset_hold;
  int next_event;

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) fail("watchdog expired");

    if (!in_reset) begin
      if (mrg_valid && !mrg_ready) stall_count++;
      if (mixed && !draining) check_grant();
      take_drops();
      check_tree();
      if (mrg_valid && mrg_ready) take_output();
      check_idle();

      // Count releases that find an old tick and a new-run cluster waiting together
      if (restart_stall && cycle == restart_release && ticks.size() > 1 && !ticks[0].restart) begin
        bit cluster_waits;
        cluster_waits = 0;
        for (int l = 0; l < LINKS; l++)
        if (inq[l].size() != 0 && beat_type(inq[l][0].data) == AK_LBEAT_CLUSTER) cluster_waits = 1;
        if (cluster_waits) n_restart_meets++;
      end

      // Accept link beats
      for (int l = 0; l < LINKS; l++) begin
        if (lb_valid[l] && lb_ready[l]) begin
          item_t item;
          item.data  = lb_data[l*BEAT_W+:BEAT_W];
          item.cycle = 32'(cycle);
          item.number = number(beat_cn(item.data));
          item.order = accepted[l]++;
          if (inq[l].size() == 0) begin
            front_since[l] = 32'(cycle);
            front_delay[l] = 0;
          end
          inq[l].push_back(item);
          if (beat_type(item.data) == AK_LBEAT_CLUSTER) n_in_clusters++;
          void'(upstream[l].pop_front());
          settle(l);
        end
      end

      // Bring due claims into the lower bound
      for (int l = 0; l < LINKS; l++) begin
        while (pending_claims[l].size() != 0 && pending_claims[l][0].due + LIVE_DELAY <= cycle) begin
          lower[l] = newer(lower[l], pending_claims[l][0].number);
          void'(pending_claims[l].pop_front());
        end
      end

      // Check the busy flag against the fill levels one cycle back
      begin
        bit expect_busy;
        expect_busy = 0;
        for (int l = 0; l < LINKS; l++)
        if (cfg_enable[l] && rx_fill[l*FILL_W+:FILL_W] > cfg_busy) expect_busy = 1;
        if (rst_prev && mrg_busy !== busy_prev && mrg_busy !== expect_busy)
          fail($sformatf("busy flag %0d, expected %0d", mrg_busy, busy_prev));
        busy_prev = expect_busy;
        n_busy_checks++;
      end
    end

    rst_prev = rst_n && !in_reset;
    drive_inputs();
  end

  // Drive strobes, crossings, frames, link beats, enables, resets and output readiness
  task automatic drive_inputs();
    logic [AK_CN_W-1:0] next_cn;
    longint next_number;
    logic [LINKS-1:0] next_enable;
    bit next_strobe;
    bit next_restart;
    bit drain_reset_now;

    next_cn = cn;
    next_number = cn_number;
    next_enable = cfg_enable;
    next_strobe = 0;
    next_restart = 0;
    drain_reset_now = draining && n_drain_resets == 0 && drain_reset_delay >= 0 &&
        cycle == drain_cycle + drain_reset_delay;

    // Reset in mid-traffic
    if (in_reset) begin
      reset_hold--;
      if (reset_hold == 0) begin
        in_reset = 0;
        rst_n <= 1'b1;
        for (int l = 0; l < LINKS; l++) begin
          reload(l, cn, cn_number);
          enable_change[l] = 32'(cycle);
        end

        // Start from the progress that reset leaves in every unit, the crossing before the current
        // one. The merger sends progress only when it advances, so a reset with no frame after it
        // owes no progress beat. The release edge acts as the tick of the current crossing.
        last_prog = cn - 1'b1;
        last_prog_number = cn_number - 1;
        last_claim_prog = cn_number - 1;
        last_tick_number = cn_number;
        last_out_tick = cn;
        run_ticked = 1;
        prog_seen = 1;
        if (draining && strobe) drain_release_strobe = 1;
        $display("[tb] reset released at cycle %0d", cycle);
      end
    end else if ((resets != 0 && n_resets < resets && cycle == next_event) || drain_reset_now) begin
      if (draining) begin
        n_drain_resets++;
        drain_reset_beats = 0;
        for (int l = 0; l < LINKS; l++) begin
          drain_reset_beats += inq[l].size() + upstream[l].size() + sched[l].size();
        end
        $display("[tb] reset in the drain at cycle %0d, %0d beats in flight, progress %0d", cycle,
                 drain_reset_beats, last_prog);
      end
      in_reset = 1;

      // Release the directed reset in the cycle that samples the next strobe
      if (drain_reset_now) reset_hold = period - drain_reset_delay;
      else reset_hold = 3 + event_random.draw(6);
      rst_n <= 1'b0;
      model_reset();
      lb_valid <= '0;
      next_cn = 0;
      next_number = cn_number + 1;
      n_resets++;
      next_event = int'(cycle) + 1000 + event_random.draw(801);
      $display("[tb] reset asserted at cycle %0d with traffic in flight", cycle);
    end

    // The crossing moves in the cycle after a strobe, and holds in reset. A strobe sampled in the
    // release cycle, with the reset still low at the merger, is ignored as the block's crossing
    // counter ignores it, so the merger leaves reset at crossing 0.
    if (strobe && !in_reset && rst_n) begin
      next_cn = restart ? '0 : cn + 1'b1;
      next_number = cn_number + 1;
      if (restart) begin
        bit at_zero;
        at_zero = 1;
        for (int l = 0; l < LINKS; l++)
        if (cfg_enable[l] && crossing_of(upper[l]) != next_cn) at_zero = 0;
        if (at_zero) n_zero_restarts++;
        for (int l = 0; l < LINKS; l++) reload(l, next_cn, next_number);
        prog_seen = 0;
        run_ticked = 0;
      end
      record_strobe(next_cn, next_number, restart);
      strobe_count++;
      if (!draining && strobe_count >= run_crossings) begin
        draining = 1;
        drain_cycle = cycle;
        $display("[tb] stopping traffic after %0d strobes, draining", strobe_count);
      end
      if (draining) drain_crossings++;
      if (strobe_count % 50 == 0)
        $display(
            "[tb] strobe %0d: crossing %0d, clusters in %0d out %0d, ticks %0d, tokens %0d",
            strobe_count,
            next_cn,
            n_in_clusters,
            n_out_clusters,
            n_ticks,
            n_out_tokens
        );

      // Generate the frame of the crossing that has just ended
      if (!draining && generate_on) begin
        for (int l = 0; l < LINKS; l++) begin
          longint due;
          if (!cfg_enable[l]) continue;
          due = cycle + 1 + frame_random.draw(period / 2 + 1);
          if (fe_strobe && l == 5) begin
            // Send this frame late, around the strobe that closes it at the latest
            due = cycle + 1 + longint'(window) * period + (strobe_count % 13) - 6;
            if (due <= cycle) due = cycle + 1;
          end
          schedule_frame(l, next_cn - 1'b1, due);
        end
      end
    end

    // Strobe timing
    period_count++;
    if (period_count >= period) begin
      period_count = 0;
      next_strobe  = 1;
      if (restart_pending == 1) begin
        next_restart = 1;
        restart_pending = 0;
        n_restarts++;
        restart_release = cycle + 2 * period + period / 2 + 4;
        $display("[tb] resync restart at cycle %0d", cycle + 1);
      end
    end

    // Resync: stop the front end, drain, then restart at a marked strobe
    if (restarts != 0 && n_restarts < restarts && !draining && !in_reset) begin
      if (restart_pending == 0 && stop_due(next_cn)) begin
        restart_pending = 2;
        stop_strobe = strobe_count;
        generate_on = 0;
        $display("[tb] resync: front end stopped at strobe %0d, crossing %0d", strobe_count, next_cn);
      end else if (restart_pending == 2 && strobe_count >= stop_strobe + 15) begin
        restart_pending = 1;
      end
    end
    if (next_restart) generate_on = 1;

    // Idle case: hold the front end for ten strobes with generation stopped
    if (idle_case && !draining && !in_reset && next_strobe) begin
      if (strobe_count == 100 || strobe_count == 200) begin
        hold <= 1'b1;
        generate_on = 0;
        $display("[tb] hold raised at strobe %0d", strobe_count);
      end else if (strobe_count == 110 || strobe_count == 210) begin
        hold <= 1'b0;
        generate_on = 1;
        $display("[tb] hold dropped at strobe %0d, idle in %0d cycles so far", strobe_count, n_idle_seen);
      end
    end

    // Toggle link enables
    if (toggle_enable && !draining && !in_reset && cycle % 97 == 0) begin
      int l;
      l = event_random.draw(LINKS);
      next_enable[l] = !next_enable[l];
      enable_change[l] = 32'(cycle);
      if (next_enable[l]) begin
        reload(l, next_cn, next_number);
        n_enable_rises++;
      end else begin
        sched[l].delete();
        while (upstream[l].size() > 1) void'(upstream[l].pop_back());
        if (!lb_valid[l]) upstream[l].delete();
      end
    end

    // Release scheduled beats upstream
    for (int l = 0; l < LINKS; l++)
      while (sched[l].size() != 0 && sched[l][0].cycle <= cycle)
        upstream[l].push_back(sched[l].pop_front());

    // Offer an error token on every enabled link that has nothing else to send
    if (token_flood && !draining && !in_reset) begin
      for (int l = 0; l < LINKS; l++) begin
        item_t item;
        if (!next_enable[l] || upstream[l].size() != 0) continue;
        item.data = make_token(AK_LBEAT_ERROR, l, gen_claim[l], gen_claim[l], 16'h1);
        item.cycle = 32'(cycle);
        upstream[l].push_back(item);
      end
    end

    // Present link beats, holding each until it is taken
    for (int l = 0; l < LINKS; l++) begin
      bit stalled;
      bit taken;
      stalled = (l == stall_link && strobe_count >= stall_from && strobe_count < stall_from + stall_len)
          || (l == stall_link2 && strobe_count >= stall_from + stall_len - stall_len2 &&
              strobe_count < stall_from + stall_len);
      taken = lb_valid[l] && lb_ready[l];
      if (in_reset) begin
        lb_valid[l] <= 1'b0;
      end else if (!lb_valid[l] || taken) begin
        if (upstream[l].size() != 0 && !stalled) begin
          lb_valid[l] <= 1'b1;
          lb_data[l*BEAT_W+:BEAT_W] <= upstream[l][0].data;
        end else begin
          lb_valid[l] <= 1'b0;
        end
      end
    end

    // Fill levels for the busy flag
    if (cycle % 5 == 0) begin
      for (int l = 0; l < LINKS; l++) rx_fill[l*FILL_W+:FILL_W] <= 7'(fill_random.draw(65));
    end

    // Hold the output for longer than two strobe periods, so ticks queue up
    if (hold_cycles > 0 && (cycle % hold_every) < hold_cycles && !draining) mrg_ready <= 1'b0;
    else if (in_long_hold(0)) mrg_ready <= 1'b0;
    else if (restart_stall && (cycle < restart_release || (restart_pending != 0 &&
        strobe_count >= stop_strobe + 11)))
      mrg_ready <= 1'b0;
    else mrg_ready <= draining || (hold && idle_case) || ready_random.draw(100) >= bp_pct;
    // Write a new window now and then, which owes one repeated tick
    if (window_writes && !in_reset && !draining && cycle % 331 == 200) begin
      logic [AK_WINDOW_W-1:0] next_window;
      next_window = AK_WINDOW_W'(1 + test_random.draw(30));
      if (next_window == cfg_window) next_window = (cfg_window == 5'd30) ? 5'd1 : cfg_window + 1'b1;
      cfg_window <= next_window;
      repeats_owed++;
      n_window_writes++;
      window_write_cycle = cycle;
    end

    cn <= next_cn;
    cn_number <= next_number;
    strobe <= next_strobe;
    restart <= next_restart;
    cfg_enable <= next_enable;
  endtask

  // Token flood window: count the beats that carry a token and those that carry a tick
  always @(posedge clk) begin
    if (token_flood && !draining && strobe_count > 20 && rst_n) begin
      flood_cycles++;
      if (mrg_valid && mrg_ready && mrg_tok_valid) flood_tokens++;
      if (mrg_valid && mrg_ready && mrg_tick_valid) flood_ticks++;
    end
  end

  // Throughput window: every input full, output always ready
  always @(posedge clk) begin
    if (throughput && !draining && strobe_count > 20 && rst_n) begin
      tp_window++;
      if (mrg_valid && mrg_ready && mrg_clu_valid) tp_clusters++;
    end
  end

  initial begin
    configure();
    lb_valid = '0;
    lb_data = '0;
    strobe = 0;
    restart = 0;
    hold = 0;
    hold_prev = 0;
    quiet_cycles = 0;
    cn = rand_init ? 12'(test_random.next()) : '0;
    cfg_window = 5'(window);
    cfg_enable = rand_init ? 16'(test_random.next()) | 16'h0101 : '1;
    rx_fill = '0;
    cfg_busy = rand_init ? 7'(test_random.draw(65)) : AK_DEFAULT_MRG_BUSY;
    mrg_ready = 1;
    in_reset = 1;
    generate_on = 1;
    restart_pending = 0;
    restart_release = 0;
    n_restart_ticks = 0;
    n_restart_meets = 0;
    n_zero_restarts = 0;
    next_event = 1000 + test_random.draw(501);
    for (int l = 0; l < LINKS; l++) begin
      enable_change[l] = 0;
      gen_lost[l] = 0;
      front_since[l] = 0;
      front_delay[l] = 0;
    end
    model_reset();
    reset_hold = 4;
    #1 rst_n = 0;

    // Wait for the drain to finish
    wait (draining && drain_crossings >= window + 12);
    repeat (4 * period) @(posedge clk);

    $display("[tb] drained: clusters in %0d out %0d, tokens %0d, ticks %0d, progress %0d",
             n_in_clusters, n_out_clusters, n_out_tokens, n_ticks, n_progress);
    for (int l = 0; l < LINKS; l++) begin
      settle(l);
      if (inq[l].size() != 0 || upstream[l].size() != 0)
        fail($sformatf(
             "link %0d left %0d beats in the merger and %0d upstream, the first of type %0d, crossing %0d",
             l, inq[l].size(), upstream[l].size(),
             inq[l].size() != 0 ? beat_type(inq[l][0].data) : 2'd0,
             inq[l].size() != 0 ? beat_cn(inq[l][0].data) : 12'd0));
    end
    foreach (ticks[i])
    if (ticks[i].cycle + 20 < cycle) fail($sformatf("tick %0d never sent", ticks[i].crossing));
    if (n_out_clusters + n_dropped_clusters == 0 || n_ticks == 0) fail("no traffic was checked");

    // The final progress must name the oldest pointer over the enabled links, or the crossing
    // AK_WINDOW_MAX + 1 behind the last tick if that is newer
    begin
      longint expect_prog;
      bit any;
      any = 0;
      expect_prog = cn_number - 1;
      for (int l = 0; l < LINKS; l++) begin
        if (!cfg_enable[l]) continue;
        if (!any || upper[l] < expect_prog) expect_prog = upper[l];
        any = 1;
      end
      if (any) expect_prog = newer(expect_prog, last_tick_number - longint'(AK_WINDOW_MAX) - 1);
      if (!prog_seen || last_prog_number != expect_prog)
        fail($sformatf("final progress %0d, expected %0d", last_prog, crossing_of(expect_prog)));
    end

    // Every cluster dropped at the age limit is counted once
    $display("[tb] drops: %0d clusters and %0d other beats at the age limit, %0d counted, %0d frame ends released after their bar",
             n_dropped_clusters, n_dropped_others, n_drop_events, n_bar_releases);
    if (n_drop_events != n_dropped_clusters)
      fail($sformatf("%0d cluster drops counted, %0d clusters dropped", n_drop_events,
                     n_dropped_clusters));

    // Case-specific evidence that the case did what it is for
    $display("[tb] order checks: %0d older, %0d equal; worst overtake %0d, worst equal wait %0d",
             n_older_checks, n_equal_checks, max_overtake, max_equal_wait);
    $display("[tb] masks: %0d bits set, %0d clear, %0d forced clear; worst tick delay %0d",
             n_mask_set, n_mask_clear, n_mask_forced, max_tick_delay);
    if (n_mask_forced == 0 && !throughput) fail("no tick mask was checked for liveness");
    if (case_name == "throughput") begin
      $display("[tb] throughput: %0d clusters in %0d cycles", tp_clusters, tp_window);
      if (tp_window < 1000 || tp_clusters < tp_window)
        fail($sformatf(
             "throughput %0d clusters in %0d cycles, expected one per cycle", tp_clusters, tp_window
             ));
    end
    if (mixed) begin
      $display("[tb] mixed: %0d of %0d cycles had a cluster waiting, %0d of them filled, %0d clusters in %0d cycles",
               mixed_waiting, mixed_cycles, mixed_granted, n_out_clusters, cycle);
      if (mixed_waiting < 1000) fail("the mixed case rarely had a cluster waiting");
    end
    if (idle_case && n_idle_seen == 0) fail("the merger never reported idle in the hold");
    // Check that nearly every beat carries a tick or a token, so tokens met every tick
    if (token_flood) begin
      $display("[tb] token flood: %0d tokens and %0d ticks in %0d cycles, worst tick delay %0d",
               flood_tokens, flood_ticks, flood_cycles, max_tick_delay);
      if (flood_cycles < 1000 || flood_ticks == 0 ||
          (flood_tokens + flood_ticks) * 10 < flood_cycles * 9)
        fail($sformatf("%0d tokens and %0d ticks in %0d cycles, expected a tick or a token in nearly every beat",
                       flood_tokens, flood_ticks, flood_cycles));
    end
    if (case_name == "lag" && n_older_checks == 0) fail("the lagging link was never compared");
    if (case_name == "old_order") begin
      $display("[tb] old order: %0d grants of heads past the exact ages, %0d of them passing an older head",
               n_tree_grants, n_tree_passes);
      if (n_tree_grants == 0) fail("no head past the exact ages was granted");
      // The tree sees a new head a few cycles late, so a few grants pass an older head, and an
      // unordered grant would pass one in about every other grant
      if (n_tree_passes * TREE_PASS_RATIO > n_tree_grants)
        fail($sformatf("%0d of %0d grants past the exact ages passed an older head", n_tree_passes,
                       n_tree_grants));
    end
    if (long_hold_len != 0) begin
      $display("[tb] long hold: %0d ticks waiting at most, %0d ticks half the range old or more, %0d of their mask bits set, %0d tokens sent while ticks waited, %0d token beats ahead of a tick at most",
               max_ticks_waiting, n_far_ticks, n_held_masks, n_tokens_early, max_token_turns);
      if (!hold_traffic && (max_ticks_waiting <= 1 << AK_CN_W || n_far_ticks == 0))
        fail("the hold never held more ticks than the crossing range");
      if (case_name == "long_stall" && max_ticks_waiting <= 65535)
        fail("the hold never held more than 65,535 ticks");
    end
    if (case_name == "stall_hold" && (n_held_masks == 0 || n_dropped_clusters == 0))
      fail("no link was held past half the crossing range");
    if (case_name == "stall_wrap" && (max_ticks_waiting <= 1 << AK_CN_W || n_dropped_clusters == 0))
      fail("no cluster was held past the crossing range");
    if (case_name == "fe_bar" && n_bar_releases == 0)
      fail("no frame end waited behind a dropped head");
    if (case_name == "token_wait" && n_tokens_early == 0)
      fail("no token went out while younger ticks waited");
    if (case_name == "range" && n_range_moves == 0) fail("no range token moved a pointer");
    if (zero_stops && n_zero_restarts != restarts)
      fail($sformatf("%0d of %0d restarts found every pointer at the new crossing 0", n_zero_restarts,
                     restarts));
    if (restart_stall && n_restart_meets == 0)
      fail("no restart released an old tick and a new-run cluster together");
    if (restarts != 0 && (n_restarts != restarts || n_restart_ticks != restarts))
      fail($sformatf(
           "%0d restarts and %0d flagged ticks, expected %0d", n_restarts, n_restart_ticks, restarts
           ));
    if (case_name == "reset" && n_resets != resets) fail("not every reset took place");
    if (drain_reset_delay >= 0 && (n_drain_resets != 1 || n_resets != resets + 1))
      fail($sformatf(
           "%0d resets, %0d of them in the drain, expected %0d and 1",
           n_resets,
           n_drain_resets,
           resets + 1
           ));
    if (drain_reset_delay >= 0 && !drain_release_strobe)
      fail("the reset in the drain was not released in a strobe cycle");
    if (case_name == "enable" && n_enable_rises == 0) fail("no link was enabled");
    if (window_writes) begin
      $display("[tb] window: %0d writes, %0d repeated ticks", n_window_writes, n_repeats);
      if (n_window_writes == 0 || n_repeats != n_window_writes)
        fail($sformatf("%0d window writes, %0d repeated ticks", n_window_writes, n_repeats));
    end
    if (case_name == "fe_strobe") begin
      $display("[tb] late link at the closing tick: %0d complete, %0d incomplete", n_fe_clear,
               n_fe_set);
      if (n_fe_clear == 0 || n_fe_set == 0)
        fail("the late frame end never straddled the closing tick");
    end
    print_random();
    $display("TEST PASSED");
    $finish;
  end
endmodule
