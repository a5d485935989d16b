// Writer pointer cache and close
module ak_wr_cache (
    ak_clk,
    ak_rst_n,
    ak_cfg_window,
    ak_beat_take,
    ak_tick_valid,
    ak_tick_cn,
    ak_tick_mask,
    ak_tick_restart,
    ak_prog_valid,
    ak_prog_cn,
    ak_tok_valid,
    ak_tok,
    ak_tick_blocked,
    ak_lookup_cn,
    ak_lookup_on_time,
    ak_s1_cn,
    ak_s1_closing,
    ak_s1_head,
    ak_s1_tail,
    ak_s1_before,
    ak_s1_count,
    ak_late_flag,
    ak_s2_done,
    ak_s2_store,
    ak_s2_entry,
    ak_s2_flags,
    ak_s2_head,
    ak_s2_page,
    ak_s2_link,
    ak_s2_count,
    ak_close_entry,
    ak_close_pending,
    ak_close_room,
    ak_close_pass_room,
    ak_expiry_cn,
    ak_expiry_frozen,
    ak_resync_close,
    ak_resync_restart,
    ak_cur_cn,
    ak_idle,
    ak_close_valid,
    ak_close_write,
    ak_close_resync,
    ak_close_old,
    ak_close_cn,
    ak_close_desc,
    ak_close_mask,
    ak_tok_closed,
    ak_tok_log
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer PAGE_W = AK_PAGE_W;
  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;
  parameter integer ENTRY_W = 5;

  localparam integer ENTRIES = 1 << ENTRY_W;
  localparam integer CNHI_W = 2;
  localparam integer FLAGS_W = AK_DESC_FLAGS_W;
  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam integer OWED_W = 6;
  localparam [OWED_W-1:0] OWED_ONE = 1;
  localparam [OWED_W-1:0] OWED_MAX = {OWED_W{1'b1}};
  localparam [CN_W-1:0] PROG_FAR = ENTRIES[CN_W-1:0];
  localparam [CN_W-1:0] OPEN_AHEAD_MIN = -ENTRIES[CN_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_WINDOW_W-1:0] ak_cfg_window;
  input wire ak_beat_take;
  input wire ak_tick_valid;
  input wire [CN_W-1:0] ak_tick_cn;
  input wire [AK_LINKS-1:0] ak_tick_mask;
  input wire ak_tick_restart;
  input wire ak_prog_valid;
  input wire [CN_W-1:0] ak_prog_cn;
  input wire ak_tok_valid;
  input wire [AK_TOK_W-1:0] ak_tok;
  output wire ak_tick_blocked;
  input wire [CN_W-1:0] ak_lookup_cn;
  output wire ak_lookup_on_time;
  input wire [CN_W-1:0] ak_s1_cn;
  output wire ak_s1_closing;
  output wire [PAGE_W-1:0] ak_s1_head;
  output wire [PAGE_W-1:0] ak_s1_tail;
  output wire [PAGE_W-1:0] ak_s1_before;
  output wire [AK_COUNT_W-1:0] ak_s1_count;
  input wire ak_late_flag;
  input wire ak_s2_done;
  input wire ak_s2_store;
  input wire [ENTRY_W-1:0] ak_s2_entry;
  input wire [FLAGS_W-1:0] ak_s2_flags;
  input wire [PAGE_W-1:0] ak_s2_head;
  input wire [PAGE_W-1:0] ak_s2_page;
  input wire [PAGE_W-1:0] ak_s2_link;
  input wire [AK_COUNT_W-1:0] ak_s2_count;
  output wire [ENTRY_W-1:0] ak_close_entry;
  input wire ak_close_pending;
  input wire ak_close_room;
  input wire ak_close_pass_room;
  input wire [CN_W-1:0] ak_expiry_cn;
  input wire ak_expiry_frozen;
  input wire ak_resync_close;
  input wire ak_resync_restart;
  output wire [CN_W-1:0] ak_cur_cn;
  output wire ak_idle;
  output reg ak_close_valid;
  output reg ak_close_write;
  output reg ak_close_resync;
  output reg ak_close_old;
  output reg [CN_W-1:0] ak_close_cn;
  output reg [AK_REC_W-1:0] ak_close_desc;
  output reg [AK_LINKS-1:0] ak_close_mask;
  output wire ak_tok_closed;
  output wire [LOG_W-1:0] ak_tok_log;

  integer i;

  // Crossing state and pointer cache
  reg [CN_W-1:0] cur_q;
  reg [CN_W-1:0] prog_q;
  reg prog_stale_q;
  reg [CN_W-1:0] close_cn_q;
  reg resync_q;
  reg [ENTRIES-1:0] open_q;
  reg [ENTRIES-1:0] accept_q;
  reg [CN_W-1:0] entry_cn_q[0:ENTRIES-1];
  reg [PAGE_W-1:0] head_q[0:ENTRIES-1];
  reg [PAGE_W-1:0] tail_q[0:ENTRIES-1];
  reg [PAGE_W-1:0] before_q[0:ENTRIES-1];
  reg [AK_COUNT_W-1:0] count_q[0:ENTRIES-1];
  reg [FLAGS_W-1:0] flags_q[0:ENTRIES-1];
  reg [AK_LINKS-1:0] mask_q[0:ENTRIES-1];

  // Token stage
  reg tok_valid_q;
  reg [AK_TOK_W-1:0] tok_q;
  reg tok_closed_q;
  reg [ENTRIES-1:0] tok_hit_q;

  // Beats still in flight at the restart belong to the old crossing range, and tick 0 of the
  // merger follows them. Their ticks are closed as resync crossings, their progress and tokens
  // are ignored, and the writer restarts its crossings when it takes tick 0. Tick 0 is known by
  // its restart flag, since an old tick of crossing 0 can still be on its way.
  reg restart_wait_q;
  wire tick_valid = ak_tick_valid;
  wire tick_restart = restart_wait_q && ak_tick_restart;
  wire prog_valid = ak_prog_valid && !restart_wait_q;
  wire tok_valid = ak_tok_valid && !restart_wait_q;

  // Look up the beat's hit and the hit in s1
  wire [ENTRY_W-1:0] lookup_entry = ak_lookup_cn[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] s1_entry = ak_s1_cn[ENTRY_W-1:0];
  assign ak_lookup_on_time = accept_q[lookup_entry] && entry_cn_q[lookup_entry] == ak_lookup_cn;
  assign ak_s1_closing = open_q[s1_entry] && entry_cn_q[s1_entry] == ak_s1_cn;
  assign ak_s1_head = head_q[s1_entry];
  assign ak_s1_tail = tail_q[s1_entry];
  assign ak_s1_before = before_q[s1_entry];
  assign ak_s1_count = count_q[s1_entry];

  // Window in crossing-number width, live for the cut at a tick and as of the last tick for age
  reg [AK_WINDOW_W-1:0] tick_window_q;
  wire [CN_W+AK_WINDOW_W-1:0] window_wide = {{CN_W{1'b0}}, ak_cfg_window};
  wire [CN_W-1:0] window = window_wide[CN_W-1:0];
  wire [CN_W+AK_WINDOW_W-1:0] age_window_wide = {{CN_W{1'b0}}, tick_window_q};
  wire [CN_W-1:0] age_window = age_window_wide[CN_W-1:0];
  wire unused_window = ^{window_wide[CN_W+AK_WINDOW_W-1:CN_W],
      age_window_wide[CN_W+AK_WINDOW_W-1:CN_W]};

  // Take a tick when its entry is free, and tick 0 of a restart once every old crossing closed
  // A repeated tick of the current crossing follows a window write and opens nothing.
  wire [ENTRY_W-1:0] tick_entry = ak_tick_cn[ENTRY_W-1:0];
  wire tick_repeat = ak_tick_cn == cur_q && !tick_restart;
  assign ak_tick_blocked = tick_valid && (tick_restart ? (|open_q) || ak_close_valid :
      open_q[tick_entry] && !tick_repeat);
  wire tick_take = ak_beat_take && tick_valid;
  wire [CN_W-1:0] latest_cn = ak_tick_cn - window - 1'b1;
  wire [ENTRY_W-1:0] latest_entry = latest_cn[ENTRY_W-1:0];
  wire latest_open = open_q[latest_entry] && entry_cn_q[latest_entry] == latest_cn;

  // Mark the progress stale once it reaches no open crossing
  // The progress can stay unchanged for any number of crossings, so its age wraps. The age steps
  // by one per tick and passes from ENTRIES to half the range before it can wrap, and the mark is
  // kept until the next progress or reload. An age in the upper half is a progress ahead of the
  // current crossing.
  wire [CN_W-1:0] prog_age = cur_q - prog_q;
  wire prog_far = prog_age >= PROG_FAR && !prog_age[CN_W-1];

  // Count the window writes whose repeated tick has not arrived yet
  // Ticks formed before a write carry masks of the old window. Until the repeated tick of the
  // last write arrives, a crossing cut at its tick is also flagged incomplete while the
  // progress has not reached it, because its mask may name an older crossing.
  reg started_q;
  reg [AK_WINDOW_W-1:0] window_seen_q;
  reg [OWED_W-1:0] owed_q;
  wire window_write = started_q && ak_cfg_window != window_seen_q;
  wire repeat_take = tick_take && tick_repeat;
  wire repeat_last = repeat_take && owed_q == OWED_ONE;
  wire window_unsure = window_write || (owed_q != {OWED_W{1'b0}} && !repeat_last);
  wire [CN_W-1:0] latest_gap = latest_cn - prog_q;
  wire latest_behind = prog_stale_q || (latest_gap != {CN_W{1'b0}} && !latest_gap[CN_W-1]);
  wire latest_guess = tick_take && latest_open && window_unsure && latest_behind && !resync_q;

  // Judge a token against the crossings that take hits when it is taken
  // A crossing cut by a tick stops taking hits at once but closes a few cycles later. Judging
  // the token at its take, before the tick of its own beat, puts it in stream order with the
  // hits: it flags only crossings that still take hits, and its first crossing counts as closed
  // from the cut on.
  wire [CN_W-1:0] take_first = ak_tok[AK_TOK_FIRST_LSB+:CN_W];
  wire [CN_W-1:0] take_span = ak_tok[AK_TOK_LAST_LSB+:CN_W] - take_first;
  wire [ENTRY_W-1:0] take_entry = take_first[ENTRY_W-1:0];
  wire [CN_W-1:0] take_before_open = close_cn_q - take_first;

  // Take only the top ENTRIES differences as open
  // A range token can arrive up to 4,030 crossings after its first crossing closed, past half
  // the range, while an open first crossing is at most ENTRIES ahead of the oldest open one.
  wire take_open_ahead = take_before_open >= OPEN_AHEAD_MIN;
  wire take_closed = (take_before_open != {CN_W{1'b0}} && !take_open_ahead)
      || (open_q[take_entry] && !accept_q[take_entry] && entry_cn_q[take_entry] == take_first);
  reg [ENTRIES-1:0] take_hit;
  reg [CN_W-1:0] take_offset;
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      take_offset = entry_cn_q[i] - take_first;
      take_hit[i] = accept_q[i] && take_offset <= take_span;
    end
  end

  // Flag the crossings that the token names, one cycle after its take
  wire [CN_W-1:0] tok_first = tok_q[AK_TOK_FIRST_LSB+:CN_W];
  wire [FLAGS_W-1:0] tok_flags = tok_q[AK_TOK_CAUSE_LSB+:FLAGS_W];
  wire [AK_LINK_W-1:0] tok_link = tok_q[AK_TOK_LINK_LSB+:AK_LINK_W];
  wire unused_tok = ^{tok_q[AK_TOK_LAST_LSB+:CN_W], tok_q[AK_TOK_CAUSE_LSB+FLAGS_W+:AK_FLAGS_W-FLAGS_W]};
  assign ak_tok_closed = tok_valid_q && tok_closed_q;
  wire [ENTRIES-1:0] tok_hit = tok_valid_q ? tok_hit_q : {ENTRIES{1'b0}};
  reg [AK_CAUSE_W-1:0] tok_cause;
  always @(*) begin
    tok_cause = {AK_CAUSE_W{1'b0}};
    for (i = FLAGS_W - 1; i >= 0; i = i - 1) begin
      if (tok_flags[i]) tok_cause = i[AK_CAUSE_W-1:0];
    end
  end
  wire [ AK_CN_W-1:0] tok_log_cn = tok_first;
  wire [AK_SRC_W-1:0] tok_log_src = {1'b0, tok_link};
  assign ak_tok_log = {{DETAIL_W{1'b0}}, tok_log_src, tok_cause, tok_log_cn};

  // Close the oldest open crossing once it is due and every write is granted
  // A crossing that a lowered window passes before its tick cut it is due by age, and it is
  // flagged incomplete unless the progress has reached it, since no tick mask names it.
  wire [ENTRY_W-1:0] close_entry = close_cn_q[ENTRY_W-1:0];
  wire [CN_W-1:0] close_age = cur_q - close_cn_q;
  wire close_open = open_q[close_entry] && entry_cn_q[close_entry] == close_cn_q;
  wire close_reached = !prog_stale_q && prog_age <= close_age;
  wire close_due = close_reached || close_age > age_window || resync_q;
  wire close_pending = ak_close_pending || tok_valid_q;
  wire close_arm = close_open && accept_q[close_entry] && close_due;
  wire age_guess = close_arm && !close_reached && !resync_q;

  // The close writes descriptor entry n mod 1024 only once the expiry engine has passed
  // n - 1024. A resync freezes the engine, so a close then skips the write instead,
  // because waiting would hold the merger while the front end drains.
  wire [CN_W-1:0] expiry_span = close_cn_q - ak_expiry_cn;
  wire entry_free = expiry_span[CN_W-1:CID_W] == {(CN_W - CID_W) {1'b0}};
  wire unused_span = ^expiry_span[CID_W-1:0];

  // A resync close that writes no descriptor needs only room toward the zone reader.
  wire [AK_COUNT_W-1:0] close_count = count_q[close_entry];
  wire close_empty = close_count == {AK_COUNT_W{1'b0}};
  wire close_write = (!resync_q || !close_empty) && entry_free;
  wire close_room = close_write ? ak_close_room : ak_close_pass_room;
  wire close_go = close_open && !accept_q[close_entry] && !close_pending && close_room
      && (entry_free || resync_q || ak_expiry_frozen) && !ak_resync_restart;

  // Collect flags from tokens, the hit in s2, late hits of closing crossings and guessed cuts
  reg [FLAGS_W-1:0] flag_set[0:ENTRIES-1];
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      flag_set[i] = tok_hit[i] ? tok_flags : {FLAGS_W{1'b0}};
      if (ak_s2_done && ak_s2_entry == i[ENTRY_W-1:0]) flag_set[i] = flag_set[i] | ak_s2_flags;
      if (ak_late_flag && s1_entry == i[ENTRY_W-1:0]) begin
        flag_set[i] = flag_set[i] | (1 << AK_FLAG_LATE);
      end
      if ((latest_guess && latest_entry == i[ENTRY_W-1:0])
          || (age_guess && close_entry == i[ENTRY_W-1:0])) begin
        flag_set[i] = flag_set[i] | (1 << AK_FLAG_INCOMPLETE);
      end
    end
  end

  wire [FLAGS_W-1:0] close_flags = flags_q[close_entry]
      | ((mask_q[close_entry] != {AK_LINKS{1'b0}}) ? (1 << AK_FLAG_INCOMPLETE) : {FLAGS_W{1'b0}});
  wire [CNHI_W-1:0] close_hi = close_cn_q[CID_W+:CNHI_W];
  wire [AK_REC_W-1:0] close_desc;
  assign close_desc[AK_DESC_HEAD_LSB+:AK_PAGE_W] = close_empty ? {AK_PAGE_W{1'b0}} :
      head_q[close_entry];
  assign close_desc[AK_DESC_TAIL_LSB+:AK_PAGE_W] = close_empty ? {AK_PAGE_W{1'b0}} :
      tail_q[close_entry];
  assign close_desc[AK_DESC_PREV_LSB+:AK_PAGE_W] = close_empty ? {AK_PAGE_W{1'b0}} :
      before_q[close_entry];
  assign close_desc[AK_DESC_COUNT_LSB+:AK_COUNT_W] = close_count;
  assign close_desc[AK_DESC_FLAGS_LSB+:FLAGS_W] = close_flags;
  assign close_desc[AK_DESC_EXPIRED_BIT] = 1'b0;
  assign close_desc[AK_DESC_CNHI_LSB+:CNHI_W] = close_hi;
  assign close_desc[AK_DESC_VALID_BIT] = 1'b1;

  assign ak_close_entry = close_entry;
  assign ak_cur_cn = restart_wait_q ? {CN_W{1'b0}} : cur_q;
  assign ak_idle = resync_q && !(|open_q) && !tok_valid_q && !ak_close_valid;

  // Advance crossings, open and close entries, and update the cache
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      cur_q <= {CN_W{1'b0}};
      prog_q <= {CN_W{1'b1}};
      prog_stale_q <= 1'b0;
      close_cn_q <= {CN_W{1'b0}};
      resync_q <= 1'b0;
      restart_wait_q <= 1'b0;
      started_q <= 1'b0;
      window_seen_q <= AK_DEFAULT_WINDOW;
      tick_window_q <= AK_DEFAULT_WINDOW;
      owed_q <= {OWED_W{1'b0}};
      open_q <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
      accept_q <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        entry_cn_q[i] <= {CN_W{1'b0}};
        count_q[i] <= {AK_COUNT_W{1'b0}};
        flags_q[i] <= {FLAGS_W{1'b0}};
        mask_q[i] <= {AK_LINKS{1'b0}};
      end
    end else begin
      // Record the progress and the window writes
      if (ak_beat_take && prog_valid) begin
        prog_q <= ak_prog_cn;
        prog_stale_q <= 1'b0;
      end else if (prog_far) begin
        prog_stale_q <= 1'b1;
      end
      started_q <= 1'b1;
      window_seen_q <= ak_cfg_window;
      if (window_write && !repeat_take)
        owed_q <= owed_q + {{(OWED_W - 1) {1'b0}}, owed_q != OWED_MAX};
      else if (repeat_take && !window_write && owed_q != {OWED_W{1'b0}})
        owed_q <= owed_q - OWED_ONE;

      // Set flags and write back the count
      for (i = 0; i < ENTRIES; i = i + 1) flags_q[i] <= flags_q[i] | flag_set[i];
      if (ak_s2_store) count_q[ak_s2_entry] <= ak_s2_count;

      // Stop taking hits of a due crossing, then close it
      if (close_arm) accept_q[close_entry] <= 1'b0;
      if (close_go) begin
        open_q[close_entry] <= 1'b0;
        close_cn_q <= close_cn_q + 1'b1;
      end

      // Open the ticked crossing and note the mask of the crossing it closes at the latest
      if (tick_take) begin
        cur_q <= ak_tick_cn;
        tick_window_q <= ak_cfg_window;
        if (!tick_repeat) begin
          open_q[tick_entry] <= 1'b1;
          accept_q[tick_entry] <= tick_restart ? !ak_resync_close : !resync_q;
          entry_cn_q[tick_entry] <= ak_tick_cn;
          count_q[tick_entry] <= {AK_COUNT_W{1'b0}};
          flags_q[tick_entry] <= {FLAGS_W{1'b0}};
          mask_q[tick_entry] <= {AK_LINKS{1'b0}};
        end
        if (latest_open) begin
          mask_q[latest_entry]   <= ak_tick_mask;
          accept_q[latest_entry] <= 1'b0;
        end
      end

      // Close everything at a resync, and restart at crossing 0 with tick 0
      if (ak_resync_close) begin
        resync_q <= 1'b1;
        accept_q <= {ENTRIES{1'b0}};
      end
      if (ak_resync_restart) restart_wait_q <= 1'b1;
      if (tick_take && tick_restart) begin
        resync_q <= ak_resync_close;
        restart_wait_q <= 1'b0;
        prog_q <= {CN_W{1'b1}};
        prog_stale_q <= 1'b0;
        close_cn_q <= {CN_W{1'b0}};
      end
    end
  end

  // Keep the chain pointers
  always @(posedge ak_clk) begin
    if (ak_s2_store) begin
      head_q[ak_s2_entry]   <= ak_s2_head;
      tail_q[ak_s2_entry]   <= ak_s2_page;
      before_q[ak_s2_entry] <= ak_s2_link;
    end
  end

  // Hold a token for one cycle and register the close
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tok_valid_q <= 1'b0;
      tok_q <= {AK_TOK_W{1'b0}};
      tok_closed_q <= 1'b0;
      tok_hit_q <= {ENTRIES{1'b0}};
      ak_close_valid <= 1'b0;
      ak_close_write <= 1'b0;
      ak_close_resync <= 1'b0;
      ak_close_old <= 1'b0;
      ak_close_cn <= {CN_W{1'b0}};
      ak_close_desc <= {AK_REC_W{1'b0}};
      ak_close_mask <= {AK_LINKS{1'b0}};
    end else begin
      tok_valid_q <= ak_beat_take && tok_valid;
      if (ak_beat_take && tok_valid) begin
        tok_q <= ak_tok;
        tok_closed_q <= take_closed;
        tok_hit_q <= take_hit;
      end
      ak_close_valid <= close_go;
      if (close_go) begin
        ak_close_write <= close_write;
        ak_close_resync <= resync_q;
        ak_close_old <= restart_wait_q;
        ak_close_cn <= close_cn_q;
        ak_close_desc <= close_desc;
        ak_close_mask <= mask_q[close_entry];
      end
    end
  end

endmodule
