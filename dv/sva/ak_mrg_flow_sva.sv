// Merger cluster flow and oldest-first assertions
module ak_mrg_flow_sva #(
    parameter integer LINKS = 16,
    parameter integer LEVELS = 31,
    parameter integer CN_W = 12,
    parameter integer LBEAT_W = 60,
    parameter integer CLU_W = 58,
    parameter integer LINK_LSB = 54,
    parameter integer IN_FLIGHT = 8
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [LINKS-1:0] ak_lb_valid,
    input logic [LINKS-1:0] ak_lb_ready,
    input logic [LINKS*LBEAT_W-1:0] ak_lb_data,
    input logic ak_mrg_valid,
    input logic ak_mrg_ready,
    input logic ak_mrg_clu_valid,
    input logic [CLU_W-1:0] ak_mrg_clu,
    input logic [LINKS-1:0] head_cluster,
    input logic [LINKS*CN_W-1:0] head_age,
    input logic [LINKS-1:0] grant,
    input logic [LINKS-1:0] clu_drop
);

  localparam integer LINK_W = $clog2(LINKS);
  localparam integer COUNT_W = $clog2(IN_FLIGHT + 1);

  // Compare the crossing and four cluster bits in a proof, every bit in simulation. The merger
  // moves the other bits unseen, so the proof needs no more to tell two clusters apart.
`ifdef FORMAL
  localparam integer VALUE_W = CN_W + 4;
`else
  localparam integer VALUE_W = LINK_LSB;
`endif

  // Pick the cluster to follow: any cycle and link in a proof, at random in simulation
`ifdef FORMAL
  (* anyseq *) wire track;
  (* anyseq *) wire [LINK_W-1:0] track_link;
`else
  // Draw from a checker LFSR, seeded from the test seed and restarted at reset
  logic [15:0] pick;
  logic track;
  logic [LINK_W-1:0] track_link;
  ak_lfsr_sva #(
      .SEED(16'hACE1)
  ) u_pick (
      .ak_clk  (ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_lfsr (pick)
  );

  always @(posedge ak_clk) begin
    track <= pick[1:0] == 2'd0;
    track_link <= LINK_W'(pick[15:8]);
  end
`endif

  // Clusters of each link between input and output, and the followed one
  logic [COUNT_W-1:0] count_q[LINKS];
  logic armed_q;
  logic [LINK_W-1:0] link_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [VALUE_W-1:0] value_q;

  wire out_clu = ak_mrg_valid && ak_mrg_ready && ak_mrg_clu_valid;
  wire [LINK_W-1:0] out_link = ak_mrg_clu[LINK_LSB+:LINK_W];
  logic [LINKS-1:0] in_clu;
  logic [LBEAT_W-1:0] track_beat;
  logic [COUNT_W-1:0] track_count;
  logic [COUNT_W-1:0] out_count;
  logic track_in;
  logic track_drop;
  logic link_drop;

  // Select by loops, so a proof sees no out-of-range part-select
  always_comb begin
    track_beat = '0;
    track_count = '0;
    out_count = '0;
    track_in = 1'b0;
    track_drop = 1'b0;
    link_drop = 1'b0;
    for (int l = 0; l < LINKS; l++) begin
      in_clu[l] = ak_lb_valid[l] && ak_lb_ready[l] && ak_lb_data[l*LBEAT_W+LBEAT_W-2+:2] == 2'd0;
      if (track_link == LINK_W'(l)) begin
        track_beat = ak_lb_data[l*LBEAT_W+:LBEAT_W];
        track_count = count_q[l];
        track_in = in_clu[l];
        track_drop = clu_drop[l];
      end
      if (link_q == LINK_W'(l)) link_drop = clu_drop[l];
      if (out_link == LINK_W'(l)) out_count = count_q[l];
    end
  end
  // A cluster dropped at the age limit leaves its link's count, and a drop on the followed
  // link ends the follow, since the drop may have taken the followed cluster
  wire arm = !armed_q && track && track_in && !track_drop;
  wire out_tracked = out_clu && out_link == link_q;

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int l = 0; l < LINKS; l++) count_q[l] <= '0;
      armed_q <= 1'b0;
      link_q <= '0;
      ahead_q <= '0;
      value_q <= '0;
    end else begin
      for (int l = 0; l < LINKS; l++)
        count_q[l] <= count_q[l] + COUNT_W'(in_clu[l]) - COUNT_W'(out_clu && out_link == LINK_W'(l))
            - COUNT_W'(clu_drop[l]);
      if (arm) begin
        armed_q <= 1'b1;
        link_q <= track_link;
        value_q <= track_beat[VALUE_W-1:0];
        ahead_q <= track_count - COUNT_W'(out_clu && out_link == track_link);
      end else if (armed_q && link_drop) begin
        armed_q <= 1'b0;
      end else if (armed_q && out_tracked) begin
        if (ahead_q == '0) armed_q <= 1'b0;
        else ahead_q <= ahead_q - COUNT_W'(1);
      end
    end
  end

  // Every cluster out or dropped was taken in on its link, and at most IN_FLIGHT are inside a link
  logic err_count;
  always_comb begin
    err_count = out_clu && out_count == '0;
    for (int l = 0; l < LINKS; l++)
    if (count_q[l] > COUNT_W'(IN_FLIGHT) || (clu_drop[l] && count_q[l] == '0)) err_count = 1'b1;
  end

  // A granted head is in the oldest class of the cluster heads, ages capped at LEVELS
  logic err_oldest;
  always_comb begin
    int granted;
    int other;
    err_oldest = 1'b0;
    for (int g = 0; g < LINKS; g++) begin
      if (grant[g]) begin
        granted = int'(head_age[g*CN_W+:CN_W]);
        if (!head_cluster[g]) err_oldest = 1'b1;
        for (int h = 0; h < LINKS; h++) begin
          other = int'(head_age[h*CN_W+:CN_W]);
          if (head_cluster[h] && (other < LEVELS ? other : LEVELS) > (granted < LEVELS ? granted : LEVELS))
            err_oldest = 1'b1;
        end
      end
    end
  end

  a_mrg_flow_count :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_count)
  else $error("ak_mrg: cluster of link %0d out or dropped with none of that link inside", out_link);

  a_mrg_flow_order :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      !(armed_q && out_tracked && ahead_q == '0) || ak_mrg_clu[VALUE_W-1:0] == value_q)
  else $error("ak_mrg: link %0d sent cluster %h where %h was due", link_q, ak_mrg_clu[VALUE_W-1:0],
              value_q);

  a_mrg_oldest :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !err_oldest)
  else $error("ak_mrg: grant %b passes an older cluster head", grant);

endmodule

bind ak_mrg ak_mrg_flow_sva #(
    .LINKS(AK_LINKS),
    .LEVELS(LEVELS),
    .CN_W(AK_CN_W),
    .LBEAT_W(AK_LBEAT_W),
    .CLU_W(AK_CLU_W),
    .LINK_LSB(AK_CLU_LINK_LSB),
    .IN_FLIGHT(QUEUE_DEPTH + 4)
) u_ak_mrg_flow_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_lb_valid(ak_lb_valid),
    .ak_lb_ready(ak_lb_ready),
    .ak_lb_data(ak_lb_data),
    .ak_mrg_valid(ak_mrg_valid),
    .ak_mrg_ready(ak_mrg_ready),
    .ak_mrg_clu_valid(ak_mrg_clu_valid),
    .ak_mrg_clu(ak_mrg_clu),
    .head_cluster(head_cluster),
    .head_age(head_age),
    .grant(grant),
    .clu_drop(clu_drop)
);
