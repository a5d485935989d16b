// Late crossing set checker
module ak_wr_late_sva #(
    parameter integer CN_W = 12,
    parameter integer ENTRIES = 8
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic ak_rebuild,
    input logic ak_in_valid,
    input logic ak_in_ready,
    input logic [CN_W-1:0] ak_in_cn,
    input logic ak_out_valid,
    input logic ak_out_ready,
    input logic [CN_W-1:0] ak_out_cn,
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES-1:0] pending,
    input logic [ENTRIES-1:0] grant,
    input logic [CN_W-1:0] cn[ENTRIES]
);

  // Copy the crossing numbers into a packed array for the sampled-value functions
  logic [ENTRIES-1:0][CN_W-1:0] held_cn;
  always_comb for (int i = 0; i < ENTRIES; i++) held_cn[i] = cn[i];

  function automatic logic holds(logic [ENTRIES-1:0] set, logic [CN_W-1:0] c);
    holds = 1'b0;
    for (int i = 0; i < ENTRIES; i++) if (set[i] && cn[i] == c) holds = 1'b1;
  endfunction

  wire take = ak_out_valid && ak_out_ready;
  wire accept = ak_in_valid && ak_in_ready;

  // The hit merges into an entry that was already handed over, or is handed over now
  wire handed = holds(valid & ~pending, ak_in_cn) || (take && ak_out_cn == ak_in_cn);

  // No crossing held twice
  logic duplicate;
  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < ENTRIES; i++)
      for (int j = i + 1; j < ENTRIES; j++)
        if (valid[i] && valid[j] && cn[i] == cn[j]) duplicate = 1'b1;
  end

  a_late_unique :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !duplicate)
  else $error("ak_wr_late: one crossing held in two entries");

  // An accepted late hit leaves its crossing pending unless it was handed over already
  a_late_kept :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      accept && !handed && !ak_rebuild |=> holds(pending, $past(ak_in_cn)))
  else $error("ak_wr_late: late crossing %0d lost on entry", $past(ak_in_cn));

  // A pending entry leaves only by its hand-over or a rebuild
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_late_pending :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        pending[i] && !(take && grant[i]) && !ak_rebuild |=> pending[i] && $stable(
        held_cn[i]
    ))
    else $error("ak_wr_late: entry %0d dropped before it was handed over", i);
  end

  // The output names a pending entry
  a_late_out :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      ak_out_valid |-> $onehot(grant) && (grant & ~pending) == '0)
  else $error("ak_wr_late: output does not name one pending entry");

  // Every pending entry is handed over within one turn of the others
  int passed[ENTRIES];
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) passed[i] <= 0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (!pending[i] || (take && grant[i])) passed[i] <= 0;
        else if (take) passed[i] <= passed[i] + 1;
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_wait
    a_late_turn :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) passed[i] <= ENTRIES - 1)
    else $error("ak_wr_late: entry %0d passed over %0d times", i, passed[i]);
  end

  c_late_merge :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) accept && holds(pending, ak_in_cn));
  c_late_full :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) ak_in_valid && !ak_in_ready);

endmodule

bind ak_wr_late ak_wr_late_sva #(
    .CN_W(CN_W),
    .ENTRIES(ENTRIES)
) u_ak_wr_late_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_rebuild(ak_rebuild),
    .ak_in_valid(ak_in_valid),
    .ak_in_ready(ak_in_ready),
    .ak_in_cn(ak_in_cn),
    .ak_out_valid(ak_out_valid),
    .ak_out_ready(ak_out_ready),
    .ak_out_cn(ak_out_cn),
    .valid(valid_q),
    .pending(pending_q),
    .grant(grant),
    .cn(cn_q)
);
