// Noisy-pixel mask checker
module ak_mon_mask_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [15:0] ak_mask_req,
    input logic [16*13-1:0] ak_mask_addr,
    input logic [15:0] ak_mask_gnt,
    input logic [15:0] ak_mask_rvalid,
    input logic ak_tbl_req,
    input logic ak_tbl_ack,
    input logic ak_mask_ready,
    input logic ak_mask_log_valid,
    input logic [37:0] ak_mask_log
);

`include "ak_pdc_defs.vh"
`include "ak_front_defs.vh"

  default clocking @(posedge ak_clk);
  endclocking
  default disable iff (!ak_rst_n);

  // Lookup ports
  for (genvar p = 0; p < 16; p++) begin : g_port
    a_gnt_needs_req: assert property (ak_mask_gnt[p] |-> ak_mask_req[p]);
    a_req_held: assert property (ak_mask_req[p] && !ak_mask_gnt[p] |=> ak_mask_req[p]);
    a_addr_held: assert property (ak_mask_req[p] && !ak_mask_gnt[p] |=> $stable(ak_mask_addr[p*13+:13]));
    a_read_latency: assert property (ak_mask_gnt[p] |-> ##AK_MASK_READ_LATENCY ak_mask_rvalid[p]);
    a_rvalid_granted: assert property (ak_mask_rvalid[p] |-> $past(ak_mask_gnt[p], AK_MASK_READ_LATENCY));
  end

  // Each bank serves one lookup per cycle
  for (genvar b = 0; b < 4; b++) begin : g_bank
    logic [15:0] granted;
    always_comb begin
      for (int p = 0; p < 16; p++) granted[p] = ak_mask_gnt[p] && ak_mask_addr[p*13+11+:2] == 2'(b);
    end
    a_one_grant: assert property ($onehot0(granted));
  end

  // Sweep
  a_no_gnt_in_sweep: assert property (!ak_mask_ready |-> ak_mask_gnt == '0);
  a_no_ack_in_sweep: assert property (!ak_mask_ready |-> !ak_tbl_ack);
  a_ready_stays: assert property (ak_mask_ready |=> ak_mask_ready);

  int sweep_cycles;
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      sweep_cycles <= 0;
    end else if (!ak_mask_ready) begin
      sweep_cycles <= sweep_cycles + 1;
    end else if ($rose(ak_mask_ready)) begin
      a_sweep_length: assert (sweep_cycles == AK_MASK_BANK_DEPTH)
        else $error("ak_mon_mask_sva: sweep took %0d cycles", sweep_cycles);
    end
  end

  // Table port
  a_ack_needs_req: assert property (ak_tbl_ack |-> ak_tbl_req);
  a_ack_pulse: assert property (ak_tbl_ack |=> !ak_tbl_ack);
  a_tbl_req_held: assert property (ak_tbl_req && !ak_tbl_ack |=> ak_tbl_req);

  // Error log
  a_log_source: assert property (ak_mask_log_valid |-> ak_mask_log[17+:5] == AK_SRC_MON);
  a_log_cause: assert property (ak_mask_log_valid |->
                                ak_mask_log[12+:5] == 5'(AK_FLAG_ECC_CORR) || ak_mask_log[12+:5] == 5'(AK_FLAG_ECC_UNC));

endmodule

bind ak_mon_mask ak_mon_mask_sva u_ak_mon_mask_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_mask_req(ak_mask_req),
    .ak_mask_addr(ak_mask_addr),
    .ak_mask_gnt(ak_mask_gnt),
    .ak_mask_rvalid(ak_mask_rvalid),
    .ak_tbl_req(ak_tbl_req),
    .ak_tbl_ack(ak_tbl_ack),
    .ak_mask_ready(ak_mask_ready),
    .ak_mask_log_valid(ak_mask_log_valid),
    .ak_mask_log(ak_mask_log)
);
