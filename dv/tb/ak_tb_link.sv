// Ackee-PDC pixel-chip link model

module ak_tb_link #(
  parameter int LINK = 0
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        strobe,
  input  logic        mark,
  output logic [31:0] data,
  output logic        valid
);
  import ak_tb_pkg::*;

  // Configuration, set by the test before traffic
  bit  enable = 1'b1;
  bit  context_format = 1'b0;
  bit  group_mode = 1'b0;
  int  offset = 0;
  real mean = 0.5625;
  int  late_per_million = 0;
  int  gap_per_million = 0;
  int  corrupt_per_million = 0;
  int  malformed_per_million = 0;
  bit  malformed_mixed = 1'b0;
  int  slip_every = 0;
  int  drop_every = 0;
  int  drop_first = -1;
  int  drop_last = -1;
  int  ts_slip = 0;
  int  ts_slip_from = -1;
  int  device_base = LINK * 4;
  int  corrupt_frame = -1;
  int  long_frame = -1;
  int  intent_fd = 0;

  // Counts for the test
  int crossing = 0;
  int frames_sent = 0;
  int frames_dropped = 0;
  int words_corrupted = 0;
  int slips = 0;
  int clusters_made = 0;
  int clusters_sent = 0;
  int hits_sent = 0;

  // Clean frames in send order, for a checker
  logic [31:0] clean_marker[$];
  int          clean_length[$];
  int          clean_hits[$];

  // Pending clusters: crossing, device, column, first row or group, pulses, hold
  int          pend_crossing[$];
  int          pend_device[$];
  int          pend_column[$];
  int          pend_row[$];
  logic [15:0] pend_pulses[$];
  int          pend_hold[$];

  logic [31:0] words[$];
  int          word_crossing[$];
  logic [127:0] bits;
  int           nbits;
  bit           restart_armed = 1'b0;
  bit           slip_request = 1'b0;
  int           slip_bits = 0;
  bit           fault_open = 1'b0;
  bit           slip_cleared = 1'b0;
  int           long_countdown = 0;
  int           long_crossing = 0;

  // Random sources of the frame process and of the bit stream
  ak_tb_random  frames_random;
  ak_tb_random  stream_random;

  // Directed controls
  task automatic slip(int count);
    slip_request = 1'b1;
    slip_bits = count;
  endtask

  task automatic arm_restart();
    restart_armed = 1'b1;
  endtask

  task automatic add_cluster(int at, int device, int column, int row, logic [15:0] pulses, int hold);
    pend_crossing.push_back(at);
    pend_device.push_back(device);
    pend_column.push_back(column);
    pend_row.push_back(row);
    pend_pulses.push_back(pulses);
    pend_hold.push_back(hold);
    clusters_made++;
  endtask

  function automatic int pixels(logic [15:0] pulses);
    int count = 0;
    for (int slot = 0; slot < 4; slot++) if (pulses[4*slot +: 4] != 0) count++;
    return count;
  endfunction

  // Apply the time-stamp slip until a resync restart realigns the chip's counter
  function automatic int stamp(int at);
    return (ts_slip_from >= 0 && at >= ts_slip_from && !slip_cleared) ? at + ts_slip : at;
  endfunction

  // Random clusters of a new crossing
  task automatic make_clusters(int at);
    int count = frames_random.poisson(mean);
    for (int i = 0; i < count; i++) begin
      logic [15:0] pulses;
      int row;
      int size;
      int device;
      int column;
      int hold;
      if (group_mode) begin
        row = frames_random.draw(64);
        do begin
          pulses = 16'(frames_random.next());
          pulses &= {4{frames_random.draw(2) ? 4'hF : 4'h7}};
        end while (pulses == 0);
      end else begin
        size = 1 + frames_random.draw(4);
        row = frames_random.draw(256 - size);
        pulses = 0;
        for (int slot = 0; slot < size; slot++) pulses[4*slot +: 4] = 4'(1 + frames_random.draw(15));
      end
      device = device_base + frames_random.draw(4);
      column = frames_random.draw(32);
      hold = frames_random.chance(late_per_million) ? 1 + frames_random.draw(3) : 0;
      add_cluster(at, device, column, row, pulses, hold);
    end
  endtask

  // Body of the frame of crossing n from the pending clusters
  task automatic build_frame(int n, output logic [31:0] body[$], output int hits);
    int keep_crossing[$], keep_device[$], keep_column[$], keep_row[$], keep_hold[$];
    logic [15:0] keep_pulses[$];
    int last_ts = -1, last_device = -1;
    body = {};
    hits = 0;
    while (pend_crossing.size() > 0) begin
      int at = pend_crossing.pop_front();
      int device = pend_device.pop_front();
      int column = pend_column.pop_front();
      int row = pend_row.pop_front();
      logic [15:0] pulses = pend_pulses.pop_front();
      int hold = pend_hold.pop_front();
      int need;
      int ts = stamp(at);
      if (group_mode) need = context_format ? ((ts != last_ts || device != last_device) ? 2 : 1) : 2;
      else need = pixels(pulses) + ((context_format && (ts != last_ts || device != last_device)) ? 1 : 0);
      if (at > n || hold > 0 || body.size() + need > 62) begin
        keep_crossing.push_back(at);
        keep_device.push_back(device);
        keep_column.push_back(column);
        keep_row.push_back(row);
        keep_pulses.push_back(pulses);
        keep_hold.push_back(hold > 0 ? hold - 1 : 0);
        continue;
      end
      if (context_format && (ts != last_ts || device != last_device)) begin
        body.push_back(context_word(ts, device));
        last_ts = ts;
        last_device = device;
      end
      if (group_mode) begin
        if (!context_format) body.push_back(fixed_td(ts, device));
        body.push_back(context_group(column, row, pulses));
      end else begin
        for (int slot = 0; slot < 4; slot++)
          if (pulses[4*slot +: 4] != 0)
            body.push_back(context_format ? context_hit(column, row + slot, pulses[4*slot +: 4])
                                          : fixed_hit(ts, device, column, row + slot, pulses[4*slot +: 4]));
      end
      hits += pixels(pulses);
      clusters_sent++;
      if (intent_fd != 0) $fwrite(intent_fd, "H %0d %0d %0d %0d\n", LINK, at, n, pixels(pulses));
    end
    pend_crossing = keep_crossing;
    pend_device = keep_device;
    pend_column = keep_column;
    pend_row = keep_row;
    pend_pulses = keep_pulses;
    pend_hold = keep_hold;

    // Malformed word with a good CRC
    if (frames_random.chance(malformed_per_million) && body.size() < 62) begin
      if (malformed_mixed) begin
        logic [31:0] word = malformed_word(stamp(n));
        body.insert(frames_random.draw(body.size() + 1), word);
      end else begin
        body.push_back({4'h4, 28'(frames_random.next())});
      end
      if (intent_fd != 0) $fwrite(intent_fd, "X %0d %0d malformed\n", LINK, n);
    end
  endtask

  // A word that breaks the link's format and hit mode
  function automatic logic [31:0] malformed_word(int ts);
    int device, kind, column, row, pulse, group;
    logic [31:0] junk;

    // Draw every field in one order, whichever kind of word is made
    device = device_base + frames_random.draw(4);
    kind = frames_random.draw(6);
    column = frames_random.draw(32);
    row = frames_random.draw(256);
    pulse = 1 + frames_random.draw(15);
    group = frames_random.draw(64);
    junk = frames_random.next();
    case (kind)
      0: return {4'h4, junk[27:0]};
      1: return 32'h0;
      2: return context_format ? fixed_hit(ts, device, column, row, pulse) : context_word(ts, device);
      3: return context_format ? fixed_td(ts, device) : context_hit(column, row, pulse);
      4: return group_mode ? context_hit(column, row, pulse) | 32'h1 : context_group(column, group, 16'h1234);
      default: return context_format ? context_word(ts, device) | 32'(1 + junk % 16383)
                                     : fixed_td(ts, device) | 32'(1 + junk % 16383);
    endcase
  endfunction

  task automatic send_frame(int n);
    logic [31:0] body[$];
    logic [31:0] marker;
    logic [15:0] crc;
    int hits;
    build_frame(n, body, hits);
    if (drop_every > 0 && n % drop_every == drop_every - 1 || n >= drop_first && n <= drop_last) begin
      frames_dropped++;
      if (intent_fd != 0) $fwrite(intent_fd, "X %0d %0d drop\n", LINK, n);
      return;
    end
    if (slip_every > 0 && n % slip_every == slip_every - 1) slip(1 + frames_random.draw(31));
    marker = marker_word(stamp(n));
    crc = crc16_step(16'hFFFF, SYNC_WORD, 32);
    foreach (body[i]) crc = crc16_step(crc, body[i], 32);
    crc = crc16_step(crc, {16'h0000, marker[31:16]}, 16);
    marker[15:0] = crc;

    // Flip a bit of the first body word, or of the marker, of one chosen frame
    if (n == corrupt_frame) begin
      int position;
      position = body.size() > 0 ? frames_random.draw(28) : frames_random.draw(16);
      if (body.size() > 0) body[0][position] = ~body[0][position];
      else marker[position] = ~marker[position];
      words_corrupted++;
      if (intent_fd != 0) $fwrite(intent_fd, "X %0d %0d corrupt %0d\n", LINK, n, now());
    end
    // Pad one chosen frame past the 62-word body limit, and note when its 63rd body word leaves
    if (n == long_frame) begin
      while (body.size() < 64) body.push_back(32'h4000_0000);
      long_countdown = words.size() + 64;
      long_crossing = n;
    end
    words.push_back(SYNC_WORD);
    word_crossing.push_back(n);
    foreach (body[i]) begin
      words.push_back(body[i]);
      word_crossing.push_back(n);
    end
    words.push_back(marker);
    word_crossing.push_back(-n - 1);
    frames_sent++;
    hits_sent += hits;
    clean_marker.push_back(marker);
    clean_length.push_back(body.size());
    clean_hits.push_back(hits);
  endtask

  // Crossings and frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing = 0;
      pend_crossing = {};
      pend_device = {};
      pend_column = {};
      pend_row = {};
      pend_pulses = {};
      pend_hold = {};
      words = {};
      word_crossing = {};
      restart_armed = 1'b0;
    end else if (strobe) begin
      if (restart_armed && mark) begin
        restart_armed = 1'b0;
        slip_cleared = 1'b1;
        crossing = 0;
        pend_crossing = {};
        pend_device = {};
        pend_column = {};
        pend_row = {};
        pend_pulses = {};
        pend_hold = {};
      end else begin
        crossing = crossing + 1;
        if (enable) send_frame(crossing - 1);
      end
      if (enable && !restart_armed) make_clusters(crossing);
    end
  end

  // Bit stream at the offset, one raw word per valid cycle
  initial begin
    frames_random = new($sformatf("link%0d.frames", LINK));
    stream_random = new($sformatf("link%0d.stream", LINK));
    bits = '0;
    nbits = 0;
    data = '0;
    valid = 1'b0;
    #0 nbits = offset;
  end

  always @(posedge clk) begin
    logic [31:0] word;
    int          owner;
    bit          gap;

    // Draw the gap in every cycle, reset included, so the stream draws follow the clock alone
    gap = stream_random.chance(gap_per_million);
    if (!rst_n || gap) begin
      valid <= 1'b0;
    end else begin
      if (slip_request && (words.size() == 0 || words[0] == SYNC_WORD)) begin
        nbits += slip_bits;
        slip_request = 1'b0;
        slips++;
        fault_open = 1'b1;
        if (intent_fd != 0) $fwrite(intent_fd, "X %0d %0d slip %0d\n", LINK, crossing, now());
      end
      if (nbits < 64) begin
        owner = word_crossing.size() ? word_crossing[0] : crossing;
        word = words.size() ? words.pop_front() : 32'h0;
        if (word_crossing.size()) void'(word_crossing.pop_front());
        if (long_countdown > 0 && --long_countdown == 0 && intent_fd != 0)
          $fwrite(intent_fd, "X %0d %0d long %0d\n", LINK, long_crossing, now());

        // Record the first sync word sent after a fault
        if (fault_open && word == SYNC_WORD) begin
          fault_open = 1'b0;
          if (intent_fd != 0) $fwrite(intent_fd, "Y %0d %0d %0d\n", LINK, owner, now());
        end
        if (stream_random.chance(corrupt_per_million)) begin
          int position;
          position = stream_random.draw(32);
          word[position] = ~word[position];
          words_corrupted++;
          fault_open = 1'b1;
          if (intent_fd != 0) $fwrite(intent_fd, "X %0d %0d corrupt %0d\n", LINK, owner < 0 ? -owner - 1 : owner, now());
        end
        bits[127 - nbits -: 32] = word;
        nbits += 32;
      end
      data <= bits[127:96];
      valid <= 1'b1;
      bits = bits << 32;
      nbits -= 32;
    end
  end

endmodule
