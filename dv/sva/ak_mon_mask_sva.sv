// Noisy-pixel mask checker
module ak_mon_mask_sva (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [15:0] ak_mask_req,
    input logic [16*13-1:0] ak_mask_addr,
    input logic [15:0] ak_mask_gnt,
    input logic [15:0] ak_mask_rvalid,
    input logic [15:0] in_req_q,
    input logic [15:0] queue_valid,
    input logic [15:0] queue_take,
    input logic [4*16-1:0] bank_gnt,
    input logic ak_tbl_req,
    input logic ak_tbl_ack,
    input logic ak_mask_flush,
    input logic ak_mask_ready,
    input logic [3:0] bank_write,
    input logic [3:0] bank_table_write,
    input logic [3:0] bank_scrub_go,
    input logic [3:0] bank_scrub_write,
    input logic [4*11-1:0] bank_scrub_addr,
    input logic [10:0] tbl_word_q,
    input logic ak_mask_log_valid,
    input logic [37:0] ak_mask_log
);

`include "ak_pdc_defs.vh"
`include "ak_front_defs.vh"

  default clocking @(posedge ak_clk);
  endclocking
  default disable iff (!ak_rst_n);

  // Lookup ports: a request per credit, the credit back from a register, then the answer
  for (genvar p = 0; p < 16; p++) begin : g_port
    int owed;
    always @(posedge ak_clk or negedge ak_rst_n) begin
      if (!ak_rst_n) owed <= 0;
      else owed <= owed + int'(ak_mask_req[p]) - int'(ak_mask_gnt[p]);
    end
    a_within_credits: assert property (owed <= AK_MASK_CREDITS);
    a_gnt_owed: assert property (ak_mask_gnt[p] |-> owed > 0);
    a_gnt_registered: assert property (ak_mask_gnt[p] == $past(queue_take[p]));
    a_take_offered: assert property (queue_take[p] |-> queue_valid[p] || in_req_q[p]);
    a_answer_delay: assert property (ak_mask_gnt[p] |-> ##AK_MASK_ANSWER_DELAY ak_mask_rvalid[p]);
    a_rvalid_granted: assert property (ak_mask_rvalid[p] |-> $past(ak_mask_gnt[p], AK_MASK_ANSWER_DELAY));

    // A queued request is taken within two rounds once the sweep is done
    int waited;
    always @(posedge ak_clk or negedge ak_rst_n) begin
      if (!ak_rst_n) waited <= 0;
      else if (queue_valid[p] && !queue_take[p] && ak_mask_ready) waited <= waited + 1;
      else waited <= 0;
    end
    a_granted_in_time: assert property (waited < 32);
  end

  // Flush in the cycle after every bank write
  a_flush_with_write: assert property ((bank_write != '0) |-> ak_mask_flush);

  // Each bank serves one lookup per cycle
  for (genvar b = 0; b < 4; b++) begin : g_bank
    a_one_grant: assert property ($onehot0(bank_gnt[b*16+:16]));
  end

  // A scrub write-back never follows a table write of its word since the scrub read
  for (genvar b = 0; b < 4; b++) begin : g_scrub
    logic [10:0] read_addr;
    logic rewritten;
    wire [10:0] scrub_addr = bank_scrub_addr[b*11+:11];
    always @(posedge ak_clk or negedge ak_rst_n) begin
      if (!ak_rst_n) begin
        rewritten <= 1'b0;
        read_addr <= '0;
      end else if (bank_scrub_go[b] && !bank_scrub_write[b]) begin
        read_addr <= scrub_addr;
        rewritten <= 1'b0;
      end else if (bank_table_write[b] && tbl_word_q == read_addr) begin
        rewritten <= 1'b1;
      end
    end
    a_no_stale_writeback: assert property (bank_scrub_go[b] && bank_scrub_write[b] |->
                                           scrub_addr == read_addr && !rewritten &&
                                           !(bank_table_write[b] && tbl_word_q == read_addr));
  end

  // Sweep
  a_no_gnt_in_sweep: assert property (!ak_mask_ready |-> queue_take == '0 && ak_mask_gnt == '0);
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
    .in_req_q(in_req_q),
    .queue_valid(queue_valid),
    .queue_take(queue_take),
    .bank_gnt(bank_gnt),
    .ak_tbl_req(ak_tbl_req),
    .ak_tbl_ack(ak_tbl_ack),
    .ak_mask_flush(ak_mask_flush),
    .ak_mask_ready(ak_mask_ready),
    .bank_write(bank_write),
    .bank_table_write(bank_table_write),
    .bank_scrub_go(bank_scrub_go),
    .bank_scrub_write(bank_scrub_write),
    .bank_scrub_addr(bank_scrub_addr),
    .tbl_word_q(tbl_word_q),
    .ak_mask_log_valid(ak_mask_log_valid),
    .ak_mask_log(ak_mask_log)
);
