// Descriptor table checker
module ak_wr_desc_sva #(
    parameter integer WAIT_MAX = 12,
    parameter integer LATENCY = 3,
    parameter integer SCRUB_GRANT_MAX = 19,
    parameter integer CLOSE_FORCE = 6,
    parameter integer CLOSE_HOLD_MAX = 7,
    parameter integer DEPTH = 1024
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic sweep,
    input logic rebuild,
    input logic [3:0] request,
    input logic [3:0] grant,
    input logic grant_scrub,
    input logic port_wb,
    input logic port_close,
    input logic port_sweep,
    input logic close_wr,
    input logic wb_next,
    input logic close_room,
    input logic fifo_room,
    input logic ram_en,
    input logic ram_we,
    input logic [9:0] ram_addr,
    input logic [71:0] ram_wdata,
    input logic l1_read,
    input logic l1_ack,
    input logic [63:0] l1_rdata,
    input logic apb_read,
    input logic apb_ack,
    input logic [63:0] apb_rdata,
    input logic scrub_enable,
    input logic [15:0] scrub_interval,
    input logic [9:0] scrub_addr
);

  `include "ak_secded.vh"

  // Strip the check bits of a written word
  function automatic logic [63:0] word_of(logic [71:0] code);
    return code[63:0];
  endfunction

  // Cycles each turn requester has waited, sweep cycles left out
  int waited[4];
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int r = 0; r < 4; r++) waited[r] <= 0;
    end else begin
      for (int r = 0; r < 4; r++) begin
        if (!request[r] || grant[r]) waited[r] <= 0;
        else if (!sweep && !rebuild) waited[r] <= waited[r] + 1;
      end
    end
  end

  for (genvar r = 0; r < 4; r++) begin : g_request
    a_desc_wait :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) !(request[r] && grant[r]) || waited[r] <= WAIT_MAX)
    else $error("ak_wr_desc: requester %0d granted after %0d cycles", r, waited[r]);

    c_desc_wait :
    cover property (@(posedge ak_clk) disable iff (!ak_rst_n) grant[r] && waited[r] >= WAIT_MAX - 4);
  end

  // One access per cycle, and a close in the cycle it arrives
  a_desc_one :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      $onehot0({grant, grant_scrub, port_wb, port_close, port_sweep}))
  else $error("ak_wr_desc: two accesses in one port cycle");

  a_desc_close :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) close_wr |-> port_close)
  else $error("ak_wr_desc: close met a write-back");

  // A read issues in every cycle the port is free
  a_desc_busy :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      (|request) && !sweep && !rebuild && !port_wb && !port_close |-> (|grant) || grant_scrub)
  else $error("ak_wr_desc: port idle while a read waits");

  // Close hold: cycles in a row without close room while the zone FIFO has room
  int held;
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) held <= 0;
    else if (close_room || !fifo_room || sweep) held <= 0;
    else held <= held + 1;
  end

  a_desc_close_hold :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      !close_room && fifo_room && !sweep |-> held < CLOSE_HOLD_MAX)
  else $error("ak_wr_desc: close held back for %0d cycles in a row", held + 1);

  c_desc_close_force :
  cover property (@(posedge ak_clk) disable iff (!ak_rst_n) close_room && held >= CLOSE_FORCE);

  // A write-back is announced exactly one cycle ahead
  a_desc_wb_next :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) wb_next |=> port_wb)
  else $error("ak_wr_desc: announced write-back did not reach the port");

  a_desc_wb_announced :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) port_wb |-> $past(wb_next))
  else $error("ak_wr_desc: write-back without an announcement");

  // Fixed read latency of the trigger unit and APB
  a_desc_l1_latency :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) grant[0] |-> ##LATENCY l1_ack)
  else $error("ak_wr_desc: trigger-unit word not returned %0d cycles after its grant", LATENCY);

  a_desc_l1_ack :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) l1_ack |-> $past(grant[0], LATENCY))
  else $error("ak_wr_desc: trigger-unit ack without a grant");

  a_desc_apb_latency :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) grant[1] |-> ##LATENCY apb_ack)
  else $error("ak_wr_desc: APB word not returned %0d cycles after its grant", LATENCY);

  // Forwarding: a read answers with the write-back of an older modification of its entry
  // that reaches the port after the read's grant
  logic [2:0] was_read[LATENCY+1];
  logic [9:0] read_addr[LATENCY+1];
  logic wb_seen[LATENCY+1];
  logic [63:0] wb_word[LATENCY+1];
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int i = 0; i <= LATENCY; i++) begin
        was_read[i] <= '0;
        wb_seen[i]  <= 1'b0;
      end
    end else begin
      was_read[0] <= {apb_read && grant[1], l1_read && grant[0], 1'b0};
      read_addr[0] <= ram_addr;
      wb_seen[0] <= 1'b0;
      for (int i = 1; i <= LATENCY; i++) begin
        was_read[i] <= was_read[i-1];
        read_addr[i] <= read_addr[i-1];
        wb_seen[i] <= wb_seen[i-1];
        wb_word[i] <= wb_word[i-1];
      end
      // A direct write after the grant is younger and is not forwarded
      for (int i = 0; i < LATENCY; i++) begin
        if (port_wb && ram_addr == read_addr[i] && was_read[i] != '0) begin
          wb_seen[i+1] <= 1'b1;
          wb_word[i+1] <= word_of(ram_wdata);
        end
      end
    end
  end

  a_desc_forward_l1 :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      was_read[LATENCY-1][1] && wb_seen[LATENCY-1] |-> l1_rdata == wb_word[LATENCY-1])
  else $error("ak_wr_desc: trigger-unit read missed a write-back in flight");

  a_desc_forward_apb :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
      was_read[LATENCY-1][2] && wb_seen[LATENCY-1] |-> apb_rdata == wb_word[LATENCY-1])
  else $error("ak_wr_desc: APB read missed a write-back in flight");

  // Scrub reads: their spacing and the time of a pass over the table. The next read is due once
  // the cycles since the previous one reach the interval in force, so a lowered interval makes it due
  // at once and a raised one makes it wait again. A due read is granted within SCRUB_GRANT_MAX cycles.
  int since_scrub;
  int overdue;
  longint pass_start;
  longint now;
  int pass_count;
  int last_interval;
  bit pass_valid;
  int gap_bound;
  int interval;
  assign interval = scrub_interval == 16'd0 ? 1 : int'(scrub_interval);
  assign gap_bound = interval + SCRUB_GRANT_MAX;

  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      since_scrub <= 0;
      overdue <= 0;
      now <= 0;
      pass_valid <= 1'b0;
      pass_count <= 0;
      last_interval <= 0;
    end else begin
      now <= now + 1;
      last_interval <= int'(scrub_interval);
      if (grant_scrub || !scrub_enable || sweep) since_scrub <= 0;
      else since_scrub <= since_scrub + 1;
      if (grant_scrub || !scrub_enable || sweep || since_scrub < interval) overdue <= 0;
      else overdue <= overdue + 1;

      // Time only passes made under one interval
      if (!scrub_enable || sweep || int'(scrub_interval) != last_interval) begin
        pass_valid <= 1'b0;
      end else if (grant_scrub && scrub_addr == '0) begin
        if (pass_valid) begin
          pass_count <= pass_count + 1;
          $display("[ak_wr_desc_sva] %m: descriptor scrub pass %0d took %0d cycles (bound %0d)", pass_count + 1,
                   now - pass_start, DEPTH * gap_bound);
          if (now - pass_start > longint'(DEPTH) * gap_bound)
            $error("ak_wr_desc: descriptor scrub pass took %0d cycles", now - pass_start);
        end
        pass_valid <= 1'b1;
        pass_start <= now;
      end
    end
  end

  a_desc_scrub_gap :
  assert property (@(posedge ak_clk) disable iff (!ak_rst_n) overdue < SCRUB_GRANT_MAX)
  else $error("ak_wr_desc: no scrub read for %0d cycles, %0d of them at interval %0d or more", since_scrub, overdue,
              interval);

endmodule

bind ak_wr_desc ak_wr_desc_sva #(
    .WAIT_MAX(AK_DT_WAIT_MAX),
    .LATENCY(AK_DT_READ_LATENCY),
    .SCRUB_GRANT_MAX(AK_DT_SCRUB_GRANT_MAX),
    .CLOSE_FORCE(AK_DT_CLOSE_FORCE),
    .CLOSE_HOLD_MAX(AK_DT_CLOSE_HOLD_MAX),
    .DEPTH(AK_DESC_DEPTH)
) u_ak_wr_desc_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .sweep(sweep_q),
    .rebuild(ak_rebuild),
    .request(turn_req),
    .grant({grant_exp, grant_late, grant_apb, grant_l1}),
    .grant_scrub(grant_scrub),
    .port_wb(port_wb),
    .port_close(port_close),
    .port_sweep(port_sweep),
    .close_wr(close_wr),
    .wb_next(wb_next),
    .close_room(ak_close_room),
    .fifo_room(fifo_count <= FIFO_ROOM),
    .ram_en(ram_en),
    .ram_we(ram_we),
    .ram_addr(ram_addr),
    .ram_wdata(ram_code),
    .l1_read(!ak_l1_dt_we),
    .l1_ack(ak_l1_dt_ack),
    .l1_rdata(ak_l1_dt_rdata),
    .apb_read(1'b1),
    .apb_ack(ak_tbl_ack),
    .apb_rdata(ak_tbl_rdata),
    .scrub_enable(ak_cfg_scrub_enable),
    .scrub_interval(ak_cfg_scrub_interval),
    .scrub_addr(scrub_addr_q)
);
