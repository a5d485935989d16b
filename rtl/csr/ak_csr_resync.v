// Crossing counter and resync sequencer
module ak_csr_resync (
    ak_clk,
    ak_rst_n,
    ak_bx_strobe_i,
    ak_bx_mark_i,
    ak_start,
    ak_front_idle,
    ak_wr_idle,
    ak_zrd_idle,
    ak_l1_idle,
    ak_rebuild_done,
    ak_strobe,
    ak_cn,
    ak_cn_next,
    ak_resync_hold,
    ak_resync_close,
    ak_resync_rebuild,
    ak_resync_restart,
    ak_hold_next,
    ak_close_next,
    ak_rebuild_next,
    ak_finish_next,
    ak_busy,
    ak_wait_mark,
    ak_state_mismatch,
    ak_cn_mismatch
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sequencer states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd1;
  localparam [STATE_W-1:0] ST_CLOSE = 3'd2;
  localparam [STATE_W-1:0] ST_FINISH = 3'd3;
  localparam [STATE_W-1:0] ST_REBUILD = 3'd4;
  localparam [STATE_W-1:0] ST_MARK = 3'd5;
  localparam [AK_CN_W-1:0] CN_ONE = 1;
  localparam integer SETTLE_W = 3;
  localparam integer SETTLE_LAST_VALUE = AK_RESYNC_SETTLE - 1;
  localparam [SETTLE_W-1:0] SETTLE_LAST = SETTLE_LAST_VALUE[SETTLE_W-1:0];
  localparam [SETTLE_W-1:0] SETTLE_ONE = 1;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_bx_strobe_i;
  input wire ak_bx_mark_i;
  input wire ak_start;
  input wire ak_front_idle;
  input wire ak_wr_idle;
  input wire ak_zrd_idle;
  input wire ak_l1_idle;
  input wire ak_rebuild_done;
  output reg ak_strobe;
  output wire [AK_CN_W-1:0] ak_cn;
  output wire [AK_CN_W-1:0] ak_cn_next;
  output wire ak_resync_hold;
  output wire ak_resync_close;
  output wire ak_resync_rebuild;
  output reg ak_resync_restart;
  output wire ak_hold_next;
  output wire ak_close_next;
  output wire ak_rebuild_next;
  output wire ak_finish_next;
  output wire ak_busy;
  output wire ak_wait_mark;
  output wire ak_state_mismatch;
  output wire ak_cn_mismatch;

  wire [STATE_W-1:0] state;
  reg [STATE_W-1:0] state_next;
  wire [SETTLE_W-1:0] settle;
  wire state_mismatch;
  wire settle_mismatch;

  // Register the strobe and the restart
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_strobe <= 1'b0;
      ak_resync_restart <= 1'b0;
    end else begin
      ak_strobe <= ak_bx_strobe_i;
      ak_resync_restart <= ak_bx_strobe_i && ak_bx_mark_i && (state == ST_MARK);
    end
  end

  // Step through the resync
  // An idle input is taken only from the AK_RESYNC_SETTLE-th cycle in a state,
  // because a unit can still show the idle it had before the level changed.
  // A start in the restart cycle comes after the marked strobe's edge, so it goes
  // straight to the drain and the hold stays high across the restart.
  wire settled = (settle == SETTLE_LAST);

  always @(*) begin
    state_next = state;
    case (state)
      ST_IDLE: if (ak_start) state_next = ST_DRAIN;
      ST_DRAIN: if (settled && ak_front_idle) state_next = ST_CLOSE;
      ST_CLOSE: if (settled && ak_wr_idle) state_next = ST_FINISH;
      ST_FINISH: if (settled && ak_zrd_idle && ak_l1_idle) state_next = ST_REBUILD;
      ST_REBUILD: if (settled && ak_rebuild_done) state_next = ST_MARK;
      ST_MARK: if (ak_resync_restart) state_next = ak_start ? ST_DRAIN : ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  ak_tmr_reg #(
      .WIDTH(STATE_W),
      .RESET_VALUE(ST_IDLE)
  ) u_state (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(1'b1),
      .ak_d(state_next),
      .ak_q(state),
      .ak_mismatch(state_mismatch)
  );

  // Count the cycles in the state
  wire [SETTLE_W-1:0] settle_next = (state_next != state) ? {SETTLE_W{1'b0}} :
      settled ? settle : settle + SETTLE_ONE;

  ak_tmr_reg #(
      .WIDTH(SETTLE_W),
      .RESET_VALUE({SETTLE_W{1'b0}})
  ) u_settle (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(1'b1),
      .ak_d(settle_next),
      .ak_q(settle),
      .ak_mismatch(settle_mismatch)
  );

  assign ak_state_mismatch = state_mismatch || settle_mismatch;

  // Count crossings, restarting at the marked strobe
  wire [AK_CN_W-1:0] cn_next = ak_resync_restart ? {AK_CN_W{1'b0}} :
      ak_strobe ? ak_cn + CN_ONE : ak_cn;

  ak_tmr_reg #(
      .WIDTH(AK_CN_W),
      .RESET_VALUE(12'd0)
  ) u_cn (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_en(1'b1),
      .ak_d(cn_next),
      .ak_q(ak_cn),
      .ak_mismatch(ak_cn_mismatch)
  );

  assign ak_busy = (state != ST_IDLE);
  assign ak_resync_hold = ak_busy;
  assign ak_resync_close = (state == ST_CLOSE) || (state == ST_FINISH) ||
      (state == ST_REBUILD) || (state == ST_MARK);
  assign ak_resync_rebuild = (state == ST_REBUILD);
  assign ak_wait_mark = (state == ST_MARK);

  // Offer the next values to the copies of the consumer groups
  assign ak_cn_next = cn_next;
  assign ak_hold_next = (state_next != ST_IDLE);
  assign ak_close_next = (state_next == ST_CLOSE) || (state_next == ST_FINISH) ||
      (state_next == ST_REBUILD) || (state_next == ST_MARK);
  assign ak_rebuild_next = (state_next == ST_REBUILD);
  assign ak_finish_next = (state_next == ST_FINISH) || (state_next == ST_REBUILD) ||
      (state_next == ST_MARK);

endmodule
