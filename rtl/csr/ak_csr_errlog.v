// Error log
module ak_csr_errlog (
    ak_clk,
    ak_rst_n,
    ak_clear,
    ak_push_valid,
    ak_push_entry,
    ak_drop,
    ak_pop,
    ak_head,
    ak_fill,
    ak_lost,
    ak_log_evt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer PORTS = 25;
  // Port taken ahead of the others whenever its queue holds an entry
  parameter integer FIRST_PORT = 0;
  // Width of the count of entries that units dropped before their ports
  parameter integer DROP_IN_W = 2;

  localparam integer ENTRY_W = 38;
  localparam integer PTR_W = 5;
  localparam integer FILL_W = 6;
  localparam integer LOST_W = 16;
  localparam integer DROP_W = 6;
  localparam [FILL_W-1:0] FULL = AK_ERRLOG_DEPTH[FILL_W-1:0];
  localparam [LOST_W-1:0] LOST_MAX = {LOST_W{1'b1}};

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_clear;
  input wire [PORTS-1:0] ak_push_valid;
  input wire [PORTS*ENTRY_W-1:0] ak_push_entry;
  input wire [DROP_IN_W-1:0] ak_drop;
  input wire ak_pop;
  output wire [ENTRY_W-1:0] ak_head;
  output wire [FILL_W-1:0] ak_fill;
  output reg [LOST_W-1:0] ak_lost;
  output wire ak_log_evt;

  reg [ENTRY_W-1:0] log_mem[0:AK_ERRLOG_DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [FILL_W-1:0] fill_q;
  reg stage_valid_q;
  reg [ENTRY_W-1:0] stage_entry_q;
  reg [DROP_W-1:0] drops_q;

  wire [PORTS-1:0] queue_nonempty;
  wire [PORTS-1:0] queue_drop;
  wire [PORTS-1:0] grant;
  wire [PORTS-1:0] turn_grant;
  wire [PORTS*ENTRY_W-1:0] queue_head;

  // Two-entry queue per source
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : u_queue
      reg [1:0] count_q;
      reg [ENTRY_W-1:0] slot0_q;
      reg [ENTRY_W-1:0] slot1_q;

      // Empty the queue on a clear before the push of the same cycle
      wire pop = grant[p];
      wire push = ak_push_valid[p] && (ak_clear || (count_q != 2'd2) || pop);
      wire [1:0] count_left = ak_clear ? 2'd0 : count_q - {1'b0, pop};

      assign queue_nonempty[p] = (count_q != 2'd0);
      assign queue_drop[p] = ak_push_valid[p] && !push;
      assign queue_head[p*ENTRY_W+:ENTRY_W] = slot0_q;

      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          count_q <= 2'd0;
        end else begin
          count_q <= count_left + {1'b0, push};
        end
      end

      // Shift on a pop, then write behind the last entry
      always @(posedge ak_clk) begin
        if (pop) begin
          slot0_q <= slot1_q;
        end
        if (push && (count_left == 2'd0)) begin
          slot0_q <= ak_push_entry[p*ENTRY_W+:ENTRY_W];
        end
        if (push && (count_left == 2'd1)) begin
          slot1_q <= ak_push_entry[p*ENTRY_W+:ENTRY_W];
        end
      end
    end
  endgenerate

  // Take the first port whenever it waits, and the others in turn
  // The first port pushes at most one entry per cycle and is popped in every cycle in which it
  // holds one, so its queue never drops and its entries are lost only at a full log.
  localparam [PORTS-1:0] FIRST_BIT = {{(PORTS - 1) {1'b0}}, 1'b1} << FIRST_PORT;
  wire first_wait = queue_nonempty[FIRST_PORT];

  ak_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_req(queue_nonempty & ~FIRST_BIT),
      .ak_advance(!first_wait),
      .ak_gnt(turn_grant)
  );

  assign grant = first_wait ? FIRST_BIT : turn_grant;

  reg [ENTRY_W-1:0] granted_entry;
  integer k;
  always @(*) begin
    granted_entry = {ENTRY_W{1'b0}};
    for (k = 0; k < PORTS; k = k + 1) begin
      granted_entry = granted_entry | (queue_head[k*ENTRY_W+:ENTRY_W] & {ENTRY_W{grant[k]}});
    end
  end

  // Count the queue and unit drops of this cycle
  reg [DROP_W-1:0] drop_count;
  always @(*) begin
    drop_count = {{(DROP_W - DROP_IN_W) {1'b0}}, ak_drop};
    for (k = 0; k < PORTS; k = k + 1) begin
      drop_count = drop_count + {{(DROP_W - 1) {1'b0}}, queue_drop[k]};
    end
  end

  // Register the granted entry and the drops
  // Drops of the clear cycle are kept, because they belong to the log after the clear.
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      stage_valid_q <= 1'b0;
      drops_q <= {DROP_W{1'b0}};
    end else begin
      stage_valid_q <= (queue_nonempty != {PORTS{1'b0}}) && !ak_clear;
      drops_q <= drop_count;
    end
  end

  always @(posedge ak_clk) begin
    stage_entry_q <= granted_entry;
  end

  // Write the log, a pop making room in the same cycle
  wire log_pop = ak_pop && (fill_q != {FILL_W{1'b0}});
  wire log_push = stage_valid_q && ((fill_q != FULL) || log_pop);
  wire log_drop = stage_valid_q && !log_push;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      fill_q   <= {FILL_W{1'b0}};
    end else if (ak_clear) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      fill_q   <= {FILL_W{1'b0}};
    end else begin
      if (log_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (log_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      fill_q <= fill_q + {{(FILL_W - 1) {1'b0}}, log_push} - {{(FILL_W - 1) {1'b0}}, log_pop};
    end
  end

  always @(posedge ak_clk) begin
    if (log_push) begin
      log_mem[wr_ptr_q] <= stage_entry_q;
    end
  end

  // Count lost entries, saturating
  wire [LOST_W:0] lost_sum = {1'b0, ak_lost} + {{(LOST_W + 1 - DROP_W) {1'b0}}, drops_q} +
      {{LOST_W{1'b0}}, log_drop};

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ak_lost <= {LOST_W{1'b0}};
    end else if (ak_clear) begin
      ak_lost <= {LOST_W{1'b0}};
    end else if (lost_sum[LOST_W]) begin
      ak_lost <= LOST_MAX;
    end else begin
      ak_lost <= lost_sum[LOST_W-1:0];
    end
  end

  assign ak_head = (fill_q != {FILL_W{1'b0}}) ? log_mem[rd_ptr_q] : {ENTRY_W{1'b0}};
  assign ak_fill = fill_q;
  assign ak_log_evt = log_push;

endmodule
