// Chain return checker
module ak_pdc_chain_sva #(
    parameter integer BANKS = 4,
    parameter integer TRAILS = 64
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_ready,
    input logic ak_resync_hold,
    input logic [7:0] ak_cfg_starve,
    input logic [1:0] expiry_state,
    input logic expiry_due,
    input logic commit_valid,
    input logic cmd_valid,
    input logic cmd_quar,
    input logic duty_free,
    input logic head_quar,
    input logic ak_l1_free_valid,
    input logic ak_l1_free_ready,
    input logic splice_fire,
    input logic [1:0] splice_bank,
    input logic [BANKS-1:0] ak_fl_req,
    input logic [BANKS-1:0] ak_fl_we,
    input logic [BANKS-1:0] ak_fl_gnt,
    input logic trailer_push,
    input logic ak_ro_tvalid,
    input logic ak_ro_tready,
    input logic ak_ro_tlast,
    input logic ecc_report
);

  localparam logic [1:0] FROM_NONE = 2'd0;
  localparam logic [1:0] FROM_DUE = 2'd1;
  localparam logic [1:0] FROM_TRAILER = 2'd2;

  // Bounds of the reference in force this cycle
  wire [31:0] due_bound = 44 + 4 * int'(ak_cfg_starve);
  wire [31:0] handed_bound = 2 * int'(ak_cfg_starve) + 3;

  // Count cycles and trailers, pushed into the readout FIFO and transferred
  longint unsigned now;
  int unsigned trail_pushed;
  int unsigned trail_sent;
  longint unsigned sent_at[TRAILS];
  wire trail_take = ak_ro_tvalid && ak_ro_tready && ak_ro_tlast;

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      now <= 0;
      trail_pushed <= 0;
      trail_sent <= 0;
    end else begin
      now <= now + 1;
      trail_pushed <= trail_pushed + int'(trailer_push);
      if (trail_take) begin
        sent_at[trail_sent%TRAILS] <= now;
        trail_sent <= trail_sent + 1;
      end
    end
  end

  // Follow each chain from the expiry engine's due edge, or from its event's trailer, through
  // the free command to the grant of its splice write. The free command register holds one
  // command, and each bank holds one splice write.
  wire quiet = !ak_ready || ak_resync_hold;
  wire due_idle = expiry_state == 2'd0 && !expiry_due;
  wire free_take = ak_l1_free_valid && ak_l1_free_ready;
  wire [BANKS-1:0] splice_grant = ak_fl_req & ak_fl_we & ak_fl_gnt;

  longint unsigned due_at;
  logic [1:0] cmd_from;
  longint unsigned cmd_due_at;
  int unsigned cmd_trailer;
  logic [1:0] bank_from[BANKS];
  longint unsigned bank_due_at[BANKS];
  int unsigned bank_trailer[BANKS];
  logic ecc_seen;
  int unsigned returns_due;
  int unsigned returns_handed;
  int unsigned worst_due;
  int worst_handed;
  logic late_due;
  logic late_handed;
  longint unsigned late_took;

  // Cycles since the transfer of the trailer that a bank's splice waits for, zero before it
  function automatic longint unsigned since_trailer(int b);
    return trail_sent > bank_trailer[b] ? now - sent_at[bank_trailer[b]%TRAILS] : 0;
  endfunction

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      due_at <= 0;
      cmd_from <= FROM_NONE;
      for (int b = 0; b < BANKS; b++) bank_from[b] <= FROM_NONE;
      ecc_seen <= 1'b0;
      returns_due <= 0;
      returns_handed <= 0;
      worst_due <= 0;
      worst_handed <= 0;
      late_due <= 1'b0;
      late_handed <= 1'b0;
      late_took <= 0;
    end else begin
      late_due <= 1'b0;
      late_handed <= 1'b0;
      if (ecc_report) ecc_seen <= 1'b1;

      // Restart the due clock at every pass and while nothing is due
      if (commit_valid || due_idle || quiet) due_at <= now + 1;

      // Load the free command
      if (quiet) begin
        cmd_from <= FROM_NONE;
      end else if (commit_valid && cmd_valid) begin
        cmd_from <= cmd_quar ? FROM_NONE : FROM_DUE;
        cmd_due_at <= due_at;
      end else if (duty_free) begin
        cmd_from <= head_quar ? FROM_NONE : FROM_TRAILER;
        cmd_trailer <= trail_pushed;
      end else if (free_take) begin
        cmd_from <= FROM_NONE;
      end

      // Hand a taken command to the bank of its splice write, and check it at the grant
      for (int b = 0; b < BANKS; b++) begin
        if (quiet) begin
          bank_from[b] <= FROM_NONE;
        end else begin
          if (splice_grant[b] && bank_from[b] == FROM_DUE) begin
            returns_due <= returns_due + 1;
            if (now - bank_due_at[b] > worst_due) worst_due <= int'(now - bank_due_at[b]);
            if (now - bank_due_at[b] > due_bound) begin
              late_due <= 1'b1;
              late_took <= now - bank_due_at[b];
            end
          end
          if (splice_grant[b] && bank_from[b] == FROM_TRAILER) begin
            returns_handed <= returns_handed + 1;
            if (trail_sent > bank_trailer[b] || (trail_take && trail_sent == bank_trailer[b])) begin
              if (int'(since_trailer(b)) > worst_handed) worst_handed <= int'(since_trailer(b));
              if (since_trailer(b) > handed_bound) begin
                late_handed <= 1'b1;
                late_took <= since_trailer(b);
              end
            end
          end
          if (splice_grant[b]) bank_from[b] <= FROM_NONE;
          if (splice_fire && splice_bank == 2'(b) && free_take) begin
            bank_from[b] <= ecc_seen ? FROM_NONE : cmd_from;
            bank_due_at[b] <= cmd_due_at;
            bank_trailer[b] <= cmd_trailer;
          end
        end
      end
    end
  end

  a_due_return :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !late_due)
  else $error("ak_pdc: expired chain in a free list %0d cycles after its due edge, bound %0d", late_took, due_bound);

  a_handed_return :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !late_handed)
  else $error("ak_pdc: handed-over chain in a free list %0d cycles after its trailer, bound %0d", late_took,
              handed_bound);

  final begin
    $display("[ak_pdc_chain_sva] %0d expired chains returned, worst %0d cycles after the due edge", returns_due,
             worst_due);
    $display("[ak_pdc_chain_sva] %0d handed-over chains returned, worst %0d cycles after the trailer",
             returns_handed, worst_handed);
    if (ecc_seen) $display("[ak_pdc_chain_sva] chains freed after the first ECC report were not checked");
  end

endmodule

bind ak_pdc ak_pdc_chain_sva u_ak_pdc_chain_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_core_rst_n),
    .ak_ready(ak_ready),
    .ak_resync_hold(ak_resync_hold),
    .ak_cfg_starve(ak_cfg_starve),
    .expiry_state(u_l1.u_expiry.state_q),
    .expiry_due(u_l1.u_expiry.due),
    .commit_valid(u_l1.commit_valid),
    .cmd_valid(u_l1.cmd_valid),
    .cmd_quar(u_l1.cmd_quar),
    .duty_free(u_l1.duty_free),
    .head_quar(u_l1.head_quar),
    .ak_l1_free_valid(ak_l1_free_valid),
    .ak_l1_free_ready(ak_l1_free_ready),
    .splice_fire(u_wr.u_free.splice_fire),
    .splice_bank(u_wr.u_free.splice_bank),
    .ak_fl_req(ak_fl_req),
    .ak_fl_we(ak_fl_we),
    .ak_fl_gnt(ak_fl_gnt),
    .trailer_push(u_l1.u_reader.p_valid_q && u_l1.u_reader.p_kind_q == 2'd2),
    .ak_ro_tvalid(ak_ro_tvalid_o),
    .ak_ro_tready(ak_ro_tready_i),
    .ak_ro_tlast(ak_ro_tlast_o),
    .ecc_report(ak_sto_ecc_corr || ak_sto_ecc_unc || (|ak_wr_ecc_corr) || (|ak_wr_ecc_unc) || ak_l1_ecc_corr
        || ak_l1_ecc_unc)
);
