// Trigger accept queue
module ak_l1_queue (
    ak_clk,
    ak_rst_n,
    ak_push_valid,
    ak_push_kind,
    ak_push_cn,
    ak_push_num,
    ak_ovf_inc,
    ak_ovf_renum,
    ak_pop,
    ak_resync,
    ak_head_started,
    ak_commit_valid,
    ak_commit_cn,
    ak_commit_stat,
    ak_commit_head,
    ak_commit_tail,
    ak_commit_prev,
    ak_commit_count,
    ak_commit_flags,
    ak_commit_quar,
    ak_commit_found,
    ak_bad_valid,
    ak_fill,
    ak_head_valid,
    ak_head_kind,
    ak_head_cn,
    ak_head_num,
    ak_head_ovf,
    ak_head_ovf_break,
    ak_head_ovf_split,
    ak_head_copied,
    ak_head_stat,
    ak_head_duty,
    ak_head_quar,
    ak_head_page,
    ak_head_tail,
    ak_head_prev,
    ak_head_count,
    ak_head_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer DEPTH = AK_L1_QUEUE_DEPTH;
  parameter integer PAGES = AK_PAGES;
  parameter integer CN_W = AK_CN_W;
  parameter integer OVF_W = 10;

  localparam integer PAGE_W = $clog2(PAGES);
  localparam integer FILL_W = $clog2(DEPTH + 1);
  localparam integer NUM_W = AK_EVT_NUM_W;
  localparam integer FLAGS_W = AK_DESC_FLAGS_W;

  localparam [1:0] KIND_LIVE = 2'd0;
  localparam [1:0] KIND_RESYNC = 2'd2;
  localparam [1:0] STAT_OK = 2'd0;
  localparam [OVF_W-1:0] OVF_MAX = {OVF_W{1'b1}};

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_push_valid;
  input wire [1:0] ak_push_kind;
  input wire [CN_W-1:0] ak_push_cn;
  input wire [NUM_W-1:0] ak_push_num;
  input wire ak_ovf_inc;
  input wire ak_ovf_renum;
  input wire ak_pop;
  input wire ak_resync;
  input wire ak_head_started;
  input wire ak_commit_valid;
  input wire [CN_W-1:0] ak_commit_cn;
  input wire [1:0] ak_commit_stat;
  input wire [PAGE_W-1:0] ak_commit_head;
  input wire [PAGE_W-1:0] ak_commit_tail;
  input wire [PAGE_W-1:0] ak_commit_prev;
  input wire [AK_COUNT_W-1:0] ak_commit_count;
  input wire [FLAGS_W-1:0] ak_commit_flags;
  input wire ak_commit_quar;
  output wire ak_commit_found;
  input wire ak_bad_valid;
  output wire [FILL_W-1:0] ak_fill;
  output wire ak_head_valid;
  output wire [1:0] ak_head_kind;
  output wire [CN_W-1:0] ak_head_cn;
  output wire [NUM_W-1:0] ak_head_num;
  output wire [OVF_W-1:0] ak_head_ovf;
  output wire ak_head_ovf_break;
  output wire [OVF_W-1:0] ak_head_ovf_split;
  output wire ak_head_copied;
  output wire [1:0] ak_head_stat;
  output wire ak_head_duty;
  output wire ak_head_quar;
  output wire [PAGE_W-1:0] ak_head_page;
  output wire [PAGE_W-1:0] ak_head_tail;
  output wire [PAGE_W-1:0] ak_head_prev;
  output wire [AK_COUNT_W-1:0] ak_head_count;
  output wire [FLAGS_W-1:0] ak_head_flags;

  // Entries, index 0 at the head
  reg [DEPTH-1:0] valid_q;
  reg [1:0] kind_q[0:DEPTH-1];
  reg [CN_W-1:0] cn_q[0:DEPTH-1];
  reg [NUM_W-1:0] num_q[0:DEPTH-1];
  reg [OVF_W-1:0] ovf_q[0:DEPTH-1];
  reg [DEPTH-1:0] break_q;
  reg [OVF_W-1:0] split_q[0:DEPTH-1];
  reg [DEPTH-1:0] copied_q;
  reg [1:0] stat_q[0:DEPTH-1];
  reg [DEPTH-1:0] duty_q;
  reg [DEPTH-1:0] quar_q;
  reg [PAGE_W-1:0] page_q[0:DEPTH-1];
  reg [PAGE_W-1:0] tail_q[0:DEPTH-1];
  reg [PAGE_W-1:0] prev_q[0:DEPTH-1];
  reg [AK_COUNT_W-1:0] count_q[0:DEPTH-1];
  reg [FLAGS_W-1:0] flags_q[0:DEPTH-1];
  reg [FILL_W-1:0] fill_q;

  // Entries after this cycle's updates, before the shift
  reg [1:0] kind_m[0:DEPTH-1];
  reg [OVF_W-1:0] ovf_m[0:DEPTH-1];
  reg [DEPTH-1:0] break_m;
  reg [OVF_W-1:0] split_m[0:DEPTH-1];
  reg [DEPTH-1:0] copied_m;
  reg [1:0] stat_m[0:DEPTH-1];
  reg [DEPTH-1:0] duty_m;
  reg [DEPTH-1:0] quar_m;
  reg [PAGE_W-1:0] page_m[0:DEPTH-1];
  reg [PAGE_W-1:0] tail_m[0:DEPTH-1];
  reg [PAGE_W-1:0] prev_m[0:DEPTH-1];
  reg [AK_COUNT_W-1:0] count_m[0:DEPTH-1];
  reg [FLAGS_W-1:0] flags_m[0:DEPTH-1];

  // Match the expiring crossing, the retiring head excluded
  // A bad link found in the head's walk goes to the entry that owns the copied chain, found by its
  // tail page, because an entry of a crossing 4,096 later has the same crossing number.
  reg [DEPTH-1:0] match;
  reg [DEPTH-1:0] newer;
  reg [DEPTH-1:0] bad_hit;
  integer i;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      match[i] = ak_commit_valid && valid_q[i] && !(ak_pop && i == 0) && kind_q[i] == KIND_LIVE
          && !copied_q[i] && cn_q[i] == ak_commit_cn;
      bad_hit[i] = ak_bad_valid && copied_q[0] && valid_q[i] && duty_q[i] && tail_q[i] == tail_q[0];
    end
    newer[DEPTH-1] = 1'b0;
    for (i = DEPTH - 2; i >= 0; i = i - 1) newer[i] = newer[i+1] || match[i+1];
  end

  assign ak_commit_found = |match;

  wire commit_duty = ak_commit_stat == STAT_OK && ak_commit_count != {AK_COUNT_W{1'b0}};
  wire [FILL_W-1:0] newest = fill_q - 1'b1;

  // Apply copy, duty, quarantine, overflow count and resync
  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      kind_m[i] = kind_q[i];
      ovf_m[i] = ovf_q[i];
      break_m[i] = break_q[i];
      split_m[i] = split_q[i];
      copied_m[i] = copied_q[i];
      stat_m[i] = stat_q[i];
      duty_m[i] = duty_q[i];
      quar_m[i] = quar_q[i] || bad_hit[i];
      page_m[i] = page_q[i];
      tail_m[i] = tail_q[i];
      prev_m[i] = prev_q[i];
      count_m[i] = count_q[i];
      flags_m[i] = flags_q[i];
      if (match[i]) begin
        copied_m[i] = 1'b1;
        stat_m[i]   = ak_commit_stat;
        page_m[i]   = ak_commit_head;
        tail_m[i]   = ak_commit_tail;
        prev_m[i]   = ak_commit_prev;
        count_m[i]  = ak_commit_count;
        flags_m[i]  = ak_commit_flags;
        if (!newer[i] && commit_duty) begin
          duty_m[i] = 1'b1;
          quar_m[i] = ak_commit_quar;
        end
      end

      // Count an accept on the newest entry. The first one numbered after a restart breaks
      // the count, and the accepts from the break on are numbered from zero. Only the first
      // break is kept, so a second restart within one count numbers on from the first.
      if (ak_ovf_inc && i[FILL_W-1:0] == newest && ovf_q[i] != OVF_MAX) begin
        ovf_m[i] = ovf_q[i] + 1'b1;
        if (ak_ovf_renum && !break_q[i]) begin
          break_m[i] = 1'b1;
          split_m[i] = ovf_q[i];
        end
      end

      if (ak_resync && !(i == 0 && ak_head_started)) begin
        kind_m[i] = KIND_RESYNC;
        duty_m[i] = 1'b0;
      end
    end
  end

  // Shift on a pop and write the new entry behind the last
  wire [FILL_W-1:0] push_idx = ak_pop ? fill_q - 1'b1 : fill_q;

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      valid_q  <= {DEPTH{1'b0}};
      break_q  <= {DEPTH{1'b0}};
      copied_q <= {DEPTH{1'b0}};
      duty_q   <= {DEPTH{1'b0}};
      quar_q   <= {DEPTH{1'b0}};
      fill_q   <= {FILL_W{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        kind_q[i] <= KIND_RESYNC;
        cn_q[i] <= {CN_W{1'b0}};
        num_q[i] <= {NUM_W{1'b0}};
        ovf_q[i] <= {OVF_W{1'b0}};
        split_q[i] <= {OVF_W{1'b0}};
        stat_q[i] <= STAT_OK;
        page_q[i] <= {PAGE_W{1'b0}};
        tail_q[i] <= {PAGE_W{1'b0}};
        prev_q[i] <= {PAGE_W{1'b0}};
        count_q[i] <= {AK_COUNT_W{1'b0}};
        flags_q[i] <= {FLAGS_W{1'b0}};
      end
    end else begin
      fill_q <= fill_q + {{(FILL_W - 1) {1'b0}}, ak_push_valid} - {{(FILL_W - 1) {1'b0}}, ak_pop};
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (ak_push_valid && i[FILL_W-1:0] == push_idx) begin
          valid_q[i] <= 1'b1;
          kind_q[i] <= ak_push_kind;
          cn_q[i] <= ak_push_cn;
          num_q[i] <= ak_push_num;
          ovf_q[i] <= {OVF_W{1'b0}};
          break_q[i] <= 1'b0;
          split_q[i] <= {OVF_W{1'b0}};
          copied_q[i] <= 1'b0;
          stat_q[i] <= STAT_OK;
          duty_q[i] <= 1'b0;
          quar_q[i] <= 1'b0;
        end else if (ak_pop && i < DEPTH - 1) begin
          valid_q[i] <= valid_q[i+1];
          kind_q[i] <= kind_m[i+1];
          cn_q[i] <= cn_q[i+1];
          num_q[i] <= num_q[i+1];
          ovf_q[i] <= ovf_m[i+1];
          break_q[i] <= break_m[i+1];
          split_q[i] <= split_m[i+1];
          copied_q[i] <= copied_m[i+1];
          stat_q[i] <= stat_m[i+1];
          duty_q[i] <= duty_m[i+1];
          quar_q[i] <= quar_m[i+1];
          page_q[i] <= page_m[i+1];
          tail_q[i] <= tail_m[i+1];
          prev_q[i] <= prev_m[i+1];
          count_q[i] <= count_m[i+1];
          flags_q[i] <= flags_m[i+1];
        end else if (ak_pop) begin
          valid_q[i]  <= 1'b0;
          break_q[i]  <= 1'b0;
          copied_q[i] <= 1'b0;
          duty_q[i]   <= 1'b0;
          quar_q[i]   <= 1'b0;
        end else begin
          kind_q[i] <= kind_m[i];
          ovf_q[i] <= ovf_m[i];
          break_q[i] <= break_m[i];
          split_q[i] <= split_m[i];
          copied_q[i] <= copied_m[i];
          stat_q[i] <= stat_m[i];
          duty_q[i] <= duty_m[i];
          quar_q[i] <= quar_m[i];
          page_q[i] <= page_m[i];
          tail_q[i] <= tail_m[i];
          prev_q[i] <= prev_m[i];
          count_q[i] <= count_m[i];
          flags_q[i] <= flags_m[i];
        end
      end
    end
  end

  assign ak_fill = fill_q;
  assign ak_head_valid = valid_q[0];
  assign ak_head_kind = kind_q[0];
  assign ak_head_cn = cn_q[0];
  assign ak_head_num = num_q[0];
  assign ak_head_ovf = ovf_q[0];
  assign ak_head_ovf_break = break_q[0];
  assign ak_head_ovf_split = split_q[0];
  assign ak_head_copied = copied_q[0];
  assign ak_head_stat = stat_q[0];
  assign ak_head_duty = duty_q[0];
  assign ak_head_quar = quar_q[0];
  assign ak_head_page = page_q[0];
  assign ak_head_tail = tail_q[0];
  assign ak_head_prev = prev_q[0];
  assign ak_head_count = count_q[0];
  assign ak_head_flags = flags_q[0];

endmodule
