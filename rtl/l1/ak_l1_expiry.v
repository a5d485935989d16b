// Trigger expiry engine
module ak_l1_expiry (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_cfg_latency,
    ak_resync,
    ak_restart,
    ak_zrd_done_valid,
    ak_zrd_done_cn,
    ak_zrd_badlink_valid,
    ak_bad_valid,
    ak_bad_cn,
    ak_bad_passed,
    ak_dt_req,
    ak_dt_idx,
    ak_dt_ack,
    ak_dt_rdata,
    ak_dt_corr,
    ak_dt_unc,
    ak_commit_ok,
    ak_commit_found,
    ak_commit_valid,
    ak_commit_cn,
    ak_commit_stat,
    ak_commit_head,
    ak_commit_tail,
    ak_commit_prev,
    ak_commit_count,
    ak_commit_flags,
    ak_commit_quar,
    ak_cmd_valid,
    ak_cmd_quar,
    ak_mark_valid,
    ak_expiry_cn,
    ak_behind,
    ak_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer PAGES = AK_PAGES;
  parameter integer CN_W = AK_CN_W;
  parameter integer CID_W = AK_CID_W;
  parameter integer LATENCY_W = AK_LATENCY_W;
  parameter integer AGE_COUNT_W = 49;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer IDS = 1 << CID_W;
  localparam integer CNHI_W = CN_W - CID_W;
  localparam integer AGE_W = CN_W > LATENCY_W ? CN_W : LATENCY_W;
  localparam integer WRAPS_W = AGE_COUNT_W - CN_W;
  localparam integer FLAGS_W = AK_DESC_FLAGS_W;
  localparam integer CORR_BIT = AK_FLAG_ECC_CORR;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_COMMIT = 2'd2;
  localparam [1:0] STAT_OK = 2'd0;
  localparam [1:0] STAT_UNC = 2'd1;
  localparam [1:0] STAT_FOREIGN = 2'd2;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [CN_W-1:0] ak_cn;
  input wire [LATENCY_W-1:0] ak_cfg_latency;
  input wire ak_resync;
  input wire ak_restart;
  input wire ak_zrd_done_valid;
  input wire [CN_W-1:0] ak_zrd_done_cn;
  input wire ak_zrd_badlink_valid;
  input wire ak_bad_valid;
  input wire [CN_W-1:0] ak_bad_cn;
  input wire ak_bad_passed;
  output wire ak_dt_req;
  output wire [CID_W-1:0] ak_dt_idx;
  input wire ak_dt_ack;
  input wire [AK_REC_W-1:0] ak_dt_rdata;
  input wire ak_dt_corr;
  input wire ak_dt_unc;
  input wire ak_commit_ok;
  input wire ak_commit_found;
  output wire ak_commit_valid;
  output wire [CN_W-1:0] ak_commit_cn;
  output wire [1:0] ak_commit_stat;
  output wire [PAGE_W-1:0] ak_commit_head;
  output wire [PAGE_W-1:0] ak_commit_tail;
  output wire [PAGE_W-1:0] ak_commit_prev;
  output wire [AK_COUNT_W-1:0] ak_commit_count;
  output wire [FLAGS_W-1:0] ak_commit_flags;
  output wire ak_commit_quar;
  output wire ak_cmd_valid;
  output wire ak_cmd_quar;
  output wire ak_mark_valid;
  output wire [CN_W-1:0] ak_expiry_cn;
  output wire ak_behind;
  output wire ak_idle;

  reg [1:0] state_q;
  reg [CN_W-1:0] expiry_q;
  reg [CN_W-1:0] done_q;
  reg [AK_REC_W-1:0] desc_q;
  reg corr_q;
  reg unc_q;
  reg [IDS-1:0] bad_q;

  // Count the wraps of the age, since a stalled zone output can hold the engine a counter range
  // or more behind. The age moves by at most one per cycle, so a step between all ones and zero
  // is a wrap. The wraps are counted to AGE_COUNT_W bits of age, a cycle after they happen, so
  // the wide count stays off the path from the crossing input. wraps_q plus the step registers
  // is the wrap count of age_q, and wrapped_q flags it non-zero. A wrap is therefore seen a cycle
  // late, which can only delay a pass.
  reg [CN_W-1:0] age_q;
  reg up_q;
  reg down_q;
  reg wrapped_q;
  reg [WRAPS_W-1:0] wraps_q;
  wire [CN_W-1:0] age_low = ak_cn - expiry_q;
  wire wrap_up = &age_q && age_low == {CN_W{1'b0}};
  wire wrap_down = age_q == {CN_W{1'b0}} && &age_low;
  wire wrapped = wrapped_q;
  wire wraps_any = wraps_q != {WRAPS_W{1'b0}};
  wire wraps_high = wraps_q[WRAPS_W-1:2] != {(WRAPS_W - 2) {1'b0}};
  wire wraps_many = up_q ? wraps_any : (down_q ? wraps_high || &wraps_q[1:0] : wraps_high || wraps_q[1]);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      age_q <= {CN_W{1'b0}};
      up_q <= 1'b0;
      down_q <= 1'b0;
      wrapped_q <= 1'b0;
      wraps_q <= {WRAPS_W{1'b0}};
    end else if (ak_restart) begin
      age_q <= {CN_W{1'b0}};
      up_q <= 1'b0;
      down_q <= 1'b0;
      wrapped_q <= 1'b0;
      wraps_q <= {WRAPS_W{1'b0}};
    end else begin
      age_q <= age_low;
      up_q <= wrap_up;
      down_q <= wrap_down && wrapped_q;
      if (wrap_up) wrapped_q <= 1'b1;
      else if (wrap_down) wrapped_q <= wraps_many;
      if (up_q) wraps_q <= wraps_q + 1'b1;
      else if (down_q) wraps_q <= wraps_q - 1'b1;
    end
  end

  // Due when its age passes L and the zone reader has finished it, also for the next crossing.
  // Any wrap puts the age past every latency.
  wire [CN_W-1:0] expiry_next = expiry_q + 1'b1;
  wire [AGE_W+LATENCY_W-1:0] latency_pad = {{AGE_W{1'b0}}, ak_cfg_latency};
  wire [AGE_W+CN_W-1:0] age_pad = {{AGE_W{1'b0}}, age_low};
  wire [AGE_W+CN_W-1:0] age_next_pad = {{AGE_W{1'b0}}, ak_cn - expiry_next};
  wire [AGE_W-1:0] latency = latency_pad[AGE_W-1:0];
  wire [AGE_W-1:0] age = age_pad[AGE_W-1:0];
  wire [AGE_W-1:0] age_next = age_next_pad[AGE_W-1:0];
  wire unused_pad = ^{latency_pad[AGE_W+:LATENCY_W], age_pad[AGE_W+:CN_W], age_next_pad[AGE_W+:CN_W]};
  wire [CN_W-1:0] done_span = done_q - expiry_q;
  wire [CN_W-1:0] done_span_next = done_q - expiry_next;
  wire due = (wrapped || age > latency) && !done_span[CN_W-1] && !ak_resync;
  wire due_next = (wrapped || age_next > latency) && !done_span_next[CN_W-1] && !ak_resync;

  // Flag an engine half a counter range behind or more, where a span to it no longer tells
  // whether an accept's crossing has been passed. Such an engine has passed none of them.
  assign ak_behind = wrapped || age_low[CN_W-1] || age_q[CN_W-1];

  // Keep a bad link for the engine only while the walked entry holds no copy
  // The engine has passed the walked crossing exactly when the entry holds its copy. A span from
  // the engine to the crossing cannot tell, because a readout stall can hold the walk while the
  // engine passes half the counter range or more.
  wire bad_pending = ak_bad_valid && !ak_bad_passed;

  // Commit the read descriptor
  wire [CID_W-1:0] expiry_id = expiry_q[CID_W-1:0];
  wire names = desc_q[AK_DESC_VALID_BIT] && !desc_q[AK_DESC_EXPIRED_BIT]
      && desc_q[AK_DESC_CNHI_LSB+:CNHI_W] == expiry_q[CN_W-1:CID_W];
  wire [1:0] stat = unc_q ? STAT_UNC : (names ? STAT_OK : STAT_FOREIGN);
  wire [FLAGS_W-1:0] corr_flag = {{(FLAGS_W - 1) {1'b0}}, corr_q} << CORR_BIT;
  wire [AK_COUNT_W-1:0] count = desc_q[AK_DESC_COUNT_LSB+:AK_COUNT_W];
  wire report_here = bad_pending && ak_bad_cn == expiry_q;

  // Pass no page or count of an uncorrectable word on, so a quarantine leaves every list alone
  wire [PAGE_W-1:0] known_head = unc_q ? {PAGE_W{1'b0}} : desc_q[AK_DESC_HEAD_LSB+:PAGE_W];
  wire [PAGE_W-1:0] known_tail = unc_q ? {PAGE_W{1'b0}} : desc_q[AK_DESC_TAIL_LSB+:PAGE_W];
  wire [PAGE_W-1:0] known_prev = unc_q ? {PAGE_W{1'b0}} : desc_q[AK_DESC_PREV_LSB+:PAGE_W];
  wire [AK_COUNT_W-1:0] known_count = unc_q ? {AK_COUNT_W{1'b0}} : count;

  assign ak_commit_valid = state_q == ST_COMMIT && !ak_resync && ak_commit_ok;
  assign ak_commit_cn = expiry_q;
  assign ak_commit_stat = stat;
  assign ak_commit_head = known_head;
  assign ak_commit_tail = known_tail;
  assign ak_commit_prev = known_prev;
  assign ak_commit_count = known_count;
  assign ak_commit_flags = desc_q[AK_DESC_FLAGS_LSB+:FLAGS_W] | corr_flag;
  assign ak_commit_quar = bad_q[expiry_id] || report_here;

  // Splice or quarantine when no queued entry takes the chain
  wire chain = stat == STAT_OK && count != {AK_COUNT_W{1'b0}};
  assign ak_cmd_valid = ak_commit_valid && (stat == STAT_UNC || (chain && !ak_commit_found));
  assign ak_cmd_quar = stat == STAT_UNC || ak_commit_quar;

  // Mark the descriptor of a handed-over chain at once, since its free waits for the readout
  assign ak_mark_valid = ak_commit_valid && chain && ak_commit_found;

  assign ak_dt_req = state_q == ST_READ;
  assign ak_dt_idx = expiry_id;
  assign ak_expiry_cn = expiry_q;
  assign ak_idle = state_q == ST_IDLE;

  // Step the engine
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      state_q <= ST_IDLE;
      expiry_q <= {CN_W{1'b0}};
      done_q <= {CN_W{1'b1}};
      desc_q <= {AK_REC_W{1'b0}};
      corr_q <= 1'b0;
      unc_q <= 1'b0;
    end else if (ak_restart) begin
      state_q  <= ST_IDLE;
      expiry_q <= {CN_W{1'b0}};
      done_q   <= {CN_W{1'b1}};
    end else begin
      if (ak_zrd_done_valid) done_q <= ak_zrd_done_cn;
      case (state_q)
        ST_IDLE: begin
          if (due) state_q <= ST_READ;
        end
        ST_READ: begin
          if (ak_dt_ack) begin
            state_q <= ST_COMMIT;
            desc_q  <= ak_dt_rdata;
            corr_q  <= ak_dt_corr;
            unc_q   <= ak_dt_unc;
          end
        end
        default: begin
          if (ak_resync) begin
            state_q <= ST_IDLE;
          end else if (ak_commit_ok) begin
            state_q  <= due_next ? ST_READ : ST_IDLE;
            expiry_q <= expiry_next;
          end
        end
      endcase
    end
  end

  // Bad links per crossing id, set by readers and cleared at expiry
  integer k;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      bad_q <= {IDS{1'b0}};
    end else if (ak_restart) begin
      bad_q <= {IDS{1'b0}};
    end else begin
      for (k = 0; k < IDS; k = k + 1) begin
        if (ak_commit_valid && expiry_id == k[CID_W-1:0]) begin
          bad_q[k] <= 1'b0;
        end else if ((ak_zrd_done_valid && ak_zrd_badlink_valid && ak_zrd_done_cn[CID_W-1:0] == k[CID_W-1:0])
            || (bad_pending && ak_bad_cn[CID_W-1:0] == k[CID_W-1:0])) begin
          bad_q[k] <= 1'b1;
        end
      end
    end
  end

endmodule
