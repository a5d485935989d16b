// Merger proof wrapper
module ak_mrg_formal (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [15:0] ak_lb_valid,
    input logic [16*60-1:0] ak_lb_data,
    input logic ak_strobe,
    input logic [11:0] ak_cn,
    input logic [4:0] ak_cfg_window,
    input logic [15:0] ak_cfg_link_enable,
    input logic ak_resync_restart,
    input logic ak_resync_hold,
    input logic [16*7-1:0] ak_rx_fill,
    input logic [6:0] ak_cfg_mrg_busy,
    input logic ak_mrg_ready
);

  logic [15:0] ak_lb_ready;
  logic ak_mrg_busy;
  logic ak_mrg_valid;
  logic ak_mrg_clu_valid;
  logic [57:0] ak_mrg_clu;
  logic ak_mrg_tick_valid;
  logic [11:0] ak_mrg_tick_cn;
  logic [15:0] ak_mrg_tick_mask;
  logic ak_mrg_tick_restart;
  logic ak_mrg_prog_valid;
  logic [11:0] ak_mrg_prog_cn;
  logic ak_mrg_tok_valid;
  logic [43:0] ak_mrg_tok;
  logic ak_mrg_drop;
  logic ak_mrg_idle;

  // Start in reset
  logic first_q = 1'b1;
  always @(posedge ak_clk) first_q <= 1'b0;

  always @(*) begin
    if (first_q) assume (!ak_rst_n);
  end

  // Step the crossing counter by at most one per cycle, as the counter of ak_csr does
  logic [11:0] cn_q;
  always @(posedge ak_clk) cn_q <= ak_cn;

  always @(*) begin
    if (!first_q) assume (ak_cn == cn_q || ak_cn == cn_q + 12'd1);
  end

  ak_mrg u_mrg (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_lb_valid(ak_lb_valid),
      .ak_lb_ready(ak_lb_ready),
      .ak_lb_data(ak_lb_data),
      .ak_strobe(ak_strobe),
      .ak_cn(ak_cn),
      .ak_cfg_window(ak_cfg_window),
      .ak_cfg_link_enable(ak_cfg_link_enable),
      .ak_resync_restart(ak_resync_restart),
      .ak_resync_hold(ak_resync_hold),
      .ak_rx_fill(ak_rx_fill),
      .ak_cfg_mrg_busy(ak_cfg_mrg_busy),
      .ak_mrg_busy(ak_mrg_busy),
      .ak_mrg_valid(ak_mrg_valid),
      .ak_mrg_ready(ak_mrg_ready),
      .ak_mrg_clu_valid(ak_mrg_clu_valid),
      .ak_mrg_clu(ak_mrg_clu),
      .ak_mrg_tick_valid(ak_mrg_tick_valid),
      .ak_mrg_tick_cn(ak_mrg_tick_cn),
      .ak_mrg_tick_mask(ak_mrg_tick_mask),
      .ak_mrg_tick_restart(ak_mrg_tick_restart),
      .ak_mrg_prog_valid(ak_mrg_prog_valid),
      .ak_mrg_prog_cn(ak_mrg_prog_cn),
      .ak_mrg_tok_valid(ak_mrg_tok_valid),
      .ak_mrg_tok(ak_mrg_tok),
      .ak_mrg_drop(ak_mrg_drop),
      .ak_mrg_idle(ak_mrg_idle)
  );

  // Helper invariants for the induction step: the flow checker's counts and its followed
  // cluster agree with the clusters held in the link queues, the heads, the grant stage and
  // the output slice, oldest first
  localparam integer LINKS = 16;
  localparam integer VALUE_W = 16;
  localparam integer CLU_BIT = 146;
  localparam integer CLU_LSB = 88;
  localparam integer LINK_LSB = CLU_LSB + 54;

  wire out_valid = u_mrg.u_out.out_valid_q;
  wire skid_valid = u_mrg.u_out.skid_valid_q;
  wire [146:0] out_data = u_mrg.u_out.out_data_q;
  wire [146:0] skid_data = u_mrg.u_out.skid_data_q;

  logic [7:0] item_valid[LINKS];
  logic [VALUE_W-1:0] item_value[LINKS][8];
  logic [2:0] fifo_count[LINKS];
  logic fifo_ok[LINKS];

  genvar l;
  generate
    for (l = 0; l < LINKS; l = l + 1) begin : g_items
      wire [1:0] rd = u_mrg.g_link[l].u_link.u_queue.rd_ptr_q;
      wire [1:0] wr = u_mrg.g_link[l].u_link.u_queue.wr_ptr_q;
      wire [2:0] count = u_mrg.g_link[l].u_link.u_queue.count_q;
      wire [59:0] head = u_mrg.g_link[l].u_link.ak_head_data;
      wire head_valid = u_mrg.g_link[l].u_link.ak_head_valid;
      always @(*) begin
        fifo_count[l] = count;
        fifo_ok[l] = count <= 3'd4 && wr == rd + count[1:0]
            && u_mrg.g_link[l].u_link.u_queue.out_valid_q == (count != 3'd0)
            && u_mrg.g_link[l].u_link.u_queue.in_ready_q == (count != 3'd4);
        item_valid[l][0] = out_valid && out_data[CLU_BIT] && out_data[LINK_LSB+:4] == 4'(l);
        item_value[l][0] = out_data[CLU_LSB+:VALUE_W];
        item_valid[l][1] = skid_valid && skid_data[CLU_BIT] && skid_data[LINK_LSB+:4] == 4'(l);
        item_value[l][1] = skid_data[CLU_LSB+:VALUE_W];
        item_valid[l][2] = u_mrg.clu_valid_s2 && u_mrg.clu_link_s2 == 4'(l);
        item_value[l][2] = u_mrg.clu_s2[VALUE_W-1:0];
        item_valid[l][3] = head_valid && head[59:58] == 2'd0;
        item_value[l][3] = head[VALUE_W-1:0];
        for (int i = 0; i < 4; i++) begin
          item_valid[l][4+i] = 3'(i) < count
              && u_mrg.g_link[l].u_link.u_queue.mem[2'(rd + 2'(i))][59:58] == 2'd0;
          item_value[l][4+i] = u_mrg.g_link[l].u_link.u_queue.mem[2'(rd + 2'(i))][VALUE_W-1:0];
        end
      end
    end
  endgenerate

  logic err_helper;
  always @(*) begin
    logic [3:0] held;
    logic [3:0] pos;
    logic found;
    err_helper = 1'b0;
    if (skid_valid && !out_valid) err_helper = 1'b1;
    if (u_mrg.clu_valid_s2 && u_mrg.clu_s2[57:54] != u_mrg.clu_link_s2) err_helper = 1'b1;
    for (int k = 0; k < LINKS; k++) begin
      held = '0;
      for (int i = 0; i < 8; i++) held = held + 4'(item_valid[k][i]);
      if (!fifo_ok[k] || held != u_mrg.u_ak_mrg_flow_sva.count_q[k]) err_helper = 1'b1;
    end
    pos = '0;
    found = 1'b0;
    for (int k = 0; k < LINKS; k++) begin
      if (u_mrg.u_ak_mrg_flow_sva.link_q == 4'(k)) begin
        for (int i = 0; i < 8; i++) begin
          if (item_valid[k][i]) begin
            if (pos == u_mrg.u_ak_mrg_flow_sva.ahead_q)
              found = item_value[k][i] == u_mrg.u_ak_mrg_flow_sva.value_q;
            pos = pos + 4'd1;
          end
        end
      end
    end
    if (u_mrg.u_ak_mrg_flow_sva.armed_q && !found) err_helper = 1'b1;

    // Tie the tick flags to their counts, and the old and new-run ticks to the total
    if (u_mrg.tick_pending_q != (u_mrg.tick_count_q != '0)
        || u_mrg.tick_last_q != (u_mrg.tick_count_q == 48'd1)
        || u_mrg.old_pending_q != (u_mrg.old_count_q != '0)
        || u_mrg.old_last_q != (u_mrg.old_count_q == 48'd1)
        || u_mrg.new_pending_q != (u_mrg.new_count_q != '0)
        || u_mrg.new_far_q != (u_mrg.new_count_q >= 48'd2048)
        || u_mrg.tick_count_q != u_mrg.old_count_q + u_mrg.new_count_q)
      err_helper = 1'b1;
  end

  always @(posedge ak_clk) begin
    if (ak_rst_n && !first_q) a_helper: assert (!err_helper);
  end

endmodule
