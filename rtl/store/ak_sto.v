// Event store
module ak_sto (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_cfg_starve,
    ak_cfg_scrub_enable,
    ak_cfg_scrub_interval,
    ak_zrd_req,
    ak_zrd_we,
    ak_zrd_addr,
    ak_zrd_wdata,
    ak_zrd_gnt,
    ak_zrd_rvalid,
    ak_zrd_rdata,
    ak_zrd_corr,
    ak_zrd_unc,
    ak_wrq_req,
    ak_wrq_we,
    ak_wrq_addr,
    ak_wrq_wdata,
    ak_wrq_gnt,
    ak_wrq_rvalid,
    ak_wrq_rdata,
    ak_wrq_corr,
    ak_wrq_unc,
    ak_fl_req,
    ak_fl_we,
    ak_fl_addr,
    ak_fl_wdata,
    ak_fl_gnt,
    ak_fl_rvalid,
    ak_fl_rdata,
    ak_fl_corr,
    ak_fl_unc,
    ak_l1_req,
    ak_l1_we,
    ak_l1_addr,
    ak_l1_wdata,
    ak_l1_gnt,
    ak_l1_rvalid,
    ak_l1_rdata,
    ak_l1_corr,
    ak_l1_unc,
    ak_sto_ecc_corr,
    ak_sto_ecc_unc,
    ak_sto_log_valid,
    ak_sto_log
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Total pages, which is also the depth of each bank in words
  parameter integer PAGES = AK_PAGES;

  localparam integer ADDR_W = $clog2(PAGES);
  localparam integer PORTS = 4;
  localparam integer REQS = PORTS + 1;
  localparam integer PORT_ZRD = 0;
  localparam integer PORT_WRQ = 1;
  localparam integer PORT_FL = 2;
  localparam integer PORT_L1 = 3;
  localparam integer PORT_SCRUB = 4;
  localparam integer STARVE_W = 8;
  localparam integer INTERVAL_W = 16;
  localparam integer DETAIL_W = 16;
  localparam integer LOG_W = DETAIL_W + AK_SRC_W + AK_CAUSE_W + AK_CN_W;
  localparam [AK_CAUSE_W-1:0] CAUSE_CORR = AK_FLAG_ECC_CORR[AK_CAUSE_W-1:0];
  localparam [AK_CAUSE_W-1:0] CAUSE_UNC = AK_FLAG_ECC_UNC[AK_CAUSE_W-1:0];

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [AK_CN_W-1:0] ak_cn;
  input wire [STARVE_W-1:0] ak_cfg_starve;
  input wire ak_cfg_scrub_enable;
  input wire [INTERVAL_W-1:0] ak_cfg_scrub_interval;
  input wire [AK_BANKS-1:0] ak_zrd_req;
  input wire [AK_BANKS-1:0] ak_zrd_we;
  input wire [AK_BANKS*ADDR_W-1:0] ak_zrd_addr;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_zrd_wdata;
  output wire [AK_BANKS-1:0] ak_zrd_gnt;
  output wire [AK_BANKS-1:0] ak_zrd_rvalid;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_zrd_rdata;
  output wire [AK_BANKS-1:0] ak_zrd_corr;
  output wire [AK_BANKS-1:0] ak_zrd_unc;
  input wire [AK_BANKS-1:0] ak_wrq_req;
  input wire [AK_BANKS-1:0] ak_wrq_we;
  input wire [AK_BANKS*ADDR_W-1:0] ak_wrq_addr;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_wrq_wdata;
  output wire [AK_BANKS-1:0] ak_wrq_gnt;
  output wire [AK_BANKS-1:0] ak_wrq_rvalid;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_wrq_rdata;
  output wire [AK_BANKS-1:0] ak_wrq_corr;
  output wire [AK_BANKS-1:0] ak_wrq_unc;
  input wire [AK_BANKS-1:0] ak_fl_req;
  input wire [AK_BANKS-1:0] ak_fl_we;
  input wire [AK_BANKS*ADDR_W-1:0] ak_fl_addr;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_fl_wdata;
  output wire [AK_BANKS-1:0] ak_fl_gnt;
  output wire [AK_BANKS-1:0] ak_fl_rvalid;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_fl_rdata;
  output wire [AK_BANKS-1:0] ak_fl_corr;
  output wire [AK_BANKS-1:0] ak_fl_unc;
  input wire [AK_BANKS-1:0] ak_l1_req;
  input wire [AK_BANKS-1:0] ak_l1_we;
  input wire [AK_BANKS*ADDR_W-1:0] ak_l1_addr;
  input wire [AK_BANKS*AK_REC_W-1:0] ak_l1_wdata;
  output wire [AK_BANKS-1:0] ak_l1_gnt;
  output wire [AK_BANKS-1:0] ak_l1_rvalid;
  output wire [AK_BANKS*AK_REC_W-1:0] ak_l1_rdata;
  output wire [AK_BANKS-1:0] ak_l1_corr;
  output wire [AK_BANKS-1:0] ak_l1_unc;
  output reg ak_sto_ecc_corr;
  output reg ak_sto_ecc_unc;
  output reg ak_sto_log_valid;
  output reg [LOG_W-1:0] ak_sto_log;

  // Scrub results per bank
  wire [AK_BANKS-1:0] scrub_corr_evt;
  wire [AK_BANKS-1:0] scrub_unc_evt;
  wire [AK_BANKS*ADDR_W-1:0] scrub_evt_addr;

  genvar b;
  generate
    for (b = 0; b < AK_BANKS; b = b + 1) begin : u_bank
      wire scrub_req;
      wire scrub_we;
      wire [ADDR_W-1:0] scrub_addr;
      wire [AK_REC_W-1:0] scrub_wdata;
      wire [REQS-1:0] req;
      wire [REQS-1:0] gnt;
      wire [REQS-1:0] we;
      wire access;
      wire write;
      wire [ADDR_W-1:0] addr;
      wire [AK_REC_W-1:0] wdata;
      wire [AK_ECC_W-1:0] code;
      wire [AK_ECC_W-1:0] raw;
      wire [AK_REC_W-1:0] dec_data;
      wire dec_corr;
      wire dec_unc;
      reg access_s1_q;
      reg write_s1_q;
      reg [ADDR_W-1:0] addr_s1_q;
      reg [AK_REC_W-1:0] wdata_s1_q;
      reg [REQS-1:0] rd_s1_q;
      reg [REQS-1:0] rd_s2_q;
      reg [REQS-1:0] rd_s3_q;
      reg [AK_REC_W-1:0] data_s3_q;
      reg corr_s3_q;
      reg unc_s3_q;
      reg port_wr_q;

      // Arbitrate
      assign req = {scrub_req, ak_l1_req[b], ak_fl_req[b], ak_wrq_req[b], ak_zrd_req[b]};
      assign we  = {scrub_we, ak_l1_we[b], ak_fl_we[b], ak_wrq_we[b], ak_zrd_we[b]};

      ak_sto_arb u_arb (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_cfg_starve(ak_cfg_starve),
          .ak_req(req),
          .ak_gnt(gnt)
      );

      // Select the granted access
      assign access = |gnt;
      assign write = |(gnt & we);
      assign addr = ({ADDR_W{gnt[PORT_ZRD]}} & ak_zrd_addr[b*ADDR_W+:ADDR_W])
          | ({ADDR_W{gnt[PORT_WRQ]}} & ak_wrq_addr[b*ADDR_W+:ADDR_W])
          | ({ADDR_W{gnt[PORT_FL]}} & ak_fl_addr[b*ADDR_W+:ADDR_W])
          | ({ADDR_W{gnt[PORT_L1]}} & ak_l1_addr[b*ADDR_W+:ADDR_W])
          | ({ADDR_W{gnt[PORT_SCRUB]}} & scrub_addr);
      assign wdata = ({AK_REC_W{gnt[PORT_ZRD]}} & ak_zrd_wdata[b*AK_REC_W+:AK_REC_W])
          | ({AK_REC_W{gnt[PORT_WRQ]}} & ak_wrq_wdata[b*AK_REC_W+:AK_REC_W])
          | ({AK_REC_W{gnt[PORT_FL]}} & ak_fl_wdata[b*AK_REC_W+:AK_REC_W])
          | ({AK_REC_W{gnt[PORT_L1]}} & ak_l1_wdata[b*AK_REC_W+:AK_REC_W])
          | ({AK_REC_W{gnt[PORT_SCRUB]}} & scrub_wdata);

      // Access the bank in the cycle after the grant
      // A requester's write data then meets only the source mux before a
      // register, and the encoder and the wire to the macros get a full period.
      // Every access moves by the same cycle, so reads and writes keep their order.
      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          access_s1_q <= 1'b0;
          write_s1_q  <= 1'b0;
        end else begin
          access_s1_q <= access;
          write_s1_q  <= write;
        end
      end

      always @(posedge ak_clk) begin
        addr_s1_q <= addr;
        if (write) wdata_s1_q <= wdata;
      end

      // Encode and access the bank
      ak_secded_enc u_enc (
          .ak_data(wdata_s1_q),
          .ak_code(code)
      );

      ak_ram_sp #(
          .DEPTH(PAGES),
          .WIDTH(AK_ECC_W)
      ) u_ram (
          .ak_clk(ak_clk),
          .ak_en(access_s1_q),
          .ak_we(write_s1_q),
          .ak_addr(addr_s1_q),
          .ak_wdata(code),
          .ak_rdata(raw)
      );

      // Decode and return reads three cycles after the grant
      ak_secded_dec u_dec (
          .ak_code(raw),
          .ak_data(dec_data),
          .ak_corrected(dec_corr),
          .ak_uncorrectable(dec_unc)
      );

      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          rd_s1_q   <= {REQS{1'b0}};
          rd_s2_q   <= {REQS{1'b0}};
          rd_s3_q   <= {REQS{1'b0}};
          port_wr_q <= 1'b0;
        end else begin
          rd_s1_q   <= write ? {REQS{1'b0}} : gnt;
          rd_s2_q   <= rd_s1_q;
          rd_s3_q   <= rd_s2_q;
          port_wr_q <= write && !gnt[PORT_SCRUB];
        end
      end

      always @(posedge ak_clk) begin
        if (rd_s2_q != {REQS{1'b0}}) begin
          data_s3_q <= dec_data;
          corr_s3_q <= dec_corr;
          unc_s3_q  <= dec_unc;
        end
      end

      // Scrub on idle cycles
      ak_scrub #(
          .DEPTH (PAGES),
          .ADDR_W(ADDR_W),
          .DATA_W(AK_REC_W)
      ) u_scrub (
          .ak_clk(ak_clk),
          .ak_rst_n(ak_rst_n),
          .ak_enable(ak_cfg_scrub_enable),
          .ak_interval(ak_cfg_scrub_interval),
          .ak_scrub_req(scrub_req),
          .ak_scrub_we(scrub_we),
          .ak_scrub_addr(scrub_addr),
          .ak_scrub_wdata(scrub_wdata),
          .ak_scrub_gnt(gnt[PORT_SCRUB]),
          .ak_scrub_rvalid(rd_s3_q[PORT_SCRUB]),
          .ak_scrub_rdata(data_s3_q),
          .ak_scrub_corr(corr_s3_q),
          .ak_scrub_unc(unc_s3_q),
          .ak_mem_wr(port_wr_q),
          .ak_mem_wr_addr(addr_s1_q),
          .ak_scrub_corr_evt(scrub_corr_evt[b]),
          .ak_scrub_unc_evt(scrub_unc_evt[b]),
          .ak_scrub_evt_addr(scrub_evt_addr[b*ADDR_W+:ADDR_W])
      );

      // Return reads to the ports
      assign ak_zrd_gnt[b] = gnt[PORT_ZRD];
      assign ak_wrq_gnt[b] = gnt[PORT_WRQ];
      assign ak_fl_gnt[b] = gnt[PORT_FL];
      assign ak_l1_gnt[b] = gnt[PORT_L1];
      assign ak_zrd_rvalid[b] = rd_s3_q[PORT_ZRD];
      assign ak_wrq_rvalid[b] = rd_s3_q[PORT_WRQ];
      assign ak_fl_rvalid[b] = rd_s3_q[PORT_FL];
      assign ak_l1_rvalid[b] = rd_s3_q[PORT_L1];
      assign ak_zrd_rdata[b*AK_REC_W+:AK_REC_W] = data_s3_q;
      assign ak_wrq_rdata[b*AK_REC_W+:AK_REC_W] = data_s3_q;
      assign ak_fl_rdata[b*AK_REC_W+:AK_REC_W] = data_s3_q;
      assign ak_l1_rdata[b*AK_REC_W+:AK_REC_W] = data_s3_q;
      assign ak_zrd_corr[b] = rd_s3_q[PORT_ZRD] && corr_s3_q;
      assign ak_wrq_corr[b] = rd_s3_q[PORT_WRQ] && corr_s3_q;
      assign ak_fl_corr[b] = rd_s3_q[PORT_FL] && corr_s3_q;
      assign ak_l1_corr[b] = rd_s3_q[PORT_L1] && corr_s3_q;
      assign ak_zrd_unc[b] = rd_s3_q[PORT_ZRD] && unc_s3_q;
      assign ak_wrq_unc[b] = rd_s3_q[PORT_WRQ] && unc_s3_q;
      assign ak_fl_unc[b] = rd_s3_q[PORT_FL] && unc_s3_q;
      assign ak_l1_unc[b] = rd_s3_q[PORT_L1] && unc_s3_q;
    end
  endgenerate

  // Scrub results, one log entry per cycle
  reg [AK_BANKS-1:0] pend_q;
  reg [AK_BANKS-1:0] pend_unc_q;
  reg [AK_BANKS*ADDR_W-1:0] pend_addr_q;

  wire [AK_BANKS-1:0] scrub_evt = scrub_corr_evt | scrub_unc_evt;
  wire [AK_BANKS-1:0] pend_sel = pend_q & (~pend_q + {{(AK_BANKS - 1) {1'b0}}, 1'b1});
  reg [AK_BANK_W-1:0] sel_bank;
  reg sel_unc;
  reg [ADDR_W-1:0] sel_addr;
  integer i;

  always @(*) begin
    sel_bank = {AK_BANK_W{1'b0}};
    sel_unc  = 1'b0;
    sel_addr = {ADDR_W{1'b0}};
    for (i = 0; i < AK_BANKS; i = i + 1) begin
      if (pend_sel[i]) begin
        sel_bank = i[AK_BANK_W-1:0];
        sel_unc  = pend_unc_q[i];
        sel_addr = pend_addr_q[i*ADDR_W+:ADDR_W];
      end
    end
  end

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      pend_q <= {AK_BANKS{1'b0}};
      ak_sto_ecc_corr <= 1'b0;
      ak_sto_ecc_unc <= 1'b0;
      ak_sto_log_valid <= 1'b0;
      ak_sto_log <= {LOG_W{1'b0}};
    end else begin
      pend_q <= (pend_q & ~pend_sel) | scrub_evt;
      ak_sto_ecc_corr <= (pend_q != {AK_BANKS{1'b0}}) && !sel_unc;
      ak_sto_ecc_unc <= (pend_q != {AK_BANKS{1'b0}}) && sel_unc;
      ak_sto_log_valid <= pend_q != {AK_BANKS{1'b0}};
      if (pend_q != {AK_BANKS{1'b0}}) begin
        ak_sto_log <= {
          {(DETAIL_W - AK_BANK_W - ADDR_W) {1'b0}},
          sel_bank,
          sel_addr,
          AK_SRC_STO,
          sel_unc ? CAUSE_UNC : CAUSE_CORR,
          ak_cn
        };
      end
    end
  end

  always @(posedge ak_clk) begin
    for (i = 0; i < AK_BANKS; i = i + 1) begin
      if (scrub_evt[i]) begin
        pend_unc_q[i] <= scrub_unc_evt[i];
        pend_addr_q[i*ADDR_W+:ADDR_W] <= scrub_evt_addr[i*ADDR_W+:ADDR_W];
      end
    end
  end

endmodule
