// Noisy-pixel mask banks
module ak_mon_mask (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_cfg_scrub_enable,
    ak_cfg_scrub_interval,
    ak_mask_req,
    ak_mask_addr,
    ak_mask_gnt,
    ak_mask_rvalid,
    ak_mask_rdata,
    ak_mask_corr,
    ak_mask_unc,
    ak_mask_flush,
    ak_tbl_req,
    ak_tbl_we,
    ak_tbl_sel,
    ak_tbl_idx,
    ak_tbl_wdata,
    ak_tbl_ack,
    ak_tbl_rdata,
    ak_tbl_corr,
    ak_tbl_unc,
    ak_mask_ready,
    ak_mask_corr_evt,
    ak_mask_unc_evt,
    ak_mask_log_valid,
    ak_mask_log
);

  // Keep the shared definitions that this unit does not use quiet
  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  `include "ak_front_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PORTS = AK_LINKS;
  localparam integer ADDR_W = AK_BANK_W + AK_MASK_ADDR_W;
  localparam integer DATA_W = 64;
  localparam integer QUEUE_COUNT_W = $clog2(AK_MASK_CREDITS + 1);
  localparam integer LOG_W = 38;
  localparam integer TBL_SEL_W = 3;
  localparam integer TBL_IDX_W = 24;
  localparam [TBL_SEL_W-1:0] TABLE_MASK = 3'd2;
  localparam [AK_MASK_ADDR_W-1:0] LAST_WORD = {AK_MASK_ADDR_W{1'b1}};
  localparam [AK_CAUSE_W-1:0] CAUSE_CORR = AK_FLAG_ECC_CORR[AK_CAUSE_W-1:0];
  localparam [AK_CAUSE_W-1:0] CAUSE_UNC = AK_FLAG_ECC_UNC[AK_CAUSE_W-1:0];

  // Requester of a bank access
  localparam [1:0] SRC_LOOKUP = 2'd0;
  localparam [1:0] SRC_TABLE = 2'd1;
  localparam [1:0] SRC_SCRUB = 2'd2;

  // Table access states
  localparam [1:0] TBL_IDLE = 2'd0;
  localparam [1:0] TBL_ISSUE = 2'd1;
  localparam [1:0] TBL_READ = 2'd2;
  localparam [1:0] TBL_ACK = 2'd3;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire ak_cfg_scrub_enable;
  input wire [15:0] ak_cfg_scrub_interval;
  input wire [PORTS-1:0] ak_mask_req;
  input wire [PORTS*ADDR_W-1:0] ak_mask_addr;
  output reg [PORTS-1:0] ak_mask_gnt;
  output wire [PORTS-1:0] ak_mask_rvalid;
  output wire [PORTS*DATA_W-1:0] ak_mask_rdata;
  output wire [PORTS-1:0] ak_mask_corr;
  output wire [PORTS-1:0] ak_mask_unc;
  output reg ak_mask_flush;
  input wire ak_tbl_req;
  input wire ak_tbl_we;
  input wire [TBL_SEL_W-1:0] ak_tbl_sel;
  input wire [TBL_IDX_W-1:0] ak_tbl_idx;
  input wire [DATA_W-1:0] ak_tbl_wdata;
  output wire ak_tbl_ack;
  output reg [DATA_W-1:0] ak_tbl_rdata;
  output reg ak_tbl_corr;
  output reg ak_tbl_unc;
  output wire ak_mask_ready;
  output wire [AK_BANKS-1:0] ak_mask_corr_evt;
  output wire [AK_BANKS-1:0] ak_mask_unc_evt;
  output reg ak_mask_log_valid;
  output reg [LOG_W-1:0] ak_mask_log;

  reg ready_q;
  reg [AK_MASK_ADDR_W-1:0] sweep_addr_q;

  reg [1:0] tbl_state_q;
  reg tbl_we_q;
  reg [AK_BANK_W-1:0] tbl_bank_q;
  reg [AK_MASK_ADDR_W-1:0] tbl_word_q;
  reg [DATA_W-1:0] tbl_wdata_q;

  wire [AK_BANKS-1:0] bank_write_go;

  // Bank writes and scrub accesses, for the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AK_BANKS-1:0] bank_write;
  wire [AK_BANKS-1:0] bank_table_write;
  wire [AK_BANKS-1:0] bank_scrub_go;
  wire [AK_BANKS-1:0] bank_scrub_write;
  wire [AK_BANKS*AK_MASK_ADDR_W-1:0] bank_scrub_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AK_BANKS-1:0] bank_table_read;
  wire [AK_BANKS*PORTS-1:0] bank_gnt;
  wire [AK_BANKS*PORTS-1:0] bank_rvalid;
  wire [AK_BANKS*DATA_W-1:0] bank_rdata;
  wire [AK_BANKS-1:0] bank_corr;
  wire [AK_BANKS-1:0] bank_unc;
  wire [AK_BANKS*AK_MASK_ADDR_W-1:0] bank_addr;
  wire [AK_BANKS-1:0] bank_read_valid;

  // Port registers, port queues and the request each port offers the banks
  reg [PORTS-1:0] in_req_q;
  reg [PORTS*ADDR_W-1:0] in_addr_q;
  wire [PORTS-1:0] queue_valid;
  wire [PORTS*ADDR_W-1:0] queue_addr;
  wire [PORTS-1:0] queue_take;
  wire [PORTS-1:0] head_valid;
  wire [PORTS*ADDR_W-1:0] head_addr;

  assign ak_mask_ready = ready_q;
  assign ak_tbl_ack = (tbl_state_q == TBL_ACK);

  // Sweep every word to zero after reset
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ready_q <= 1'b0;
      sweep_addr_q <= {AK_MASK_ADDR_W{1'b0}};
    end else if (!ready_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == LAST_WORD) begin
        ready_q <= 1'b1;
      end
    end
  end

  // Run one table access at a time
  wire tbl_start = ak_tbl_req && (ak_tbl_sel == TABLE_MASK) && ready_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      tbl_state_q <= TBL_IDLE;
      tbl_we_q <= 1'b0;
      tbl_bank_q <= {AK_BANK_W{1'b0}};
      tbl_word_q <= {AK_MASK_ADDR_W{1'b0}};
      tbl_wdata_q <= {DATA_W{1'b0}};
      ak_tbl_rdata <= {DATA_W{1'b0}};
      ak_tbl_corr <= 1'b0;
      ak_tbl_unc <= 1'b0;
    end else begin
      case (tbl_state_q)
        TBL_IDLE: begin
          if (tbl_start && (ak_tbl_idx[TBL_IDX_W-1:ADDR_W] != {(TBL_IDX_W - ADDR_W) {1'b0}})) begin
            // Answer an index beyond the table with zero and touch nothing
            tbl_state_q  <= TBL_ACK;
            ak_tbl_rdata <= {DATA_W{1'b0}};
            ak_tbl_corr  <= 1'b0;
            ak_tbl_unc   <= 1'b0;
          end else if (tbl_start) begin
            tbl_state_q <= TBL_ISSUE;
            tbl_we_q <= ak_tbl_we;
            tbl_bank_q <= ak_tbl_idx[8:7];
            tbl_word_q <= {ak_tbl_idx[12:9], ak_tbl_idx[6:0]};
            tbl_wdata_q <= ak_tbl_wdata;
          end
        end
        TBL_ISSUE: begin
          tbl_state_q <= tbl_we_q ? TBL_ACK : TBL_READ;
        end
        TBL_READ: begin
          if (bank_table_read[tbl_bank_q]) begin
            tbl_state_q  <= TBL_ACK;
            ak_tbl_rdata <= bank_rdata[tbl_bank_q*DATA_W+:DATA_W];
            ak_tbl_corr  <= bank_corr[tbl_bank_q];
            ak_tbl_unc   <= bank_unc[tbl_bank_q];
          end
        end
        default: begin
          tbl_state_q <= TBL_IDLE;
        end
      endcase
    end
  end

  // Register every request before any decode. The port leaves half the period, too little
  // for the bank arbiters and the queue writes behind them.
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      in_req_q  <= {PORTS{1'b0}};
      in_addr_q <= {(PORTS * ADDR_W) {1'b0}};
    end else begin
      in_req_q  <= ak_mask_req;
      in_addr_q <= ak_mask_addr;
    end
  end

  // Queue the requests of each port. The clusterizer sends no more than its credits, so a
  // queue never refuses a request. A registered request that finds its queue empty is offered
  // to its bank at once and is queued only when the bank does not take it, so the queue costs a
  // read on a free bank no cycle.
  genvar b;
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : u_queue
      /* verilator lint_off UNUSEDSIGNAL */
      wire room;
      wire [QUEUE_COUNT_W-1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */

      wire pass = in_req_q[p] && !queue_valid[p] && queue_take[p];

      ak_fifo #(
          .WIDTH(ADDR_W),
          .DEPTH(AK_MASK_CREDITS)
      ) u_fifo (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_in_valid(in_req_q[p] && !pass),
          .ak_in_ready(room),
          .ak_in_data(in_addr_q[p*ADDR_W+:ADDR_W]),
          .ak_out_valid(queue_valid[p]),
          .ak_out_ready(queue_take[p] && queue_valid[p]),
          .ak_out_data(queue_addr[p*ADDR_W+:ADDR_W]),
          .ak_count(count)
      );

      assign head_valid[p] = queue_valid[p] || in_req_q[p];
      assign head_addr[p*ADDR_W+:ADDR_W] = queue_valid[p] ? queue_addr[p*ADDR_W+:ADDR_W] :
          in_addr_q[p*ADDR_W+:ADDR_W];
    end
  endgenerate

  // Serve each bank
  generate
    for (b = 0; b < AK_BANKS; b = b + 1) begin : u_bank
      localparam [AK_BANK_W-1:0] BANK = b;

      wire [PORTS-1:0] lookup_req;
      wire [PORTS-1:0] lookup_pick;
      wire [PORTS*AK_MASK_ADDR_W-1:0] lookup_words;
      wire table_go = (tbl_state_q == TBL_ISSUE) && (tbl_bank_q == BANK);
      wire scrub_req;
      wire scrub_we;
      wire [AK_MASK_ADDR_W-1:0] scrub_addr;
      wire [DATA_W-1:0] scrub_wdata;
      wire scrub_corr_evt_unused;
      wire scrub_unc_evt_unused;
      wire [AK_MASK_ADDR_W-1:0] scrub_evt_addr_unused;

      for (p = 0; p < PORTS; p = p + 1) begin : u_port
        wire [ADDR_W-1:0] addr = head_addr[p*ADDR_W+:ADDR_W];
        assign lookup_req[p] = head_valid[p] && ready_q && (addr[ADDR_W-1-:AK_BANK_W] == BANK);
        assign lookup_words[p*AK_MASK_ADDR_W+:AK_MASK_ADDR_W] = addr[AK_MASK_ADDR_W-1:0];
      end

      // Grant the table port, then a lookup, then the scrubber
      wire lookup_any = (lookup_req != {PORTS{1'b0}});
      wire lookup_go = lookup_any && !table_go;
      wire scrub_go = ready_q && scrub_req && !table_go && !lookup_any;

      ak_rr_arb #(
          .N(PORTS)
      ) u_arb (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_req(lookup_req),
          .ak_advance(lookup_go),
          .ak_gnt(lookup_pick)
      );

      wire [PORTS-1:0] lookup_gnt = lookup_go ? lookup_pick : {PORTS{1'b0}};
      assign bank_gnt[b*PORTS+:PORTS] = lookup_gnt;

      reg [AK_MASK_ADDR_W-1:0] lookup_word;
      integer k;

      always @(*) begin
        lookup_word = {AK_MASK_ADDR_W{1'b0}};
        for (k = 0; k < PORTS; k = k + 1) begin
          lookup_word = lookup_word | (lookup_pick[k] ? lookup_words[k*AK_MASK_ADDR_W+:AK_MASK_ADDR_W] :
                                       {AK_MASK_ADDR_W{1'b0}});
        end
      end

      // Encode the write data of the sweep, the table or the scrubber
      wire [DATA_W-1:0] write_data = !ready_q ? {DATA_W{1'b0}} : table_go ? tbl_wdata_q : scrub_wdata;
      wire [AK_ECC_W-1:0] write_code;

      ak_secded_enc u_enc (
          .ak_data(write_data),
          .ak_code(write_code)
      );

      // Drive the RAM with the granted access. Every input of the grant comes from a register of
      // this unit, so the RAM is reached within the cycle and a read costs no stage before it.
      wire access = !ready_q || table_go || lookup_go || scrub_go;
      wire write = !ready_q || (table_go && tbl_we_q) || (!table_go && !lookup_go && scrub_we);
      wire [AK_MASK_ADDR_W-1:0] access_addr = !ready_q ? sweep_addr_q : table_go ? tbl_word_q :
          lookup_go ? lookup_word : scrub_addr;
      wire [AK_ECC_W-1:0] ram_rdata;

      ak_ram_sp #(
          .DEPTH(AK_MASK_BANK_DEPTH),
          .WIDTH(AK_ECC_W)
      ) u_ram (
          .ak_clk(ak_clk),
          .ak_en(access),
          .ak_we(write),
          .ak_addr(access_addr),
          .ak_wdata(write_code),
          .ak_rdata(ram_rdata)
      );

      // Follow the access to the RAM output
      reg access_s1;
      reg write_s1;
      reg [1:0] src_s1;
      reg [PORTS-1:0] port_s1;
      reg [AK_MASK_ADDR_W-1:0] addr_s1;

      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          access_s1 <= 1'b0;
          write_s1 <= 1'b0;
          src_s1 <= SRC_LOOKUP;
          port_s1 <= {PORTS{1'b0}};
          addr_s1 <= {AK_MASK_ADDR_W{1'b0}};
        end else begin
          access_s1 <= access;
          write_s1 <= write;
          src_s1 <= table_go ? SRC_TABLE : lookup_go ? SRC_LOOKUP : SRC_SCRUB;
          port_s1 <= lookup_gnt;
          addr_s1 <= access_addr;
        end
      end

      assign bank_write[b] = access_s1 && write_s1 && ready_q;
      assign bank_write_go[b] = (table_go && tbl_we_q) || (scrub_go && scrub_we);
      assign bank_table_write[b] = table_go && tbl_we_q;
      assign bank_scrub_go[b] = scrub_go;
      assign bank_scrub_write[b] = scrub_we;
      assign bank_scrub_addr[b*AK_MASK_ADDR_W+:AK_MASK_ADDR_W] = scrub_addr;

      // Correct the word
      wire [DATA_W-1:0] fixed_data;
      wire fixed_corr;
      wire fixed_unc;

      ak_secded_dec u_dec (
          .ak_code(ram_rdata),
          .ak_data(fixed_data),
          .ak_corrected(fixed_corr),
          .ak_uncorrectable(fixed_unc)
      );

      reg read_s2;
      reg [1:0] src_s2;
      reg [PORTS-1:0] port_s2;
      reg [AK_MASK_ADDR_W-1:0] addr_s2;
      reg [DATA_W-1:0] data_s2;
      reg corr_s2;
      reg unc_s2;

      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          read_s2 <= 1'b0;
          src_s2  <= SRC_LOOKUP;
          port_s2 <= {PORTS{1'b0}};
          addr_s2 <= {AK_MASK_ADDR_W{1'b0}};
          data_s2 <= {DATA_W{1'b0}};
          corr_s2 <= 1'b0;
          unc_s2  <= 1'b0;
        end else begin
          read_s2 <= access_s1 && !write_s1;
          src_s2  <= src_s1;
          port_s2 <= port_s1;
          addr_s2 <= addr_s1;
          if (access_s1 && !write_s1) begin
            data_s2 <= fixed_data;
            corr_s2 <= fixed_corr;
            unc_s2  <= fixed_unc;
          end
        end
      end

      assign bank_read_valid[b] = read_s2;
      assign bank_rvalid[b*PORTS+:PORTS] = (read_s2 && (src_s2 == SRC_LOOKUP)) ? port_s2 : {PORTS{1'b0}};
      assign bank_table_read[b] = read_s2 && (src_s2 == SRC_TABLE);
      assign bank_rdata[b*DATA_W+:DATA_W] = data_s2;
      assign bank_corr[b] = corr_s2;
      assign bank_unc[b] = unc_s2;
      assign bank_addr[b*AK_MASK_ADDR_W+:AK_MASK_ADDR_W] = addr_s2;
      assign ak_mask_corr_evt[b] = read_s2 && corr_s2;
      assign ak_mask_unc_evt[b] = read_s2 && unc_s2;

      // Scrub the bank on idle cycles
      ak_scrub #(
          .DEPTH (AK_MASK_BANK_DEPTH),
          .ADDR_W(AK_MASK_ADDR_W),
          .DATA_W(DATA_W)
      ) u_scrub (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_enable(ak_cfg_scrub_enable && ready_q),
          .ak_interval(ak_cfg_scrub_interval),
          .ak_scrub_req(scrub_req),
          .ak_scrub_we(scrub_we),
          .ak_scrub_addr(scrub_addr),
          .ak_scrub_wdata(scrub_wdata),
          .ak_scrub_gnt(scrub_go),
          .ak_scrub_rvalid(read_s2 && (src_s2 == SRC_SCRUB)),
          .ak_scrub_rdata(data_s2),
          .ak_scrub_corr(corr_s2),
          .ak_scrub_unc(unc_s2),
          .ak_mem_wr(table_go && tbl_we_q),
          .ak_mem_wr_addr(tbl_word_q),
          .ak_scrub_corr_evt(scrub_corr_evt_unused),
          .ak_scrub_unc_evt(scrub_unc_evt_unused),
          .ak_scrub_evt_addr(scrub_evt_addr_unused)
      );
    end
  endgenerate

  // Return lookups to their ports
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : u_return
      reg take;
      reg rvalid;
      reg [DATA_W-1:0] rdata;
      reg corr;
      reg unc;
      integer i;

      always @(*) begin
        take = 1'b0;
        rvalid = 1'b0;
        rdata = {DATA_W{1'b0}};
        corr = 1'b0;
        unc = 1'b0;
        for (i = 0; i < AK_BANKS; i = i + 1) begin
          take = take | bank_gnt[i*PORTS+p];
          rvalid = rvalid | bank_rvalid[i*PORTS+p];
          rdata = rdata | (bank_rvalid[i*PORTS+p] ? bank_rdata[i*DATA_W+:DATA_W] : {DATA_W{1'b0}});
          corr = corr | (bank_rvalid[i*PORTS+p] && bank_corr[i]);
          unc = unc | (bank_rvalid[i*PORTS+p] && bank_unc[i]);
        end
      end

      assign queue_take[p] = take;
      assign ak_mask_rvalid[p] = rvalid;
      assign ak_mask_rdata[p*DATA_W+:DATA_W] = rdata;
      assign ak_mask_corr[p] = corr;
      assign ak_mask_unc[p] = unc;
    end
  endgenerate

  // Return a credit for every read taken from a port queue
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_mask_gnt <= {PORTS{1'b0}};
    end else begin
      ak_mask_gnt <= queue_take;
    end
  end

  // Flush the clusterizer tags in the cycle after the RAM write, which is the cycle of the
  // table ack, so that an item taken from then on issues a read granted after the write
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_mask_flush <= 1'b0;
    end else begin
      ak_mask_flush <= !ready_q || (bank_write_go != {AK_BANKS{1'b0}});
    end
  end

  // Queue one error-log entry per bank and send them in bank order
  wire [AK_BANKS-1:0] log_pend;
  wire [AK_BANKS*LOG_W-1:0] log_entry;
  wire [AK_BANKS-1:0] log_pick = log_pend & (~log_pend + {{(AK_BANKS - 1) {1'b0}}, 1'b1});
  reg [LOG_W-1:0] log_next;
  integer j;

  always @(*) begin
    log_next = {LOG_W{1'b0}};
    for (j = 0; j < AK_BANKS; j = j + 1) begin
      log_next = log_next | (log_pick[j] ? log_entry[j*LOG_W+:LOG_W] : {LOG_W{1'b0}});
    end
  end

  generate
    for (b = 0; b < AK_BANKS; b = b + 1) begin : u_log
      localparam [AK_BANK_W-1:0] BANK = b;
      wire [AK_MASK_ADDR_W-1:0] word = bank_addr[b*AK_MASK_ADDR_W+:AK_MASK_ADDR_W];
      wire [15:0] index = {3'd0, word[10:7], BANK, word[6:0]};
      wire [AK_CAUSE_W-1:0] cause = bank_unc[b] ? CAUSE_UNC : CAUSE_CORR;
      wire event_now = bank_read_valid[b] && (bank_corr[b] || bank_unc[b]);
      reg pend_q;
      reg [LOG_W-1:0] entry_q;

      // Drop a second entry of a bank while its first still waits
      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          pend_q  <= 1'b0;
          entry_q <= {LOG_W{1'b0}};
        end else if (event_now && (!pend_q || log_pick[b])) begin
          pend_q  <= 1'b1;
          entry_q <= {index, AK_SRC_MON, cause, ak_cn};
        end else if (log_pick[b]) begin
          pend_q <= 1'b0;
        end
      end

      assign log_pend[b] = pend_q;
      assign log_entry[b*LOG_W+:LOG_W] = entry_q;
    end
  endgenerate

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_mask_log_valid <= 1'b0;
      ak_mask_log <= {LOG_W{1'b0}};
    end else begin
      ak_mask_log_valid <= (log_pend != {AK_BANKS{1'b0}});
      ak_mask_log <= log_next;
    end
  end

endmodule
