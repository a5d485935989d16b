// Trigger unit proof wrapper
module ak_l1_formal #(
    parameter integer QUEUE_DEPTH = 4,
    parameter integer PAGES = 8,
    parameter integer CN_W = 4,
    parameter integer CID_W = 2,
    parameter integer LATENCY_W = 2,
    parameter integer OVF_W = 2,
    parameter integer OUT_DEPTH = 4,
    parameter integer STARVE = 1,
    parameter integer RECORDS_MAX = 5,
    parameter integer PERIOD_MIN = 48
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_l1a_valid,
    input logic [CID_W-1:0] ak_l1a_crossing,
    input logic ak_strobe,
    input logic [CN_W-1:0] ak_cn_restart,
    input logic ak_ready,
    input logic [LATENCY_W-1:0] ak_cfg_latency,
    input logic [5:0] ak_cfg_l1_busy,
    input logic ak_resync_hold,
    input logic ak_resync_restart,
    input logic ak_wr_step,
    input logic ak_wr_closed_valid,
    input logic [CN_W-1:0] ak_wr_closed_cn,
    input logic ak_zrd_done_valid,
    input logic [CN_W-1:0] ak_zrd_done_cn,
    input logic ak_zrd_badlink_valid,
    input logic ak_l1_dt_ack,
    input logic [63:0] ak_l1_dt_rdata,
    input logic ak_l1_dt_corr,
    input logic ak_l1_dt_unc,
    input logic ak_l1_free_ready,
    input logic [3:0] ak_l1_gnt,
    input logic [4*64-1:0] ak_l1_rdata,
    input logic [3:0] ak_l1_corr,
    input logic [3:0] ak_l1_unc,
    input logic ak_ro_tready,
    input logic ak_watch
);

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer OVF_MAX = (1 << OVF_W) - 1;
  localparam integer GHOST_W = 6;

  logic ak_l1_dt_req;
  logic [CID_W-1:0] ak_l1_dt_idx;
  logic ak_l1_free_valid;
  logic [PAGE_W-1:0] ak_l1_free_head;
  logic [PAGE_W-1:0] ak_l1_free_tail;
  logic ak_l1_free_quarantine;
  logic ak_l1_free_expire;
  logic [CN_W-1:0] ak_l1_free_cn;
  logic [13:0] ak_l1_free_count;
  logic [CN_W-1:0] ak_l1_expiry_cn;
  logic ak_l1_expiry_frozen;
  logic [3:0] ak_l1_req;
  logic [3:0] ak_l1_we;
  logic [4*PAGE_W-1:0] ak_l1_addr;
  logic [4*64-1:0] ak_l1_wdata;
  logic [3:0] ak_l1_rvalid;
  logic [3:0] ak_l1_bank;
  logic ak_ro_tvalid;
  logic [63:0] ak_ro_tdata;
  logic ak_ro_tlast;
  logic ak_l1_busy;
  logic ak_l1_idle;
  logic ak_l1_cnt_accept;
  logic ak_l1_cnt_event;
  logic [2:0] ak_l1_cnt_flag;
  logic ak_l1_ecc_corr;
  logic ak_l1_ecc_unc;
  logic ak_l1_log_valid;
  logic [39:0] ak_l1_log;

  // Start in reset and stay out of it
  logic first_q = 1'b1;
  always @(posedge ak_clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!ak_rst_n);
    else assume (ak_rst_n);
  end

  // Hold the configuration from reset
  logic [LATENCY_W-1:0] latency_q;
  logic [5:0] busy_q;
  always @(posedge ak_clk) begin
    latency_q <= ak_cfg_latency;
    busy_q <= ak_cfg_l1_busy;
  end

  always @(*) begin
    if (!first_q) assume (ak_cfg_latency == latency_q && ak_cfg_l1_busy == busy_q);
  end

  // Step the crossing counter at strobes and the writer behind it, both set anew at a restart
  logic [CN_W-1:0] ak_cn;
  logic [CN_W-1:0] ak_wr_cn;
  logic resync_q;
  wire resync = ak_resync_hold || resync_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_cn <= '0;
      ak_wr_cn <= '0;
      resync_q <= 1'b0;
    end else begin
      resync_q <= (resync_q || ak_resync_hold) && !ak_resync_restart;
      if (ak_resync_restart) begin
        ak_cn <= ak_cn_restart;
        ak_wr_cn <= ak_cn_restart;
      end else begin
        ak_cn <= ak_cn + CN_W'(ak_strobe);
        ak_wr_cn <= ak_wr_cn + CN_W'(ak_wr_step);
      end
    end
  end

  // Restart only after the unit was seen idle in this resync, as the sequencer does
  logic idle_seen_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) idle_seen_q <= 1'b0;
    else idle_seen_q <= resync && !ak_resync_restart && (idle_seen_q || ak_l1_idle);
  end

  always @(*) begin
    if (!ak_resync_restart) assume (!ak_wr_step || ak_wr_cn != ak_cn);
    assume (!ak_resync_restart || (resync && idle_seen_q));
  end

  // Answer descriptor reads only while one is requested
  always @(*) begin
    assume (!ak_l1_dt_ack || ak_l1_dt_req);
  end

  // Grant only requested banks and return each read 3 cycles after its grant
  logic [3:0] read_s1_q;
  logic [3:0] read_s2_q;
  logic [3:0] read_s3_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      read_s1_q <= '0;
      read_s2_q <= '0;
      read_s3_q <= '0;
    end else begin
      read_s1_q <= ak_l1_gnt & ak_l1_req;
      read_s2_q <= read_s1_q;
      read_s3_q <= read_s2_q;
    end
  end
  assign ak_l1_rvalid = read_s3_q;

  always @(*) begin
    assume ((ak_l1_gnt & ~ak_l1_req) == 4'd0);
  end

  ak_l1 #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PAGES(PAGES),
      .CN_W(CN_W),
      .CID_W(CID_W),
      .LATENCY_W(LATENCY_W),
      .OUT_DEPTH(OUT_DEPTH),
      .OVF_W(OVF_W)
  ) u_l1 (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_l1a_valid(ak_l1a_valid),
      .ak_l1a_crossing(ak_l1a_crossing),
      .ak_cn(ak_cn),
      .ak_strobe(ak_strobe),
      .ak_ready(ak_ready),
      .ak_cfg_latency(ak_cfg_latency),
      .ak_cfg_l1_busy(ak_cfg_l1_busy),
      .ak_resync_hold(ak_resync_hold),
      .ak_resync_restart(ak_resync_restart),
      .ak_wr_cn(ak_wr_cn),
      .ak_wr_closed_valid(ak_wr_closed_valid),
      .ak_wr_closed_cn(ak_wr_closed_cn),
      .ak_zrd_done_valid(ak_zrd_done_valid),
      .ak_zrd_done_cn(ak_zrd_done_cn),
      .ak_zrd_badlink_valid(ak_zrd_badlink_valid),
      .ak_l1_dt_req(ak_l1_dt_req),
      .ak_l1_dt_idx(ak_l1_dt_idx),
      .ak_l1_dt_ack(ak_l1_dt_ack),
      .ak_l1_dt_rdata(ak_l1_dt_rdata),
      .ak_l1_dt_corr(ak_l1_dt_corr),
      .ak_l1_dt_unc(ak_l1_dt_unc),
      .ak_l1_free_valid(ak_l1_free_valid),
      .ak_l1_free_ready(ak_l1_free_ready),
      .ak_l1_free_head(ak_l1_free_head),
      .ak_l1_free_tail(ak_l1_free_tail),
      .ak_l1_free_quarantine(ak_l1_free_quarantine),
      .ak_l1_free_expire(ak_l1_free_expire),
      .ak_l1_free_cn(ak_l1_free_cn),
      .ak_l1_free_count(ak_l1_free_count),
      .ak_l1_expiry_cn(ak_l1_expiry_cn),
      .ak_l1_expiry_frozen(ak_l1_expiry_frozen),
      .ak_l1_req(ak_l1_req),
      .ak_l1_we(ak_l1_we),
      .ak_l1_addr(ak_l1_addr),
      .ak_l1_wdata(ak_l1_wdata),
      .ak_l1_gnt(ak_l1_gnt),
      .ak_l1_rvalid(ak_l1_rvalid),
      .ak_l1_rdata(ak_l1_rdata),
      .ak_l1_corr(ak_l1_corr),
      .ak_l1_unc(ak_l1_unc),
      .ak_l1_bank(ak_l1_bank),
      .ak_ro_tvalid(ak_ro_tvalid),
      .ak_ro_tready(ak_ro_tready),
      .ak_ro_tdata(ak_ro_tdata),
      .ak_ro_tlast(ak_ro_tlast),
      .ak_l1_busy(ak_l1_busy),
      .ak_l1_idle(ak_l1_idle),
      .ak_l1_cnt_accept(ak_l1_cnt_accept),
      .ak_l1_cnt_event(ak_l1_cnt_event),
      .ak_l1_cnt_flag(ak_l1_cnt_flag),
      .ak_l1_ecc_corr(ak_l1_ecc_corr),
      .ak_l1_ecc_unc(ak_l1_ecc_unc),
      .ak_l1_log_valid(ak_l1_log_valid),
      .ak_l1_log(ak_l1_log)
  );

  // Number accepts from zero after reset and after every restart
  logic port_q;
  logic [7:0] next_num_q;
  wire [7:0] port_num = ak_resync_restart ? 8'd0 : next_num_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      port_q <= 1'b0;
      next_num_q <= '0;
    end else begin
      port_q <= ak_l1a_valid;
      next_num_q <= port_num + 8'(port_q);
    end
  end

  // Leave out accepts that the reference answers with no event: more than OVF_MAX in a
  // row that take no entry
  logic [OVF_W:0] run_q;
  wire judged = u_l1.acc_valid_s2;
  wire took_entry = u_l1.push;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) run_q <= '0;
    else if (judged && took_entry) run_q <= '0;
    else if (judged) run_q <= run_q + 1'b1;
  end

`ifdef AK_L1_LOST
  // Check that the accept after OVF_MAX in a row without an entry gets no event
  logic lost_q;
  logic [7:0] lost_num_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      lost_q <= 1'b0;
      lost_num_q <= '0;
    end else if (judged && !took_entry && run_q == (OVF_W + 1)'(OVF_MAX) && !lost_q) begin
      lost_q <= 1'b1;
      lost_num_q <= u_l1.acc_num_s2;
    end
  end

  always @(*) begin
    assume (!ak_resync_hold && !ak_resync_restart);
  end
`else
  always @(*) begin
    assume (!(judged && !took_entry && run_q == (OVF_W + 1)'(OVF_MAX)));
  end
`endif

  // Follow the readout: accepts owed an event, events started at the sink, and the number
  // that the next header must carry
  logic in_event_q;
  logic [GHOST_W-1:0] owed_q;
  logic [7:0] expect_num_q;
  wire beat = ak_ro_tvalid && ak_ro_tready;
  wire header = beat && !in_event_q;
  wire [7:0] header_num = ak_ro_tdata[19:12];

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      in_event_q <= 1'b0;
      owed_q <= '0;
      expect_num_q <= '0;
    end else begin
      if (beat) in_event_q <= !ak_ro_tlast;
      owed_q <= owed_q + GHOST_W'(port_q) - GHOST_W'(header);
      if (ak_resync_restart) expect_num_q <= 8'd0;
      else if (header) expect_num_q <= expect_num_q + 8'd1;
    end
  end

`ifdef AK_L1_LOST
  always @(posedge ak_clk) begin
    if (!first_q) a_lost_no_event: assert (!(lost_q && header && header_num == lost_num_q));
  end
`endif

`ifdef AK_L1_RESTART_ANY
  // Record each accept's number and compare headers with them in order
  logic [7:0] num_fifo[32];
  logic [4:0] num_wr_q;
  logic [4:0] num_rd_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      num_wr_q <= '0;
      num_rd_q <= '0;
    end else begin
      if (port_q) begin
        num_fifo[num_wr_q] <= port_num;
        num_wr_q <= num_wr_q + 5'd1;
      end
      if (header) num_rd_q <= num_rd_q + 5'd1;
    end
  end

  // Mark the first accept after each restart, and keep the number of the last header
  logic first_fifo[32];
  logic pend_q;
  logic [7:0] last_num_q;
  wire port_first = ak_resync_restart || pend_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      pend_q <= 1'b0;
      last_num_q <= 8'hFF;
    end else begin
      pend_q <= port_first && !port_q;
      if (port_q) first_fifo[num_wr_q] <= port_first;
      if (header) last_num_q <= header_num;
    end
  end

  always @(posedge ak_clk) begin
    if (!first_q) begin
      a_order_owed: assert (!header || owed_q != '0);
      a_order_number: assert (!header || header_num == num_fifo[num_rd_q]);
    end
  end

`ifdef AK_L1_COVER
  // Reach a restart with events owed, a count broken in the queue and in the reader, and an
  // overflow event for the first accept after a restart, numbered zero behind an earlier header
  always @(posedge ak_clk) begin
    if (!first_q) begin
      c_restart_owed: cover (ak_resync_restart && owed_q >= 6'd2);
      c_restart_queue_break: cover ((u_l1.u_queue.break_q & u_l1.u_queue.valid_q) != '0);
      c_restart_reader_break: cover (u_l1.u_reader.ovf_break_q);
      c_restart_break_sent: cover (header && ak_ro_tdata[30] && header_num == 8'd0 && last_num_q != 8'hFF
          && first_fifo[num_rd_q]);
    end
  end
`endif
`else
  // Restart only once every event owed has left whole, where the numbering starts again at
  // zero. A restart beside an accept that is still owed its event is run by l1_restart.
  always @(*) begin
    assume (!ak_resync_restart || (owed_q == '0 && !port_q && !in_event_q));
  end

  always @(posedge ak_clk) begin
    if (!first_q) begin
      a_order_owed: assert (!header || owed_q != '0);
      a_order_number: assert (!header || (ak_ro_tdata[63:60] == 4'hE && header_num == expect_num_q));
    end
  end

`ifdef AK_L1_COVER
  // Reach an overflow event behind a queued one, a resync event and a walk of two records
  always @(posedge ak_clk) begin
    if (!first_q) begin
      c_order_overflow: cover (header && ak_ro_tdata[30] && header_num == 8'd2);
      c_order_resync: cover (header && ak_ro_tdata[32] && header_num == 8'd1);
      c_order_records: cover (ak_ro_tvalid && ak_ro_tready && ak_ro_tlast && ak_ro_tdata[61:48] == 14'd2);
    end
  end
`endif
`endif

`ifndef AK_L1_LOST
  // Helper invariants for the induction step. Every event owed is placed in order: headers in
  // the readout FIFO and the beat stage, overflow events waiting in the reader, queue entries
  // with the accepts counted on each, and the accepts in the two input stages. Each number
  // follows the one before it, or is zero for the first accept after a restart. The beat
  // counts behind the FIFO's room and the held entries are tied to the same beats.
  localparam integer BEAT_W = 65;
  localparam integer TRIG_BIT = 42;
  localparam integer FILL_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer OUT_PW = $clog2(OUT_DEPTH);
  localparam integer OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam logic [2:0] RD_IDLE = 3'd0;
  localparam logic [2:0] RD_DT = 3'd1;
  localparam logic [2:0] RD_WALK = 3'd2;
  localparam logic [2:0] RD_TRAIL = 3'd3;
  localparam logic [2:0] RD_OTRAIL = 3'd4;

  wire [2:0] rd_state = u_l1.u_reader.state_q;
  wire rd_head_started = rd_state == RD_WALK || rd_state == RD_TRAIL;
  wire rd_open = rd_head_started || rd_state == RD_OTRAIL;
  wire [OVF_W-1:0] rd_ovf_left = u_l1.u_reader.ovf_left_q;
  wire [7:0] rd_ovf_num = u_l1.u_reader.ovf_num_q;
  wire rd_break = u_l1.u_reader.ovf_break_q;
  wire [OVF_W-1:0] rd_split = u_l1.u_reader.ovf_split_q;
  wire p_valid = u_l1.u_reader.p_valid_q;
  wire [1:0] p_kind = u_l1.u_reader.p_kind_q;
  wire [63:0] p_beat = u_l1.u_reader.beat;
  wire [OUT_PW-1:0] out_rd = u_l1.u_reader.u_out.rd_ptr_q;
  wire [OUT_PW-1:0] out_wr = u_l1.u_reader.u_out.wr_ptr_q;
  wire [OUT_CW-1:0] out_count = u_l1.u_reader.u_out.count_q;
  wire [FILL_W-1:0] fill = u_l1.u_queue.fill_q;
  wire [3:0] tag_bank_s1 = 4'(1) << u_l1.u_reader.tag_s1_q[PAGE_W+:2];
  wire [3:0] tag_bank_s2 = 4'(1) << u_l1.u_reader.tag_s2_q[PAGE_W+:2];
  wire [3:0] tag_bank_s3 = 4'(1) << u_l1.u_reader.tag_s3_q[PAGE_W+:2];

  // Start from the last header at the sink, and compare each event owed with the accept
  // recorded for it. The order proof records none, so its numbers only follow one another.
`ifdef AK_L1_RESTART_ANY
  wire [7:0] start_prev = last_num_q;
  `define AK_OWED_FIRST(index) first_fifo[5'(num_rd_q + 5'(index))]
  `define AK_OWED_WRONG(index, value) (num_fifo[5'(num_rd_q + 5'(index))] != (value))
`else
  wire [7:0] start_prev = expect_num_q - 8'd1;
  `define AK_OWED_FIRST(index) 1'b0
  `define AK_OWED_WRONG(index, value) 1'b0
`endif

  // Check a number against the one before it
  function automatic logic number_wrong(input logic [7:0] value, input logic [7:0] prev,
                                        input logic first);
    number_wrong = value != (first ? 8'd0 : prev + 8'd1);
  endfunction

  logic err_fifo;
  logic err_stream;
  logic [11:0] err_order;
  logic err_room;
  logic err_held;
  logic [7:0] err_queue;
  logic err_walk;
  logic [9:0] err_break;

  always @(*) begin
    logic open;
    logic first;
    logic [7:0] prev;
    logic [7:0] value;
    logic [GHOST_W-1:0] owed;
    logic [GHOST_W-1:0] unstarted;
    logic [GHOST_W-1:0] before_break;
    logic [2:0] breaks;
    logic renum_next;
    logic [FILL_W:0] held;
    logic [OUT_CW+2:0] used;
    logic [BEAT_W-1:0] entry;

    err_fifo = 1'b0;
    err_stream = 1'b0;
    err_order = '0;
    err_room = 1'b0;
    err_held = 1'b0;
    err_queue = '0;
    err_walk = 1'b0;
    err_break = '0;

    // Readout FIFO pointers and flags
    if (out_count > OUT_CW'(OUT_DEPTH)) err_fifo = 1'b1;
    if (out_wr != OUT_PW'(out_rd + OUT_PW'(out_count))) err_fifo = 1'b1;
    if (u_l1.u_reader.u_out.out_valid_q != (out_count != '0)) err_fifo = 1'b1;
    if (u_l1.u_reader.u_out.in_ready_q != (out_count != OUT_CW'(OUT_DEPTH))) err_fifo = 1'b1;

    // Walk the beats from the sink back to the reader
    open = in_event_q;
    prev = start_prev;
    owed = '0;
    unstarted = '0;
    before_break = '0;
    breaks = '0;
    held = '0;
    for (int k = 0; k < OUT_DEPTH; k++) begin
      entry = u_l1.u_reader.u_out.mem[OUT_PW'(out_rd + OUT_PW'(k))];
      if (OUT_CW'(k) < out_count) begin
        if (!open) begin
          if (entry[64] || entry[63:60] != 4'hE) err_stream = 1'b1;
          value = entry[19:12];
          if (number_wrong(value, prev, `AK_OWED_FIRST(owed)) || `AK_OWED_WRONG(owed, value))
            err_order[0] = 1'b1;
          prev = value;
          owed = owed + GHOST_W'(1);
        end
        if (entry[64] && !entry[TRIG_BIT]) held = held + 1'b1;
        open = !entry[64];
      end
    end
    if (p_valid) begin
      if ((p_kind == 2'd0) == open || p_kind == 2'd3) err_stream = 1'b1;
      if (p_kind == 2'd0) begin
        if (p_beat[63:60] != 4'hE) err_stream = 1'b1;
        value = p_beat[19:12];
        if (number_wrong(value, prev, `AK_OWED_FIRST(owed)) || `AK_OWED_WRONG(owed, value))
          err_order[1] = 1'b1;
        prev = value;
        owed = owed + GHOST_W'(1);
      end
      if (p_kind == 2'd2 && !p_beat[TRIG_BIT]) held = held + 1'b1;
      open = p_kind != 2'd2;
    end
    if (open != rd_open) err_stream = 1'b1;

    // Overflow events waiting in the reader, one of them started in RD_OTRAIL
    if (rd_state == RD_OTRAIL) begin
      if (rd_ovf_left == '0) err_order[2] = 1'b1;
      if (rd_ovf_num != prev) err_order[3] = 1'b1;
    end
    if ((rd_head_started || rd_state == RD_DT) && rd_ovf_left != '0) err_order[5] = 1'b1;
    if (rd_break) begin
      breaks = breaks + 3'd1;
      if (rd_split == '0 || rd_split >= rd_ovf_left) err_break[0] = 1'b1;
    end
    for (int k = 0; k < OVF_MAX; k++) begin
      if (OVF_W'(k) < rd_ovf_left && !(k == 0 && rd_state == RD_OTRAIL)) begin
        value = (rd_break && OVF_W'(k) >= rd_split) ? 8'(OVF_W'(k) - rd_split) : rd_ovf_num + 8'(k);
        first = `AK_OWED_FIRST(owed);
        if (number_wrong(value, prev, first) || `AK_OWED_WRONG(owed, value)) err_order[4] = 1'b1;
        if (k != 0 && first != (rd_break && OVF_W'(k) == rd_split)) err_break[1] = 1'b1;
        if (rd_break && OVF_W'(k) == rd_split) before_break = unstarted;
        prev = value;
        owed = owed + GHOST_W'(1);
        unstarted = unstarted + GHOST_W'(1);
      end
    end

    // Queue entries and the accepts counted on each
    if (fill > FILL_W'(QUEUE_DEPTH)) err_queue[0] = 1'b1;
    if ((rd_head_started || rd_state == RD_DT) && fill == '0) err_queue[1] = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (u_l1.u_queue.valid_q[i] != (FILL_W'(i) < fill)) err_queue[2] = 1'b1;
      if (FILL_W'(i) < fill) begin
        if (i == 0 && rd_head_started) begin
          if (u_l1.u_queue.num_q[i] != prev) err_order[6] = 1'b1;
        end else begin
          value = u_l1.u_queue.num_q[i];
          if (number_wrong(value, prev, `AK_OWED_FIRST(owed)) || `AK_OWED_WRONG(owed, value))
            err_order[7] = 1'b1;
          prev = value;
          owed = owed + GHOST_W'(1);
          unstarted = unstarted + GHOST_W'(1);
        end
        if (u_l1.u_queue.break_q[i]) begin
          breaks = breaks + 3'd1;
          if (u_l1.u_queue.split_q[i] >= u_l1.u_queue.ovf_q[i]) err_break[2] = 1'b1;
        end
        for (int k = 0; k < OVF_MAX; k++) begin
          if (OVF_W'(k) < u_l1.u_queue.ovf_q[i]) begin
            value = (u_l1.u_queue.break_q[i] && OVF_W'(k) >= u_l1.u_queue.split_q[i]) ?
                8'(OVF_W'(k) - u_l1.u_queue.split_q[i]) : u_l1.u_queue.num_q[i] + 8'(k + 1);
            first = `AK_OWED_FIRST(owed);
            if (number_wrong(value, prev, first) || `AK_OWED_WRONG(owed, value)) err_order[8] = 1'b1;
            if (first != (u_l1.u_queue.break_q[i] && OVF_W'(k) == u_l1.u_queue.split_q[i]))
              err_break[3] = 1'b1;
            if (u_l1.u_queue.break_q[i] && OVF_W'(k) == u_l1.u_queue.split_q[i] && breaks == 3'd1)
              before_break = unstarted;
            prev = value;
            owed = owed + GHOST_W'(1);
            unstarted = unstarted + GHOST_W'(1);
          end
        end
        if (FILL_W'(i) == fill - 1'b1 && run_q != (OVF_W + 1)'(u_l1.u_queue.ovf_q[i])) err_queue[3] = 1'b1;
      end
    end
    if (fill == '0 && (OVF_W + 1)'(rd_ovf_left) > run_q) err_queue[4] = 1'b1;
    if (run_q > (OVF_W + 1)'(OVF_MAX)) err_queue[5] = 1'b1;
    if ((OVF_W + 1)'(u_l1.run_q) != run_q) err_queue[6] = 1'b1;

`ifndef AK_L1_RESTART_ANY
    // No count is broken, because a restart finds nothing owed and the first accept after it
    // finds nothing queued
    if (u_l1.u_queue.break_q != '0 || u_l1.u_reader.ovf_break_q) err_queue[7] = 1'b1;
    if (u_l1.renum_q && (u_l1.acc_valid_s2 || fill != '0 || rd_ovf_left != '0 || rd_state != RD_IDLE))
      err_queue[7] = 1'b1;
    if (u_l1.acc_valid_s2 && u_l1.acc_renum_s2 && (fill != '0 || rd_ovf_left != '0 || rd_state != RD_IDLE))
      err_queue[7] = 1'b1;
`endif

    // Accepts in the input stages
    if (u_l1.acc_valid_s2) begin
      value = u_l1.acc_num_s2;
      first = `AK_OWED_FIRST(owed);
      if (number_wrong(value, prev, first) || `AK_OWED_WRONG(owed, value)) err_order[9] = 1'b1;
`ifdef AK_L1_RESTART_ANY
      if (first != u_l1.acc_renum_s2) err_order[9] = 1'b1;
`endif
      prev = value;
      owed = owed + GHOST_W'(1);
    end
    if (u_l1.acc_valid_s1 != port_q || u_l1.num_q != next_num_q) err_order[10] = 1'b1;
    if (owed != owed_q) err_order[11] = 1'b1;
`ifdef AK_L1_RESTART_ANY
    if (u_l1.renum_q != pend_q || (pend_q && u_l1.acc_valid_s2)) err_order[10] = 1'b1;
    if (next_num_q != (pend_q ? 8'd0 : prev + 8'd1)) err_order[10] = 1'b1;
    if (5'(num_wr_q - num_rd_q) != 5'(owed) || owed[GHOST_W-1]) err_order[11] = 1'b1;

    // One break at most, none while the next accept is the first after a restart, and none
    // once the unit was idle in this resync. The events before a break were owed when the
    // resync began, and so were all events waiting while the first accept after a restart is
    // still to come.
    renum_next = pend_q || (u_l1.acc_valid_s2 && u_l1.acc_renum_s2);
    if (GHOST_W'(u_l1.owed_q) != unstarted) err_break[4] = 1'b1;
    if (u_l1.owed_old_q > u_l1.owed_q) err_break[4] = 1'b1;
    if (resync_q != u_l1.resync_q) err_break[5] = 1'b1;
    if (breaks > 3'd1) err_break[6] = 1'b1;
    if (renum_next && breaks != '0) err_break[6] = 1'b1;
    if (idle_seen_q && (breaks != '0 || !resync_q)) err_break[7] = 1'b1;
    if (idle_seen_q && renum_next
        && !(fill == '0 && (rd_ovf_left == '0 || (rd_state == RD_OTRAIL && rd_ovf_left == OVF_W'(1)))))
      err_break[8] = 1'b1;
    if (resync_q && renum_next && u_l1.owed_old_q != u_l1.owed_q) err_break[9] = 1'b1;
    if (resync_q && breaks != '0 && GHOST_W'(u_l1.owed_old_q) < before_break) err_break[9] = 1'b1;
`else
    if (next_num_q != prev + 8'd1) err_order[10] = 1'b1;
`endif

    // Entries held until their trailers leave
    if ((FILL_W + 1)'(u_l1.held_q) != held + (FILL_W + 1)'(fill)) err_held = 1'b1;
    if (rd_head_started && u_l1.u_reader.ev_flags_q[TRIG_BIT-32]) err_held = 1'b1;
    if (rd_state == RD_OTRAIL && !u_l1.u_reader.ev_flags_q[TRIG_BIT-32]) err_held = 1'b1;
    if (u_l1.held_q > FILL_W'(QUEUE_DEPTH)) err_held = 1'b1;

    // Beats held or promised against the FIFO's room
    used = (OUT_CW + 3)'(out_count) + (OUT_CW + 3)'(p_valid) + (OUT_CW + 3)'(rd_open)
        + (OUT_CW + 3)'(u_l1.u_reader.issue_valid_q) + (OUT_CW + 3)'(u_l1.u_reader.tag_s1_valid_q)
        + (OUT_CW + 3)'(u_l1.u_reader.tag_s2_valid_q) + (OUT_CW + 3)'(u_l1.u_reader.tag_s3_valid_q);
    if (used != (OUT_CW + 3)'(u_l1.u_reader.used_q) || used > (OUT_CW + 3)'(OUT_DEPTH)) err_room = 1'b1;

    // Reads in flight only during a walk, each returned by its bank
    if (rd_state > RD_OTRAIL) err_walk = 1'b1;
    if (rd_state != RD_WALK && (u_l1.u_reader.pos_valid_q || u_l1.u_reader.issue_valid_q
        || u_l1.u_reader.tag_s1_valid_q || u_l1.u_reader.tag_s2_valid_q || u_l1.u_reader.tag_s3_valid_q))
      err_walk = 1'b1;
    if (read_s1_q != (u_l1.u_reader.tag_s1_valid_q ? tag_bank_s1 : 4'd0)) err_walk = 1'b1;
    if (read_s2_q != (u_l1.u_reader.tag_s2_valid_q ? tag_bank_s2 : 4'd0)) err_walk = 1'b1;
    if (read_s3_q != (u_l1.u_reader.tag_s3_valid_q ? tag_bank_s3 : 4'd0)) err_walk = 1'b1;
  end

  `undef AK_OWED_FIRST
  `undef AK_OWED_WRONG

  always @(posedge ak_clk) begin
    if (!first_q) begin
      a_helper_fifo: assert (!err_fifo);
      a_helper_stream: assert (!err_stream);
      a_helper_order: assert (!err_order);
      a_helper_room: assert (!err_room);
      a_helper_held: assert (!err_held);
      a_helper_queue: assert (!err_queue);
      a_helper_walk: assert (!err_walk);
`ifdef AK_L1_RESTART_ANY
      a_helper_break: assert (!err_break);
`endif
    end
  end
`endif

`ifdef AK_L1_BOUND
  // Run after the sweep and outside a resync, with no ECC error and no bad link
  always @(*) begin
    assume (ak_ready && !ak_resync_hold && !ak_resync_restart);
    assume (!ak_l1_dt_corr && !ak_l1_dt_unc && ak_l1_corr == 4'd0 && ak_l1_unc == 4'd0);
    assume (!ak_zrd_badlink_valid);
  end

  // Space strobes PERIOD_MIN cycles apart and keep accepts out of strobe cycles, where the
  // reference lets either crossing be current
  logic [7:0] gap_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) gap_q <= 8'd0;
    else if (ak_strobe) gap_q <= 8'd1;
    else if (gap_q != 8'hFF && gap_q != 8'd0) gap_q <= gap_q + 8'd1;
  end

  always @(*) begin
    if (ak_strobe && gap_q != 8'd0) assume (gap_q >= 8'(PERIOD_MIN));
    assume (!(ak_strobe && ak_l1a_valid));
  end

  // Answer a descriptor read within AK_DT_WAIT_MAX + AK_DT_READ_LATENCY cycles, grant a store
  // read within STARVE + 1 cycles and take a free command within STARVE + 2 cycles
  localparam integer DT_READ_MAX = 15;
  logic [4:0] dt_wait_q;
  logic [4:0] take_wait_q;
  logic [4:0] gnt_wait_q[4];
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      dt_wait_q <= '0;
      take_wait_q <= '0;
      for (int b = 0; b < 4; b++) gnt_wait_q[b] <= '0;
    end else begin
      dt_wait_q <= (ak_l1_dt_req && !ak_l1_dt_ack) ? dt_wait_q + 5'd1 : 5'd0;
      take_wait_q <= (ak_l1_free_valid && !ak_l1_free_ready) ? take_wait_q + 5'd1 : 5'd0;
      for (int b = 0; b < 4; b++)
        gnt_wait_q[b] <= (ak_l1_req[b] && !ak_l1_gnt[b]) ? gnt_wait_q[b] + 5'd1 : 5'd0;
    end
  end

  always @(*) begin
    if (ak_l1_dt_req && dt_wait_q == 5'(DT_READ_MAX - 1)) assume (ak_l1_dt_ack);
    if (ak_l1_free_valid && take_wait_q == 5'(STARVE + 1)) assume (ak_l1_free_ready);
    for (int b = 0; b < 4; b++) if (ak_l1_req[b] && gnt_wait_q[b] == 5'(STARVE)) assume (ak_l1_gnt[b]);
  end

  // Keep descriptor counts small
  always @(*) begin
    assume (ak_l1_dt_rdata[36+:14] <= 14'(RECORDS_MAX));
  end

  // Close crossings in order and not before their tick, each only after the expiry engine has
  // passed the crossing that used its descriptor before, and finish them in the zone reader
  // in order after their close. Both follow the counter closely enough that no span wraps.
  logic [CN_W-1:0] closed_q;
  logic [CN_W-1:0] done_q;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      closed_q <= '1;
      done_q <= '1;
    end else begin
      if (ak_wr_closed_valid) closed_q <= ak_wr_closed_cn;
      if (ak_zrd_done_valid) done_q <= ak_zrd_done_cn;
    end
  end

  wire [CN_W-1:0] close_age = ak_cn - ak_wr_closed_cn;
  wire [CN_W-1:0] close_reuse = ak_wr_closed_cn - ak_l1_expiry_cn;
  wire [CN_W-1:0] done_behind = closed_q - ak_zrd_done_cn;
  wire [CN_W-1:0] closed_behind = ak_cn - closed_q;
  wire [CN_W-1:0] done_lag = ak_cn - done_q;
  always @(*) begin
    if (ak_wr_closed_valid) begin
      assume (ak_wr_closed_cn == closed_q + 1'b1);
      assume (close_age != '0 && !close_age[CN_W-1]);
      assume (close_reuse < CN_W'(1 << CID_W));
    end
    if (ak_zrd_done_valid) begin
      assume (ak_zrd_done_cn == done_q + 1'b1);
      assume (!done_behind[CN_W-1] && !(ak_wr_closed_valid && ak_zrd_done_cn == ak_wr_closed_cn));
    end
    assume (!closed_behind[CN_W-1] && !done_lag[CN_W-1]);
  end

  // Follow one accept that the solver picks, from the later of its accept, the trailer before
  // it and the close of its crossing if it was live and open, to its own trailer, counting
  // the cycles with the sink ready
  localparam integer EVENT_FIXED = 96;
  logic [GHOST_W-1:0] accepts_q;
  logic [GHOST_W-1:0] trailers_q;
  logic watch_armed_q;
  logic watch_done_q;
  logic watch_close_q;
  logic [CN_W-1:0] watch_cn_q;
  logic [GHOST_W-1:0] watch_ahead_q;
  logic [7:0] watch_wait_q;
  logic [7:0] watch_records_q;
  wire trailer = beat && ak_ro_tlast;
  wire [CID_W-1:0] cn_low = ak_cn[CID_W-1:0];
  wire [CN_W-1:0] accept_cn = {ak_cn[CN_W-1:CID_W] - (CN_W - CID_W)'(ak_l1a_crossing > cn_low), ak_l1a_crossing};
  wire [CID_W-1:0] accept_age = cn_low - ak_l1a_crossing;
  wire [CN_W-1:0] accept_open_span = accept_cn - closed_q;
  wire accept_open = accept_open_span != '0 && !accept_open_span[CN_W-1]
      && !(ak_wr_closed_valid && ak_wr_closed_cn == accept_cn);
  wire accept_wait = accept_open && (LATENCY_W + CID_W)'(accept_age) <= (LATENCY_W + CID_W)'(ak_cfg_latency);
  wire pick = ak_l1a_valid && ak_watch && !watch_armed_q && !watch_done_q;
  wire watch_counting = watch_armed_q && watch_ahead_q == '0 && !watch_close_q;
  wire watch_record = watch_armed_q && watch_ahead_q == '0 && beat && in_event_q && !ak_ro_tlast;
  wire watch_end = watch_armed_q && watch_ahead_q == '0 && trailer;
  wire [9:0] watch_bound = 10'(EVENT_FIXED) + 10'(STARVE + 1) * 10'(watch_records_q);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      accepts_q <= '0;
      trailers_q <= '0;
      watch_armed_q <= 1'b0;
      watch_done_q <= 1'b0;
      watch_close_q <= 1'b0;
      watch_cn_q <= '0;
      watch_ahead_q <= '0;
      watch_wait_q <= '0;
      watch_records_q <= '0;
    end else begin
      accepts_q <= accepts_q + GHOST_W'(ak_l1a_valid);
      trailers_q <= trailers_q + GHOST_W'(trailer);
      if (pick) begin
        watch_armed_q <= 1'b1;
        watch_close_q <= accept_wait;
        watch_cn_q <= accept_cn;
        watch_ahead_q <= accepts_q - trailers_q - GHOST_W'(trailer);
      end else if (watch_armed_q) begin
        if (watch_end) begin
          watch_armed_q <= 1'b0;
          watch_done_q <= 1'b1;
        end
        if (trailer && watch_ahead_q != '0) watch_ahead_q <= watch_ahead_q - 1'b1;
        if (ak_wr_closed_valid && ak_wr_closed_cn == watch_cn_q) watch_close_q <= 1'b0;
        if (watch_counting && ak_ro_tready && watch_wait_q != 8'hFF) watch_wait_q <= watch_wait_q + 8'd1;
        if (watch_record) watch_records_q <= watch_records_q + 8'd1;
      end
    end
  end

  always @(posedge ak_clk) begin
    if (!first_q) begin
      a_bound_event: assert (!watch_end || watch_close_q || 10'(watch_wait_q) + 10'd1 <= watch_bound);
    end
  end
`endif

endmodule
