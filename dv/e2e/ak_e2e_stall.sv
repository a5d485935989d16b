// Stall monitor of the data path
module ak_e2e_stall (
    ak_clk,
    ak_rst_n,
    ak_ready,
    ak_link_open,
    ak_link_valid,
    ak_rx_fill,
    ak_mask_req,
    ak_mask_gnt,
    ak_lb_valid,
    ak_lb_ready,
    ak_mrg_heads,
    ak_mrg_slot_free,
    ak_mrg_clu_take,
    ak_mrg_valid,
    ak_mrg_ready,
    ak_mrg_clu_valid,
    ak_xlt_valid,
    ak_xlt_ready,
    ak_xlt_clu_valid,
    ak_com_valid,
    ak_com_ready,
    ak_com_hit_valid,
    ak_desc_valid,
    ak_desc_ready,
    ak_zrd_req,
    ak_zrd_gnt,
    ak_wrq_req,
    ak_wrq_gnt,
    ak_fl_req,
    ak_fl_gnt,
    ak_l1_req,
    ak_l1_gnt
);
  localparam int LINKS = 16;
  localparam int BANKS = 4;
  localparam int FILL_W = 7;
  localparam int LINK_STAGES = 5;
  localparam int PATH_STAGES = 4;
  localparam int PORTS = 4;
  localparam int FIFO_DEPTH = 64;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_ready;
  input wire ak_link_open;
  input wire [LINKS-1:0] ak_link_valid;
  input wire [LINKS*FILL_W-1:0] ak_rx_fill;
  input wire [LINKS-1:0] ak_mask_req;
  input wire [LINKS-1:0] ak_mask_gnt;
  input wire [LINKS-1:0] ak_lb_valid;
  input wire [LINKS-1:0] ak_lb_ready;
  input wire [LINKS-1:0] ak_mrg_heads;
  input wire ak_mrg_slot_free;
  input wire ak_mrg_clu_take;
  input wire ak_mrg_valid;
  input wire ak_mrg_ready;
  input wire ak_mrg_clu_valid;
  input wire ak_xlt_valid;
  input wire ak_xlt_ready;
  input wire ak_xlt_clu_valid;
  input wire ak_com_valid;
  input wire ak_com_ready;
  input wire ak_com_hit_valid;
  input wire ak_desc_valid;
  input wire ak_desc_ready;
  input wire [BANKS-1:0] ak_zrd_req;
  input wire [BANKS-1:0] ak_zrd_gnt;
  input wire [BANKS-1:0] ak_wrq_req;
  input wire [BANKS-1:0] ak_wrq_gnt;
  input wire [BANKS-1:0] ak_fl_req;
  input wire [BANKS-1:0] ak_fl_gnt;
  input wire [BANKS-1:0] ak_l1_req;
  input wire [BANKS-1:0] ak_l1_gnt;

  // Streams between the receiver, parser and clusterizer of each link module
  wire [LINKS-1:0] ak_overflow_evt;
  wire [LINKS-1:0] ak_rx_valid;
  wire [LINKS-1:0] ak_rx_ready;
  wire [LINKS-1:0] ak_prs_valid;
  wire [LINKS-1:0] ak_prs_ready;

  for (genvar g = 0; g < LINKS; g++) begin : g_link
    assign ak_overflow_evt[g] = ak_pdc.u_front[g].u_link.ak_lrx_overflow_evt;
    assign ak_rx_valid[g] = ak_pdc.u_front[g].u_link.ak_rx_valid;
    assign ak_rx_ready[g] = ak_pdc.u_front[g].u_link.ak_rx_ready;
    assign ak_prs_valid[g] = ak_pdc.u_front[g].u_link.ak_prs_valid;
    assign ak_prs_ready[g] = ak_pdc.u_front[g].u_link.ak_prs_ready;
  end

  // Per-link boundaries: link to ak_lrx, ak_lrx to ak_prs, ak_prs to ak_clu,
  // mask port of ak_clu, ak_clu to ak_mrg
  longint link_items[LINKS][LINK_STAGES];
  longint link_stalls[LINKS][LINK_STAGES];
  longint link_overflows[LINKS];
  int link_fill_peak[LINKS];

  // Shared boundaries: ak_mrg to ak_xlt, ak_xlt to ak_com, ak_com to ak_wr, ak_wr to ak_zrd
  longint path_beats[PATH_STAGES];
  longint path_items[PATH_STAGES];
  longint path_stalls[PATH_STAGES];
  longint merger_gaps;
  longint clu_own_stalls[LINKS];
  bit heads_last;

  // Interval figures
  longint interval_clusters;
  longint interval_wr_stalls;
  longint interval_link_stalls;
  longint interval_overflows;
  longint interval_gaps;
  bit fill_reported;

  // Store ports in priority order: zrd, wrq, fl, l1
  longint store_grants[PORTS][BANKS];
  longint store_waits[PORTS][BANKS];

  longint cycles;
  bit reported;

  // Print interval figures every +stall_interval cycles
  longint interval = 24000;

  initial void'($value$plusargs("stall_interval=%d", interval));

  // Edges since the last release edge at which ak_ready and the link gate first read high
  longint since_release;
  longint ready_edge;
  longint open_edge;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      since_release <= 0;
      ready_edge <= -1;
      open_edge <= -1;
    end else begin
      since_release <= since_release + 1;
      if (ak_ready && ready_edge < 0) ready_edge <= since_release + 1;
      if (ak_link_open && open_edge < 0) open_edge <= since_release + 1;
    end
  end

  wire [LINKS-1:0] link_in_valid[LINK_STAGES];
  wire [LINKS-1:0] link_in_ready[LINK_STAGES];
  wire [BANKS-1:0] port_req[PORTS];
  wire [BANKS-1:0] port_gnt[PORTS];
  wire path_valid[PATH_STAGES];
  wire path_ready[PATH_STAGES];
  wire path_item[PATH_STAGES];

  assign link_in_valid[0] = ak_link_valid;
  assign link_in_ready[0] = {LINKS{1'b1}};
  assign link_in_valid[1] = ak_rx_valid;
  assign link_in_ready[1] = ak_rx_ready;
  assign link_in_valid[2] = ak_prs_valid;
  assign link_in_ready[2] = ak_prs_ready;
  assign link_in_valid[3] = ak_mask_req;
  assign link_in_ready[3] = ak_mask_gnt;
  assign link_in_valid[4] = ak_lb_valid;
  assign link_in_ready[4] = ak_lb_ready;

  assign path_valid[0] = ak_mrg_valid;
  assign path_ready[0] = ak_mrg_ready;
  assign path_item[0] = ak_mrg_clu_valid;
  assign path_valid[1] = ak_xlt_valid;
  assign path_ready[1] = ak_xlt_ready;
  assign path_item[1] = ak_xlt_clu_valid;
  assign path_valid[2] = ak_com_valid;
  assign path_ready[2] = ak_com_ready;
  assign path_item[2] = ak_com_hit_valid;
  assign path_valid[3] = ak_desc_valid;
  assign path_ready[3] = ak_desc_ready;
  assign path_item[3] = ak_desc_valid;

  assign port_req[0] = ak_zrd_req;
  assign port_gnt[0] = ak_zrd_gnt;
  assign port_req[1] = ak_wrq_req;
  assign port_gnt[1] = ak_wrq_gnt;
  assign port_req[2] = ak_fl_req;
  assign port_gnt[2] = ak_fl_gnt;
  assign port_req[3] = ak_l1_req;
  assign port_gnt[3] = ak_l1_gnt;

  // Count moves and stalls once the sweep is done
  // Nothing is counted before the first reset, because the flops start at random values.
  bit reset_seen;

  always @(posedge ak_clk) begin
    if (!ak_rst_n) reset_seen = 1'b1;
    if (reset_seen && ak_rst_n && ak_ready) begin
      cycles++;
      for (int link = 0; link < LINKS; link++) begin
        for (int stage = 0; stage < LINK_STAGES; stage++) begin
          if (link_in_valid[stage][link] && link_in_ready[stage][link]) link_items[link][stage]++;
          if (link_in_valid[stage][link] && !link_in_ready[stage][link]) link_stalls[link][stage]++;
        end
        if (ak_overflow_evt[link]) link_overflows[link]++;
        if (int'(ak_rx_fill[link*FILL_W+:FILL_W]) > link_fill_peak[link])
          link_fill_peak[link] = int'(ak_rx_fill[link*FILL_W+:FILL_W]);
      end
      for (int stage = 0; stage < PATH_STAGES; stage++) begin
        if (path_valid[stage] && path_ready[stage]) path_beats[stage]++;
        if (path_valid[stage] && path_ready[stage] && path_item[stage]) path_items[stage]++;
        if (path_valid[stage] && !path_ready[stage]) path_stalls[stage]++;
      end
      for (int link = 0; link < LINKS; link++) begin
        if (ak_prs_valid[link] && !ak_prs_ready[link] && !(ak_lb_valid[link] && !ak_lb_ready[link]))
          clu_own_stalls[link]++;
        if (ak_lb_valid[link] && !ak_lb_ready[link]) interval_link_stalls++;
        if (ak_overflow_evt[link]) interval_overflows++;
        if (!fill_reported && int'(ak_rx_fill[link*FILL_W+:FILL_W]) > FIFO_DEPTH) begin
          fill_reported = 1'b1;
          $display("[stall] link %0d FIFO fill %0d at cycle %0d, above the depth", link,
                   ak_rx_fill[link*FILL_W+:FILL_W], cycles);
        end
      end
      if (heads_last && ak_mrg_slot_free && !ak_mrg_clu_take) begin
        merger_gaps++;
        interval_gaps++;
      end
      heads_last = |ak_mrg_heads;
      if (ak_mrg_valid && ak_mrg_ready && ak_mrg_clu_valid) interval_clusters++;
      if (ak_com_valid && !ak_com_ready) interval_wr_stalls++;
      if (cycles % interval == 0) begin
        $display("[stall] cycles %0d to %0d: %0d clusters merged, %0d merger gaps, %0d writer stalls, %0d link beats held, %0d overflows",
                 cycles - interval, cycles, interval_clusters, interval_gaps, interval_wr_stalls, interval_link_stalls,
                 interval_overflows);
        interval_clusters = 0;
        interval_gaps = 0;
        interval_wr_stalls = 0;
        interval_link_stalls = 0;
        interval_overflows = 0;
      end
      for (int port = 0; port < PORTS; port++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (port_gnt[port][bank]) store_grants[port][bank]++;
          if (port_req[port][bank] && !port_gnt[port][bank]) store_waits[port][bank]++;
        end
      end
    end
  end

  // Print the table
  function automatic void report();
    string port_name[PORTS] = '{"zrd", "wrq", "fl", "l1"};
    string path_name[PATH_STAGES] = '{"mrg>xlt", "xlt>com", "com>wr", "wr>zrd"};
    if (reported) return;
    reported = 1'b1;
    $display("[stall] link words taken from edge %0d after the release edge, ak_ready high from edge %0d",
             open_edge, ready_edge);
    $display("[stall] %0d cycles after the sweep, items and cycles with valid high and ready low", cycles);
    $display("[stall] link   words in  ovf peak |  lrx>prs  stall |  prs>clu  stall    own | mask gnt   wait |  clu>mrg  stall");
    for (int link = 0; link < LINKS; link++) begin
      $display("[stall] %4d %10d %4d %4d | %8d %6d | %8d %6d %6d | %8d %6d | %8d %6d", link, link_items[link][0],
               link_overflows[link], link_fill_peak[link], link_items[link][1], link_stalls[link][1],
               link_items[link][2], link_stalls[link][2], clu_own_stalls[link], link_items[link][3],
               link_stalls[link][3], link_items[link][4], link_stalls[link][4]);
    end
    $display("[stall] own: ak_prs to ak_clu stalls while the clusterizer's output is not held");
    $display("[stall] stage       beats    records     stall");
    for (int stage = 0; stage < PATH_STAGES; stage++) begin
      $display("[stall] %-8s %8d %10d %9d", path_name[stage], path_beats[stage], path_items[stage],
               path_stalls[stage]);
    end
    $display("[stall] merger gaps (a cluster head waited a cycle ago, the output slot is free, no cluster taken): %0d",
             merger_gaps);
    $display("[stall] store  bank  grants     wait");
    for (int port = 0; port < PORTS; port++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        $display("[stall] %-5s %4d %8d %8d", port_name[port], bank, store_grants[port][bank],
                 store_waits[port][bank]);
      end
    end
  endfunction

  final report();

endmodule

bind ak_pdc ak_e2e_stall u_stall (
    .ak_clk          (ak_clk),
    .ak_rst_n        (ak_core_rst_n),
    .ak_ready        (ak_ready),
    .ak_link_open    (ak_link_open),
    .ak_link_valid   (ak_link_valid_i),
    .ak_rx_fill      (ak_rx_fill),
    .ak_mask_req     (ak_mask_req),
    .ak_mask_gnt     (ak_mask_gnt),
    .ak_lb_valid     (ak_lb_valid),
    .ak_lb_ready     (ak_lb_ready),
    .ak_mrg_heads    (u_mrg.head_cluster),
    .ak_mrg_slot_free(u_mrg.beat_ready),
    .ak_mrg_clu_take (u_mrg.clu_take),
    .ak_mrg_valid    (ak_mrg_valid),
    .ak_mrg_ready    (ak_mrg_ready),
    .ak_mrg_clu_valid(ak_mrg_clu_valid),
    .ak_xlt_valid    (ak_xlt_valid),
    .ak_xlt_ready    (ak_xlt_ready),
    .ak_xlt_clu_valid(ak_xlt_clu_valid),
    .ak_com_valid    (ak_com_valid),
    .ak_com_ready    (ak_com_ready),
    .ak_com_hit_valid(ak_com_hit_valid),
    .ak_desc_valid   (ak_desc_valid),
    .ak_desc_ready   (ak_desc_ready),
    .ak_zrd_req      (ak_zrd_req),
    .ak_zrd_gnt      (ak_zrd_gnt),
    .ak_wrq_req      (ak_wrq_req),
    .ak_wrq_gnt      (ak_wrq_gnt),
    .ak_fl_req       (ak_fl_req),
    .ak_fl_gnt       (ak_fl_gnt),
    .ak_l1_req       (ak_l1_req),
    .ak_l1_gnt       (ak_l1_gnt)
);
