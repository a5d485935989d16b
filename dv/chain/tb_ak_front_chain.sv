// Link front-end chain test

`timescale 1ns / 1ps

module tb_ak_front_chain;
  import ak_tb_pkg::*;

`include "ak_pdc_defs.vh"

  localparam int LINK = 5;
  localparam int HUNT = 0;
  localparam int CHECK = 1;
  localparam int LOCKED = 2;
  localparam int DEV_BASE = 8;
  localparam int COLUMNS = 8;

  // Test options
  string test_name = "chain_ctx_single";
  int    period = 12;
  int    crossings = 600;
  int    watchdog = 400000;
  bit    context_format = 1'b1;
  bit    group_mode = 1'b0;
  int    offset = 0;
  int    ready_pct = 70;
  int    gap_pm = 20000;
  int    malformed_pm = 0;
  int    range_pm = 0;

  // Clock, reset and crossing strobe
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic strobe = 1'b0;
  logic [AK_CN_W-1:0] cn = '0;
  int   strobe_count = 0;
  longint cycle = 0;
  longint release_cycle = -1000000;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe <= 1'b0;
      cn <= '0;
      strobe_count = 0;
    end else begin
      strobe <= 1'b0;
      if (strobe) cn <= cn + 1'b1;
      if (strobe_count == period - 1) begin
        strobe_count = 0;
        strobe <= 1'b1;
      end else begin
        strobe_count++;
      end
    end
  end

  always @(posedge rst_n) release_cycle = cycle;

  // Model the block sweep, which the largest memory sets. The mask banks finish earlier.
  logic sweep_ready = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_ready <= 1'b0;
    else if (cycle - release_cycle >= AK_SWEEP_CYCLES - 1) sweep_ready <= 1'b1;
  end

  // Units under test
  logic [31:0] link_data = '0;
  logic        link_valid = 1'b0;
  logic        rx_valid, rx_ready;
  logic [AK_RXW_W-1:0] rx_word;
  logic [AK_CN_W-1:0] rx_cn;
  logic [6:0]  rx_fill;
  logic        rx_locked;
  logic        lrx_overflow_evt, lrx_long_evt;
  logic        prs_valid, prs_ready;
  logic [49:0] prs_data;
  logic        prs_malformed_evt, prs_ts_evt;
  logic        lb_valid;
  logic        lb_ready = 1'b0;
  logic [AK_LBEAT_W-1:0] lb_data;
  logic [2:0]  masked_evt;
  logic        mask_ready;

  logic [15:0]    mask_req;
  logic [16*13-1:0] mask_addr;
  logic [15:0]    mask_gnt, mask_rvalid, mask_corr, mask_unc;
  logic [16*64-1:0] mask_rdata;
  logic           mask_flush;
  logic           clu_req;
  logic [12:0]    clu_addr;

  logic        tbl_req = 1'b0;
  logic        tbl_we = 1'b0;
  logic [23:0] tbl_idx = '0;
  logic [63:0] tbl_wdata = '0;
  logic        tbl_ack, tbl_corr, tbl_unc;
  logic [63:0] tbl_rdata;

  always_comb begin
    mask_req = '0;
    mask_addr = '0;
    mask_req[LINK] = clu_req;
    mask_addr[LINK*13 +: 13] = clu_addr;
  end

  ak_lrx u_lrx (
    .ak_clk(clk), .ak_rst_n(rst_n), .ak_link_data(link_data), .ak_link_valid(link_valid),
    .ak_cfg_enable(1'b1), .ak_ready(sweep_ready), .ak_resync_hold(1'b0),
    .ak_rx_valid(rx_valid), .ak_rx_ready(rx_ready), .ak_rx_word(rx_word), .ak_rx_cn(rx_cn), .ak_rx_fill(rx_fill),
    .ak_rx_locked(rx_locked), .ak_lrx_word_evt(), .ak_lrx_frame_evt(), .ak_lrx_crc_evt(),
    .ak_lrx_align_evt(), .ak_lrx_overflow_evt(lrx_overflow_evt), .ak_lrx_long_evt(lrx_long_evt),
    .ak_lrx_discard_evt(), .ak_cn(cn), .ak_lrx_log_valid(), .ak_lrx_log(), .ak_lrx_idle());

  ak_prs u_prs (
    .ak_clk(clk), .ak_rst_n(rst_n), .ak_cn(cn), .ak_cfg_enable(1'b1),
    .ak_cfg_format(context_format), .ak_cfg_group(group_mode), .ak_resync_restart(1'b0),
    .ak_resync_hold(1'b0), .ak_rx_valid(rx_valid), .ak_rx_ready(rx_ready), .ak_rx_word(rx_word),
    .ak_rx_cn(rx_cn), .ak_prs_valid(prs_valid), .ak_prs_ready(prs_ready), .ak_prs_data(prs_data),
    .ak_prs_malformed_evt(prs_malformed_evt), .ak_prs_ts_evt(prs_ts_evt), .ak_prs_idle());

  ak_clu #(.LINK(LINK)) u_clu (
    .ak_clk(clk), .ak_rst_n(rst_n), .ak_resync_hold(1'b0), .ak_prs_valid(prs_valid), .ak_prs_ready(prs_ready),
    .ak_prs_data(prs_data), .ak_mask_req(clu_req), .ak_mask_addr(clu_addr),
    .ak_mask_gnt(mask_gnt[LINK]), .ak_mask_rvalid(mask_rvalid[LINK]),
    .ak_mask_rdata(mask_rdata[LINK*64 +: 64]), .ak_mask_corr(mask_corr[LINK]),
    .ak_mask_unc(mask_unc[LINK]), .ak_mask_flush(mask_flush), .ak_lb_valid(lb_valid),
    .ak_lb_ready(lb_ready), .ak_lb_data(lb_data), .ak_clu_masked_evt(masked_evt), .ak_clu_idle());

  ak_mon_mask u_mask (
    .ak_clk(clk), .ak_rst_n(rst_n), .ak_cn(cn), .ak_cfg_scrub_enable(1'b1),
    .ak_cfg_scrub_interval(AK_DEFAULT_SCRUB_INTERVAL), .ak_mask_req(mask_req),
    .ak_mask_addr(mask_addr), .ak_mask_gnt(mask_gnt), .ak_mask_rvalid(mask_rvalid),
    .ak_mask_rdata(mask_rdata), .ak_mask_corr(mask_corr), .ak_mask_unc(mask_unc),
    .ak_mask_flush(mask_flush), .ak_tbl_req(tbl_req), .ak_tbl_we(tbl_we), .ak_tbl_sel(3'd2),
    .ak_tbl_idx(tbl_idx), .ak_tbl_wdata(tbl_wdata), .ak_tbl_ack(tbl_ack),
    .ak_tbl_rdata(tbl_rdata), .ak_tbl_corr(tbl_corr), .ak_tbl_unc(tbl_unc),
    .ak_mask_ready(mask_ready), .ak_mask_corr_evt(), .ak_mask_unc_evt(),
    .ak_mask_log_valid(), .ak_mask_log());

  // Mask model, index {device, column, row[7:6]}
  logic [63:0] mask_mem[int];
  bit          blocked[int];

  function automatic int mask_index(int device, int column, int row);
    return (device << 7) | (column << 2) | (row >> 6);
  endfunction

  function automatic bit masked(int device, int column, int row);
    int index = mask_index(device, column, row);
    return mask_mem.exists(index) ? mask_mem[index][row & 63] : 1'b0;
  endfunction

  // Random sources: frame contents, link gaps, backpressure and the test sequence
  ak_tb_random frames_random;
  ak_tb_random stream_random;
  ak_tb_random ready_random;
  ak_tb_random test_random;

  initial begin
    frames_random = new("frames");
    stream_random = new("stream");
    ready_random = new("ready");
    test_random = new("test");
  end

  // Print the cycle and crossing, then fail
  task automatic die(string reason);
    $display("[chain] cycle %0d crossing %0d: %s", cycle, cn, reason);
    fail(reason);
  endtask

  // Build a frame at each strobe and serialize it at the bit offset

  bit          frames_on = 1'b1;
  bit          hits_on = 1'b0;
  bit          no_gaps = 1'b0;
  int          ts_shift = 0;
  int          ts_shift_from = 1 << 30;
  int          marker_ahead = 0;
  int          corrupt_at = -1;
  int          slip_at = -1;
  int          slip_bits = 0;
  int          cut_at = -1;

  logic [31:0] tx_word[$];
  logic [31:0] tx_flip[$];
  int          tx_slip[$];
  int          tx_tag[$];
  bit          tx_bits[$];
  int          tx_current = 0;

  logic [31:0] body[$];
  int          last_ts, last_device;
  int          frames_built = 0;

  function automatic int stamp(int at);
    return (at + ((at >= ts_shift_from) ? ts_shift : 0)) & 255;
  endfunction

  function automatic bit pixel_blocked(int device, int column, int row);
    return blocked.exists(mask_index(device, column, row));
  endfunction

  // Pick a masked pixel of the generator's domain, or return 0
  function automatic bit pick_masked(output int device, output int column, output int row);
    int list[$];
    foreach (mask_mem[index]) if (mask_mem[index] != 0 && !blocked.exists(index)) list.push_back(index);
    if (list.size() == 0) return 1'b0;
    begin
      int index = list[frames_random.draw(list.size())];
      int bit_index;
      do bit_index = frames_random.draw(64); while (!mask_mem[index][bit_index]);
      device = index >> 7;
      column = (index >> 2) & 31;
      row = ((index & 3) << 6) | bit_index;
    end
    return 1'b1;
  endfunction

  // Send a context word when time stamp or device changes
  task automatic put_context(int ts, int device);
    if (context_format && (ts != last_ts || device != last_device)) begin
      body.push_back(context_word(ts, device));
      last_ts = ts;
      last_device = device;
    end
  endtask

  task automatic put_group(int ts, int device, int column, int group, logic [15:0] pulses);
    if (context_format) put_context(ts, device);
    else body.push_back(fixed_td(ts, device));
    body.push_back(context_group(column, group, pulses));
  endtask

  task automatic put_run(int ts, int device, int column, int row, int size);
    put_context(ts, device);
    for (int i = 0; i < size; i++) begin
      int pulse = 1 + frames_random.draw(15);
      body.push_back(context_format ? context_hit(column, row + i, pulse)
                                    : fixed_hit(ts, device, column, row + i, pulse));
    end
  endtask

  // One cluster of pixel hits, possibly on masked pixels or past the size limit
  task automatic put_unit(int n);
    int early = frames_random.draw(10);
    int at = n - ((early < 3) ? frames_random.draw((n < 12 ? n : 12) + 1) : 0);
    int ts = stamp(at);
    int device = DEV_BASE + frames_random.draw(4);
    int column = frames_random.draw(COLUMNS);
    int spread = frames_random.draw(10);
    int size = (spread < 7) ? 1 + frames_random.draw(4) : 5 + frames_random.draw(3);
    int aim = frames_random.draw(10);
    int row, mdev, mcol, mrow;
    bit aimed = aim < 3 && pick_masked(mdev, mcol, mrow);
    if (group_mode) begin
      logic [15:0] pulses = '0;
      int group = frames_random.draw(64);
      if (aimed) begin
        device = mdev;
        column = mcol;
        group = mrow >> 2;
      end
      for (int i = 0; i < 4; i++)
        if (frames_random.draw(100) < 65) pulses[15 - 4*i -: 4] = 4'(1 + frames_random.draw(15));
      if (aimed && frames_random.draw(2)) begin
        pulses = '0;
        pulses[15 - 4*(mrow & 3) -: 4] = 4'(1 + frames_random.draw(15));
      end
      if (frames_random.draw(100) < 3) pulses = '0;
      for (int i = 0; i < 4; i++) if (pixel_blocked(device, column, 4*group + i)) return;
      put_group(ts, device, column, group, pulses);
    end else begin
      row = frames_random.draw(257 - size);
      if (aimed) begin
        device = mdev;
        column = mcol;
        row = mrow - frames_random.draw(size);
        if (row < 0) row = 0;
        if (row > 256 - size) row = 256 - size;
      end
      for (int i = 0; i < size; i++) if (pixel_blocked(device, column, row + i)) return;
      put_run(ts, device, column, row, size);
    end
  endtask

  // A word that breaks the format, chosen for the link's format and mode
  task automatic put_malformed(int n);
    int choice = frames_random.draw(5);
    int ts = stamp(n);
    int device = DEV_BASE + frames_random.draw(4);
    int column, row, pulse, group;
    logic [31:0] data;

    // Draw every field first, in a fixed order, so no expression holds two draws
    column = frames_random.draw(32);
    row = frames_random.draw(256);
    pulse = 1 + frames_random.draw(15);
    group = frames_random.draw(64);
    data = frames_random.next();
    case (choice)
      0: body.push_back({4'h4, data[27:0]});
      1: body.push_back(32'h0);
      default: begin
        if (context_format) begin
          case (choice)
            2: body.push_back(context_word(ts, device) | 32'(1 + data % 16383));
            3: body.push_back(group_mode ? context_hit(column, row, pulse) : context_group(column, group, data[15:0]));
            default: body.push_back(fixed_hit(ts, device, column, row, pulse));
          endcase
        end else if (group_mode) begin
          case (choice)
            2: body.push_back(fixed_hit(ts, device, column, row, pulse));
            3: body.push_back(context_group(column, group, 16'h1111));
            default: begin
              body.push_back(fixed_td(ts, device));
              body.push_back(context_group(column, group, 16'h2222) | 32'h0001_0000);
            end
          endcase
        end else begin
          case (choice)
            2: body.push_back(context_word(ts, device));
            3: body.push_back(context_hit(column, row, pulse));
            default: body.push_back(context_group(column, group, 16'h3333));
          endcase
        end
      end
    endcase
  endtask

  // A hit whose crossing is too old for the window
  task automatic put_out_of_range(int n);
    int ts = stamp(n - 40 - frames_random.draw(20));
    int device = DEV_BASE + frames_random.draw(4);
    int column = frames_random.draw(COLUMNS);
    int place = group_mode ? frames_random.draw(64) : frames_random.draw(250);
    if (group_mode) put_group(ts, device, column, place, 16'h5555);
    else put_run(ts, device, column, place, 1);
  endtask

  // Send two hits, an error and the next row, so the error cuts the cluster
  task automatic put_cut(int n);
    int ts = stamp(n);
    int device = DEV_BASE + frames_random.draw(4);
    int column = frames_random.draw(COLUMNS);
    int row = frames_random.draw(250);
    for (int i = 0; i < 3; i++) if (masked(device, column, row + i) || pixel_blocked(device, column, row + i)) return;
    put_run(ts, device, column, row, 2);
    if (frames_random.draw(2)) put_malformed(n);
    else put_out_of_range(n);
    last_ts = -1;
    put_run(ts, device, column, row + 2, 1);
  endtask

  task automatic push_word(logic [31:0] word, int tag, logic [31:0] flip, int slip);
    tx_word.push_back(word);
    tx_tag.push_back(tag);
    tx_flip.push_back(flip);
    tx_slip.push_back(slip);
  endtask

  task automatic build_frame(int n);
    logic [31:0] marker;
    logic [15:0] crc;
    int cap = period / 2;
    int flip_index = -1;
    int slip_index = -1;
    logic [31:0] flip = '0;
    body = {};
    last_ts = -1;
    last_device = -1;
    if (hits_on && tx_word.size() < 2 * period && rx_fill < 24) begin
      int units = frames_random.draw(3);
      if (n == cut_at || n == corrupt_at || n == slip_at) units = units + 2;
      for (int u = 0; u < units && body.size() < cap; u++) begin
        if (n == cut_at && u == 0) put_cut(n);
        else if (frames_random.chance(malformed_pm)) put_malformed(n);
        else if (frames_random.chance(range_pm)) put_out_of_range(n);
        else put_unit(n);
      end
    end
    marker = marker_word(stamp(n) + marker_ahead);
    crc = crc16_step(AK_CRC16_INIT, SYNC_WORD, 32);
    foreach (body[i]) crc = crc16_step(crc, body[i], 32);
    crc = crc16_step(crc, {16'h0000, marker[31:16]}, 16);
    marker[15:0] = crc;

    // Inject faults
    if (n == corrupt_at) begin
      if (body.size() > 0) begin
        flip_index = frames_random.draw(body.size());
        flip = 32'd1 << frames_random.draw(28);
      end else begin
        flip_index = body.size();
        flip = 32'd1 << frames_random.draw(16);
      end
      $display("[chain] crossing %0d: flip 0x%08h in word %0d of %0d", n, flip, flip_index, body.size());
    end
    if (n == slip_at) begin
      slip_index = frames_random.draw(body.size() + 1);
      $display("[chain] crossing %0d: slip of %0d bits before word %0d of %0d", n, slip_bits, slip_index,
               body.size());
    end

    push_word(SYNC_WORD, 1, '0, 0);
    foreach (body[i]) push_word(body[i], 2, (i == flip_index) ? flip : '0, (i == slip_index) ? slip_bits : 0);
    push_word(marker, 3, (flip_index == body.size()) ? flip : '0, (slip_index == body.size()) ? slip_bits : 0);
    if (frames_random.draw(4) == 0) push_word(32'h0, 0, '0, 0);
    frames_built++;
  endtask

  // Send one raw word per valid cycle, earliest bit in bit 31
  initial begin
    void'($value$plusargs("offset=%d", offset));
    repeat (offset) tx_bits.push_back(1'b0);
  end

  // Build a frame at each strobe and send in one process, so that the frame's words and the backlog that
  // limits the hits do not depend on the order in which the simulator runs processes. Frames near the end
  // of the sweep are skipped so that the first frame after it is whole.
  always @(posedge clk) begin
    logic [31:0] raw;
    longint ready_at;
    ready_at = release_cycle + AK_SWEEP_CYCLES;
    if (strobe && frames_on && !(cycle > ready_at - 6 * period && cycle < ready_at + 2 * period))
      build_frame(int'(cn));
    if (!no_gaps && stream_random.chance(gap_pm)) begin
      link_valid <= 1'b0;
    end else begin
      while (tx_bits.size() < 32) begin
        logic [31:0] word;
        int slip;
        word = '0;
        slip = 0;
        tx_current = 0;
        if (tx_word.size() > 0) begin
          word = tx_word.pop_front() ^ tx_flip.pop_front();
          slip = tx_slip.pop_front();
          tx_current = tx_tag.pop_front();
        end
        repeat (slip) tx_bits.push_back(1'b0);
        for (int i = 31; i >= 0; i--) tx_bits.push_back(word[i]);
      end
      for (int i = 31; i >= 0; i--) raw[i] = tx_bits.pop_front();
      link_data <= raw;
      link_valid <= 1'b1;
    end
  end

  // Expected stream from the receiver, parser and clusterizer rules

  typedef struct {
    logic [1:0]  kind;
    logic [57:0] data;
    bit          merge;
  } beat_t;

  beat_t expected[$];
  int    model_cn;

  // Coverage of the compared stream
  int seen_size[5];
  int seen_cut, seen_frame_end, seen_error, seen_range, seen_clusters;
  int model_masked, model_malformed, model_group_drops, model_ts_errors, model_rx_tokens;
  int dut_masked, dut_malformed;
  bit last_was_rx_token;

  // Receiver state
  int          rx_state = HUNT;
  bit          rx_in_frame = 1'b0;
  int          rx_fails = 0;
  logic [31:0] rx_prev = '0;
  int          rx_offset = 0;
  logic [31:0] rx_body[$];
  logic [15:0] rx_crc;
  longint      loss_cycle = -1;
  longint      relock_limit = -1;

  // Parser state
  bit        adopt = 1'b1;
  int        expect_cn = 0;
  bit        pending = 1'b0;
  logic [15:0] pending_cause = '0;
  bit        context_ok, dropping;
  int        context_ts, context_device;
  int        td_state;
  int        td_ts, td_device;

  // Clusterizer state
  bit          open = 1'b0;
  int          open_cn, open_device, open_column, open_row, open_size;
  logic [15:0] open_pulses;

  function automatic int age(int crossing);
    return (model_cn - crossing) & 4095;
  endfunction

  function automatic int extend(int ts);
    return (model_cn - ((model_cn - ts) & 255)) & 4095;
  endfunction

  task automatic push_beat(logic [1:0] kind, logic [57:0] data, bit merge);
    beat_t beat;
    beat.kind = kind;
    beat.data = data;
    beat.merge = merge;
    expected.push_back(beat);
  endtask

  task automatic emit_cluster(bit cut);
    logic [57:0] record = '0;
    logic [3:0] hit_mask = '0;
    for (int i = 0; i < 4; i++) hit_mask[i] = open_pulses[4*i +: 4] != 0;
    record[AK_CLU_CN_LSB +: 12] = 12'(open_cn);
    record[AK_CLU_DEV_LSB +: 6] = 6'(open_device);
    record[AK_CLU_COL_LSB +: 5] = 5'(open_column);
    record[AK_CLU_ROW_LSB +: 8] = 8'(open_row);
    record[AK_CLU_PH_LSB +: 16] = open_pulses;
    record[AK_CLU_HMASK_LSB +: 4] = hit_mask;
    record[AK_CLU_CUT_BIT] = cut;
    record[AK_CLU_LINK_LSB +: 4] = 4'(LINK);
    push_beat(AK_LBEAT_CLUSTER, record, 1'b0);
    open = 1'b0;
    last_was_rx_token = 1'b0;
  endtask

  task automatic emit_token(logic [1:0] kind, int first, int last, logic [15:0] cause, bit from_rx);
    logic [57:0] data = '0;
    bit merge = from_rx && last_was_rx_token;
    if (open) emit_cluster(kind == AK_LBEAT_ERROR);
    data[AK_TOK_FIRST_LSB +: 12] = 12'(first);
    data[AK_TOK_LAST_LSB +: 12] = 12'(last);
    data[AK_TOK_CAUSE_LSB +: 16] = cause;
    push_beat(kind, data, merge);
    last_was_rx_token = from_rx;
  endtask

  task automatic cluster_hit(int crossing, int device, int column, int row, int pulse);
    if (masked(device, column, row)) begin
      model_masked++;
      return;
    end
    if (open && crossing == open_cn && device == open_device && column == open_column &&
        row == open_row + open_size && open_size < 4) begin
      open_pulses[4*open_size +: 4] = 4'(pulse);
      open_size++;
      // Close a full cluster at once, so a later token cannot cut it
      if (open_size == 4) emit_cluster(1'b0);
      return;
    end
    if (open) emit_cluster(1'b0);
    open = 1'b1;
    open_cn = crossing;
    open_device = device;
    open_column = column;
    open_row = row;
    open_size = 1;
    open_pulses = 16'(pulse);
  endtask

  task automatic cluster_group(int crossing, int device, int column, int group, logic [15:0] word_pulses);
    logic [15:0] pulses = '0;
    if (open) emit_cluster(1'b0);
    for (int i = 0; i < 4; i++) begin
      logic [3:0] pulse = word_pulses[15 - 4*i -: 4];
      if (pulse != 0 && masked(device, column, 4*group + i)) begin
        model_masked++;
        pulse = 0;
      end
      pulses[4*i +: 4] = pulse;
    end
    if (pulses == 0) begin
      model_group_drops++;
      return;
    end
    open = 1'b1;
    open_cn = crossing;
    open_device = device;
    open_column = column;
    open_row = 4 * group;
    open_pulses = pulses;
    emit_cluster(1'b0);
  endtask

  task automatic parse_error(int flag);
    if (flag == AK_FLAG_MALFORMED) model_malformed++;
    else model_ts_errors++;
    if (!adopt) emit_token(AK_LBEAT_ERROR, expect_cn, expect_cn, 16'd1 << flag, 1'b0);
  endtask

  function automatic bit in_range(int crossing);
    int distance = (expect_cn - crossing) & 4095;
    if (adopt) return age(crossing) >= 1 && age(crossing) <= AK_AGE_MAX;
    if (pending) return age(crossing) >= 1 && (distance <= 31 || distance >= 2048);
    return distance <= 31;
  endfunction

  task automatic parse_hit(int ts, int device, int column, int row, int pulse);
    int crossing = extend(ts);
    if (!in_range(crossing)) parse_error(AK_FLAG_TIMESTAMP);
    else cluster_hit(crossing, device, column, row, pulse);
  endtask

  task automatic parse_group(int ts, int device, int column, int group, logic [15:0] pulses);
    int crossing = extend(ts);
    if (!in_range(crossing)) parse_error(AK_FLAG_TIMESTAMP);
    else cluster_group(crossing, device, column, group, pulses);
  endtask

  task automatic parse_word(logic [31:0] word);
    logic [3:0] kind = word[31:28];
    if (context_format) begin
      if (kind == AK_KIND_CTX) begin
        if (word[13:0] != 0) begin
          parse_error(AK_FLAG_MALFORMED);
          context_ok = 1'b0;
          dropping = 1'b1;
        end else begin
          context_ok = 1'b1;
          dropping = 1'b0;
          context_ts = word[27:20];
          context_device = word[19:14];
        end
      end else if (dropping) begin
        return;
      end else if (kind == AK_KIND_CHIT && !group_mode && context_ok && word[10:0] == 0) begin
        parse_hit(context_ts, context_device, word[27:23], word[22:15], word[14:11]);
      end else if (kind == AK_KIND_CGRP && group_mode && context_ok && !word[16]) begin
        parse_group(context_ts, context_device, word[27:23], word[22:17], word[15:0]);
      end else begin
        parse_error(AK_FLAG_MALFORMED);
        dropping = 1'b1;
      end
    end else if (!group_mode) begin
      if (word[31]) parse_hit(word[30:23], word[22:17], word[16:12], word[11:4], word[3:0]);
      else parse_error(AK_FLAG_MALFORMED);
    end else begin
      if (kind == AK_KIND_FTD && td_state == 0) begin
        if (word[13:0] != 0) begin
          parse_error(AK_FLAG_MALFORMED);
          td_state = 2;
        end else begin
          td_state = 1;
          td_ts = word[27:20];
          td_device = word[19:14];
        end
      end else if (kind == AK_KIND_CGRP && td_state == 2) begin
        td_state = 0;
      end else if (kind == AK_KIND_CGRP && td_state == 1 && !word[16]) begin
        td_state = 0;
        parse_group(td_ts, td_device, word[27:23], word[22:17], word[15:0]);
      end else begin
        td_state = 0;
        parse_error(AK_FLAG_MALFORMED);
      end
    end
  endtask

  task automatic parse_marker(logic [31:0] word);
    int marker = extend(word[23:16]);
    bit age_ok = age(marker) >= 1 && age(marker) <= AK_AGE_MAX;
    int ahead = (marker - expect_cn) & 4095;
    if (adopt) begin
      if (age_ok) begin
        emit_token(AK_LBEAT_FRAME_END, marker, marker, '0, 1'b0);
        expect_cn = (marker + 1) & 4095;
        adopt = 1'b0;
        pending = 1'b0;
        pending_cause = '0;
      end else begin
        model_ts_errors++;
      end
    end else if (marker == expect_cn && age(marker) >= 1) begin
      emit_token(AK_LBEAT_FRAME_END, marker, marker, '0, 1'b0);
      expect_cn = (marker + 1) & 4095;
      pending = 1'b0;
      pending_cause = '0;
    end else if (pending && ahead >= 1 && ahead <= 2047 && age(marker) >= 1) begin
      emit_token(AK_LBEAT_RANGE, expect_cn, (marker - 1) & 4095, pending_cause, 1'b0);
      emit_token(AK_LBEAT_FRAME_END, marker, marker, '0, 1'b0);
      expect_cn = (marker + 1) & 4095;
      pending = 1'b0;
      pending_cause = '0;
    end else begin
      model_ts_errors++;
      if (age_ok) emit_token(AK_LBEAT_ERROR, marker, marker, 16'd1 << AK_FLAG_TIMESTAMP, 1'b0);
      emit_token(AK_LBEAT_ERROR, expect_cn, expect_cn, 16'd1 << AK_FLAG_TIMESTAMP, 1'b0);
      emit_token(AK_LBEAT_FRAME_END, expect_cn, expect_cn, '0, 1'b0);
      expect_cn = (expect_cn + 1) & 4095;
      pending = 1'b0;
      pending_cause = '0;
    end
  endtask

  task automatic parse_frame(logic [31:0] marker);
    context_ok = 1'b0;
    dropping = 1'b0;
    td_state = 0;
    foreach (rx_body[i]) parse_word(rx_body[i]);
    parse_marker(marker);
    if (open) emit_cluster(1'b0);
  endtask

  // Turn a receiver token into an error token on the expected crossing
  task automatic parse_rx_token(logic [3:0] causes);
    logic [15:0] flags = '0;
    flags[AK_FLAG_CRC] = causes[AK_RXERR_CRC];
    flags[AK_FLAG_ALIGN] = causes[AK_RXERR_ALIGN];
    flags[AK_FLAG_OVERFLOW] = causes[AK_RXERR_OVERFLOW] | causes[AK_RXERR_LONG];
    model_rx_tokens++;
    $display("[chain] crossing %0d: receiver token, causes %04b, expected crossing %0d%s", model_cn, causes,
             expect_cn, adopt ? " (adopt mode)" : "");
    if (adopt) return;
    if (!pending || (flags & ~pending_cause) != '0) emit_token(AK_LBEAT_ERROR, expect_cn, expect_cn, flags, 1'b1);
    pending = 1'b1;
    pending_cause |= flags;
  endtask

  task automatic rx_start_frame();
    rx_in_frame = 1'b1;
    rx_body = {};
    rx_crc = crc16_step(AK_CRC16_INIT, SYNC_WORD, 32);
  endtask

  task automatic rx_lose(logic [3:0] causes);
    parse_rx_token(causes);
    rx_state = HUNT;
    rx_in_frame = 1'b0;
    rx_fails = 0;
    loss_cycle = cycle;
    relock_limit = -1;
  endtask

  task automatic rx_crc_fail();
    rx_fails++;
    if (rx_fails == 2) rx_lose(4'b0011);
    else parse_rx_token(4'b0001);
  endtask

  task automatic rx_take(logic [31:0] word);
    if (rx_state == LOCKED && !rx_in_frame) begin
      if (word == SYNC_WORD) rx_start_frame();
      else if (word != 0) begin
        rx_lose(4'b0010);
      end
      return;
    end
    if (word == SYNC_WORD) begin
      $display("[chain] note: sync word inside a frame");
      if (rx_state == LOCKED) rx_crc_fail();
      if (rx_state != HUNT) rx_start_frame();
      return;
    end
    if (word[31:28] == AK_KIND_MARK) begin
      bit good;
      rx_crc = crc16_step(rx_crc, {16'h0000, word[31:16]}, 16);
      good = rx_crc == word[15:0];
      rx_in_frame = 1'b0;
      if (good) begin
        if (rx_state == CHECK && loss_cycle >= 0)
          $display("[chain] crossing %0d: relocked, %0d cycles after the loss", model_cn, cycle - loss_cycle);
        rx_state = LOCKED;
        rx_fails = 0;
        parse_frame(word);
      end else if (rx_state == CHECK) begin
        rx_state = HUNT;
      end else begin
        rx_crc_fail();
      end
      return;
    end
    if (rx_body.size() == AK_FRAME_BODY_MAX) begin
      if (rx_state == LOCKED) rx_lose(4'b1010);
      rx_state = HUNT;
      rx_in_frame = 1'b0;
      return;
    end
    rx_body.push_back(word);
    rx_crc = crc16_step(rx_crc, word, 32);
  endtask

  task automatic rx_enter_check(int at);
    rx_state = CHECK;
    rx_offset = at;
    rx_start_frame();
    if (loss_cycle >= 0) relock_limit = cycle + 3 * period + 8;
  endtask

  // Search every offset of the raw word pair, then take the word at the locked offset
  task automatic rx_raw(logic [31:0] raw);
    logic [63:0] pair;
    logic [31:0] word;
    bit found;
    int found_offset;
    pair = {rx_prev, raw};
    rx_prev = raw;
    found = 1'b0;
    found_offset = 0;
    for (int at = 0; at < 32; at++) begin
      word = 32'(pair >> (32 - at));
      if (!found && word == SYNC_WORD) begin
        found = 1'b1;
        found_offset = at;
      end
    end
    word = 32'(pair >> (32 - rx_offset));

    if (rx_state == HUNT) begin
      if (found) rx_enter_check(found_offset);
      return;
    end

    // Sync word at another offset: a loss of alignment when locked, a dropped frame in Check
    if (found && found_offset != rx_offset && word != SYNC_WORD) begin
      $display("[chain] crossing %0d: sync word at offset %0d, locked at %0d", model_cn, found_offset, rx_offset);
      if (rx_state == LOCKED) rx_lose(4'b0010);
      rx_enter_check(found_offset);
      return;
    end

    rx_take(word);

    // Two bad frames in a row ended by a sync word: the hunt takes that sync word
    if (rx_state == HUNT && word == SYNC_WORD) rx_enter_check(rx_offset);
  endtask

  task automatic model_reset();
    expected = {};
    rx_state = HUNT;
    rx_in_frame = 1'b0;
    rx_fails = 0;
    rx_prev = '0;
    rx_offset = 0;
    adopt = 1'b1;
    pending = 1'b0;
    pending_cause = '0;
    open = 1'b0;
    last_was_rx_token = 1'b0;
    loss_cycle = -1;
    relock_limit = -1;
  endtask

  // Feed the model the words the receiver samples after the sweep
  bit armed = 1'b0;

  always @(posedge clk) begin
    model_cn = int'(cn);
    if (!rst_n || !sweep_ready) begin
      rx_state = HUNT;
      rx_in_frame = 1'b0;
      rx_prev = '0;
    end else if (link_valid) begin
      rx_raw(link_data);
    end
  end

  always @(negedge rst_n) begin
    model_reset();
    mask_mem.delete();
  end

  // Compare the link beats in order

  function automatic string show(logic [1:0] kind, logic [57:0] data);
    case (kind)
      AK_LBEAT_CLUSTER:
        return $sformatf("cluster cn %0d dev %0d col %0d row %0d ph %04h mask %04b cut %0d corr %0d unc %0d link %0d",
                         data[AK_CLU_CN_LSB +: 12], data[AK_CLU_DEV_LSB +: 6], data[AK_CLU_COL_LSB +: 5],
                         data[AK_CLU_ROW_LSB +: 8], data[AK_CLU_PH_LSB +: 16], data[AK_CLU_HMASK_LSB +: 4],
                         data[AK_CLU_CUT_BIT], data[AK_CLU_CORR_BIT], data[AK_CLU_UNC_BIT],
                         data[AK_CLU_LINK_LSB +: 4]);
      AK_LBEAT_FRAME_END: return $sformatf("frame end %0d/%0d", data[0 +: 12], data[12 +: 12]);
      AK_LBEAT_ERROR: return $sformatf("error %0d/%0d cause %04h", data[0 +: 12], data[12 +: 12], data[24 +: 16]);
      default: return $sformatf("range %0d to %0d cause %04h", data[0 +: 12], data[12 +: 12], data[24 +: 16]);
    endcase
  endfunction

  task automatic compare(logic [AK_LBEAT_W-1:0] beat);
    logic [1:0] kind = beat[AK_LBEAT_TYPE_LSB +: 2];
    logic [57:0] data = beat[57:0];
    logic [57:0] want;
    if (expected.size() == 0) die({"unexpected beat: ", show(kind, data)});

    // Receiver tokens written together can arrive merged
    if (kind == AK_LBEAT_ERROR && expected[0].kind == AK_LBEAT_ERROR && expected.size() > 1 &&
        expected[1].merge && data[23:0] == expected[0].data[23:0] &&
        data[39:24] == (expected[0].data[39:24] | expected[1].data[39:24])) begin
      expected[0].data[39:24] |= expected[1].data[39:24];
      expected.delete(1);
    end

    want = expected[0].data;
    if (kind != expected[0].kind) die({"expected ", show(expected[0].kind, want), ", seen ", show(kind, data)});
    if (kind == AK_LBEAT_CLUSTER) begin
      if (data != want)
        die({"expected ", show(kind, want), ", seen ", show(kind, data),
             expected.size() > 1 ? {", expected next ", show(expected[1].kind, expected[1].data)} : ""});
      seen_clusters++;
      seen_size[$countones(data[AK_CLU_HMASK_LSB +: 4])]++;
      if (data[AK_CLU_CUT_BIT]) seen_cut++;
    end else begin
      if (data[39:0] != want[39:0]) die({"expected ", show(kind, want), ", seen ", show(kind, data)});
      if (kind == AK_LBEAT_FRAME_END) seen_frame_end++;
      else if (kind == AK_LBEAT_ERROR) seen_error++;
      else seen_range++;
      if (kind != AK_LBEAT_FRAME_END) $display("[chain] crossing %0d: %s", cn, show(kind, data));
    end
    void'(expected.pop_front());
  endtask

  always @(posedge clk) begin
    if (armed && rst_n) begin
      if (lb_valid && lb_ready) compare(lb_data);
      if (lrx_overflow_evt) die("link FIFO overflow: the backpressure exceeded what the test models");
      dut_masked += masked_evt;
      dut_malformed += prs_malformed_evt;
      if (relock_limit >= 0 && cycle > relock_limit) begin
        if (!rx_locked) die("receiver not locked again within 3 crossings of the sync word after the loss");
        relock_limit = -1;
      end
    end
    if (armed && !rst_n && lb_valid) die("link beat valid in reset");
  end

  // Drive random backpressure with short stalls
  int stall = 0;

  always @(posedge clk) begin
    if (stall > 0) begin
      stall--;
      lb_ready <= 1'b0;
    end else begin
      if (ready_random.draw(400) == 0) stall = ready_random.draw(24);
      lb_ready <= ready_random.draw(100) < ready_pct;
    end
  end

  // Stimulus log: the inputs as the units sample them at each rising edge, and at the end the draw count
  // and state of every random source, so that two builds can be compared line by line
  int stim_log = 0;

  always @(posedge clk) begin
    if (stim_log != 0)
      $fwrite(stim_log, "%0d %0d %0d %0d %08x %0d %0d %0d %06x %016x\n", cycle, rst_n, strobe, link_valid, link_data,
              lb_ready, tbl_req, tbl_we, tbl_idx, tbl_wdata);
  end

  task automatic close_stim_log();
    string lines[$];
    if (stim_log == 0) return;
    @(negedge clk);
    random_lines(lines);
    foreach (lines[i]) $fwrite(stim_log, "%s\n", lines[i]);
    $fwrite(stim_log, "E %0d\n", cycle);
    $fclose(stim_log);
    stim_log = 0;
  endtask

  // Test sequence

  task automatic wait_crossings(int count);
    repeat (count) @(posedge clk iff strobe);
  endtask

  task automatic table_access(bit write, int index, logic [63:0] data, output logic [63:0] rdata);
    @(negedge clk);
    tbl_req = 1'b1;
    tbl_we = write;
    tbl_idx = 24'(index);
    tbl_wdata = data;
    do @(posedge clk); while (!tbl_ack);
    rdata = tbl_rdata;
    @(negedge clk);
    if (write) mask_mem[index] = data;
    tbl_req = 1'b0;
  endtask

  // Mask word of a random device, column and row quarter of the generator's domain
  function automatic int test_mask_index();
    int device = DEV_BASE + test_random.draw(4);
    int column = test_random.draw(COLUMNS);
    int quarter = test_random.draw(4);
    return mask_index(device, column, 64 * quarter);
  endfunction

  // Sparse noisy pixels over the generator's devices and columns
  task automatic load_mask(int words);
    logic [63:0] rdata;
    int index;
    for (int i = 0; i < words; i++) begin
      logic [63:0] data = '0;
      index = test_mask_index();
      repeat (1 + test_random.draw(6)) data[test_random.draw(64)] = 1'b1;
      table_access(1'b1, index, data, rdata);
    end
    table_access(1'b0, index, '0, rdata);
    if (rdata !== mask_mem[index]) die($sformatf("mask read back %016h, written %016h", rdata, mask_mem[index]));
    $display("[chain] cycle %0d: %0d mask words written", cycle, words);
  endtask

  // Wait for the sweep, fill the mask, then start hits
  task automatic start_traffic(int mask_words);
    longint ready_cycle;
    hits_on = 1'b0;
    armed = 1'b1;
    @(posedge clk iff mask_ready);
    ready_cycle = cycle - 1;
    $display("[chain] cycle %0d: mask sweep done, %0d cycles after the release edge", cycle,
             ready_cycle - release_cycle);
    if (ready_cycle - release_cycle > AK_SWEEP_CYCLES)
      die($sformatf("mask sweep took %0d cycles", ready_cycle - release_cycle));
    @(posedge clk iff sweep_ready);
    load_mask(mask_words);
    wait_crossings(2);
    @(negedge clk);
    hits_on = 1'b1;
  endtask

  // Change a mask word while no hit uses it. The blocked set changes at a falling edge, away from the
  // frame builder at the rising edge.
  task automatic rewrite_mask_word();
    logic [63:0] data = '0;
    logic [63:0] rdata;
    int index = test_mask_index();
    @(negedge clk);
    blocked[index] = 1'b1;
    wait_crossings(6);
    repeat (1 + test_random.draw(8)) data[test_random.draw(64)] = 1'b1;
    table_access(1'b1, index, data, rdata);
    $display("[chain] crossing %0d: mask word %0d rewritten to %016h", cn, index, data);
    wait_crossings(2);
    @(negedge clk);
    blocked.delete(index);
  endtask

  task automatic run_crossings(int count);
    for (int i = 0; i < count; i++) begin
      wait_crossings(1);
      if (cn % 100 == 0)
        $display("[chain] crossing %0d: %0d clusters, %0d frame ends, %0d errors, %0d ranges compared, %0d queued",
                 cn, seen_clusters, seen_frame_end, seen_error, seen_range, expected.size());
    end
  endtask

  task automatic drain();
    @(negedge clk);
    frames_on = 1'b0;
    wait_crossings(10);
    if (expected.size() != 0) die($sformatf("%0d expected beats never arrived, next %s", expected.size(),
                                            show(expected[0].kind, expected[0].data)));
  endtask

  task automatic require(bit condition, string what);
    if (!condition) die({"coverage not reached: ", what});
  endtask

  initial begin : watchdog_timer
    void'($value$plusargs("watchdog=%d", watchdog));
    repeat (watchdog) @(posedge clk);
    die($sformatf("watchdog: %0d cycles", watchdog));
  end

  initial begin
    string stim_path;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("crossings=%d", crossings));
    void'($value$plusargs("context=%d", context_format));
    void'($value$plusargs("group=%d", group_mode));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("malformed=%d", malformed_pm));
    void'($value$plusargs("range=%d", range_pm));
    if ($value$plusargs("stimlog=%s", stim_path)) begin
      stim_log = $fopen(stim_path, "w");
      if (stim_log == 0) fail($sformatf("cannot write %s", stim_path));
    end
    ak_tb_pkg::clock_period = 2;
    $display("[chain] %s: %s format, %s mode, period %0d, offset %0d", test_name,
             context_format ? "context" : "fixed", group_mode ? "group" : "single", period, offset);

    // Hold a long reset over random link words
    if (test_name == "chain_random_init") begin
      repeat (256) push_word(test_random.next(), 0, '0, 0);
      push_word(SYNC_WORD, 1, '0, 0);
      repeat (2) @(negedge clk);
      armed = 1'b1;
      repeat (200) @(negedge clk);
      $display("[chain] cycle %0d: reset released with %0d random words still queued", cycle, tx_word.size());
    end else begin
      repeat (4) @(negedge clk);
    end
    // Name a crossing ahead in every marker from the first frame on, so no marker is adopted. Four
    // ahead keeps a frame that the serializer sends a crossing late from naming a past crossing.
    if (test_name == "chain_adopt_ahead") marker_ahead = 4;
    rst_n = 1'b1;
    start_traffic(24);

    if (test_name == "chain_crc") begin
      run_crossings(60);
      for (int i = 0; i < 4; i++) begin
        corrupt_at = int'(cn) + 2;
        run_crossings(30);
      end
      run_crossings(20);
      require(seen_error >= 4 && seen_range >= 4, "CRC errors with ranges");
    end else if (test_name == "chain_slip") begin
      run_crossings(60);
      for (int i = 0; i < 4; i++) begin
        slip_bits = 1 + test_random.draw(31);
        slip_at = int'(cn) + 2;
        run_crossings(40);
      end
      run_crossings(20);
      require(seen_range >= 2, "ranges after a slip");
    end else if (test_name == "chain_ts_slip") begin
      run_crossings(80);
      ts_shift = -3;
      ts_shift_from = int'(cn) + 2;
      $display("[chain] time stamps slip by %0d from crossing %0d", ts_shift, ts_shift_from);
      run_crossings(crossings);
      require(model_ts_errors >= crossings - 5, "every slipped frame flagged");
    end else if (test_name == "chain_cut") begin
      for (int i = 0; i < 10; i++) begin
        cut_at = int'(cn) + 2;
        run_crossings(15);
      end
      require(seen_cut >= 5, "clusters cut by error tokens");
    end else if (test_name == "chain_adopt_ahead") begin
      // Every frame must still close its last cluster, also when the frames after it are empty
      for (int i = 0; i < 6; i++) begin
        run_crossings(40);
        @(negedge clk);
        hits_on = 1'b0;
        wait_crossings(12);
        if (expected.size() != 0)
          die($sformatf("%0d beats held after %0d empty frames, next %s", expected.size(), 12,
                        show(expected[0].kind, expected[0].data)));
        $display("[chain] crossing %0d: every cluster out after 12 empty frames, %0d clusters compared", cn,
                 seen_clusters);
        @(negedge clk);
        hits_on = 1'b1;
      end
      require(seen_frame_end == 0 && model_ts_errors > 200, "no marker adopted");
    end else if (test_name == "chain_reset") begin
      run_crossings(100);
      wait (tx_current == 2);
      no_gaps = 1'b1;
      @(negedge clk);
      $display("[chain] cycle %0d: reset in mid-frame", cycle);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      if (!link_valid || link_data == 0) die("no link word in the first cycle after reset");
      @(negedge clk);
      no_gaps = 1'b0;
      start_traffic(24);
      run_crossings(crossings);
    end else begin
      run_crossings(crossings / 2);
      rewrite_mask_word();
      run_crossings(crossings / 2);
      if (!group_mode) for (int size = 1; size <= 4; size++) require(seen_size[size] > 0, $sformatf("size %0d", size));
      else require(model_group_drops > 0, "dropped groups");
      require(model_masked > 0, "masked hits");
      if (malformed_pm > 0) require(seen_cut > 0 || group_mode, "clusters cut by errors");
    end
    drain();

    // Check the event counts against the model
    if (dut_masked != model_masked) die($sformatf("masked hits %0d, model %0d", dut_masked, model_masked));
    if (dut_malformed != model_malformed)
      die($sformatf("malformed sequences %0d, model %0d", dut_malformed, model_malformed));
    require(seen_clusters > 50 && (seen_frame_end > 50 || marker_ahead != 0), "traffic");
    $display("[chain] %0d clusters (%0d cut), %0d frame ends, %0d errors, %0d ranges, %0d masked hits",
             seen_clusters, seen_cut, seen_frame_end, seen_error, seen_range, model_masked);
    close_stim_log();
    $display("TEST PASSED");
    $finish;
  end

endmodule
