// Link receiver testbench
module tb_ak_lrx;
  `include "ak_pdc_defs.vh"

  localparam int PERIOD = 12;
  // Margin over the receiver latency around edges the model cannot time exactly
  localparam int GUARD = 16;
  localparam int CAUSE_W = AK_RXERR_LONG + 1;
  localparam int DEPTH = 64;
  localparam logic [15:0] POLY = 16'h1021;

  // Receiver states of the model
  localparam int ST_HUNT = 0;
  localparam int ST_CHECK = 1;
  localparam int ST_GAP = 2;
  localparam int ST_FRAME = 3;

  // Frame options
  localparam int F_BAD_CRC = 1;
  localparam int F_BAD_MARK = 2;
  localparam int F_FLIP = 4;
  localparam int F_SLIP_DEL = 8;
  localparam int F_SLIP_INS = 16;

  localparam logic [CAUSE_W-1:0] C_CRC = 1 << AK_RXERR_CRC;
  localparam logic [CAUSE_W-1:0] C_ALIGN = 1 << AK_RXERR_ALIGN;
  localparam logic [CAUSE_W-1:0] C_OVF = 1 << AK_RXERR_OVERFLOW;
  localparam logic [CAUSE_W-1:0] C_LONG = 1 << AK_RXERR_LONG;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  logic [AK_WORD_W-1:0] ak_link_data = '0;
  logic ak_link_valid = 1'b0;
  logic ak_cfg_enable = 1'b1;
  logic ak_ready = 1'b1;
  logic ak_resync_hold = 1'b0;
  logic ak_rx_ready = 1'b1;
  wire ak_rx_valid;
  wire [AK_RXW_W-1:0] ak_rx_word;
  wire [6:0] ak_rx_fill;
  wire ak_rx_locked;
  wire ak_lrx_word_evt;
  wire ak_lrx_frame_evt;
  wire ak_lrx_crc_evt;
  wire ak_lrx_align_evt;
  wire ak_lrx_overflow_evt;
  wire ak_lrx_long_evt;
  wire ak_lrx_discard_evt;
  wire ak_lrx_log_valid;
  wire [37:0] ak_lrx_log;
  wire [11:0] ak_cn;
  localparam int LINK_NUMBER = 5;
  wire ak_lrx_idle;

  always #5 ak_clk = ~ak_clk;

  ak_lrx #(
      .LINK(LINK_NUMBER)
  ) u_dut (
      .ak_clk             (ak_clk),
      .ak_rst_n           (ak_rst_n),
      .ak_link_data       (ak_link_data),
      .ak_link_valid      (ak_link_valid),
      .ak_cfg_enable      (ak_cfg_enable),
      .ak_ready           (ak_ready),
      .ak_resync_hold     (ak_resync_hold),
      .ak_rx_valid        (ak_rx_valid),
      .ak_rx_ready        (ak_rx_ready),
      .ak_rx_word         (ak_rx_word),
      .ak_rx_fill         (ak_rx_fill),
      .ak_rx_locked       (ak_rx_locked),
      .ak_lrx_word_evt    (ak_lrx_word_evt),
      .ak_lrx_frame_evt   (ak_lrx_frame_evt),
      .ak_lrx_crc_evt     (ak_lrx_crc_evt),
      .ak_lrx_align_evt   (ak_lrx_align_evt),
      .ak_lrx_overflow_evt(ak_lrx_overflow_evt),
      .ak_lrx_long_evt    (ak_lrx_long_evt),
      .ak_lrx_discard_evt (ak_lrx_discard_evt),
      .ak_cn              (ak_cn),
      .ak_lrx_log_valid   (ak_lrx_log_valid),
      .ak_lrx_log         (ak_lrx_log),
      .ak_lrx_idle        (ak_lrx_idle)
  );

  string test_name;
  int cyc;
  assign ak_cn = 12'(cyc);
  int watchdog;

  // Inputs the test steers, applied at the next falling edge
  bit tb_rst_n;
  bit tb_enable;
  bit tb_ready;
  bit tb_hold;
  bit hold_last;
  bit link_on;
  int valid_pct;
  int ready_pct;

  // Random sources: link words, receiver ready, frame contents and the test sequence
  ak_tb_pkg::ak_tb_random link_random;
  ak_tb_pkg::ak_tb_random ready_random;
  ak_tb_pkg::ak_tb_random frames_random;
  ak_tb_pkg::ak_tb_random traffic_random;

  initial begin
    link_random = new("link");
    ready_random = new("ready");
    frames_random = new("frames");
    traffic_random = new("traffic");
  end

  // Bits waiting to be cut into raw words, earliest first
  bit stream[$];

  // Pulses seen on the event outputs
  int seen_word, seen_frame, seen_crc, seen_align, seen_ovf, seen_long, seen_discard;

  // Words delivered by the receiver
  logic [AK_RXW_W-1:0] got[$];

  // Stream bits sent, and the cycle that sent the last bit of a marked sync word
  longint bits_out;
  longint mark_bit;
  int mark_time;

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  // Report a test that cannot be judged independently of the receiver latency
  function automatic void construction(string reason);
    fail($sformatf("test construction at cycle %0d: %s", cyc, reason));
  endfunction

  function automatic logic [AK_RXW_W-1:0] token_word(logic [CAUSE_W-1:0] cause);
    return {1'b1, {(AK_WORD_W - CAUSE_W) {1'b0}}, cause};
  endfunction

  // Link model

  // Shift data into the CRC one bit at a time, most significant bit first
  function automatic logic [15:0] crc_bits(logic [15:0] crc, logic [31:0] data, int bits);
    logic feedback;
    for (int i = bits - 1; i >= 0; i--) begin
      feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0} ^ (feedback ? POLY : 16'h0000);
    end
    return crc;
  endfunction

  function automatic logic [31:0] random_body_word();
    logic [31:0] word;
    int kind;
    word = frames_random.next();
    kind = frames_random.draw(5);
    case (kind)
      0: word[31] = 1'b1;
      1: word[31:28] = AK_KIND_CHIT;
      2: word[31:28] = AK_KIND_CGRP;
      3: word[31:28] = AK_KIND_FTD;
      default: word[31:28] = AK_KIND_CTX;
    endcase
    return word;
  endfunction

  logic [31:0] frame_words[$];
  int frames_sent;
  logic [7:0] frame_ts;

  // Build sync, body and marker with its CRC
  function automatic void build_frame(int body, bit hits_only = 1'b0);
    logic [15:0] crc;
    logic [31:0] word;
    frame_words.delete();
    frame_words.push_back(AK_WORD_SYNC);
    crc = crc_bits(AK_CRC16_INIT, AK_WORD_SYNC, 32);
    for (int i = 0; i < body; i++) begin
      word = hits_only ? {AK_KIND_CHIT, 28'(frames_random.next())} : random_body_word();
      frame_words.push_back(word);
      crc = crc_bits(crc, word, 32);
    end
    word = {AK_KIND_MARK, 4'h0, frame_ts, 16'h0000};
    crc = crc_bits(crc, {16'h0000, word[31:16]}, 16);
    word[15:0] = crc;
    frame_words.push_back(word);
    frame_ts = frame_ts + 1'b1;
  endfunction

  function automatic void push_word(logic [31:0] word);
    for (int i = 31; i >= 0; i--) stream.push_back(word[i]);
  endfunction

  function automatic void push_idle(int words);
    repeat (words) push_word(AK_WORD_IDLE);
  endfunction

  // Move the word alignment by inserting zero bits between frames
  function automatic void push_shift(int bits);
    repeat (bits) stream.push_back(1'b0);
  endfunction

  // Queue a frame, damaged as the options say
  logic [AK_RXW_W-1:0] sent_good[$];
  function automatic void send_frame(int body, int options);
    int start;
    int bit_index;
    build_frame(body);
    if (options & F_BAD_CRC) begin
      bit_index = frames_random.draw(16);
      frame_words[body+1][bit_index] = ~frame_words[body+1][bit_index];
    end
    if (options & F_BAD_MARK) frame_words[body+1][31:28] = AK_KIND_CTX;
    if (options & F_FLIP) begin
      bit_index = frames_random.draw(32 * (body + 2));
      frame_words[bit_index/32][31-bit_index%32] = ~frame_words[bit_index/32][31-bit_index%32];
    end
    if ((options & (F_BAD_CRC | F_BAD_MARK | F_FLIP | F_SLIP_DEL | F_SLIP_INS)) == 0) begin
      for (int i = 1; i < frame_words.size(); i++) sent_good.push_back({1'b0, frame_words[i]});
    end
    start = stream.size();
    foreach (frame_words[i]) push_word(frame_words[i]);
    // Slip one bit somewhere after the sync word
    if (options & (F_SLIP_DEL | F_SLIP_INS)) begin
      bit_index = start + 32 + frames_random.draw(32 * (body + 1));
      if (options & F_SLIP_DEL) stream.delete(bit_index);
      else stream.insert(bit_index, 1'(frames_random.draw(2)));
    end
    frames_sent++;
  endfunction

  // Queue a frame of hit words with one bit slipped halfway into body word index
  // A shifted hit word, marker or sync word never reads as a marker, so the
  // receiver keeps the slipped frame open until the next sync word.
  function automatic void send_slipped(int body, int index, bit insert);
    int position;
    build_frame(body, 1'b1);
    position = stream.size() + 32 * (index + 1) + 16;
    foreach (frame_words[i]) push_word(frame_words[i]);
    if (insert) stream.insert(position, 1'b1);
    else stream.delete(position);
    frames_sent++;
  endfunction

  // Receiver model

  int m_state;
  int m_offset;
  logic [31:0] m_prev;
  logic [15:0] m_crc;
  int m_count;
  bit m_crc_bad;
  int m_sync_time;
  bit m_hold;

  // Committed entries not yet delivered, and the open frame's written words
  logic [AK_RXW_W-1:0] exp_word[$];
  int exp_deadline[$];
  logic [31:0] m_frame[$];
  bit m_overflow;
  bit m_skip;
  bit m_pending;
  logic [CAUSE_W-1:0] m_pending_cause;

  int m_cnt_word, m_cnt_frame, m_cnt_crc, m_cnt_align, m_cnt_ovf, m_cnt_long, m_cnt_discard;
  int m_commits, m_tokens, m_relocks, m_merged;
  int last_refusal, last_fifo_op, last_event, hold_edge;
  bit deadline_on;

  // The FIFO cannot fill while the parser has taken every word since it was
  // last empty, so the model then skips its room checks, which would see the
  // words earlier than the receiver does.
  bit drain_free;

  function automatic void m_flush();
    m_state = ST_HUNT;
    m_offset = 0;
    m_prev = AK_WORD_IDLE;
    m_crc_bad = 1'b0;
    m_count = 0;
    exp_word.delete();
    exp_deadline.delete();
    m_frame.delete();
    m_overflow = 1'b0;
    m_skip = 1'b0;
    m_pending = 1'b0;
  endfunction

  function automatic void m_clear_counts();
    m_cnt_word = 0;
    m_cnt_frame = 0;
    m_cnt_crc = 0;
    m_cnt_align = 0;
    m_cnt_ovf = 0;
    m_cnt_long = 0;
    m_cnt_discard = 0;
    seen_word = 0;
    seen_frame = 0;
    seen_crc = 0;
    seen_align = 0;
    seen_ovf = 0;
    seen_long = 0;
    seen_discard = 0;
  endfunction

  function automatic void m_event();
    last_event = cyc;
  endfunction

  function automatic void m_fifo_op();
    last_fifo_op = cyc;
    if (cyc - hold_edge < GUARD) construction("frame boundary too close to a resync hold edge");
  endfunction

  function automatic void m_push(logic [AK_RXW_W-1:0] word, int deadline);
    exp_word.push_back(word);
    exp_deadline.push_back(deadline);
    if (exp_word.size() > (drain_free ? DEPTH + GUARD : DEPTH)) fail("model FIFO above 64 entries");
  endfunction

  function automatic void m_token(logic [CAUSE_W-1:0] cause);
    if (m_pending) begin
      cause |= m_pending_cause;
      m_merged++;
    end
    if (drain_free || exp_word.size() < DEPTH) begin
      m_push(token_word(cause), 0);
      m_pending = 1'b0;
      m_tokens++;
    end else begin
      m_pending = 1'b1;
      m_pending_cause = cause;
      last_refusal = cyc;
    end
  endfunction

  function automatic void m_start(int offset);
    m_fifo_op();
    m_offset = offset;
    m_crc = crc_bits(AK_CRC16_INIT, AK_WORD_SYNC, 32);
    m_count = 0;
    m_frame.delete();
    m_overflow = 1'b0;
    m_skip = m_hold;
    m_sync_time = cyc;
  endfunction

  // Write a body word or marker, keeping one entry for a token
  function automatic void m_write(logic [31:0] word);
    if (m_skip || m_hold || m_overflow) return;
    if (drain_free || (!m_pending && exp_word.size() + m_frame.size() < DEPTH - 1)) begin
      m_frame.push_back(word);
    end else begin
      m_overflow = 1'b1;
      m_frame.delete();
      last_refusal = cyc;
    end
  endfunction

  // Close the open frame: commit it, or roll it back with a token
  function automatic void m_end(bit good, logic [CAUSE_W-1:0] cause, bit checking);
    bit skip;
    skip = m_skip || m_hold;
    m_fifo_op();
    if (good && !skip && !m_overflow) begin
      foreach (m_frame[i]) begin
        m_push({1'b0, m_frame[i]},
               (i == m_frame.size() - 1 && checking && deadline_on) ? m_sync_time + 3 * PERIOD : 0);
      end
      m_commits++;
    end else begin
      if (m_overflow && (good || cause != 0)) cause |= C_OVF;
      if (!skip && cause != 0) begin
        if (cause & C_OVF) begin
          m_cnt_ovf++;
          m_event();
        end
        m_token(cause);
      end
    end
    m_frame.delete();
  endfunction

  function automatic void m_enter_check(int offset);
    m_state = ST_CHECK;
    m_start(offset);
  endfunction

  function automatic void m_word(logic [31:0] raw);
    logic [63:0] pair;
    logic [31:0] word;
    logic [CAUSE_W-1:0] cause;
    bit found;
    int found_offset;
    bit slip;
    bit good;
    pair = {m_prev, raw};
    m_prev = raw;
    found = 1'b0;
    found_offset = 0;
    for (int s = 0; s < 32; s++) begin
      word = 32'(pair >> (32 - s));
      if (!found && word == AK_WORD_SYNC) begin
        found = 1'b1;
        found_offset = s;
      end
    end
    word  = 32'(pair >> (32 - m_offset));
    cause = '0;
    // Flag a sync word found away from the locked offset
    slip  = found && found_offset != m_offset && word != AK_WORD_SYNC;
    case (m_state)
      ST_HUNT: if (found) m_enter_check(found_offset);
      ST_GAP: begin
        if (word == AK_WORD_SYNC) begin
          m_start(m_offset);
          m_state = ST_FRAME;
        end else if (word != AK_WORD_IDLE || slip) begin
          m_cnt_align++;
          m_event();
          m_fifo_op();
          if (!m_hold) m_token(C_ALIGN);
          m_state = ST_HUNT;
          if (found) m_enter_check(found_offset);
        end
      end
      default: begin
        if (slip) begin
          if (m_state == ST_FRAME) begin
            m_cnt_align++;
            m_event();
            m_end(1'b0, C_ALIGN, 1'b0);
          end else begin
            m_end(1'b0, '0, 1'b0);
          end
          m_enter_check(found_offset);
        end else if (word == AK_WORD_SYNC) begin
          if (m_state == ST_FRAME) begin
            cause = C_CRC;
            m_cnt_crc++;
            m_event();
            if (m_crc_bad) begin
              cause |= C_ALIGN;
              m_cnt_align++;
              m_state = ST_CHECK;
            end
            m_crc_bad = 1'b1;
          end
          m_end(1'b0, cause, 1'b0);
          m_start(m_offset);
        end else if (word[31:28] == AK_KIND_MARK) begin
          good = crc_bits(m_crc, {16'h0000, word[31:16]}, 16) == word[15:0];
          if (good) begin
            m_cnt_frame++;
            m_event();
            m_write(word);
            if (m_state == ST_CHECK) m_relocks++;
            m_end(1'b1, '0, m_state == ST_CHECK);
            m_crc_bad = 1'b0;
            m_state   = ST_GAP;
          end else if (m_state == ST_CHECK) begin
            m_end(1'b0, '0, 1'b0);
            m_state = ST_HUNT;
          end else begin
            cause = C_CRC;
            m_cnt_crc++;
            m_event();
            m_state = ST_GAP;
            if (m_crc_bad) begin
              cause |= C_ALIGN;
              m_cnt_align++;
              m_state = ST_HUNT;
            end
            m_crc_bad = 1'b1;
            m_end(1'b0, cause, 1'b0);
          end
        end else if (m_count == AK_FRAME_BODY_MAX) begin
          if (m_state == ST_FRAME) begin
            m_cnt_long++;
            m_cnt_align++;
            m_event();
            m_end(1'b0, C_LONG | C_ALIGN, 1'b0);
          end else begin
            m_end(1'b0, '0, 1'b0);
          end
          m_state = ST_HUNT;
          if (found) m_enter_check(found_offset);
        end else begin
          m_write(word);
          m_crc = crc_bits(m_crc, word, 32);
          m_count++;
        end
      end
    endcase
  endfunction

  // Apply the resync hold for this cycle
  function automatic void m_hold_cycle(bit hold);
    if (hold != m_hold) begin
      if (cyc - last_fifo_op < GUARD)
        construction("resync hold edge too close to a frame boundary");
      hold_edge = cyc;
    end
    m_hold = hold;
    if (hold) begin
      m_pending = 1'b0;
      m_frame.delete();
      if (m_state == ST_CHECK || m_state == ST_FRAME) m_skip = 1'b1;
    end
  endfunction

  // Take one delivered entry, then write a pending token if it now fits
  function automatic logic [AK_RXW_W-1:0] m_pop(output int deadline);
    logic [AK_RXW_W-1:0] word;
    if (cyc - last_refusal < GUARD)
      construction("FIFO drained within the receiver latency of a refusal");
    word = exp_word.pop_front();
    deadline = exp_deadline.pop_front();
    if (m_pending && !m_hold && exp_word.size() < DEPTH) begin
      m_push(token_word(m_pending_cause), 0);
      m_pending = 1'b0;
      m_tokens++;
    end
    return word;
  endfunction

  // Clock, driver and scoreboard

  bit last_enable;

  // One cycle of driver, model and scoreboard, at the falling edge
  task automatic cycle_step();
    logic [31:0] raw;
    logic [AK_RXW_W-1:0] want;
    int deadline;
    bit send;

    cyc++;
    if (cyc > watchdog) fail($sformatf("watchdog expired after %0d cycles", watchdog));

    // Drive the inputs of this cycle
    ak_rst_n = tb_rst_n;
    ak_cfg_enable = tb_enable;
    ak_ready = tb_ready;
    ak_resync_hold = tb_hold;
    ak_rx_ready = ready_random.draw(100) < ready_pct;
    send = link_on && link_random.draw(100) < valid_pct;
    raw = link_random.next();
    if (send) begin
      if (stream.size() < 32) push_idle(1);
      for (int i = 31; i >= 0; i--) raw[i] = stream.pop_front();
      if (mark_bit >= bits_out && mark_bit < bits_out + 32) mark_time = cyc;
      bits_out += 32;
    end
    ak_link_valid = send;
    ak_link_data  = raw;
    #1;

    if (!tb_rst_n) begin
      m_flush();
      m_clear_counts();
      last_enable = tb_enable;
      return;
    end

    // Idle only after a cycle of hold, with nothing held
    if (ak_lrx_idle && (!hold_last || ak_rx_fill != 0 || ak_rx_valid))
      fail($sformatf("idle at cycle %0d with hold %0d a cycle ago, fill %0d, valid %0d", cyc, hold_last,
                     ak_rx_fill, ak_rx_valid));
    hold_last = tb_hold;

    // Count event pulses
    seen_word += int'(ak_lrx_word_evt);
    seen_frame += int'(ak_lrx_frame_evt);
    seen_crc += int'(ak_lrx_crc_evt);
    seen_align += int'(ak_lrx_align_evt);
    seen_ovf += int'(ak_lrx_overflow_evt);
    seen_long += int'(ak_lrx_long_evt);
    if (ak_lrx_log_valid !== ak_lrx_long_evt) fail("frame too long without its log entry");
    if (ak_lrx_log_valid && ak_lrx_log !== {16'd0, 5'(LINK_NUMBER), AK_CAUSE_LONG, ak_cn})
      fail($sformatf("log entry %h of a frame too long", ak_lrx_log));
    seen_discard += int'(ak_lrx_discard_evt);

    // Follow enable changes
    if (!tb_enable && last_enable) begin
      if (cyc - last_event < GUARD)
        construction("link disabled within the receiver latency of a counted event");
      m_flush();
    end
    if (tb_enable && !last_enable) m_flush();
    last_enable = tb_enable;
    if (!tb_enable && ak_rx_valid) fail("output valid while the link is disabled");

    m_hold_cycle(tb_hold);

    // Compare a delivered entry
    if (ak_rx_valid && ak_rx_ready) begin
      if (exp_word.size() == 0)
        fail($sformatf("unexpected output %h at cycle %0d", ak_rx_word, cyc));
      want = m_pop(deadline);
      if (ak_rx_word !== want)
        fail($sformatf(
             "output %h, expected %h at cycle %0d (entry %0d)", ak_rx_word, want, cyc, got.size()));
      if (deadline != 0 && cyc > deadline)
        fail($sformatf("relock frame delivered at cycle %0d, deadline %0d", cyc, deadline));
      got.push_back(ak_rx_word);
    end

    if (!ak_rx_ready) drain_free = 1'b0;
    else if (exp_word.size() == 0 && m_frame.size() == 0 && !m_pending) drain_free = 1'b1;

    // Feed the model the raw word of this cycle
    if (send && tb_enable) begin
      if (tb_ready) begin
        m_cnt_word++;
        m_word(raw);
      end else begin
        m_cnt_discard++;
      end
    end
  endtask

  always @(negedge ak_clk) cycle_step();

  // Let cycles pass; the test steers the inputs between the edges
  task automatic run(int cycles);
    repeat (cycles) @(posedge ak_clk);
    #2;
  endtask

  // Pause the link until every pulse is out, then compare counts and status
  task automatic checkpoint(string tag);
    bit was_on;
    was_on  = link_on;
    link_on = 1'b0;
    run(2 * GUARD);
    if (seen_word != m_cnt_word || seen_discard != m_cnt_discard)
      fail($sformatf(
           "%s: word pulses %0d/%0d discards %0d/%0d (seen/expected)",
           tag,
           seen_word,
           m_cnt_word,
           seen_discard,
           m_cnt_discard
           ));
    if (seen_frame != m_cnt_frame || seen_crc != m_cnt_crc || seen_align != m_cnt_align ||
        seen_ovf != m_cnt_ovf || seen_long != m_cnt_long)
      fail($sformatf(
           "%s: pulses frame %0d/%0d crc %0d/%0d align %0d/%0d overflow %0d/%0d long %0d/%0d",
           tag,
           seen_frame,
           m_cnt_frame,
           seen_crc,
           m_cnt_crc,
           seen_align,
           m_cnt_align,
           seen_ovf,
           m_cnt_ovf,
           seen_long,
           m_cnt_long
           ));
    if (int'(ak_rx_fill) != exp_word.size() + m_frame.size())
      fail($sformatf("%s: fill %0d, expected %0d", tag, ak_rx_fill, exp_word.size() + m_frame.size()
           ));
    if (tb_enable && ak_rx_locked != (m_state == ST_GAP || m_state == ST_FRAME))
      fail($sformatf("%s: locked %0d, model state %0d", tag, ak_rx_locked, m_state));
    $display("[%s] %s: cycle %0d, %0d delivered, %0d frames, %0d tokens, fill %0d", test_name, tag,
             cyc, got.size(), m_commits, m_tokens, ak_rx_fill);
    link_on = was_on;
  endtask

  // Deliver everything the model expects
  task automatic drain(string tag);
    int saved;
    int limit;
    saved = ready_pct;
    ready_pct = 100;
    limit = cyc + 400;
    while (exp_word.size() != 0 || ak_rx_valid) begin
      if (cyc > limit) fail($sformatf("%s: %0d entries never delivered", tag, exp_word.size()));
      run(1);
    end
    ready_pct = saved;
  endtask

  // Send every queued frame bit, the last ones padded with an idle word
  task automatic flush_stream();
    push_idle(1);
    while (stream.size() >= 32) run(1);
  endtask

  // Tests

  int tokens_seen[int];

  function automatic void count_tokens();
    tokens_seen.delete();
    foreach (got[i]) begin
      if (got[i][AK_RXW_TOKEN_BIT]) begin
        if (tokens_seen.exists(int'(got[i][3:0]))) tokens_seen[int'(got[i][3:0])]++;
        else tokens_seen[int'(got[i][3:0])] = 1;
      end
    end
  endfunction

  function automatic int tokens_with(logic [CAUSE_W-1:0] cause);
    count_tokens();
    return tokens_seen.exists(int'(cause)) ? tokens_seen[int'(cause)] : 0;
  endfunction

  function automatic int tokens_total();
    int total;
    count_tokens();
    total = 0;
    foreach (tokens_seen[i]) total += tokens_seen[i];
    return total;
  endfunction

  // Every frame sent clean must come out intact and in order
  task automatic expect_all_sent(string tag);
    if (got.size() != sent_good.size())
      fail($sformatf(
           "%s: %0d words delivered, %0d sent in good frames", tag, got.size(), sent_good.size()));
    foreach (got[i]) begin
      if (got[i] !== sent_good[i])
        fail($sformatf("%s: word %0d is %h, sent %h", tag, i, got[i], sent_good[i]));
    end
  endtask

  // Send frames one per period, or back to back when period is 0
  task automatic traffic(int frames, int period, int body_min, int body_max, int gap_max,
                         int options);
    for (int n = 0; n < frames; n++) begin
      send_frame(body_min + traffic_random.draw(body_max - body_min + 1), options);
      if (gap_max > 0) push_idle(traffic_random.draw(gap_max + 1));
      if (period > 0) run(period);
      else while (stream.size() > 256) run(1);
    end
    flush_stream();
  endtask

  task automatic test_offsets();
    for (int offset = 0; offset < 32; offset++) begin
      tb_enable = 1'b0;
      run(4);
      stream.delete();
      push_shift(offset);
      tb_enable = 1'b1;
      traffic(6, 0, 0, 8, 3, 0);
      checkpoint($sformatf("offset %0d", offset));
      if (!ak_rx_locked) fail($sformatf("not locked at offset %0d", offset));
    end
    drain("offsets");
    expect_all_sent("offsets");
    if (m_commits != 6 * 32) fail("model did not deliver every frame");
  endtask

  task automatic test_back_to_back();
    for (int segment = 0; segment < 4; segment++) begin
      tb_enable = 1'b0;
      run(4);
      stream.delete();
      push_shift(traffic_random.draw(32));
      tb_enable = 1'b1;
      traffic(60, 0, 0, AK_FRAME_BODY_MAX, 0, 0);
      drain("segment");
      checkpoint($sformatf("segment %0d", segment));
    end
    drain("back to back");
    expect_all_sent("back to back");
  endtask

  task automatic test_idle_gaps();
    valid_pct = 70;
    ready_pct = 80;
    push_shift(13);
    traffic(150, 0, 0, 20, 20, 0);
    checkpoint("gaps");
    traffic(50, PERIOD, 0, 6, 0, 0);
    drain("gaps");
    checkpoint("periodic");
    expect_all_sent("idle gaps");
  endtask

  task automatic test_lengths();
    int longs;
    push_shift(7);
    for (int body = 0; body <= AK_FRAME_BODY_MAX; body++) begin
      send_frame(body, 0);
      push_idle(traffic_random.draw(3));
      flush_stream();
    end
    drain("bodies 0 to 62");
    checkpoint("bodies 0 to 62");
    expect_all_sent("bodies 0 to 62");
    longs = 0;
    for (int body = AK_FRAME_BODY_MAX + 1; body <= AK_FRAME_BODY_MAX + 8; body++) begin
      frames_sent++;
      build_frame(body);
      foreach (frame_words[i]) push_word(frame_words[i]);
      push_idle(2);
      longs++;
      send_frame(traffic_random.draw(11), 0);
      push_idle(1);
      flush_stream();
    end
    drain("too long");
    checkpoint("too long");
    if (tokens_with(C_LONG | C_ALIGN) != longs || tokens_total() != longs)
      fail($sformatf("%0d too-long tokens for %0d long frames", tokens_with(C_LONG | C_ALIGN), longs
           ));
    if (m_cnt_long != longs) fail("model long count");
    expect_all_sent_tokens_removed("too long");
  endtask

  // Expected tokens of a run of good and bad frames
  int want_crc, want_crc_align;

  task automatic send_pattern(string pattern, int bad_option);
    bit locked;
    bit bad_before;
    locked = 1'b1;
    bad_before = 1'b0;
    foreach (pattern[i]) begin
      if (pattern[i] == "g") begin
        send_frame(traffic_random.draw(7), 0);
        locked = 1'b1;
        bad_before = 1'b0;
      end else begin
        send_frame(traffic_random.draw(7), bad_option);
        if (locked) begin
          if (bad_before) begin
            want_crc_align++;
            locked = 1'b0;
            bad_before = 1'b0;
          end else begin
            want_crc++;
            bad_before = 1'b1;
          end
        end
      end
      run(PERIOD);
    end
  endtask

  // Compare the CRC tokens delivered with the pattern's expectation
  task automatic expect_crc_tokens(string tag);
    int crc_only;
    int crc_align;
    crc_only  = tokens_with(C_CRC);
    crc_align = tokens_with(C_CRC | C_ALIGN);
    if (crc_only != want_crc || crc_align != want_crc_align || tokens_total() != crc_only + crc_align)
      fail($sformatf(
           "%s: CRC tokens %0d and %0d, expected %0d and %0d",
           tag,
           crc_only,
           crc_align,
           want_crc,
           want_crc_align
           ));
  endtask

  task automatic test_crc();
    deadline_on = 1'b1;
    push_shift(21);
    send_pattern("gg", 0);
    send_pattern("gbgbbgggbbbggbgbgbbgg", F_BAD_CRC);
    flush_stream();
    checkpoint("crc");
    drain("crc");
    expect_crc_tokens("crc");
    expect_all_sent_tokens_removed("crc");
  endtask

  // Delivered frame words, tokens left out, must be the good frames sent
  task automatic expect_all_sent_tokens_removed(string tag);
    int index;
    index = 0;
    foreach (got[i]) begin
      if (!got[i][AK_RXW_TOKEN_BIT]) begin
        if (index >= sent_good.size() || got[i] !== sent_good[index])
          fail($sformatf("%s: delivered word %0d is %h, not the good frames sent", tag, i, got[i]));
        index++;
      end
    end
    if (index != sent_good.size())
      fail($sformatf("%s: %0d good-frame words delivered of %0d", tag, index, sent_good.size()));
  endtask

  task automatic test_marker();
    deadline_on = 1'b1;
    push_shift(30);
    send_pattern("gg", 0);
    send_pattern("gbggbbggbggbbbgg", F_BAD_MARK);
    flush_stream();
    checkpoint("marker");
    drain("marker");
    expect_crc_tokens("marker");
    expect_all_sent_tokens_removed("marker");
  endtask

  // Send the first frame after a slip and wait for its marker, which must be
  // delivered within 3 crossings of its sync word
  task automatic send_relock(string tag);
    logic [AK_RXW_W-1:0] marker;
    int first;
    int limit;
    bit seen;
    mark_bit = bits_out + stream.size() + 31;
    mark_time = -1;
    first = got.size();
    send_frame(1 + traffic_random.draw(4), 0);
    marker = {1'b0, frame_words[frame_words.size()-1]};

    // Find the cycle of its sync word
    limit  = cyc + 4 * PERIOD;
    while (mark_time < 0) begin
      if (cyc > limit) fail($sformatf("%s: sync word after the slip never sent", tag));
      run(1);
    end

    // Wait for its marker at the output
    seen = 1'b0;
    while (!seen) begin
      if (cyc > mark_time + 3 * PERIOD)
        fail($sformatf(
             "%s: no relock within 3 crossings of the sync word at cycle %0d", tag, mark_time));
      run(1);
      for (int i = first; i < got.size(); i++) if (got[i] === marker) seen = 1'b1;
    end
    if (!ak_rx_locked) fail($sformatf("%s: marker delivered but not locked", tag));
  endtask

  task automatic test_slip();
    int slips;
    int losses;
    deadline_on = 1'b1;
    push_shift(3);
    traffic(4, PERIOD, 0, 4, 0, 0);
    for (slips = 0; slips < 24; slips++) begin
      send_frame(1 + traffic_random.draw(4), (slips % 2) ? F_SLIP_INS : F_SLIP_DEL);
      run(PERIOD);
      send_relock($sformatf("slip %0d", slips));
      traffic(2, PERIOD, 0, 4, 0, 0);
      if (slips % 6 == 5) checkpoint($sformatf("slip %0d", slips));
    end
    drain("slip");
    checkpoint("slip");
    losses = tokens_with(C_ALIGN) + tokens_with(C_CRC | C_ALIGN) + tokens_with(C_LONG | C_ALIGN);
    if (losses != slips) fail($sformatf("%0d alignment losses for %0d slips", losses, slips));
  endtask

  // Restart the link with the sync words at a given offset
  task automatic restart(int shift);
    checkpoint($sformatf("before offset %0d", shift));
    tb_enable = 1'b0;
    run(4);
    stream.delete();
    push_shift(shift);
    tb_enable = 1'b1;
  endtask

  // Compare the slip's tokens and counted events with the rule
  task automatic expect_slip(string tag, int first, int align_before, int crc_before, bit loss);
    int tokens;
    checkpoint(tag);
    tokens = 0;
    for (int i = first; i < got.size(); i++) begin
      if (got[i][AK_RXW_TOKEN_BIT]) begin
        tokens++;
        if (got[i] !== token_word(C_ALIGN))
          fail($sformatf("%s: token %h, expected lost alignment only", tag, got[i]));
      end
    end
    if (tokens != int'(loss) || seen_align - align_before != int'(loss))
      fail($sformatf(
           "%s: %0d tokens and %0d losses, expected %0d",
           tag,
           tokens,
           seen_align - align_before,
           loss
           ));
    if (seen_crc != crc_before) fail($sformatf("%s: CRC error counted", tag));
  endtask

  task automatic test_slip_cases();
    int offsets[4] = '{0, 3, 17, 31};
    int first;
    int align_before;
    int crc_before;
    string tag;
    deadline_on = 1'b1;
    foreach (offsets[n]) begin
      for (int insert = 0; insert < 2; insert++) begin
        // Slip in the middle of a locked frame
        tag = $sformatf("frame, offset %0d, %s", offsets[n], insert ? "insert" : "delete");
        restart(offsets[n]);
        traffic(3, PERIOD, 0, 4, 0, 0);
        drain(tag);
        checkpoint(tag);
        first = got.size();
        align_before = seen_align;
        crc_before = seen_crc;
        send_slipped(8, 4, insert[0]);
        run(PERIOD);
        send_relock(tag);
        traffic(2, PERIOD, 0, 4, 0, 0);
        drain(tag);
        expect_slip(tag, first, align_before, crc_before, 1'b1);

        // Slip in the idle words between frames
        tag = $sformatf("gap, offset %0d, %s", offsets[n], insert ? "insert" : "delete");
        restart(offsets[n]);
        traffic(3, PERIOD, 0, 4, 0, 0);
        drain(tag);
        checkpoint(tag);
        first = got.size();
        align_before = seen_align;
        crc_before = seen_crc;
        push_idle(2);
        if (insert) push_shift(1);
        else void'(stream.pop_back());
        run(4);
        send_relock(tag);
        traffic(2, PERIOD, 0, 4, 0, 0);
        drain(tag);
        expect_slip(tag, first, align_before, crc_before, 1'b1);

        // Slip in the frame that Check takes after Hunt
        tag = $sformatf("check, offset %0d, %s", offsets[n], insert ? "insert" : "delete");
        restart(offsets[n]);
        first = got.size();
        align_before = seen_align;
        crc_before = seen_crc;
        send_slipped(8, 4, insert[0]);
        run(PERIOD);
        send_relock(tag);
        traffic(2, PERIOD, 0, 4, 0, 0);
        drain(tag);
        expect_slip(tag, first, align_before, crc_before, 1'b0);
      end
    end
    expect_all_sent_tokens_removed("slip cases");
  endtask

  task automatic test_overflow();
    int merged_before;
    push_shift(9);
    traffic(3, PERIOD, 2, 6, 0, 0);
    drain("overflow start");
    checkpoint("locked");

    // Fill the FIFO while the merger holds the link back
    ready_pct = 0;
    traffic(12, PERIOD, 6, 12, 0, 0);

    // Send more frames until a token waits for room, so that the next two merge into it
    for (int extra = 0; extra < 16 && !m_pending; extra++) traffic(1, PERIOD, 6, 12, 0, 0);
    checkpoint("filled");
    if (m_cnt_ovf == 0) fail("no overflow while held");
    if (!m_pending) fail("no pending token after the fill");
    merged_before = m_merged;
    // A CRC error and a long frame, both merged into the pending token
    traffic(1, PERIOD, 3, 6, 0, F_BAD_CRC);
    build_frame(AK_FRAME_BODY_MAX + 4);
    foreach (frame_words[i]) push_word(frame_words[i]);
    run(6 * PERIOD);
    traffic(6, PERIOD, 0, 6, 0, 0);
    checkpoint("full");
    if (ak_rx_fill != DEPTH) fail($sformatf("fill %0d while full", ak_rx_fill));
    if (!m_pending) fail("no pending token while full");

    // Release the link and deliver everything
    drain("overflow");
    checkpoint("drained");
    if (m_merged == merged_before) fail("no merged token");
    if (tokens_with(C_OVF) == 0) fail("no overflow token delivered");
    if (tokens_with(C_OVF | C_CRC | C_LONG | C_ALIGN) != 1)
      fail("no token with the merged causes overflow, CRC, too long and lost alignment");
    count_tokens();
    foreach (tokens_seen[cause]) begin
      $display("[%s] token cause %b: %0d", test_name, cause[3:0], tokens_seen[cause]);
    end

    // Partial drains between held phases
    for (int phase = 0; phase < 6; phase++) begin
      ready_pct = 0;
      traffic(8, PERIOD, 0, 10, 0, (phase == 3) ? F_BAD_CRC : 0);
      link_on = 1'b0;
      run(GUARD);
      ready_pct = 100;
      run(5 + traffic_random.draw(36));
      ready_pct = 0;
      run(GUARD);
      link_on = 1'b1;
      checkpoint($sformatf("phase %0d", phase));
    end
    link_on = 1'b0;
    run(GUARD);
    drain("phases");
    link_on = 1'b1;
    checkpoint("end");
  endtask

  task automatic test_enable();
    push_shift(17);
    ready_pct = 70;
    traffic(5, PERIOD, 0, 6, 0, 0);
    for (int n = 0; n < 12; n++) begin
      // Disable in the middle of a long frame body
      send_frame(40, 0);
      run(20 + traffic_random.draw(5));
      tb_enable = 1'b0;
      run(1);
      if (ak_rx_valid) fail("output valid after disable");
      run(2 + traffic_random.draw(29));
      if (ak_rx_fill != 0) fail("FIFO not empty while disabled");
      stream.delete();
      push_shift(traffic_random.draw(32));
      tb_enable = 1'b1;
      traffic(4, PERIOD, 0, 6, 0, 0);
      checkpoint($sformatf("enable %0d", n));
      if (!ak_rx_locked) fail("not locked after enable");
    end
    // Disable with words held at the output
    ready_pct = 0;
    traffic(3, PERIOD, 4, 6, 0, 0);
    link_on = 1'b0;
    run(GUARD);
    tb_enable = 1'b0;
    run(4);
    tb_enable = 1'b1;
    link_on   = 1'b1;
    ready_pct = 100;
    traffic(3, PERIOD, 0, 6, 0, 0);
    drain("enable");
    checkpoint("enable end");
  endtask

  task automatic test_ready();
    tb_ready = 1'b0;
    push_shift(11);
    traffic(20, PERIOD, 0, 6, 0, 0);
    checkpoint("sweep");
    if (m_cnt_discard == 0 || got.size() != 0) fail("words not discarded before ready");
    // Become ready in the middle of a frame
    send_frame(30, 0);
    run(10);
    tb_ready = 1'b1;
    traffic(10, PERIOD, 0, 6, 0, 0);
    drain("ready");
    checkpoint("ready");
    if (m_commits != 10) fail($sformatf("%0d frames after ready, expected 10", m_commits));
  endtask

  task automatic test_resync();
    int commits;
    push_shift(5);
    traffic(5, PERIOD, 0, 6, 0, 0);

    // Hold between frames, with a CRC error inside the hold
    link_on = 1'b0;
    run(GUARD);
    tb_hold = 1'b1;
    run(GUARD);
    link_on = 1'b1;
    commits = m_commits;
    traffic(4, PERIOD, 0, 6, 0, 0);
    traffic(1, PERIOD, 0, 6, 0, F_BAD_CRC);
    traffic(2, PERIOD, 0, 6, 0, 0);
    checkpoint("held");
    if (m_commits != commits || ak_rx_fill != 0) fail("frames committed during the hold");
    tb_hold = 1'b0;
    run(GUARD);
    traffic(4, PERIOD, 0, 6, 0, 0);

    // Raise and drop the hold in the middle of long frames
    for (int n = 0; n < 6; n++) begin
      send_frame(50, 0);
      run(20);
      tb_hold = 1'b1;
      run(40 + PERIOD);
      send_frame(50, 0);
      run(20);
      tb_hold = 1'b0;
      run(40 + PERIOD);
      traffic(3, PERIOD, 0, 6, 0, 0);
      checkpoint($sformatf("hold %0d", n));
    end

    // Drop a pending token at the hold
    ready_pct = 0;
    traffic(24, PERIOD, 8, 12, 0, 0);
    link_on = 1'b0;
    run(GUARD);
    if (!m_pending) fail("no pending token before the hold");
    tb_hold = 1'b1;
    run(GUARD);
    ready_pct = 100;
    drain("hold drain");
    run(GUARD);
    if (ak_rx_fill != 0) fail("FIFO not drained during the hold");
    tb_hold = 1'b0;
    run(GUARD);
    link_on = 1'b1;
    traffic(4, PERIOD, 0, 6, 0, 0);
    drain("resync");
    checkpoint("resync end");
  endtask

  task automatic test_resync_idle();
    push_shift(7);
    traffic(4, PERIOD, 0, 6, 0, 0);
    drain("idle start");
    run(2);
    if (ak_lrx_idle) fail("idle without the hold");

    // Hold committed frames in the FIFO, then drain them in the hold
    ready_pct = 0;
    traffic(3, PERIOD, 8, 12, 0, 0);
    link_on = 1'b0;
    run(GUARD);
    if (ak_rx_fill == 0) fail("no frame held before the hold");
    tb_hold = 1'b1;
    run(GUARD);
    if (ak_lrx_idle) fail($sformatf("idle with %0d entries held", ak_rx_fill));
    drain("idle drain");
    run(2);
    if (!ak_lrx_idle) fail("not idle after the drain in the hold");
    tb_hold = 1'b0;
    run(2);
    if (ak_lrx_idle) fail("idle after the hold fell");

    // A disabled link in the hold is idle
    tb_hold = 1'b1;
    tb_enable = 1'b0;
    run(4);
    if (!ak_lrx_idle) fail("disabled link not idle in the hold");
    tb_hold = 1'b0;
    run(GUARD);
    tb_enable = 1'b1;
    ready_pct = 100;
    link_on = 1'b1;
    stream.delete();
    push_shift(3);
    traffic(4, PERIOD, 0, 6, 0, 0);
    drain("idle end");
    checkpoint("idle end");
    if (m_commits == 0) fail("no frame after the hold");
  endtask

  task automatic test_reset();
    push_shift(19);
    for (int n = 0; n < 10; n++) begin
      traffic(3, PERIOD, 0, 6, 0, 0);
      checkpoint($sformatf("before reset %0d", n));
      send_frame(20, 0);
      run(5 + traffic_random.draw(11));
      tb_rst_n = 1'b0;
      run(1 + traffic_random.draw(3));
      stream.delete();
      // The first word after the release starts a frame
      push_shift(traffic_random.draw(32));
      valid_pct = 100;
      tb_rst_n  = 1'b1;
      traffic(4, PERIOD, 0, 6, 0, 0);
      checkpoint($sformatf("after reset %0d", n));
      if (!ak_rx_locked) fail("not locked after reset");
    end
    drain("reset");
  endtask

  // Let the parser take every word until the FIFO is empty
  task automatic calm();
    int limit;
    ready_pct = 100;
    limit = cyc + 400;
    while (!drain_free) begin
      if (cyc > limit) fail("FIFO never drained");
      run(1);
    end
  endtask

  task automatic test_random();
    int options;
    int pick;
    int body;
    deadline_on = 1'b0;
    valid_pct   = 90;
    ready_pct   = 85;
    push_shift(traffic_random.draw(32));
    for (int n = 0; n < 1500; n++) begin
      options = 0;
      pick = traffic_random.draw(40);
      case (pick)
        0: options = F_BAD_CRC;
        1: options = F_BAD_MARK;
        2: options = F_FLIP;
        3: options = F_SLIP_DEL;
        4: options = F_SLIP_INS;
        5: push_shift(1 + traffic_random.draw(31));
        default: options = 0;
      endcase
      body = (traffic_random.draw(10) == 0) ? traffic_random.draw(AK_FRAME_BODY_MAX + 1) : traffic_random.draw(9);
      if (traffic_random.draw(50) == 0) body = AK_FRAME_BODY_MAX + 1 + traffic_random.draw(10);
      if (body > 24) calm();
      if (body > AK_FRAME_BODY_MAX) begin
        build_frame(body);
        foreach (frame_words[i]) push_word(frame_words[i]);
      end else begin
        send_frame(body, options);
      end
      if (body > 24) begin
        flush_stream();
        while (exp_word.size() > 16) run(1);
        ready_pct = 85;
      end
      push_idle(traffic_random.draw(4));
      while (stream.size() > 96) run(1);
      // Held phases, then safe edges with the link paused
      pick = traffic_random.draw(100);
      case (pick)
        0: begin
          ready_pct = 0;
          run(50 + traffic_random.draw(101));
          link_on = 1'b0;
          run(GUARD);
          drain("random hold");
          ready_pct = 85;
          link_on   = 1'b1;
        end
        1: begin
          link_on = 1'b0;
          run(GUARD);
          tb_enable = 1'b0;
          run(1 + traffic_random.draw(10));
          tb_enable = 1'b1;
          link_on   = 1'b1;
        end
        2: begin
          link_on = 1'b0;
          run(GUARD);
          tb_hold = 1'b1;
          run(GUARD);
          link_on = 1'b1;
          traffic(1 + traffic_random.draw(4), 0, 0, 8, 2, 0);
          link_on = 1'b0;
          run(GUARD);
          tb_hold = 1'b0;
          run(GUARD);
          link_on = 1'b1;
        end
        default: ;
      endcase
      if (n % 250 == 249) checkpoint($sformatf("frame %0d", n + 1));
    end
    link_on = 1'b0;
    run(GUARD);
    tb_hold = 1'b0;
    run(GUARD);
    drain("random");
    checkpoint("random end");
    if (m_commits < 500 || m_cnt_crc == 0 || m_cnt_align == 0 || m_cnt_long == 0)
      fail("random run did not reach its cases");
  endtask


  initial begin
    logic [15:0] check;

    if (!$value$plusargs("test=%s", test_name)) test_name = "lrx_random";
    watchdog = 200000;

    // Check the CRC model against the catalogue value for "123456789"
    check = AK_CRC16_INIT;
    check = crc_bits(check, "1234", 32);
    check = crc_bits(check, "5678", 32);
    check = crc_bits(check, {24'h0, "9"}, 8);
    if (check != 16'h29B1) fail($sformatf("CRC model gives %h for the check string", check));

    tb_rst_n = 1'b0;
    tb_enable = 1'b1;
    tb_ready = 1'b1;
    tb_hold = 1'b0;
    hold_last = 1'b0;
    link_on = 1'b1;
    valid_pct = 100;
    ready_pct = 100;
    frame_ts = 8'h00;
    bits_out = 0;
    mark_bit = -1;
    mark_time = -1;
    last_refusal = -1000;
    last_fifo_op = -1000;
    last_event = -1000;
    hold_edge = -1000;
    deadline_on = 1'b0;
    drain_free = 1'b0;
    m_hold = 1'b0;
    m_flush();
    m_clear_counts();
    run(3);
    tb_rst_n = 1'b1;
    $display("[%s] started", test_name);

    case (test_name)
      "lrx_offsets": test_offsets();
      "lrx_back_to_back": test_back_to_back();
      "lrx_idle_gaps": test_idle_gaps();
      "lrx_lengths": test_lengths();
      "lrx_crc": test_crc();
      "lrx_marker": test_marker();
      "lrx_slip": test_slip();
      "lrx_slip_cases": test_slip_cases();
      "lrx_overflow": test_overflow();
      "lrx_enable": test_enable();
      "lrx_ready": test_ready();
      "lrx_resync": test_resync();
      "lrx_resync_idle": test_resync_idle();
      "lrx_reset": test_reset();
      "lrx_random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain("end");
    if (exp_word.size() != 0 || m_pending) fail("entries left in the model at the end");
    $display("[%s] %0d cycles, %0d words delivered, %0d frames, %0d tokens", test_name, cyc,
             got.size(), m_commits, m_tokens);
    foreach (ak_tb_pkg::sources[i])
      $display("[%s] source %s: %0d draws", test_name, ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    $display("TEST PASSED");
    $finish;
  end

endmodule
