// Descriptor table and stream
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
  localparam integer CNHI_W = 2;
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

  // Engine states and request kinds
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;
  localparam [1:0] ST_BACK = 2'd3;
  localparam [2:0] KIND_LATE = 3'd0;
  localparam [2:0] KIND_EXPIRE = 3'd1;
  localparam [2:0] KIND_L1 = 3'd2;
  localparam [2:0] KIND_APB = 3'd3;
  localparam [2:0] KIND_SCRUB = 3'd4;
  localparam integer PICKS = 4;
  localparam integer PICK_LATE = 0;
  localparam integer PICK_L1 = 1;
  localparam integer PICK_EXPIRE = 2;
  localparam integer PICK_APB = 3;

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
  output reg ak_l1_dt_ack;
  output reg [AK_REC_W-1:0] ak_l1_dt_rdata;
  output reg ak_l1_dt_corr;
  output reg ak_l1_dt_unc;
  input wire ak_tbl_req;
  input wire ak_tbl_we;
  input wire [2:0] ak_tbl_sel;
  input wire [23:0] ak_tbl_idx;
  input wire [AK_REC_W-1:0] ak_tbl_wdata;
  output reg ak_tbl_ack;
  output reg [AK_REC_W-1:0] ak_tbl_rdata;
  output reg ak_tbl_corr;
  output reg ak_tbl_unc;
  output reg ak_ecc_corr;
  output reg ak_ecc_unc;
  output reg ak_log_valid;
  output reg [LOG_W-1:0] ak_log;

  // Pending read-modify-writes
  reg late_q;
  reg [CN_W-1:0] late_cn_q;
  reg exp_q;
  reg [CN_W-1:0] exp_cn_q;

  // Engine
  reg [1:0] state_q;
  reg [2:0] kind_q;
  reg [CID_W-1:0] addr_q;
  reg [CN_W-1:0] op_cn_q;
  reg [AK_REC_W-1:0] data_q;
  reg corr_q;
  reg unc_q;

  // Sweep
  reg sweep_q;
  reg [CID_W-1:0] sweep_idx_q;

  // Scrubber
  wire scrub_req;
  wire scrub_we;
  wire [CID_W-1:0] scrub_addr;
  wire [AK_REC_W-1:0] scrub_wdata;
  wire scrub_corr_evt;
  wire scrub_unc_evt;
  wire [CID_W-1:0] scrub_evt_addr;
  reg mem_wr_q;
  reg [CID_W-1:0] mem_wr_addr_q;

  // RAM port
  reg ram_en;
  reg ram_we;
  reg [CID_W-1:0] ram_addr;
  reg [AK_REC_W-1:0] ram_data;
  wire [AK_ECC_W-1:0] ram_code;
  wire [AK_ECC_W-1:0] ram_raw;
  wire [AK_REC_W-1:0] dec_data;
  wire dec_corr;
  wire dec_unc;

  // Close stream
  wire fifo_in_ready;
  wire [FIFO_CNT_W-1:0] fifo_count;
  wire [AK_REC_W+CN_W:0] fifo_out;

  wire unused_tbl = ^{ak_tbl_idx[23:CID_W], ak_tbl_wdata};
  wire l1_req = ak_l1_dt_req && !ak_l1_dt_ack;
  wire apb_req = ak_tbl_req && ak_tbl_sel == TABLE_DESC && !ak_tbl_ack;
  wire [CID_W-1:0] apb_idx = ak_tbl_idx[CID_W-1:0];
  wire close_wr = ak_close_valid && ak_close_write;
  wire port_free = !close_wr && !sweep_q;
  // Take requesters in turn, so none waits for more than three operations
  // The scrubber only takes a cycle that no other requester wants, because at
  // period 8 the expiry loop needs nearly every turn of the table.
  wire issue = (state_q == ST_IDLE) && port_free;
  wire [PICKS-1:0] turn_req = {apb_req, exp_q, l1_req, late_q};
  wire [PICKS-1:0] grant;
  wire pick_late = issue && grant[PICK_LATE];
  wire pick_l1 = issue && grant[PICK_L1];
  wire pick_exp = issue && grant[PICK_EXPIRE];
  wire pick_apb = issue && grant[PICK_APB];
  wire pick_scrub = issue && !(|turn_req) && scrub_req;

  ak_rr_arb #(
      .N(PICKS)
  ) u_arb (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_req(turn_req),
      .ak_advance(issue),
      .ak_gnt(grant)
  );

  // Write a modified entry back in the data cycle when the port is free, else one later
  wire [CNHI_W-1:0] op_hi = op_cn_q[CID_W+:CNHI_W];
  wire names_op = data_q[AK_DESC_VALID_BIT] && data_q[AK_DESC_CNHI_LSB+:CNHI_W] == op_hi;
  wire modify = (state_q == ST_DATA) && (kind_q == KIND_LATE || kind_q == KIND_EXPIRE) && !unc_q
      && names_op;
  reg [AK_REC_W-1:0] modified;
  always @(*) begin
    modified = data_q;
    if (kind_q == KIND_LATE) modified[AK_DESC_FLAGS_LSB+AK_FLAG_LATE] = 1'b1;
    else modified[AK_DESC_EXPIRED_BIT] = 1'b1;
  end
  wire write_now = modify && port_free;
  wire write_back = ((state_q == ST_BACK) && port_free) || write_now;

  assign ak_ready = !sweep_q;
  assign ak_idle = !sweep_q && state_q == ST_IDLE && !late_q && !exp_q && !ak_desc_valid;
  assign ak_close_room = fifo_count <= FIFO_ROOM;
  assign ak_late_ready = !late_q || late_cn_q == ak_late_cn;
  assign ak_exp_ready = !exp_q;

  wire [AK_CN_W-1:0] log_cn = ak_cn;
  wire [AK_CN_W-1:0] log_op_cn = op_cn_q;

  // Select the RAM access: close write, sweep, then the engine
  always @(*) begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = {CID_W{1'b0}};
    ram_data = {AK_REC_W{1'b0}};
    if (close_wr) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = ak_close_cn[CID_W-1:0];
      ram_data = ak_close_desc;
    end else if (sweep_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = sweep_idx_q;
    end else if (write_now) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = addr_q;
      ram_data = modified;
    end else if (write_back) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = addr_q;
      ram_data = data_q;
    end else if (pick_late) begin
      ram_en   = 1'b1;
      ram_addr = late_cn_q[CID_W-1:0];
    end else if (pick_exp) begin
      ram_en   = 1'b1;
      ram_addr = exp_cn_q[CID_W-1:0];
    end else if (pick_l1) begin
      ram_en   = 1'b1;
      ram_we   = ak_l1_dt_we;
      ram_addr = ak_l1_dt_idx;
      ram_data = ak_l1_dt_wdata;
    end else if (pick_apb) begin
      ram_en   = !ak_tbl_we;
      ram_addr = apb_idx;
    end else if (pick_scrub) begin
      ram_en   = 1'b1;
      ram_we   = scrub_we;
      ram_addr = scrub_addr;
      ram_data = scrub_wdata;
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

  ak_secded_dec u_dec (
      .ak_code(ram_raw),
      .ak_data(dec_data),
      .ak_corrected(dec_corr),
      .ak_uncorrectable(dec_unc)
  );

  // Step the engine
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      late_q <= 1'b0;
      late_cn_q <= {CN_W{1'b0}};
      exp_q <= 1'b0;
      exp_cn_q <= {CN_W{1'b0}};
      state_q <= ST_IDLE;
      kind_q <= KIND_LATE;
      addr_q <= {CID_W{1'b0}};
      op_cn_q <= {CN_W{1'b0}};
      data_q <= {AK_REC_W{1'b0}};
      corr_q <= 1'b0;
      unc_q <= 1'b0;
      sweep_q <= 1'b1;
      sweep_idx_q <= {CID_W{1'b0}};
      mem_wr_q <= 1'b0;
      mem_wr_addr_q <= {CID_W{1'b0}};
      ak_l1_dt_ack <= 1'b0;
      ak_l1_dt_rdata <= {AK_REC_W{1'b0}};
      ak_l1_dt_corr <= 1'b0;
      ak_l1_dt_unc <= 1'b0;
      ak_tbl_ack <= 1'b0;
      ak_tbl_rdata <= {AK_REC_W{1'b0}};
      ak_tbl_corr <= 1'b0;
      ak_tbl_unc <= 1'b0;
      ak_ecc_corr <= 1'b0;
      ak_ecc_unc <= 1'b0;
      ak_log_valid <= 1'b0;
      ak_log <= {LOG_W{1'b0}};
    end else begin
      ak_l1_dt_ack <= 1'b0;
      ak_tbl_ack <= 1'b0;
      ak_ecc_corr <= 1'b0;
      ak_ecc_unc <= 1'b0;
      ak_log_valid <= 1'b0;
      mem_wr_q <= ram_en && ram_we && !pick_scrub;
      mem_wr_addr_q <= ram_addr;

      // Take late flags, merging repeats of one crossing
      if (ak_late_valid && ak_late_ready) begin
        late_q <= 1'b1;
        late_cn_q <= ak_late_cn;
      end else if (pick_late) begin
        late_q <= 1'b0;
      end
      if (ak_exp_valid && ak_exp_ready) begin
        exp_q <= 1'b1;
        exp_cn_q <= ak_exp_cn;
      end else if (pick_exp) begin
        exp_q <= 1'b0;
      end

      // Sweep the table after reset and at a rebuild
      if (sweep_q && !close_wr) begin
        sweep_idx_q <= sweep_idx_q + 1'b1;
        if (sweep_idx_q == IDX_LAST) sweep_q <= 1'b0;
      end
      if (ak_rebuild) begin
        sweep_q <= 1'b1;
        sweep_idx_q <= {CID_W{1'b0}};
      end

      case (state_q)
        ST_IDLE: begin
          if (pick_exp || pick_late) begin
            state_q <= ST_WAIT;
            kind_q  <= pick_exp ? KIND_EXPIRE : KIND_LATE;
            addr_q  <= ram_addr;
            op_cn_q <= pick_exp ? exp_cn_q : late_cn_q;
          end else if (pick_l1) begin
            kind_q  <= KIND_L1;
            addr_q  <= ram_addr;
            op_cn_q <= ak_cn;
            if (ak_l1_dt_we) ak_l1_dt_ack <= 1'b1;
            else state_q <= ST_WAIT;
          end else if (pick_apb) begin
            kind_q  <= KIND_APB;
            addr_q  <= ram_addr;
            op_cn_q <= ak_cn;
            if (ak_tbl_we) ak_tbl_ack <= 1'b1;
            else state_q <= ST_WAIT;
          end else if (pick_scrub && !scrub_we) begin
            kind_q  <= KIND_SCRUB;
            state_q <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          state_q <= ST_DATA;
          data_q  <= dec_data;
          corr_q  <= dec_corr;
          unc_q   <= dec_unc;
        end

        ST_DATA: begin
          state_q <= ST_IDLE;
          // Leave trigger-unit reads to the trigger unit, which reports them with their crossing
          if (kind_q != KIND_SCRUB && kind_q != KIND_L1 && (corr_q || unc_q)) begin
            ak_ecc_corr <= corr_q;
            ak_ecc_unc <= unc_q;
            ak_log_valid <= 1'b1;
            ak_log <= {
              {(DETAIL_W - CID_W) {1'b0}},
              addr_q,
              AK_SRC_WR,
              unc_q ? CAUSE_UNC : CAUSE_CORR,
              (kind_q == KIND_LATE || kind_q == KIND_EXPIRE) ? log_op_cn : log_cn
            };
          end
          if (modify) begin
            data_q <= modified;
            if (!write_now) state_q <= ST_BACK;
          end
          case (kind_q)
            KIND_L1: begin
              ak_l1_dt_ack   <= 1'b1;
              ak_l1_dt_rdata <= data_q;
              ak_l1_dt_corr  <= corr_q;
              ak_l1_dt_unc   <= unc_q;
            end
            KIND_APB: begin
              ak_tbl_ack   <= 1'b1;
              ak_tbl_rdata <= data_q;
              ak_tbl_corr  <= corr_q;
              ak_tbl_unc   <= unc_q;
            end
            default: begin
            end
          endcase
        end

        default: begin
          if (write_back) state_q <= ST_IDLE;
        end
      endcase

      // Drop a write-back across a rebuild because the sweep invalidates the entry
      if (ak_rebuild && state_q == ST_BACK) state_q <= ST_IDLE;

      // Report scrub results
      if (scrub_corr_evt || scrub_unc_evt) begin
        ak_ecc_corr <= scrub_corr_evt;
        ak_ecc_unc <= scrub_unc_evt;
        ak_log_valid <= 1'b1;
        ak_log <= {
          {(DETAIL_W - CID_W) {1'b0}},
          scrub_evt_addr,
          AK_SRC_WR,
          scrub_unc_evt ? CAUSE_UNC : CAUSE_CORR,
          log_cn
        };
      end
    end
  end

  ak_scrub #(
      .DEPTH (DEPTH),
      .ADDR_W(CID_W),
      .DATA_W(AK_REC_W)
  ) u_scrub (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_enable(ak_cfg_scrub_enable && !sweep_q),
      .ak_interval(ak_cfg_scrub_interval),
      .ak_scrub_req(scrub_req),
      .ak_scrub_we(scrub_we),
      .ak_scrub_addr(scrub_addr),
      .ak_scrub_wdata(scrub_wdata),
      .ak_scrub_gnt(pick_scrub),
      .ak_scrub_rvalid(state_q == ST_DATA && kind_q == KIND_SCRUB),
      .ak_scrub_rdata(data_q),
      .ak_scrub_corr(corr_q),
      .ak_scrub_unc(unc_q),
      .ak_mem_wr(mem_wr_q),
      .ak_mem_wr_addr(mem_wr_addr_q),
      .ak_scrub_corr_evt(scrub_corr_evt),
      .ak_scrub_unc_evt(scrub_unc_evt),
      .ak_scrub_evt_addr(scrub_evt_addr)
  );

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
