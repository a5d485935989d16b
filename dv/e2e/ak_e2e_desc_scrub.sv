// Descriptor table scrub pass checker
module ak_e2e_desc_scrub #(
    parameter integer DEPTH = 1024,
    parameter integer SCRUB_WAIT = 16,
    parameter integer LATENCY = 3
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic sweep,
    input logic grant_scrub,
    input logic [9:0] scrub_addr,
    input logic scrub_enable,
    input logic [15:0] scrub_interval,
    input logic [3:0] request,
    input logic [3:0] grant
);

  longint now;
  longint pass_start;
  longint pass_worst;
  bit pass_valid;
  int passes;
  int passes_wanted;
  int last_interval;
  int waited[4];
  int wait_worst[4];

  // Bound of one pass: each read at most the interval, the forced wait and three port cycles late
  function automatic longint pass_bound();
    return longint'(DEPTH) * ((scrub_interval == 16'd0 ? 1 : int'(scrub_interval)) + SCRUB_WAIT + LATENCY);
  endfunction

  initial begin
    if (!$value$plusargs("desc_scrub_passes=%d", passes_wanted)) passes_wanted = 0;
  end

  // Time every pass from the read of entry 0 to the next, restarting at a sweep or a new setting
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      now <= 0;
      pass_valid <= 1'b0;
      passes <= 0;
      pass_worst <= 0;
      last_interval <= 0;
    end else begin
      now <= now + 1;
      last_interval <= int'(scrub_interval);
      if (!scrub_enable || sweep || int'(scrub_interval) != last_interval) begin
        pass_valid <= 1'b0;
      end else if (grant_scrub && scrub_addr == '0) begin
        if (pass_valid) begin
          passes <= passes + 1;
          if (now - pass_start > pass_worst) pass_worst <= now - pass_start;
          $display("[desc_scrub] cycle %0d: descriptor table scrub pass %0d took %0d cycles (bound %0d)", now,
                   passes + 1, now - pass_start, pass_bound());
          if (now - pass_start > pass_bound())
            $error("descriptor table scrub pass took %0d cycles, bound %0d", now - pass_start, pass_bound());
        end
        pass_valid <= 1'b1;
        pass_start <= now;
      end
    end
  end

  // Waits of the trigger unit, APB, late flags and expiry marks, sweeps left out
  always_ff @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (int r = 0; r < 4; r++) begin
        waited[r] <= 0;
        wait_worst[r] <= 0;
      end
    end else begin
      for (int r = 0; r < 4; r++) begin
        if (request[r] && grant[r] && waited[r] > wait_worst[r]) wait_worst[r] <= waited[r];
        if (!request[r] || grant[r]) waited[r] <= 0;
        else if (!sweep) waited[r] <= waited[r] + 1;
      end
    end
  end

  final begin
    $display("[desc_scrub] %0d descriptor table scrub passes, longest %0d cycles", passes, pass_worst);
    $display("[desc_scrub] longest table waits: trigger unit %0d, APB %0d, late flag %0d, expiry mark %0d cycles",
             wait_worst[0], wait_worst[1], wait_worst[2], wait_worst[3]);
    if (passes < passes_wanted)
      $error("%0d descriptor table scrub passes completed, %0d wanted", passes, passes_wanted);
  end

endmodule

bind ak_wr_desc ak_e2e_desc_scrub #(
    .DEPTH(AK_DESC_DEPTH),
    .SCRUB_WAIT(AK_DT_SCRUB_WAIT),
    .LATENCY(AK_DT_READ_LATENCY)
) u_e2e_desc_scrub (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .sweep(sweep_q),
    .grant_scrub(grant_scrub),
    .scrub_addr(scrub_addr_q),
    .scrub_enable(ak_cfg_scrub_enable),
    .scrub_interval(ak_cfg_scrub_interval),
    .request(turn_req),
    .grant({grant_exp, grant_late, grant_apb, grant_l1})
);
