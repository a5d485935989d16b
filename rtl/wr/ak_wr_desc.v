// Descriptor table port and close stream
module ak_wr_desc (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_cfg_scrub_enable,
    ak_cfg_scrub_interval,
    ak_rebuild,
    ak_ready,
    ak_idle,
    ak_close_valid,
    ak_close_write,
    ak_close_resync,
    ak_close_cn,
    ak_close_desc,
    ak_close_room,
    ak_close_pass_room,
    ak_desc_valid,
    ak_desc_ready,
    ak_desc,
    ak_desc_cn,
    ak_desc_resync,
    ak_late_valid,
    ak_late_ready,
    ak_late_cn,
    ak_exp_valid,
    ak_exp_ready,
    ak_exp_cn,
    ak_l1_dt_req,
    ak_l1_dt_we,
    ak_l1_dt_idx,
    ak_l1_dt_wdata,
    ak_l1_dt_ack,
    ak_l1_dt_rdata,
    ak_l1_dt_corr,
    ak_l1_dt_unc,
    ak_tbl_req,
    ak_tbl_we,
    ak_tbl_sel,
    ak_tbl_idx,
    ak_tbl_wdata,
    ak_tbl_ack,
    ak_tbl_rdata,
    ak_tbl_corr,
    ak_tbl_unc,
    ak_ecc_corr,
    ak_ecc_unc,
    ak_log_valid,
    ak_log
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;

  localparam integer DEPTH = 1 << CID_W;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam integer FIFO_ROOM_I = FIFO_DEPTH - 2;
  localparam [FIFO_CNT_W-1:0] FIFO_ROOM = FIFO_ROOM_I[FIFO_CNT_W-1:0];
  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam [AK_CAUSE_W-1:0] CAUSE_CORR = AK_FLAG_ECC_CORR[AK_CAUSE_W-1:0];
  localparam [AK_CAUSE_W-1:0] CAUSE_UNC = AK_FLAG_ECC_UNC[AK_CAUSE_W-1:0];
  localparam [2:0] TABLE_DESC = 3'd4;
  localparam integer IDX_LAST_I = DEPTH - 1;
  localparam [CID_W-1:0] IDX_LAST = IDX_LAST_I[CID_W-1:0];

  localparam integer KIND_W = AK_DT_KIND_W;
  localparam integer PICKS = 4;
  localparam integer PICK_L1 = 0;
  localparam integer PICK_APB = 1;
  localparam integer PICK_LATE = 2;
  localparam integer PICK_EXPIRE = 3;
  localparam integer SCRUB_WAIT_W = 5;
  localparam [SCRUB_WAIT_W-1:0] SCRUB_URGENT = AK_DT_SCRUB_WAIT[SCRUB_WAIT_W-1:0];
  localparam integer HOLD_W = $clog2(AK_DT_CLOSE_FORCE + 1);
  localparam [HOLD_W-1:0] HOLD_FORCE = AK_DT_CLOSE_FORCE[HOLD_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [CN_W-1:0] ak_cn;
  input wire ak_cfg_scrub_enable;
  input wire [15:0] ak_cfg_scrub_interval;
  input wire ak_rebuild;
  output wire ak_ready;
  output wire ak_idle;
  input wire ak_close_valid;
  input wire ak_close_write;
  input wire ak_close_resync;
  input wire [CN_W-1:0] ak_close_cn;
  input wire [AK_REC_W-1:0] ak_close_desc;
  output wire ak_close_room;
  output wire ak_close_pass_room;
  output wire ak_desc_valid;
  input wire ak_desc_ready;
  output wire [AK_REC_W-1:0] ak_desc;
  output wire [CN_W-1:0] ak_desc_cn;
  output wire ak_desc_resync;
  input wire ak_late_valid;
  output wire ak_late_ready;
  input wire [CN_W-1:0] ak_late_cn;
  input wire ak_exp_valid;
  output wire ak_exp_ready;
  input wire [CN_W-1:0] ak_exp_cn;
  input wire ak_l1_dt_req;
  input wire ak_l1_dt_we;
  input wire [CID_W-1:0] ak_l1_dt_idx;
  input wire [AK_REC_W-1:0] ak_l1_dt_wdata;
  output wire ak_l1_dt_ack;
  output wire [AK_REC_W-1:0] ak_l1_dt_rdata;
  output wire ak_l1_dt_corr;
  output wire ak_l1_dt_unc;
  input wire ak_tbl_req;
  input wire ak_tbl_we;
  input wire [2:0] ak_tbl_sel;
  input wire [23:0] ak_tbl_idx;
  input wire [AK_REC_W-1:0] ak_tbl_wdata;
  output wire ak_tbl_ack;
  output wire [AK_REC_W-1:0] ak_tbl_rdata;
  output wire ak_tbl_corr;
  output wire ak_tbl_unc;
  output wire ak_ecc_corr;
  output wire ak_ecc_unc;
  output wire ak_log_valid;
  output wire [LOG_W-1:0] ak_log;

  // Late flags and expiry marks waiting for their turn
  reg late_q;
  reg [CN_W-1:0] late_cn_q;
  reg exp_q;
  reg [CN_W-1:0] exp_cn_q;

  // Reads of the trigger unit and APB in flight
  reg l1_busy_q;
  reg apb_busy_q;
  reg apb_write_ack_q;

  // Sweep
  reg sweep_q;
  reg [CID_W-1:0] sweep_idx_q;
  reg rebuild_seen_q;

  // Scrubber
  reg scrub_enable_q;
  reg [15:0] scrub_interval_q;
  reg [15:0] scrub_count_q;
  reg [SCRUB_WAIT_W-1:0] scrub_wait_q;
  reg [CID_W-1:0] scrub_addr_q;

  // Cycles in a row without close room
  reg [HOLD_W-1:0] hold_count_q;

  // Pipeline
  wire wb_valid;
  wire [CID_W-1:0] wb_addr;
  wire [AK_REC_W-1:0] wb_data;
  wire wb_next;
  wire ret_valid;
  wire [KIND_W-1:0] ret_kind;
  wire [CID_W-1:0] ret_addr;
  wire [CN_W-1:0] ret_cn;
  wire [AK_REC_W-1:0] ret_data;
  wire ret_corr;
  wire ret_unc;
  wire pipe_busy;

  // RAM port
  reg [KIND_W-1:0] issue_kind;
  reg [CN_W-1:0] issue_cn;
  wire [AK_ECC_W-1:0] ram_code;
  wire [AK_ECC_W-1:0] ram_raw;

  // Close stream
  wire fifo_in_ready;
  wire [FIFO_CNT_W-1:0] fifo_count;
  wire [AK_REC_W+CN_W:0] fifo_out;

  // Requests
  wire unused_tbl = ^{ak_tbl_idx[23:CID_W], ak_tbl_wdata};
  wire apb_sel = ak_tbl_req && ak_tbl_sel == TABLE_DESC && !apb_busy_q && !apb_write_ack_q;
  wire l1_req = ak_l1_dt_req && !l1_busy_q;
  wire apb_req = apb_sel && !ak_tbl_we;
  wire apb_write = apb_sel && ak_tbl_we;
  wire [CID_W-1:0] apb_idx = ak_tbl_idx[CID_W-1:0];
  wire close_wr = ak_close_valid && ak_close_write;
  wire [PICKS-1:0] turn_req = {exp_q, late_q, apb_req, l1_req};
  wire turn_wait = |turn_req;
  // Compare the count with registered copies of the scrub settings
  // The settings arrive late from the control unit and the compare feeds the close room, so a
  // SCRUB write applies here one cycle after it reaches the port.
  wire scrub_due = scrub_enable_q && !sweep_q && scrub_count_q >= scrub_interval_q;
  wire scrub_urgent = scrub_due && scrub_wait_q >= SCRUB_URGENT;
  wire read_wait = turn_wait || scrub_due;

  // Grant the port: write-back, close, sweep, then reads
  // A rebuild cycle grants no read, so no modification issued before the sweep outlives it.
  wire port_wb = wb_valid;
  wire port_close = close_wr && !port_wb;
  wire port_sweep = sweep_q && !port_wb && !close_wr;
  wire port_direct = port_wb || close_wr || sweep_q;
  wire read_free = !port_direct && !ak_rebuild;
  wire grant_scrub = read_free && scrub_due && (scrub_urgent || !turn_wait);
  wire turn_go = read_free && !scrub_urgent && turn_wait;
  wire [PICKS-1:0] turn;
  wire grant_l1 = turn_go && turn[PICK_L1];
  wire grant_apb = turn_go && turn[PICK_APB];
  wire grant_late = turn_go && turn[PICK_LATE];
  wire grant_exp = turn_go && turn[PICK_EXPIRE];
  wire issue = grant_l1 || grant_apb || grant_late || grant_exp || grant_scrub;
  wire direct_write = port_close || port_sweep || (grant_l1 && ak_l1_dt_we);
  wire port_idle = !pipe_busy;

  // Address a direct write apart from the read grants
  // The pipeline compares it with the reads in flight for the close room, so it must not wait
  // for the arbiter and the scrub interval. It equals the RAM address whenever a direct write
  // is made.
  wire [CID_W-1:0] write_addr = close_wr ? ak_close_cn[CID_W-1:0] :
      (sweep_q ? sweep_idx_q : ak_l1_dt_idx);

  ak_rr_arb #(
      .N(PICKS)
  ) u_arb (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_req(turn_req),
      .ak_advance(turn_go),
      .ak_gnt(turn)
  );

  // Hold closes off the write-back slots, and off back-to-back port cycles while a read waits
  // Once closes have been held back long enough, waiting reads no longer hold them, because
  // modifying reads granted every other cycle would otherwise hold them back without end.
  wire close_force = hold_count_q >= HOLD_FORCE;
  wire port_room = !wb_next && (close_force || !((port_close || port_wb) && read_wait));
  assign ak_close_room = fifo_count <= FIFO_ROOM && !sweep_q && port_room;
  assign ak_close_pass_room = fifo_count <= FIFO_ROOM;
  assign ak_ready = !sweep_q;
  assign ak_idle = !sweep_q && port_idle && !late_q && !exp_q && !ak_desc_valid;
  assign ak_late_ready = !late_q || late_cn_q == ak_late_cn;
  assign ak_exp_ready = !exp_q;

  // Drive the RAM from registered choices, with the scrub compare in the last gates only
  // The write word is chosen without the grant, because only write-backs, closes, sweeps and
  // trigger-unit writes write, and the first three are known from registers. The trigger unit's
  // word is the default, so neither the arbiter nor the scrub interval reaches the encoder.
  wire [AK_REC_W-1:0] ram_data = port_wb ? wb_data :
      (close_wr ? ak_close_desc : (sweep_q ? {AK_REC_W{1'b0}} : ak_l1_dt_wdata));
  wire [CID_W-1:0] direct_addr = port_wb ? wb_addr : write_addr;
  wire [CID_W-1:0] turn_addr = ({CID_W{turn[PICK_L1]}} & ak_l1_dt_idx)
      | ({CID_W{turn[PICK_APB]}} & apb_idx)
      | ({CID_W{turn[PICK_LATE]}} & late_cn_q[CID_W-1:0])
      | ({CID_W{turn[PICK_EXPIRE]}} & exp_cn_q[CID_W-1:0]);
  wire scrub_pick = !port_direct && (scrub_urgent || !turn_wait);
  wire [CID_W-1:0] ram_addr = scrub_pick ? scrub_addr_q : (port_direct ? direct_addr : turn_addr);
  wire ram_en = port_direct || (!ak_rebuild && (turn_wait || scrub_due));
  wire ram_we = port_direct || (grant_l1 && ak_l1_dt_we);

  // Tag the read for the pipeline
  always @(*) begin
    issue_kind = AK_DT_KIND_SCRUB;
    issue_cn = ak_cn;
    if (grant_l1) begin
      issue_kind = ak_l1_dt_we ? AK_DT_KIND_L1_WRITE : AK_DT_KIND_L1;
    end else if (grant_apb) begin
      issue_kind = AK_DT_KIND_APB;
    end else if (grant_late) begin
      issue_kind = AK_DT_KIND_LATE;
      issue_cn   = late_cn_q;
    end else if (grant_exp) begin
      issue_kind = AK_DT_KIND_EXPIRE;
      issue_cn   = exp_cn_q;
    end
  end

  ak_secded_enc u_enc (
      .ak_data(ram_data),
      .ak_code(ram_code)
  );

  ak_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(AK_ECC_W)
  ) u_ram (
      .ak_clk(ak_clk),
      .ak_en(ram_en),
      .ak_we(ram_we),
      .ak_addr(ram_addr),
      .ak_wdata(ram_code),
      .ak_rdata(ram_raw)
  );

  ak_wr_desc_pipe #(
      .CN_W (CN_W),
      .CID_W(CID_W)
  ) u_pipe (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_flush(ak_rebuild),
      .ak_issue_valid(issue),
      .ak_issue_kind(issue_kind),
      .ak_issue_addr(ram_addr),
      .ak_issue_cn(issue_cn),
      .ak_write_valid(direct_write),
      .ak_write_addr(write_addr),
      .ak_raw(ram_raw),
      .ak_wb_valid(wb_valid),
      .ak_wb_addr(wb_addr),
      .ak_wb_data(wb_data),
      .ak_wb_next(wb_next),
      .ak_ret_valid(ret_valid),
      .ak_ret_kind(ret_kind),
      .ak_ret_addr(ret_addr),
      .ak_ret_cn(ret_cn),
      .ak_ret_data(ret_data),
      .ak_ret_corr(ret_corr),
      .ak_ret_unc(ret_unc),
      .ak_busy(pipe_busy)
  );

  // Answer the trigger unit and APB from stage 3
  wire ret_l1 = ret_valid && (ret_kind == AK_DT_KIND_L1 || ret_kind == AK_DT_KIND_L1_WRITE);
  wire ret_apb = ret_valid && ret_kind == AK_DT_KIND_APB;
  assign ak_l1_dt_ack = ret_l1;
  assign ak_l1_dt_rdata = ret_data;
  assign ak_l1_dt_corr = ret_corr;
  assign ak_l1_dt_unc = ret_unc;
  assign ak_tbl_ack = ret_apb || apb_write_ack_q;
  assign ak_tbl_rdata = ret_data;
  assign ak_tbl_corr = ret_apb && ret_corr;
  assign ak_tbl_unc = ret_apb && ret_unc;

  // Report ECC results beside the return, leaving trigger-unit reads to the trigger unit
  wire ret_modifies = ret_kind == AK_DT_KIND_LATE || ret_kind == AK_DT_KIND_EXPIRE;
  wire ret_report = ret_valid && (ret_corr || ret_unc) && (ret_modifies || ret_apb
      || ret_kind == AK_DT_KIND_SCRUB);
  wire [AK_CN_W-1:0] log_cn = ret_modifies ? ret_cn : ak_cn;
  assign ak_ecc_corr = ret_report && !ret_unc;
  assign ak_ecc_unc = ret_report && ret_unc;
  assign ak_log_valid = ret_report;
  assign ak_log = {
    {(DETAIL_W - CID_W) {1'b0}}, ret_addr, AK_SRC_WR, ret_unc ? CAUSE_UNC : CAUSE_CORR, log_cn
  };

  // Step requesters, sweep and scrubber
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      late_q <= 1'b0;
      late_cn_q <= {CN_W{1'b0}};
      exp_q <= 1'b0;
      exp_cn_q <= {CN_W{1'b0}};
      l1_busy_q <= 1'b0;
      apb_busy_q <= 1'b0;
      apb_write_ack_q <= 1'b0;
      sweep_q <= 1'b1;
      sweep_idx_q <= {CID_W{1'b0}};
      rebuild_seen_q <= 1'b0;
      scrub_enable_q <= 1'b0;
      scrub_interval_q <= AK_DEFAULT_SCRUB_INTERVAL;
      scrub_count_q <= 16'd0;
      scrub_wait_q <= {SCRUB_WAIT_W{1'b0}};
      scrub_addr_q <= {CID_W{1'b0}};
      hold_count_q <= {HOLD_W{1'b0}};
    end else begin
      // Take late flags, merging repeats of one crossing
      if (ak_late_valid && ak_late_ready) begin
        late_q <= 1'b1;
        late_cn_q <= ak_late_cn;
      end else if (grant_late) begin
        late_q <= 1'b0;
      end
      if (ak_exp_valid && ak_exp_ready) begin
        exp_q <= 1'b1;
        exp_cn_q <= ak_exp_cn;
      end else if (grant_exp) begin
        exp_q <= 1'b0;
      end

      // Track reads in flight until their ack
      if (grant_l1) l1_busy_q <= 1'b1;
      else if (ret_l1) l1_busy_q <= 1'b0;
      if (grant_apb) apb_busy_q <= 1'b1;
      else if (ret_apb) apb_busy_q <= 1'b0;
      apb_write_ack_q <= apb_write;

      // Sweep the table after reset and at a rebuild
      if (port_sweep) begin
        sweep_idx_q <= sweep_idx_q + 1'b1;
        if (sweep_idx_q == IDX_LAST) sweep_q <= 1'b0;
      end
      // Start the sweep in the first rebuild cycle, so that it ends inside the rebuild
      rebuild_seen_q <= ak_rebuild;
      if (ak_rebuild) begin
        late_q <= 1'b0;
        exp_q  <= 1'b0;
      end
      if (ak_rebuild && !rebuild_seen_q) begin
        sweep_q <= 1'b1;
        sweep_idx_q <= {CID_W{1'b0}};
      end

      // Count the scrub interval and the wait of a due scrub read
      scrub_enable_q <= ak_cfg_scrub_enable;
      scrub_interval_q <= ak_cfg_scrub_interval;
      if (grant_scrub) begin
        scrub_count_q <= 16'd1;
        scrub_addr_q  <= scrub_addr_q + 1'b1;
      end else if (scrub_count_q != 16'hFFFF) begin
        scrub_count_q <= scrub_count_q + 16'd1;
      end
      if (grant_scrub || !scrub_due) scrub_wait_q <= {SCRUB_WAIT_W{1'b0}};
      else if (!scrub_urgent) scrub_wait_q <= scrub_wait_q + 1'b1;

      // Count the cycles in a row that the port holds closes back
      if (sweep_q || port_room) hold_count_q <= {HOLD_W{1'b0}};
      else if (!close_force) hold_count_q <= hold_count_q + 1'b1;
    end
  end

  // Pass closed crossings to the zone reader in close order
  ak_fifo #(
      .WIDTH(AK_REC_W + CN_W + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(ak_close_valid),
      .ak_in_ready(fifo_in_ready),
      .ak_in_data({ak_close_resync, ak_close_cn, ak_close_desc}),
      .ak_out_valid(ak_desc_valid),
      .ak_out_ready(ak_desc_ready),
      .ak_out_data(fifo_out),
      .ak_count(fifo_count)
  );

  assign ak_desc = fifo_out[AK_REC_W-1:0];
  assign ak_desc_cn = fifo_out[AK_REC_W+:CN_W];
  assign ak_desc_resync = fifo_out[AK_REC_W+CN_W];
  wire unused_fifo = fifo_in_ready;

endmodule
