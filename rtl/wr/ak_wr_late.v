// Late crossing set
module ak_wr_late (
    ak_clk,
    ak_rst_n,
    ak_cn,
    ak_rebuild,
    ak_idle,
    ak_in_valid,
    ak_in_ready,
    ak_in_cn,
    ak_out_valid,
    ak_out_ready,
    ak_out_cn
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer CN_W = AK_CN_W;
  parameter integer ENTRIES = AK_LATE_ENTRIES;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [CN_W-1:0] ak_cn;
  input wire ak_rebuild;
  output wire ak_idle;
  input wire ak_in_valid;
  output wire ak_in_ready;
  input wire [CN_W-1:0] ak_in_cn;
  output wire ak_out_valid;
  input wire ak_out_ready;
  output reg [CN_W-1:0] ak_out_cn;

  integer i;

  // An entry is pending until the descriptor engine takes it, then done. A done entry
  // stays to absorb repeats of its crossing, because the flag it asked for is set or will
  // be set by the engine before any later read of that descriptor.
  reg [ENTRIES-1:0] valid_q;
  reg [ENTRIES-1:0] pending_q;
  reg [CN_W-1:0] cn_q[0:ENTRIES-1];

  // Match the incoming crossing
  reg [ENTRIES-1:0] match;
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) match[i] = valid_q[i] && cn_q[i] == ak_in_cn;
  end

  // Allocate entries in turn, so the done entry replaced is the one filled longest ago
  wire [ENTRIES-1:0] done = valid_q & ~pending_q;
  wire [ENTRIES-1:0] alloc;
  wire hit = |match;
  assign ak_in_ready = hit || !(&pending_q);
  wire add = ak_in_valid && ak_in_ready && !hit;

  ak_rr_arb #(
      .N(ENTRIES)
  ) u_alloc (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_req(~pending_q),
      .ak_advance(add),
      .ak_gnt(alloc)
  );

  // Drain pending entries in turn
  wire [ENTRIES-1:0] grant;
  wire take = ak_out_valid && ak_out_ready;

  ak_rr_arb #(
      .N(ENTRIES)
  ) u_arb (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_req(pending_q),
      .ak_advance(take),
      .ak_gnt(grant)
  );

  always @(*) begin
    ak_out_cn = {CN_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) if (grant[i]) ak_out_cn = ak_out_cn | cn_q[i];
  end

  assign ak_out_valid = |pending_q;
  assign ak_idle = !(|pending_q);

  // Forget done entries every half wrap of the crossing number, so a done entry never
  // stands for the crossing that reuses its number.
  wire flush_done = ak_cn[CN_W-2:0] == {(CN_W - 1) {1'b0}};
  wire unused_cn = ak_cn[CN_W-1];

  // Step the entries
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid_q   <= {ENTRIES{1'b0}};
      pending_q <= {ENTRIES{1'b0}};
    end else if (ak_rebuild) begin
      valid_q   <= {ENTRIES{1'b0}};
      pending_q <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (take && grant[i]) pending_q[i] <= 1'b0;
        if (flush_done && done[i]) valid_q[i] <= 1'b0;
        if (add && alloc[i]) begin
          valid_q[i]   <= 1'b1;
          pending_q[i] <= 1'b1;
        end
      end
    end
  end

  // Keep the crossing numbers
  always @(posedge ak_clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) if (add && alloc[i]) cn_q[i] <= ak_in_cn;
  end

endmodule
