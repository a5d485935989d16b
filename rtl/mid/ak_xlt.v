// Translator
module ak_xlt (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_cfg_scrub_enable,
    ak_cfg_scrub_interval,
    ak_resync_hold,
    ak_mrg_valid,
    ak_mrg_ready,
    ak_mrg_clu_valid,
    ak_mrg_clu,
    ak_mrg_tick_valid,
    ak_mrg_tick_cn,
    ak_mrg_tick_mask,
    ak_mrg_tick_restart,
    ak_mrg_prog_valid,
    ak_mrg_prog_cn,
    ak_mrg_tok_valid,
    ak_mrg_tok,
    ak_xlt_valid,
    ak_xlt_ready,
    ak_xlt_clu_valid,
    ak_xlt_clu,
    ak_xlt_entry,
    ak_xlt_zone,
    ak_xlt_tick_valid,
    ak_xlt_tick_cn,
    ak_xlt_tick_mask,
    ak_xlt_tick_restart,
    ak_xlt_prog_valid,
    ak_xlt_prog_cn,
    ak_xlt_tok_valid,
    ak_xlt_tok,
    ak_swap_req,
    ak_swap_cn,
    ak_swap_pending,
    ak_swap_done,
    ak_wr_closed_valid,
    ak_wr_closed_cn,
    ak_lag_limit,
    ak_tbl_req,
    ak_tbl_we,
    ak_tbl_sel,
    ak_tbl_idx,
    ak_tbl_wdata,
    ak_tbl_ack,
    ak_tbl_rdata,
    ak_tbl_corr,
    ak_tbl_unc,
    ak_xlt_sweep_done,
    ak_xlt_ecc_corr,
    ak_xlt_ecc_unc,
    ak_xlt_log_valid,
    ak_xlt_log,
    ak_xlt_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_csr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Beat layout
  localparam integer ENTRY_W = 64;
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam integer LOG_W = 38;
  localparam integer DETAIL_W = 16;
  localparam integer SIDE_TICK_MASK_LSB = 0;
  localparam integer SIDE_TICK_CN_LSB = SIDE_TICK_MASK_LSB + AK_LINKS;
  localparam integer SIDE_TICK_BIT = SIDE_TICK_CN_LSB + AK_CN_W;
  localparam integer SIDE_RESTART_BIT = SIDE_TICK_BIT + 1;
  localparam integer SIDE_PROG_CN_LSB = SIDE_RESTART_BIT + 1;
  localparam integer SIDE_PROG_BIT = SIDE_PROG_CN_LSB + AK_CN_W;
  localparam integer SIDE_TOK_LSB = SIDE_PROG_BIT + 1;
  localparam integer SIDE_TOK_BIT = SIDE_TOK_LSB + AK_TOK_W;
  localparam integer SIDE_W = SIDE_TOK_BIT + 1;
  localparam integer OUT_SIDE_LSB = 0;
  localparam integer OUT_CLU_BIT = OUT_SIDE_LSB + SIDE_W;
  localparam integer OUT_CLU_LSB = OUT_CLU_BIT + 1;
  localparam integer OUT_ENTRY_LSB = OUT_CLU_LSB + AK_CLU_W;
  localparam integer OUT_ZONE_LSB = OUT_ENTRY_LSB + ENTRY_W;
  localparam integer OUT_W = OUT_ZONE_LSB + AK_ZONE_W;

  // Beats held from acceptance to output: three stages and the output FIFO
  localparam integer CAPACITY = 5;
  localparam integer OCCUPANCY_W = 3;
  localparam [OCCUPANCY_W-1:0] OCCUPANCY_ONE = 1;
  localparam [OCCUPANCY_W-1:0] OCCUPANCY_LIMIT = CAPACITY[OCCUPANCY_W-1:0];
  localparam [AK_XLT_IDX_W-1:0] LAST_INDEX = {AK_XLT_IDX_W{1'b1}};
  localparam [AK_CAUSE_W-1:0] CAUSE_CORR = AK_FLAG_ECC_CORR[AK_CAUSE_W-1:0];
  localparam [AK_CAUSE_W-1:0] CAUSE_UNC = AK_FLAG_ECC_UNC[AK_CAUSE_W-1:0];
  // A swap whose close was not taken ends this far past S once the writer lag is below its limit
  localparam [AK_CN_W-1:0] SWAP_PASS = 12'h7FF;
  // A cluster judged against S alone is below S when it lies fewer than this many crossings under it
  localparam [AK_CN_W-1:0] BELOW_SPAN = 12'd2016;

  // Table reads take a cycle from the merger at most once in this many cycles
  localparam integer READ_GAP = 16;
  localparam integer GAP_W = 4;
  localparam integer GAP_LAST = READ_GAP - 1;
  localparam [GAP_W-1:0] GAP_LOAD = GAP_LAST[GAP_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire ak_cfg_scrub_enable;
  input wire [15:0] ak_cfg_scrub_interval;
  input wire ak_resync_hold;
  input wire ak_mrg_valid;
  output reg ak_mrg_ready;
  input wire ak_mrg_clu_valid;
  input wire [AK_CLU_W-1:0] ak_mrg_clu;
  input wire ak_mrg_tick_valid;
  input wire [AK_CN_W-1:0] ak_mrg_tick_cn;
  input wire [AK_LINKS-1:0] ak_mrg_tick_mask;
  input wire ak_mrg_tick_restart;
  input wire ak_mrg_prog_valid;
  input wire [AK_CN_W-1:0] ak_mrg_prog_cn;
  input wire ak_mrg_tok_valid;
  input wire [AK_TOK_W-1:0] ak_mrg_tok;
  output wire ak_xlt_valid;
  input wire ak_xlt_ready;
  output wire ak_xlt_clu_valid;
  output wire [AK_CLU_W-1:0] ak_xlt_clu;
  output wire [ENTRY_W-1:0] ak_xlt_entry;
  output wire [AK_ZONE_W-1:0] ak_xlt_zone;
  output wire ak_xlt_tick_valid;
  output wire [AK_CN_W-1:0] ak_xlt_tick_cn;
  output wire [AK_LINKS-1:0] ak_xlt_tick_mask;
  output wire ak_xlt_tick_restart;
  output wire ak_xlt_prog_valid;
  output wire [AK_CN_W-1:0] ak_xlt_prog_cn;
  output wire ak_xlt_tok_valid;
  output wire [AK_TOK_W-1:0] ak_xlt_tok;
  input wire ak_swap_req;
  input wire [AK_CN_W-1:0] ak_swap_cn;
  output reg ak_swap_pending;
  output reg ak_swap_done;
  input wire ak_wr_closed_valid;
  input wire [AK_CN_W-1:0] ak_wr_closed_cn;
  input wire ak_lag_limit;
  input wire ak_tbl_req;
  input wire ak_tbl_we;
  input wire [TBL_SEL_W-1:0] ak_tbl_sel;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TBL_IDX_W-1:0] ak_tbl_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ENTRY_W-1:0] ak_tbl_wdata;
  output reg ak_tbl_ack;
  output wire [ENTRY_W-1:0] ak_tbl_rdata;
  output reg ak_tbl_corr;
  output reg ak_tbl_unc;
  output wire ak_xlt_sweep_done;
  output reg ak_xlt_ecc_corr;
  output reg ak_xlt_ecc_unc;
  output reg ak_xlt_log_valid;
  output reg [LOG_W-1:0] ak_xlt_log;
  output wire ak_xlt_idle;

  // Control state
  reg [OCCUPANCY_W-1:0] occupancy;
  reg sweeping;
  reg [AK_XLT_IDX_W-1:0] sweep_index;
  reg active_copy;
  reg [AK_CN_W-1:0] swap_cn;
  reg swap_reached;
  reg swap_passed;
  reg wait_q;
  reg after_wait_q;
  reg held_new_q;
  reg wait_reached_q;
  reg wait_passed_q;
  reg lag_limit_q;
  reg table_busy;
  reg scrub_turn;
  reg hold_seen;
  reg [GAP_W-1:0] read_gap;

  // Stage registers
  reg valid_s1;
  reg clu_valid_s1;
  reg [AK_CLU_W-1:0] clu_s1;
  reg new_s1;
  reg [SIDE_W-1:0] side_s1;
  reg valid_s2;
  reg clu_valid_s2;
  reg [AK_CLU_W-1:0] clu_s2;
  reg [SIDE_W-1:0] side_s2;
  reg read_s2;
  reg read_copy_s2;
  reg [AK_XLT_IDX_W-1:0] read_index_s2;
  reg [AK_CN_W-1:0] read_cn_s2;
  reg table_s2;
  reg table_read_s2;
  reg [1:0] scrub_read_s2;
  reg valid_s3;
  reg clu_valid_s3;
  reg [AK_CLU_W-1:0] clu_s3;
  reg [SIDE_W-1:0] side_s3;
  reg [ENTRY_W-1:0] entry_s3;
  reg corrected_s3;
  reg uncorrectable_s3;
  reg [1:0] scrub_read_s3;
  reg write_s1;
  reg write_copy_s1;
  reg [AK_XLT_IDX_W-1:0] write_index_s1;
  reg [ENTRY_W-1:0] write_data_s1;

  // Memory ports per copy
  wire [1:0] ram_enable;
  wire [1:0] ram_write;
  wire [AK_XLT_IDX_W-1:0] ram_address[0:1];
  wire [AK_ECC_W-1:0] ram_rdata[0:1];
  wire [AK_ECC_W-1:0] ram_wdata;
  wire [1:0] scrub_req;
  wire [1:0] scrub_we;
  wire [AK_XLT_IDX_W-1:0] scrub_address[0:1];
  wire [ENTRY_W-1:0] scrub_wdata[0:1];
  wire [1:0] scrub_go;
  wire [1:0] memory_write;

  // Input stage
  wire accept = ak_mrg_valid && ak_mrg_ready;
  wire [SIDE_W-1:0] side_in = {
    ak_mrg_tok_valid,
    ak_mrg_tok,
    ak_mrg_prog_valid,
    ak_mrg_prog_cn,
    ak_mrg_tick_restart,
    ak_mrg_tick_valid,
    ak_mrg_tick_cn,
    ak_mrg_tick_mask
  };

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= accept;
    end
  end

  // Judge the offered cluster against S
  // A beat can wait here through a stall of any length, and so can the beat behind it in the
  // merger's output slice, which is not seen here. Each is judged by the swap state at the start
  // of the wait before it, when its crossing was at most 1,985 crossings old. Before S every such
  // cluster is below S, and from S + SWAP_PASS on every one is from S on. In between, its crossing
  // lies from 1,985 below S to 2,049 above it, so a split at BELOW_SPAN is exact.
  wire waiting = ak_mrg_valid && !ak_mrg_ready;
  wire reached_live = ak_swap_pending && swap_reached;
  wire phase_reached = after_wait_q ? wait_reached_q : reached_live;
  wire phase_passed = after_wait_q ? wait_passed_q : swap_passed;
  wire [AK_CN_W-1:0] crossing_in = ak_mrg_clu[AK_CLU_CN_LSB+:AK_CN_W];
  wire below_swap_in = (swap_cn - crossing_in - 1'b1) < BELOW_SPAN;
  wire new_in = wait_q ? held_new_q : phase_reached && (phase_passed || !below_swap_in);
  wire swap_finish;

  // Hold the judgement through the wait
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      wait_q <= 1'b0;
      after_wait_q <= 1'b0;
      held_new_q <= 1'b0;
      wait_reached_q <= 1'b0;
      wait_passed_q <= 1'b0;
    end else begin
      wait_q <= waiting;
      after_wait_q <= accept && wait_q;
      held_new_q <= new_in && !swap_finish;
      if (swap_finish) begin
        wait_reached_q <= 1'b0;
        wait_passed_q <= 1'b0;
      end else if (waiting && !wait_q) begin
        wait_reached_q <= reached_live;
        wait_passed_q <= swap_passed;
      end
    end
  end

  always @(posedge ak_clk) begin
    if (accept) begin
      clu_valid_s1 <= ak_mrg_clu_valid;
      clu_s1 <= ak_mrg_clu;
      side_s1 <= side_in;
      new_s1 <= new_in;
    end
  end

  // Select the copy
  wire [AK_CN_W-1:0] crossing_s1 = clu_s1[AK_CLU_CN_LSB+:AK_CN_W];
  wire copy_s1 = active_copy ^ (ak_swap_pending && new_s1);
  wire lookup_s1 = valid_s1 && clu_valid_s1;
  wire [AK_XLT_IDX_W-1:0] index_s1 = {
    clu_s1[AK_CLU_DEV_LSB+:AK_DEV_W], clu_s1[AK_CLU_COL_LSB+:AK_COL_W]
  };

  // Arbitrate the table slot
  wire table_active = (ak_tbl_sel == AK_TBL_XLT_ACTIVE);
  wire table_copy = active_copy ^ !table_active;
  wire table_read = !ak_tbl_we;
  wire [AK_XLT_IDX_W-1:0] table_index = ak_tbl_idx[AK_XLT_IDX_W-1:0];
  wire table_wait = ak_tbl_req && !table_busy && !sweeping;

  // Acknowledge a shadow write during a pending swap without making it. The control unit refuses
  // it first, and the new copy must stay as it was when the swap was requested.
  wire table_write = ak_tbl_we && !table_active && !ak_swap_pending;

  // Only a read needs the lookup slot. A write reaches the shadow copy, which no lookup reads
  // while no swap is pending.
  wire table_go = table_wait && (ak_tbl_we || !lookup_s1);
  wire table_read_go = table_go && table_read;
  wire table_write_go = table_go && table_write;
  wire sweep_write = sweeping && !lookup_s1;

  // Make a granted shadow write one cycle later from registers, still ahead of its acknowledge.
  // The write port then reaches no macro pin in its own cycle, which fast-corner hold needs.
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      write_s1 <= 1'b0;
    end else begin
      write_s1 <= table_write_go;
    end
  end

  always @(posedge ak_clk) begin
    if (table_write_go) begin
      write_copy_s1 <= table_copy;
      write_index_s1 <= table_index;
      write_data_s1 <= ak_tbl_wdata;
    end
  end

  // Give each scrubber the cycles its copy, the decoder and the encoder leave free
  wire [1:0] scrub_free;
  wire [1:0] scrub_ask;

  // Let a write-back ask from its state alone. The scrubber also withdraws it on a write to its
  // address, but that write is a table or sweep write, which scrub_free already excludes, and the
  // check would put the table address compare ahead of the macro enables.
  assign scrub_ask = (scrub_req | scrub_we) & scrub_free;

  assign scrub_free[0] = !lookup_s1 && !sweeping && !table_read_go &&
      !(table_write_go && (!table_copy || scrub_we[0])) &&
      !(write_s1 && (!write_copy_s1 || scrub_we[0]));
  assign scrub_free[1] = !lookup_s1 && !sweeping && !table_read_go &&
      !(table_write_go && (table_copy || scrub_we[1])) &&
      !(write_s1 && (write_copy_s1 || scrub_we[1]));
  assign scrub_go[0] = scrub_ask[0] && (!scrub_ask[1] || !scrub_turn);
  assign scrub_go[1] = scrub_ask[1] && (!scrub_ask[0] || scrub_turn);

  // Encode write data
  // Pick the scrub data from the scrubbers' states rather than from scrub_go, which waits on the
  // table ports. A scrub write is made only while neither the table nor the sweep writes, and then
  // both scrubbers are equally free, so the two choices agree in every cycle with a scrub write.
  wire scrub_data_one = scrub_we[1] && (!scrub_we[0] || scrub_turn);
  wire [ENTRY_W-1:0] encode_data = sweeping ? {ENTRY_W{1'b0}} :
      write_s1 ? write_data_s1 : scrub_data_one ? scrub_wdata[1] : scrub_wdata[0];

  ak_secded_enc u_enc (
      .ak_data(encode_data),
      .ak_code(ram_wdata)
  );

  // Both copies with their scrubbers
  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      wire lookup_here = lookup_s1 && (copy_s1 == copy);
      wire read_here = table_read_go && (table_copy == copy);
      wire write_here = write_s1 && (write_copy_s1 == copy);

      // Select the address without the copy of the lookup, which is a late signal
      assign ram_enable[copy] = lookup_here || sweep_write || read_here || write_here ||
          scrub_go[copy];
      assign ram_write[copy] = sweep_write || write_here || (scrub_go[copy] && scrub_we[copy]);
      assign ram_address[copy] = write_here ? write_index_s1 : read_here ? table_index :
          lookup_s1 ? index_s1 : sweeping ? sweep_index : scrub_address[copy];
      assign memory_write[copy] = sweep_write || write_here;

      ak_ram_sp #(
          .DEPTH(AK_XLT_DEPTH),
          .WIDTH(AK_ECC_W)
      ) u_ram (
          .ak_clk(ak_clk),
          .ak_en(ram_enable[copy]),
          .ak_we(ram_write[copy]),
          .ak_addr(ram_address[copy]),
          .ak_wdata(ram_wdata),
          .ak_rdata(ram_rdata[copy])
      );

      // Scrub results are reported through the shared decoder instead
      /* verilator lint_off UNUSEDSIGNAL */
      wire scrub_corr_event;
      wire scrub_unc_event;
      wire [AK_XLT_IDX_W-1:0] scrub_event_address;
      /* verilator lint_on UNUSEDSIGNAL */

      ak_scrub #(
          .DEPTH (AK_XLT_DEPTH),
          .ADDR_W(AK_XLT_IDX_W),
          .DATA_W(ENTRY_W)
      ) u_scrub (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_enable(ak_cfg_scrub_enable),
          .ak_interval(ak_cfg_scrub_interval),
          .ak_scrub_req(scrub_req[copy]),
          .ak_scrub_we(scrub_we[copy]),
          .ak_scrub_addr(scrub_address[copy]),
          .ak_scrub_wdata(scrub_wdata[copy]),
          .ak_scrub_gnt(scrub_go[copy]),
          .ak_scrub_rvalid(scrub_read_s3[copy]),
          .ak_scrub_rdata(entry_s3),
          .ak_scrub_corr(corrected_s3),
          .ak_scrub_unc(uncorrectable_s3),
          .ak_mem_wr(memory_write[copy]),
          .ak_mem_wr_addr(ram_address[copy]),
          .ak_scrub_corr_evt(scrub_corr_event),
          .ak_scrub_unc_evt(scrub_unc_event),
          .ak_scrub_evt_addr(scrub_event_address)
      );
    end
  endgenerate

  // Sweep, table and scrub state
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      sweeping <= 1'b1;
      sweep_index <= {AK_XLT_IDX_W{1'b0}};
      table_busy <= 1'b0;
      scrub_turn <= 1'b0;
    end else begin
      if (sweep_write) begin
        sweep_index <= sweep_index + 1'b1;
        if (sweep_index == LAST_INDEX) sweeping <= 1'b0;
      end
      if (table_go) table_busy <= 1'b1;
      else if (ak_tbl_ack) table_busy <= 1'b0;
      if (|scrub_go) scrub_turn <= scrub_go[0];
    end
  end

  assign ak_xlt_sweep_done = !sweeping;

  // Track the swap
  // Take the close of S - 1 only while the writer lag is below its limit. At the limit or above,
  // a close that matches in 12 bits can be that of S - 1 - 4096. A close taken at the limit is
  // missed, so the swap also ends once the counter has passed S + SWAP_PASS and the lag is below
  // the limit. The writer has then taken a tick more than 60 crossings past S and closed S - 1,
  // and every later cluster below S is late whatever copy it reads.
  wire [AK_CN_W-1:0] swap_pass_cn = swap_cn + SWAP_PASS;
  wire swap_reached_now = swap_reached || (ak_cn == swap_cn);
  wire swap_closed = swap_reached_now && ak_wr_closed_valid && !lag_limit_q &&
      (ak_wr_closed_cn == swap_cn - 1'b1);
  wire swap_late = swap_passed && !lag_limit_q;
  assign swap_finish = ak_swap_pending && (swap_closed || swap_late);

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_swap_pending <= 1'b0;
      ak_swap_done <= 1'b0;
      active_copy <= 1'b0;
      swap_cn <= {AK_CN_W{1'b0}};
      swap_reached <= 1'b0;
      swap_passed <= 1'b0;
      lag_limit_q <= 1'b0;
    end else begin
      ak_swap_done <= swap_finish;
      if (!ak_swap_pending || swap_finish) swap_passed <= 1'b0;
      else if (swap_reached && ak_cn == swap_pass_cn) swap_passed <= 1'b1;
      lag_limit_q <= ak_lag_limit;
      if (!ak_swap_pending) begin
        if (ak_swap_req) begin
          ak_swap_pending <= 1'b1;
          swap_cn <= ak_swap_cn;
          swap_reached <= 1'b0;
        end
      end else if (swap_finish) begin
        ak_swap_pending <= 1'b0;
        active_copy <= !active_copy;
      end else if (swap_reached_now) begin
        swap_reached <= 1'b1;
      end
    end
  end

  // Read stage
  wire lookup_read = lookup_s1;
  wire [1:0] scrub_read_go = scrub_go & ~scrub_we;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid_s2 <= 1'b0;
      read_s2 <= 1'b0;
      table_s2 <= 1'b0;
      table_read_s2 <= 1'b0;
      scrub_read_s2 <= 2'b00;
    end else begin
      valid_s2 <= valid_s1;
      read_s2 <= lookup_read || table_read_go || (|scrub_read_go);
      table_s2 <= table_go;
      table_read_s2 <= table_read_go;
      scrub_read_s2 <= scrub_read_go;
    end
  end

  always @(posedge ak_clk) begin
    clu_valid_s2 <= clu_valid_s1;
    clu_s2 <= clu_s1;
    side_s2 <= side_s1;
    read_copy_s2 <= lookup_read ? copy_s1 : table_read_go ? table_copy : scrub_go[1];
    read_index_s2 <= lookup_read ? index_s1 : table_read_go ? table_index :
        scrub_go[1] ? scrub_address[1] : scrub_address[0];
    read_cn_s2 <= lookup_read ? crossing_s1 : ak_cn;
  end

  // Decode the word read
  wire [AK_ECC_W-1:0] code_s2 = read_copy_s2 ? ram_rdata[1] : ram_rdata[0];
  wire [ENTRY_W-1:0] entry_s2;
  wire decoded_corr_s2;
  wire decoded_unc_s2;

  ak_secded_dec u_dec (
      .ak_code(code_s2),
      .ak_data(entry_s2),
      .ak_corrected(decoded_corr_s2),
      .ak_uncorrectable(decoded_unc_s2)
  );

  wire corrected_s2 = read_s2 && decoded_corr_s2;
  wire uncorrectable_s2 = read_s2 && decoded_unc_s2;
  wire [DETAIL_W-1:0] detail_s2 = {
    {(DETAIL_W - AK_XLT_IDX_W - 1) {1'b0}}, read_copy_s2, read_index_s2
  };

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid_s3 <= 1'b0;
      scrub_read_s3 <= 2'b00;
      ak_tbl_ack <= 1'b0;
      ak_tbl_corr <= 1'b0;
      ak_tbl_unc <= 1'b0;
      ak_xlt_ecc_corr <= 1'b0;
      ak_xlt_ecc_unc <= 1'b0;
      ak_xlt_log_valid <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      scrub_read_s3 <= scrub_read_s2;
      ak_tbl_ack <= table_s2;
      ak_tbl_corr <= table_read_s2 && decoded_corr_s2;
      ak_tbl_unc <= table_read_s2 && decoded_unc_s2;
      ak_xlt_ecc_corr <= corrected_s2;
      ak_xlt_ecc_unc <= uncorrectable_s2;
      ak_xlt_log_valid <= corrected_s2 || uncorrectable_s2;
    end
  end

  always @(posedge ak_clk) begin
    clu_valid_s3 <= clu_valid_s2;
    clu_s3 <= clu_s2;
    if (clu_valid_s2) begin
      clu_s3[AK_CLU_CORR_BIT] <= clu_s2[AK_CLU_CORR_BIT] || decoded_corr_s2;
      clu_s3[AK_CLU_UNC_BIT]  <= clu_s2[AK_CLU_UNC_BIT] || decoded_unc_s2;
    end
    side_s3 <= side_s2;
    entry_s3 <= entry_s2;
    corrected_s3 <= decoded_corr_s2;
    uncorrectable_s3 <= decoded_unc_s2;
    ak_xlt_log <= {detail_s2, AK_SRC_XLT, decoded_unc_s2 ? CAUSE_UNC : CAUSE_CORR, read_cn_s2};
  end

  assign ak_tbl_rdata = entry_s3;

  // Zone code from the first row
  wire [AK_ROW_W-1:0] row_s3 = clu_s3[AK_CLU_ROW_LSB+:AK_ROW_W];
  wire [AK_XLT_BOUND_W-1:0] bound_s3 = entry_s3[AK_XLT_BOUND_LSB+:AK_XLT_BOUND_W];
  wire [AK_XLT_MARGIN_W-1:0] margin_s3 = entry_s3[AK_XLT_MARGIN_LSB+:AK_XLT_MARGIN_W];
  wire [2:0] zone_base_s3 = entry_s3[AK_XLT_ZONE_LSB+:3];
  wire [AK_XLT_BOUND_W:0] row_plus_margin_s3 = {2'b00, row_s3} + {6'd0, margin_s3};
  wire [AK_XLT_BOUND_W:0] bound_plus_margin_s3 = {1'b0, bound_s3} + {6'd0, margin_s3};
  wire below_s3 = row_plus_margin_s3 < {1'b0, bound_s3};
  wire above_s3 = {2'b00, row_s3} >= bound_plus_margin_s3;
  wire [2:0] zone_s3 = above_s3 ? zone_base_s3 + 1'b1 : zone_base_s3;
  wire [AK_ZONE_W-1:0] zone_code_s3 = {!below_s3 && !above_s3, zone_s3};

  // Output FIFO, never full because acceptance is limited to its depth
  wire [OUT_W-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_in_ready;
  wire [OCCUPANCY_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ak_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(CAPACITY)
  ) u_out (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_in_valid(valid_s3),
      .ak_in_ready(fifo_in_ready),
      .ak_in_data({zone_code_s3, entry_s3, clu_s3, clu_valid_s3, side_s3}),
      .ak_out_valid(ak_xlt_valid),
      .ak_out_ready(ak_xlt_ready),
      .ak_out_data(out_data),
      .ak_count(fifo_count)
  );

  assign ak_xlt_zone = out_data[OUT_ZONE_LSB+:AK_ZONE_W];
  assign ak_xlt_entry = out_data[OUT_ENTRY_LSB+:ENTRY_W];
  assign ak_xlt_clu = out_data[OUT_CLU_LSB+:AK_CLU_W];
  assign ak_xlt_clu_valid = out_data[OUT_CLU_BIT];
  assign ak_xlt_tok_valid = out_data[OUT_SIDE_LSB+SIDE_TOK_BIT];
  assign ak_xlt_tok = out_data[OUT_SIDE_LSB+SIDE_TOK_LSB+:AK_TOK_W];
  assign ak_xlt_prog_valid = out_data[OUT_SIDE_LSB+SIDE_PROG_BIT];
  assign ak_xlt_prog_cn = out_data[OUT_SIDE_LSB+SIDE_PROG_CN_LSB+:AK_CN_W];
  assign ak_xlt_tick_valid = out_data[OUT_SIDE_LSB+SIDE_TICK_BIT];
  assign ak_xlt_tick_cn = out_data[OUT_SIDE_LSB+SIDE_TICK_CN_LSB+:AK_CN_W];
  assign ak_xlt_tick_mask = out_data[OUT_SIDE_LSB+SIDE_TICK_MASK_LSB+:AK_LINKS];
  assign ak_xlt_tick_restart = out_data[OUT_SIDE_LSB+SIDE_RESTART_BIT];

  // Accept only what the FIFO can hold
  wire pop = ak_xlt_valid && ak_xlt_ready;
  wire [OCCUPANCY_W-1:0] occupancy_next = occupancy + (accept ? OCCUPANCY_ONE : {OCCUPANCY_W{1'b0}})
      - (pop ? OCCUPANCY_ONE : {OCCUPANCY_W{1'b0}});

  // Drop ready for one cycle when a waiting read meets a lookup and a cluster is accepted behind
  // it. Without a cluster accepted now the next cycle has no lookup and the read goes then. Within
  // READ_GAP cycles of the last dropped cycle the read waits for a free cycle instead.
  wire read_slot = table_wait && table_read && lookup_s1 && accept && ak_mrg_clu_valid &&
      (read_gap == {GAP_W{1'b0}});

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      occupancy <= {OCCUPANCY_W{1'b0}};
      ak_mrg_ready <= 1'b0;
      hold_seen <= 1'b0;
      read_gap <= {GAP_W{1'b0}};
    end else begin
      occupancy <= occupancy_next;
      ak_mrg_ready <= (occupancy_next < OCCUPANCY_LIMIT) && !read_slot;
      hold_seen <= ak_resync_hold;
      if (read_slot) read_gap <= GAP_LOAD;
      else if (read_gap != {GAP_W{1'b0}}) read_gap <= read_gap - 1'b1;
    end
  end

  // Count the held beats that carry a cluster or a token
  // Beats with only a tick or progress are left out. The strobes go on sending them during a
  // resync, so at short strobe periods the unit would never be idle.
  wire work_in = accept && (ak_mrg_clu_valid || ak_mrg_tok_valid);
  wire work_out = pop && (ak_xlt_clu_valid || ak_xlt_tok_valid);
  reg [OCCUPANCY_W-1:0] work_count;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      work_count <= {OCCUPANCY_W{1'b0}};
    end else if (work_in != work_out) begin
      work_count <= work_in ? work_count + OCCUPANCY_ONE : work_count - OCCUPANCY_ONE;
    end
  end

  // Idle once the hold is seen and no cluster or token is held
  assign ak_xlt_idle = hold_seen && (work_count == {OCCUPANCY_W{1'b0}});

endmodule
