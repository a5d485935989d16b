// Parser unit test
module tb_ak_prs;

`include "ak_pdc_defs.vh"
`include "ak_front_defs.vh"

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [11:0] cn = '0;
  logic cfg_enable = 1'b1;
  logic cfg_format = 1'b0;
  logic cfg_group = 1'b0;
  logic restart = 1'b0;
  logic hold = 1'b0;
  logic idle;
  logic rx_valid = 1'b0;
  logic rx_ready;
  logic [32:0] rx_word = '0;
  logic [11:0] rx_cn = '0;
  logic prs_valid;
  logic prs_ready = 1'b0;
  logic [AK_PITEM_W-1:0] prs_data;
  logic malformed_evt;
  logic ts_evt;

  ak_prs u_dut (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_cn(cn),
      .ak_cfg_enable(cfg_enable),
      .ak_cfg_format(cfg_format),
      .ak_cfg_group(cfg_group),
      .ak_resync_restart(restart),
      .ak_resync_hold(hold),
      .ak_rx_valid(rx_valid),
      .ak_rx_ready(rx_ready),
      .ak_rx_word(rx_word),
      .ak_rx_cn(rx_cn),
      .ak_prs_valid(prs_valid),
      .ak_prs_ready(prs_ready),
      .ak_prs_data(prs_data),
      .ak_prs_malformed_evt(malformed_evt),
      .ak_prs_ts_evt(ts_evt),
      .ak_prs_idle(idle)
  );

  // Stimulus and expected items
  logic [44:0] inq[$];
  logic [AK_PITEM_W-1:0] expq[$];
  int exp_malformed, exp_ts, got_malformed, got_ts;
  int items_checked, tokens_checked, ranges_checked, errors_checked, hits_checked;
  int valid_pct = 90;
  int ready_pct = 80;
  int cycle = 0;
  ak_tb_pkg::ak_tb_random rx_random;
  ak_tb_pkg::ak_tb_random ready_random;
  ak_tb_pkg::ak_tb_random frames_random;
  ak_tb_pkg::ak_tb_random traffic_random;

  initial begin
    rx_random = new("rx");
    ready_random = new("ready");
    frames_random = new("frames");
    traffic_random = new("traffic");
  end

  // Print the draws of every random source
  task automatic print_sources();
    foreach (ak_tb_pkg::sources[i])
      $display("[prs] source %s: %0d draws", ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // Drive the receiver stream
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
    end else begin
      if (rx_valid && rx_ready) void'(inq.pop_front());
      if (!rx_valid || rx_ready) begin
        if (inq.size() > (rx_valid && rx_ready ? 0 : 0) && rx_random.draw(100) < valid_pct) begin
          rx_valid <= 1'b1;
          rx_word  <= inq[0][32:0];
          rx_cn    <= inq[0][44:33];
        end else begin
          rx_valid <= 1'b0;
          rx_word  <= 33'(rx_random.next());
        end
      end
      prs_ready <= ready_random.draw(100) < ready_pct;
    end
  end

  // Count taken and refused words while the rate is measured
  bit rate_on = 1'b0;
  longint rate_taken, rate_refused, rate_cycles;

  always @(posedge clk) begin
    if (rate_on) begin
      rate_cycles++;
      if (rx_valid && rx_ready) rate_taken++;
      if (rx_valid && !rx_ready) rate_refused++;
    end
  end

  // Check every item against the model
  always @(posedge clk) begin
    if (rst_n) begin
      if (malformed_evt) got_malformed++;
      if (ts_evt) got_ts++;
      if (prs_valid && prs_ready) begin
        if (expq.size() == 0) fail($sformatf("unexpected item %h", prs_data));
        if (prs_data !== expq[0]) fail($sformatf("item %h, expected %h", prs_data, expq[0]));
        void'(expq.pop_front());
        items_checked++;
        case (prs_data[AK_PITEM_TYPE_LSB+:2])
          AK_LBEAT_RANGE: ranges_checked++;
          AK_LBEAT_ERROR: errors_checked++;
          AK_LBEAT_FRAME_END: tokens_checked++;
          default: hits_checked++;
        endcase
      end
    end
  end

  // Reference model of the parser, written from the interface reference
  bit m_adopt;
  logic [11:0] m_e;
  bit m_pend;
  bit m_stale;
  logic [15:0] m_cause;
  bit f_ctx;
  logic [11:0] f_ctx_cn;
  logic [5:0] f_ctx_dev;
  bit f_drop;
  int f_td;
  logic [11:0] f_td_cn;
  logic [5:0] f_td_dev;

  // Crossings that the pushed words waited in the frame FIFO
  int wait_crossings = 0;

  function automatic logic [11:0] arrival();
    return cn - 12'(wait_crossings);
  endfunction

  function automatic logic [11:0] extend(input logic [7:0] ts);
    for (int a = 0; a < 256; a++) begin
      logic [11:0] c = arrival() - 12'(a);
      if (c[7:0] == ts) return c;
    end
    return 'x;
  endfunction

  function automatic int age(input logic [11:0] c);
    return int'(12'(cn - c));
  endfunction

  function automatic logic [AK_PITEM_W-1:0] tok(input int t, input logic [11:0] first, input logic [11:0] last,
                                                input logic [15:0] cause);
    logic [AK_PITEM_W-1:0] it = '0;
    it[AK_PITEM_TYPE_LSB+:2] = 2'(t);
    it[AK_TOK_FIRST_LSB+:12] = first;
    it[AK_TOK_LAST_LSB+:12] = last;
    it[AK_TOK_CAUSE_LSB+:16] = cause;
    return it;
  endfunction

  function automatic void model_reset();
    m_adopt = 1; m_pend = 0; m_cause = 0; m_stale = 0;
    f_ctx = 0; f_drop = 0; f_td = 0;
  endfunction

  function automatic void model_error(input int flag_bit);
    if (!m_adopt) expq.push_back(tok(AK_LBEAT_ERROR, m_e, m_e, 16'(1 << flag_bit)));
  endfunction

  function automatic void model_hit(input logic [11:0] h, input logic [5:0] dev, input logic [4:0] col,
                                    input logic [7:0] row, input logic [15:0] ph, input bit group);
    logic [AK_PITEM_W-1:0] it = '0;
    int lag = int'(12'(m_e - h));
    bit ok = m_adopt ? (age(h) >= 1 && age(h) <= 32) :
        m_pend ? (age(h) >= 1 && (lag <= 31 || lag >= 2048 || age(m_e) >= 2048 || m_stale)) : (lag <= 31);
    if (!ok) begin
      exp_ts++;
      model_error(AK_FLAG_TIMESTAMP);
      return;
    end
    it[AK_PITEM_TYPE_LSB+:2] = AK_LBEAT_CLUSTER;
    it[AK_PITEM_GROUP_BIT] = group;
    it[AK_CLU_CN_LSB+:12] = h;
    it[AK_CLU_DEV_LSB+:6] = dev;
    it[AK_CLU_COL_LSB+:5] = col;
    it[AK_CLU_ROW_LSB+:8] = row;
    it[AK_CLU_PH_LSB+:16] = ph;
    expq.push_back(it);
  endfunction

  function automatic logic [15:0] group_ph(input logic [15:0] w);
    logic [15:0] r;
    for (int i = 0; i < 4; i++) r[4*i+:4] = w[15-4*i-:4];
    return r;
  endfunction

  function automatic void model_malformed();
    exp_malformed++;
    model_error(AK_FLAG_MALFORMED);
  endfunction

  function automatic void model_marker(input logic [31:0] w);
    logic [11:0] m = extend(w[23:16]);
    int am = age(m);
    bit age_ok = am >= 1 && am <= 32;
    int ahead = int'(12'(m - m_e));
    int ae = age(m_e);
    if (w[27:24] != 0 || f_td == 1) model_malformed();
    f_ctx = 0; f_drop = 0; f_td = 0;
    if (m_adopt) begin
      if (age_ok) begin
        expq.push_back(tok(AK_LBEAT_FRAME_END, m, m, 0));
        m_e = m + 1; m_adopt = 0; m_pend = 0; m_cause = 0; m_stale = 0;
      end else begin
        // The frame still ends, quietly, so that the clusterizer closes its open cluster
        logic [AK_PITEM_W-1:0] quiet = tok(AK_LBEAT_FRAME_END, m, m, 0);
        quiet[AK_PITEM_QUIET_BIT] = 1'b1;
        expq.push_back(quiet);
        exp_ts++;
      end
    end else if (m == m_e && am >= 1) begin
      expq.push_back(tok(AK_LBEAT_FRAME_END, m, m, 0));
      m_e = m + 1; m_pend = 0; m_cause = 0; m_stale = 0;
    end else if (m_pend && am >= 1 && ahead >= 1 && ahead <= 2047) begin
      expq.push_back(tok(AK_LBEAT_RANGE, m_e, m - 1, m_cause));
      expq.push_back(tok(AK_LBEAT_FRAME_END, m, m, 0));
      m_e = m + 1; m_pend = 0; m_cause = 0; m_stale = 0;
    end else if (m_pend && am >= 1 && (m_stale || (ae >= 2048 && am < ae))) begin
      expq.push_back(tok(AK_LBEAT_RANGE, m - 12'd32, m - 1, m_cause));
      expq.push_back(tok(AK_LBEAT_FRAME_END, m, m, 0));
      m_e = m + 1; m_pend = 0; m_cause = 0; m_stale = 0;
    end else begin
      exp_ts++;
      if (age_ok) expq.push_back(tok(AK_LBEAT_ERROR, m, m, 16'(1 << AK_FLAG_TIMESTAMP)));
      expq.push_back(tok(AK_LBEAT_ERROR, m_e, m_e, 16'(1 << AK_FLAG_TIMESTAMP)));
      expq.push_back(tok(AK_LBEAT_FRAME_END, m_e, m_e, 0));
      m_e = m_e + 1; m_pend = 0; m_cause = 0; m_stale = 0;
    end
  endfunction

  function automatic void model_word(input logic [32:0] x);
    logic [31:0] w = x[31:0];
    logic [3:0] kind = w[31:28];
    if (x[32]) begin
      logic [15:0] c = 0;
      c[AK_FLAG_CRC] = w[0];
      c[AK_FLAG_ALIGN] = w[1];
      c[AK_FLAG_OVERFLOW] = w[2] | w[3];
      if (!m_adopt && !(m_pend && (c & ~m_cause) == 0)) expq.push_back(tok(AK_LBEAT_ERROR, m_e, m_e, c));
      m_pend = 1; m_cause |= c;
      f_ctx = 0; f_drop = 0; f_td = 0;
      return;
    end
    if (kind == 4'h7) begin
      model_marker(w);
      return;
    end
    if (cfg_format) begin
      // Context format: a bad word drops the rest up to the next context word
      if (kind == 4'h6) begin
        if (w[13:0] != 0) begin model_malformed(); f_drop = 1; f_ctx = 0; end
        else begin f_drop = 0; f_ctx = 1; f_ctx_cn = extend(w[27:20]); f_ctx_dev = w[19:14]; end
      end else if (f_drop) begin
      end else if (kind == 4'h1 && f_ctx && !cfg_group && w[10:0] == 0) begin
        model_hit(f_ctx_cn, f_ctx_dev, w[27:23], w[22:15], {12'd0, w[14:11]}, 0);
      end else if (kind == 4'h2 && f_ctx && cfg_group && !w[16]) begin
        model_hit(f_ctx_cn, f_ctx_dev, w[27:23], {w[22:17], 2'b00}, group_ph(w[15:0]), 1);
      end else begin
        model_malformed();
        f_drop = 1;
      end
    end else begin
      // Fixed format: a TD word and its group form a pair
      int td = f_td;
      f_td = 0;
      if (kind == 4'h2 && td == 1) begin
        if (w[16]) model_malformed();
        else model_hit(f_td_cn, f_td_dev, w[27:23], {w[22:17], 2'b00}, group_ph(w[15:0]), 1);
      end else if (kind == 4'h2 && td == 2) begin
      end else if (w[31] && !cfg_group) begin
        model_hit(extend(w[30:23]), w[22:17], w[16:12], w[11:4], {12'd0, w[3:0]}, 0);
      end else if (kind == 4'h3 && cfg_group && w[13:0] == 0) begin
        if (td == 1) model_malformed();
        f_td = 1; f_td_cn = extend(w[27:20]); f_td_dev = w[19:14];
      end else begin
        model_malformed();
        if (kind == 4'h3) f_td = 2;
      end
    end
  endfunction

  // Word builders
  function automatic logic [31:0] w_ctx(input logic [11:0] c, input logic [5:0] dev);
    return {4'h6, c[7:0], dev, 14'd0};
  endfunction
  function automatic logic [31:0] w_chit(input logic [4:0] col, input logic [7:0] row, input logic [3:0] ph);
    return {4'h1, col, row, ph, 11'd0};
  endfunction
  function automatic logic [31:0] w_cgrp(input logic [4:0] col, input logic [5:0] g, input logic [15:0] ph);
    return {4'h2, col, g, 1'b0, ph};
  endfunction
  function automatic logic [31:0] w_ftd(input logic [11:0] c, input logic [5:0] dev);
    return {4'h3, c[7:0], dev, 14'd0};
  endfunction
  function automatic logic [31:0] w_fhit(input logic [11:0] c, input logic [5:0] dev, input logic [4:0] col,
                                         input logic [7:0] row, input logic [3:0] ph);
    return {1'b1, c[7:0], dev, col, row, ph};
  endfunction
  function automatic logic [31:0] w_marker(input logic [11:0] c);
    return {4'h7, 4'h0, c[7:0], 16'(frames_random.next())};
  endfunction

  task automatic push(input logic [32:0] x);
    inq.push_back({arrival(), x});
    model_word(x);
  endtask

  // Corrupt a word so that it breaks the format
  function automatic logic [31:0] corrupt(input logic [31:0] w);
    case (frames_random.draw(9))
      0: return 32'h0000_0000;
      1: return AK_WORD_SYNC;
      2: return {4'h4, 28'(frames_random.next())};
      3: return w_ctx(cn, 6'(frames_random.next())) | 32'(1 << frames_random.draw(14));
      4:
      return w_chit(5'(frames_random.next()), 8'(frames_random.next()), 4'(frames_random.next())) |
          32'(1 << frames_random.draw(11));
      5:
      return w_cgrp(5'(frames_random.next()), 6'(frames_random.next()), 16'(frames_random.next())) |
          32'h0001_0000;
      6: return w_ftd(cn, 6'(frames_random.next())) | 32'(1 << frames_random.draw(14));
      7:
      return cfg_format ? w_fhit(cn - 1, 6'(frames_random.next()), 5'(frames_random.next()),
                                 8'(frames_random.next()), 4'(frames_random.next())) :
                          w_chit(5'(frames_random.next()), 8'(frames_random.next()), 4'(frames_random.next()));
      default:
      return cfg_group ? w_fhit(cn - 1, 6'(frames_random.next()), 5'(frames_random.next()),
                                8'(frames_random.next()), 4'(frames_random.next())) :
                         w_cgrp(5'(frames_random.next()), 6'(frames_random.next()), 16'(frames_random.next()));
    endcase
  endfunction

  // Pick a hit crossing: mostly on time, sometimes out of range
  function automatic logic [11:0] hit_cn(input logic [11:0] m, input int bad_pct);
    if (frames_random.draw(100) < bad_pct) begin
      case (frames_random.draw(3))
        0: return m + 12'(1 + frames_random.draw(3));
        1: return m - 12'(32 + frames_random.draw(20));
        default: return cn;
      endcase
    end
    return m - 12'(frames_random.draw(4));
  endfunction

  // Send one frame for crossing m in the current format and hit mode
  task automatic frame(input logic [11:0] m, input int err_pct, input int bad_ts_pct);
    int words = frames_random.draw(12);
    int n = 0;
    logic [11:0] h;
    while (n < words) begin
      if (frames_random.draw(100) < err_pct) begin
        push({1'b0, corrupt(32'(frames_random.next()))});
        n++;
      end else if (cfg_format) begin
        h = hit_cn(m, bad_ts_pct);
        push({1'b0, w_ctx(h, 6'(frames_random.next()))});
        n++;
        repeat (1 + frames_random.draw(4)) begin
          if (cfg_group)
            push({1'b0, w_cgrp(5'(frames_random.next()), 6'(frames_random.next()),
                               (frames_random.draw(4) == 0) ? 16'd0 : 16'(frames_random.next()))});
          else push({1'b0, w_chit(5'(frames_random.next()), 8'(frames_random.next()), 4'(frames_random.next()))});
          n++;
        end
      end else if (cfg_group) begin
        h = hit_cn(m, bad_ts_pct);
        push({1'b0, w_ftd(h, 6'(frames_random.next()))});
        if (frames_random.draw(100) >= err_pct)
          push({1'b0, w_cgrp(5'(frames_random.next()), 6'(frames_random.next()), 16'(frames_random.next()))});
        n += 2;
      end else begin
        h = hit_cn(m, bad_ts_pct);
        push({1'b0, w_fhit(h, 6'(frames_random.next()), 5'(frames_random.next()), 8'(frames_random.next()),
                           4'(frames_random.next()))});
        n++;
      end
    end
    push({1'b0, w_marker(m)});
  endtask

  task automatic token(input logic [3:0] causes);
    push({1'b1, 28'(frames_random.next()) << 4 | 32'(causes)});
  endtask

  // Wait until every word is taken and every expected item has left
  task automatic drain();
    while (inq.size() != 0 || expq.size() != 0 || rx_valid) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  // Step a long run of crossings in parts, so that the parser sees every age of e on the way
  task automatic strobe(input int n);
    drain();
    while (n > 1024) begin
      cn = cn + 12'd1024;
      n -= 1024;
      model_age();
      repeat (2) @(posedge clk);
    end
    cn = cn + 12'(n);
    model_age();
  endtask

  function automatic void model_age();
    if (m_pend && age(m_e) >= 2048) m_stale = 1;
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    inq.delete();
    expq.delete();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    model_reset();
    @(posedge clk);
  endtask

  task automatic check_counts(input string where);
    drain();
    if (got_malformed != exp_malformed) fail($sformatf("%s: %0d malformed pulses, expected %0d", where, got_malformed, exp_malformed));
    if (got_ts != exp_ts) fail($sformatf("%s: %0d time-stamp pulses, expected %0d", where, got_ts, exp_ts));
    $display("[prs] %s: %0d items, %0d frame ends, %0d errors, %0d ranges, %0d malformed, %0d ts", where,
             items_checked, tokens_checked, errors_checked, ranges_checked, got_malformed, got_ts);
  endtask

  task automatic set_mode(input bit format, input bit group);
    drain();
    cfg_format = format;
    cfg_group = group;
  endtask

  // Directed cases of the marker table
  task automatic directed_markers();
    logic [11:0] e;
    cn = 12'd300;
    set_mode(0, 0);
    // adopt with age 40 and age 0, then adopt at age 1
    frame(cn - 40, 0, 0);
    frame(cn, 0, 0);
    token(4'b0001);
    frame(cn - 1, 0, 0);
    strobe(1);
    e = cn - 1;
    frame(e, 0, 0);
    strobe(1);
    // slip forward and backward without pending
    frame(cn, 0, 0);
    strobe(1);
    frame(cn - 3, 0, 0);
    strobe(1);
    // frame loss: a token, then the marker three crossings on
    check_counts("adopt and slip");
    e = m_e;
    token(4'b0010);
    strobe(3);
    frame(e + 3, 0, 0);
    strobe(1);
    // loss with overflow and too long merged into one range
    e = m_e;
    token(4'b0100);
    token(4'b1001);
    strobe(5);
    frame(e + 5, 0, 0);
    strobe(1);
    // pending, with a marker after the current crossing
    e = m_e;
    token(4'b0001);
    frame(e + 40, 0, 0);
    strobe(1);
    // pending after a long loss, then pending and behind e
    e = m_e;
    token(4'b0001);
    strobe(40);
    frame(e + 40, 0, 0);
    strobe(1);
    e = m_e;
    token(4'b0001);
    frame(e - 3, 0, 0);
    strobe(1);
    // pending, marker equal to e
    e = m_e;
    token(4'b0001);
    frame(e, 0, 0);
    strobe(1);
    check_counts("loss and range");
    // hit of the current crossing while e is the current crossing (lag 0)
    while (m_e != cn) begin
      if (m_e == cn + 12'd1 || (m_e - cn) < 12'd2048) strobe(1);
      else begin
        frame(m_e, 0, 0);
        strobe(0);
      end
    end
    if (cfg_format) begin
      push({1'b0, w_ctx(cn, 6'd9)});
      if (cfg_group) push({1'b0, w_cgrp(5'd3, 6'd2, 16'h1234)});
      else push({1'b0, w_chit(5'd3, 8'd17, 4'd5)});
    end else if (cfg_group) begin
      push({1'b0, w_ftd(cn, 6'd9)});
      push({1'b0, w_cgrp(5'd3, 6'd2, 16'h1234)});
    end else begin
      push({1'b0, w_fhit(cn, 6'd9, 5'd3, 8'd17, 4'd5)});
    end
    strobe(1);
    push({1'b0, w_marker(cn - 12'd1)});
    strobe(1);
    check_counts("hit of the current crossing");
    // switch to the context format inside a frame that held a context word in the fixed format
    if (!cfg_group) begin
      logic saved_format = cfg_format;
      cfg_format = 1'b0;
      push({1'b0, w_ctx(cn - 12'd1, 6'd9)});
      strobe(0);
      cfg_format = 1'b1;
      push({1'b0, w_chit(5'd3, 8'd17, 4'd5)});
      strobe(1);
      cfg_format = saved_format;
      push({1'b0, w_marker(m_e)});
      strobe(1);
      check_counts("format switch inside a frame");
    end
    // restart and enable drop to adopt mode
    drain();
    restart = 1'b1;
    @(posedge clk);
    restart = 1'b0;
    model_reset();
    token(4'b0001);
    frame(cn - 2, 0, 0);
    strobe(1);
    drain();
    cfg_enable = 1'b0;
    repeat (2) @(posedge clk);
    cfg_enable = 1'b1;
    model_reset();
    frame(cn - 5, 0, 0);
    strobe(1);
    check_counts("restart and enable");
  endtask

  // Directed malformed cases in each format
  task automatic directed_malformed();
    logic [11:0] m;
    for (int mode = 0; mode < 4; mode++) begin
      set_mode(mode[1], mode[0]);
      m = cn - 1;
      if (m_adopt) begin
        frame(m, 0, 0);
        strobe(1);
        m = cn - 1;
      end
      if (cfg_format) begin
        push({1'b0, w_chit(5'd1, 8'd2, 4'd3)});  // hit before context
        push({1'b0, w_ctx(m, 6'd9)});
        push({1'b0, cfg_group ? w_cgrp(5'd3, 6'd4, 16'h1234) : w_chit(5'd3, 8'd4, 4'd5)});
        push({1'b0, w_fhit(m, 6'd1, 5'd2, 8'd3, 4'd4)});  // fixed hit, then dropped words
        push({1'b0, cfg_group ? w_cgrp(5'd3, 6'd5, 16'h1234) : w_chit(5'd3, 8'd5, 4'd5)});
        push({1'b0, w_ctx(m, 6'd9) | 32'h0000_0100});  // nonzero zero field
        push({1'b0, w_ctx(m, 6'd10)});
        push({1'b0, cfg_group ? w_chit(5'd3, 8'd5, 4'd5) : w_cgrp(5'd3, 6'd5, 16'h1234)});
        push({1'b0, w_ctx(m - 40, 6'd11)});  // out of range
        push({1'b0, cfg_group ? w_cgrp(5'd3, 6'd6, 16'h1234) : w_chit(5'd3, 8'd6, 4'd5)});
        push({1'b0, w_ctx(m, 6'd12)});
        push({1'b0, 32'h0000_0000});
        push({1'b0, w_ctx(m, 6'd12)});
        push({1'b0, {4'h4, 28'h0}});
      end else begin
        push({1'b0, w_ctx(m, 6'd9)});
        push({1'b0, w_chit(5'd3, 8'd4, 4'd5)});
        push({1'b0, w_cgrp(5'd3, 6'd4, 16'h1234)});  // group without TD
        push({1'b0, w_ftd(m, 6'd3)});
        push({1'b0, w_ftd(m, 6'd4)});  // orphan TD
        push({1'b0, w_cgrp(5'd3, 6'd4, 16'h1234)});
        push({1'b0, w_ftd(m, 6'd3) | 32'h0000_2000});  // bad TD drops its group
        push({1'b0, w_cgrp(5'd3, 6'd4, 16'h1234)});
        push({1'b0, w_fhit(m, 6'd1, 5'd2, 8'd3, 4'd4)});
        push({1'b0, w_fhit(m + 2, 6'd1, 5'd2, 8'd3, 4'd4)});  // out of range
        push({1'b0, AK_WORD_SYNC});
        push({1'b0, w_ftd(m, 6'd5)});  // orphan TD at the marker
      end
      push({1'b0, w_marker(m) | 32'h0100_0000});  // marker with a nonzero zero field
      strobe(1);
      check_counts($sformatf("malformed, format %0d group %0d", cfg_format, cfg_group));
    end
  endtask

  // Back-to-back frames with the output always ready: one word per cycle
  task automatic rate_check();
    set_mode(1'b0, 1'b0);
    cn = 12'd100;
    valid_pct = 100;
    ready_pct = 100;
    frame(cn - 12'd30, 0, 0);
    drain();
    rate_taken = 0;
    rate_refused = 0;
    rate_cycles = 0;
    rate_on = 1'b1;
    for (int m = 29; m >= 1; m--) frame(cn - 12'(m), 0, 0);
    while (inq.size() != 0 || rx_valid) @(posedge clk);
    rate_on = 1'b0;
    drain();
    $display("[prs] rate: %0d words taken in %0d cycles, %0d cycles refused", rate_taken, rate_cycles,
             rate_refused);
    if (rate_taken < 100) fail("rate case sent too few words");
    if (rate_refused != 0) fail($sformatf("parser refused a word in %0d cycles with its output ready", rate_refused));
  endtask

  // A link far behind loses a long run of frames, then must resume with its hits
  task automatic backlog_case();
    int errors_before;
    int ranges_before;
    int hits_before;
    int ends_before;
    set_mode(1'b0, 1'b0);
    valid_pct = 100;
    ready_pct = 100;
    cn = 12'd3000;
    frame(cn - 12'd1, 0, 0);
    strobe(1);
    if (m_adopt) fail("backlog case did not adopt");

    // Fall 100 crossings behind, then keep the lag
    strobe(100);
    for (int i = 0; i < 10; i++) begin
      backlog_frame(m_e);
      strobe(1);
    end
    check_counts("backlog, in step");

    // Lose 45 frames while behind, one overflow token each, then send 20 more frames
    errors_before = errors_checked;
    ranges_before = ranges_checked;
    hits_before = hits_checked;
    ends_before = tokens_checked;
    for (int i = 0; i < 45; i++) begin
      token(4'b0100);
      strobe(1);
    end
    for (int i = 0; i < 20; i++) begin
      backlog_frame(m_adopt ? cn - 12'd100 : m_e + (i == 0 ? 12'd45 : 12'd0));
      strobe(1);
    end
    check_counts("backlog, after a loss");
    $display("[prs] backlog: %0d errors, %0d ranges, %0d frame ends, %0d hits after the loss, lag %0d",
             errors_checked - errors_before, ranges_checked - ranges_before, tokens_checked - ends_before,
             hits_checked - hits_before, age(m_e));
    if (ranges_checked - ranges_before != 1 || errors_checked - errors_before != 1)
      fail("a link behind did not resume with one error and one range after its loss");
    if (hits_checked - hits_before != 60 || tokens_checked - ends_before != 20)
      fail("a link behind lost hits or frame ends after its loss");
  endtask

  // Three on-time hits and the marker of crossing m
  task automatic backlog_frame(input logic [11:0] m);
    for (int i = 0; i < 3; i++) push({1'b0, w_fhit(m - 12'(i), 6'(i), 5'd7, 8'(i), 4'd9)});
    push({1'b0, w_marker(m)});
  endtask

  // Frames that wait 300 to 350 crossings in the FIFO keep the link in step
  task automatic long_wait_case();
    int errors_before;
    int ranges_before;
    int hits_before;
    int ends_before;
    int ts_before;
    set_mode(1'b0, 1'b0);
    valid_pct = 100;
    ready_pct = 100;
    cn = 12'd3000;
    frame(cn - 12'd1, 0, 0);
    strobe(1);
    if (m_adopt) fail("long wait case did not adopt");

    // Fall 300 crossings behind, then two crossings more per frame
    strobe(300);
    errors_before = errors_checked;
    ranges_before = ranges_checked;
    hits_before = hits_checked;
    ends_before = tokens_checked;
    ts_before = exp_ts;
    for (int i = 0; i < 50; i++) begin
      wait_crossings = age(m_e) - 1;
      backlog_frame(m_e);
      strobe(2);
    end
    wait_crossings = 0;
    check_counts("long wait");
    $display("[prs] long wait: %0d errors, %0d ranges, %0d frame ends, %0d hits, lag %0d at the end",
             errors_checked - errors_before, ranges_checked - ranges_before, tokens_checked - ends_before,
             hits_checked - hits_before, age(m_e));
    if (age(m_e) < 256) fail("the link did not wait more than 255 crossings");
    if (errors_checked != errors_before || ranges_checked != ranges_before || exp_ts != ts_before)
      fail("a link waiting more than 255 crossings was flagged");
    if (hits_checked - hits_before != 150 || tokens_checked - ends_before != 50)
      fail("a link waiting more than 255 crossings lost hits or frame ends");
  endtask

  // Losses of 2,500 and 4,200 frames in a row, each followed by frames on time
  task automatic long_loss_case();
    int lost[2] = '{2500, 4200};
    set_mode(1'b0, 1'b0);
    valid_pct = 100;
    ready_pct = 100;
    cn = 12'd3000;
    frame(cn - 12'd1, 0, 0);
    strobe(1);
    if (m_adopt) fail("long loss case did not adopt");
    foreach (lost[k]) begin
      int errors_before = errors_checked;
      int ranges_before = ranges_checked;
      int hits_before = hits_checked;
      int ends_before = tokens_checked;
      int ts_before = exp_ts;
      logic [11:0] first;
      token(4'b0100);
      strobe(lost[k]);
      first = cn - 12'd1;
      for (int i = 0; i < 10; i++) begin
        backlog_frame(i == 0 ? first : m_e);
        strobe(1);
      end
      check_counts($sformatf("loss of %0d frames", lost[k]));
      $display("[prs] loss of %0d: %0d errors, %0d ranges, %0d frame ends, %0d hits, e %0d", lost[k],
               errors_checked - errors_before, ranges_checked - ranges_before, tokens_checked - ends_before,
               hits_checked - hits_before, m_e);
      if (m_e != cn - 12'd1) fail("the link is not in step after the loss");
      if (exp_ts != ts_before) fail("frames after the loss counted time-stamp errors");
      if (ranges_checked - ranges_before != 1 || errors_checked - errors_before != 1)
        fail("the loss was not flagged by one error and one range");
      if (hits_checked - hits_before != 30 || tokens_checked - ends_before != 10)
        fail("hits or frame ends lost after the loss");
    end
    lagging_loss(20, 4090);
  endtask

  // A link whose frames wait in the FIFO loses a run just short of 4,096 frames, so that e ends up
  // younger than the next marker
  task automatic lagging_loss(input int lag, input int lost);
    int errors_before, ranges_before, hits_before, ends_before, ts_before;
    logic [11:0] first;

    // Fall behind, then keep the lag
    strobe(lag);
    for (int i = 0; i < 10; i++) begin
      wait_crossings = age(m_e) - 1;
      backlog_frame(m_e);
      strobe(1);
    end
    check_counts($sformatf("lag of %0d before the loss", age(m_e)));

    // Lose the run, then resume at the lag
    errors_before = errors_checked;
    ranges_before = ranges_checked;
    hits_before = hits_checked;
    ends_before = tokens_checked;
    ts_before = exp_ts;
    first = m_e + 12'(lost);
    token(4'b0100);
    strobe(lost);
    $display("[prs] lagging loss of %0d: e %0d at age %0d, next marker %0d at age %0d", lost, m_e, age(m_e), first,
             age(first));
    if (age(first) <= age(m_e)) fail("the lagging loss does not leave e younger than the next marker");
    for (int i = 0; i < 10; i++) begin
      wait_crossings = age(i == 0 ? first : m_e) - 1;
      backlog_frame(i == 0 ? first : m_e);
      strobe(1);
    end
    wait_crossings = 0;
    check_counts($sformatf("lagging loss of %0d frames", lost));
    $display("[prs] lagging loss of %0d: %0d errors, %0d ranges, %0d frame ends, %0d hits, e %0d at age %0d", lost,
             errors_checked - errors_before, ranges_checked - ranges_before, tokens_checked - ends_before,
             hits_checked - hits_before, m_e, age(m_e));
    if (m_e != first + 12'd10) fail("the link is not in step after the lagging loss");
    if (exp_ts != ts_before) fail("frames after the lagging loss counted time-stamp errors");
    if (ranges_checked - ranges_before != 1 || errors_checked - errors_before != 1)
      fail("the lagging loss was not flagged by one error and one range");
    if (hits_checked - hits_before != 30 || tokens_checked - ends_before != 10)
      fail("hits or frame ends lost after the lagging loss");
  endtask

  // Idle only in the hold and with nothing held
  task automatic directed_idle();
    strobe(2);
    if (idle) fail("idle without the hold");
    ready_pct = 0;
    valid_pct = 100;
    frame(m_adopt ? cn - 1 : m_e, 0, 0);
    frame(m_adopt ? cn - 1 : m_e + 1, 0, 0);
    repeat (20) @(posedge clk);
    hold <= 1'b1;
    repeat (4) @(posedge clk);
    if (!prs_valid) fail("no item held before the hold");
    if (idle) fail("idle with items held");
    ready_pct = 100;
    drain();
    if (!idle) fail("not idle after the drain in the hold");
    hold <= 1'b0;
    repeat (2) @(posedge clk);
    if (idle) fail("idle after the hold fell");
    strobe(1);
    check_counts("idle");
  endtask

  // Random frames, losses, slips and resets
  task automatic random_traffic(input int frames);
    for (int i = 0; i < frames; i++) begin
      int pick = traffic_random.draw(100);
      if (i % 50 == 0) set_mode(traffic_random.draw(2), traffic_random.draw(2));
      valid_pct = 30 + traffic_random.draw(71);
      ready_pct = 20 + traffic_random.draw(81);
      if (pick < 70) begin
        frame(m_adopt ? cn - 1 : m_e, 5, 5);
      end else if (pick < 80) begin
        int lost = 1 + traffic_random.draw(6);
        token(4'(traffic_random.draw(16)));
        strobe(lost);
        frame(m_adopt ? cn - 1 : m_e + 12'(lost), 5, 5);
      end else if (pick < 85) begin
        frame(cn - 12'(traffic_random.draw(64)), 5, 5);
      end else if (pick < 90) begin
        token(4'(traffic_random.draw(16)));
      end else if (pick < 93) begin
        // Reset in the middle of a frame
        frame(m_adopt ? cn - 1 : m_e, 0, 0);
        repeat (traffic_random.draw(20)) @(posedge clk);
        do_reset();
        got_malformed = exp_malformed;
        got_ts = exp_ts;
      end else begin
        frame(m_adopt ? cn - 1 : m_e, 20, 20);
      end
      strobe(1);
    end
    check_counts("random");
  endtask

  initial begin
    model_reset();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if ($test$plusargs("long_wait")) begin
      $display("[prs] frames that wait more than 255 crossings");
      long_wait_case();
      print_sources();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("long_loss")) begin
      $display("[prs] losses of more than 2,047 frames in a row");
      long_loss_case();
      print_sources();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("backlog")) begin
      $display("[prs] link far behind with a long loss");
      backlog_case();
      print_sources();
      $display("TEST PASSED");
      $finish;
    end
    $display("[prs] rate with the output ready");
    rate_check();
    $display("[prs] idle in the resync hold");
    directed_idle();
    $display("[prs] directed marker cases");
    directed_markers();
    $display("[prs] directed malformed cases");
    directed_malformed();
    $display("[prs] random traffic");
    random_traffic(3000);
    if (ranges_checked < 20 || errors_checked < 200 || tokens_checked < 2000)
      fail("random traffic did not cover ranges, errors and frame ends");
    print_sources();
    $display("TEST PASSED");
    $finish;
  end

endmodule
