// Scrub engine testbench
`timescale 1ns / 1ps
module tb_ak_scrub;

  localparam int DEPTH = 16;
  localparam int ADDR_W = 4;
  localparam int LATENCY = 3;
  localparam int INTERVAL = 5;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable;
  logic [15:0] interval;
  logic scrub_req;
  logic scrub_we;
  logic [ADDR_W-1:0] scrub_addr;
  logic [63:0] scrub_wdata;
  logic scrub_gnt;
  logic scrub_rvalid;
  logic [63:0] scrub_rdata;
  logic scrub_corr;
  logic scrub_unc;
  logic mem_wr;
  logic [ADDR_W-1:0] mem_wr_addr;
  logic corr_evt;
  logic unc_evt;
  logic [ADDR_W-1:0] evt_addr;

  always #1 clk = ~clk;

  ak_scrub #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .DATA_W(64)
  ) dut (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_enable(enable),
      .ak_interval(interval),
      .ak_scrub_req(scrub_req),
      .ak_scrub_we(scrub_we),
      .ak_scrub_addr(scrub_addr),
      .ak_scrub_wdata(scrub_wdata),
      .ak_scrub_gnt(scrub_gnt),
      .ak_scrub_rvalid(scrub_rvalid),
      .ak_scrub_rdata(scrub_rdata),
      .ak_scrub_corr(scrub_corr),
      .ak_scrub_unc(scrub_unc),
      .ak_mem_wr(mem_wr),
      .ak_mem_wr_addr(mem_wr_addr),
      .ak_scrub_corr_evt(corr_evt),
      .ak_scrub_unc_evt(unc_evt),
      .ak_scrub_evt_addr(evt_addr)
  );

  // Memory model: data, and an error state per word (0 clean, 1 single, 2 double)
  logic [63:0] mem_data[DEPTH];
  int mem_err[DEPTH];
  logic [LATENCY-1:0] pipe_valid;
  logic [ADDR_W-1:0] pipe_addr[LATENCY];
  int pipe_err[LATENCY];

  int next_addr;
  int reads;
  int writebacks;
  int dropped;
  int corr_seen;
  int unc_seen;
  int errors;
  logic busy_other;
  logic outstanding;
  int since_read;
  logic waited_idle;
  logic awaiting_writeback;
  logic pending_corr;
  logic pending_stale;
  logic [ADDR_W-1:0] pending_addr;
  ak_tb_pkg::ak_tb_random traffic_random;
  ak_tb_pkg::ak_tb_random upset_random;

  task automatic fail(string why);
    $display("TEST FAILED: %s", why);
    $fatal(1);
  endtask

  // Grant the scrubber only when no other requester takes the memory
  always_comb scrub_gnt = scrub_req && !busy_other;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LATENCY-2:0], scrub_gnt && !scrub_we};
      pipe_addr[0] <= scrub_addr;
      pipe_err[0] <= mem_err[scrub_addr];
      for (int i = 1; i < LATENCY; i++) begin
        pipe_addr[i] <= pipe_addr[i-1];
        pipe_err[i] <= pipe_err[i-1];
      end
    end
  end

  always_comb begin
    scrub_rvalid = pipe_valid[LATENCY-1];
    scrub_rdata = mem_data[pipe_addr[LATENCY-1]];
    scrub_corr = scrub_rvalid && (pipe_err[LATENCY-1] == 1);
    scrub_unc = scrub_rvalid && (pipe_err[LATENCY-1] == 2);
  end

  // Check the scrubber's requests against the memory model
  always @(posedge clk) begin
    if (rst_n) begin
      busy_other <= traffic_random.draw(4) == 0;
      mem_wr <= traffic_random.draw(8) == 0;
      mem_wr_addr <= ADDR_W'(traffic_random.draw(DEPTH));
      if (mem_wr) begin
        mem_err[mem_wr_addr] = 0;
        if (pending_corr && mem_wr_addr == pending_addr) begin
          pending_stale = 1'b1;
          // A rewrite while the write-back waits drops it
          if (awaiting_writeback) begin
            dropped++;
            awaiting_writeback = 1'b0;
            pending_corr = 1'b0;
            next_addr = (next_addr + 1) % DEPTH;
          end
        end
      end
      if (scrub_gnt && !scrub_we) begin
        if (scrub_addr != next_addr[ADDR_W-1:0]) fail($sformatf("read of %0d, expected %0d", scrub_addr, next_addr));
        reads++;
        pending_addr = scrub_addr;
        pending_stale = 1'b0;
        pending_corr = (mem_err[scrub_addr] == 1);
      end
      if (scrub_gnt && scrub_we) begin
        if (!awaiting_writeback) fail("write-back of a word that needed none");
        if (pending_stale) fail("write-back after the word was rewritten");
        if (scrub_addr != pending_addr) fail("write-back to the wrong word");
        if (scrub_wdata != mem_data[scrub_addr]) fail("write-back data differs");
        mem_err[scrub_addr] = 0;
        writebacks++;
        pending_corr = 1'b0;
      end
      if (corr_evt) corr_seen++;
      if (unc_evt) unc_seen++;
      if (scrub_gnt && !scrub_we) begin
        if (since_read < INTERVAL) fail($sformatf("read %0d cycles after the previous one", since_read));
        if (since_read > INTERVAL && waited_idle) fail($sformatf("read %0d cycles after the previous one on an idle memory", since_read));
        since_read = 0;
        waited_idle = 1'b1;
      end
      since_read++;
      if (busy_other || awaiting_writeback) waited_idle = 1'b0;
      if (scrub_gnt && !scrub_we) outstanding = 1'b1;
      if (scrub_rvalid) begin
        outstanding = 1'b0;
        if (scrub_corr != pending_corr && !pending_stale) fail("corrected flag differs from the model");
        if (pending_corr && pending_stale) dropped++;
        if (pending_corr && !pending_stale) begin
          awaiting_writeback = 1'b1;
        end else begin
          next_addr = (next_addr + 1) % DEPTH;
          pending_corr = 1'b0;
        end
      end
      if (scrub_gnt && scrub_we) begin
        awaiting_writeback = 1'b0;
        next_addr = (next_addr + 1) % DEPTH;
      end
    end
  end

  initial begin
    traffic_random = new("traffic");
    upset_random = new("upsets");
    enable = 1'b1;
    interval = INTERVAL[15:0];
    next_addr = 0;
    pending_corr = 1'b0;
    pending_stale = 1'b0;
    outstanding = 1'b0;
    since_read = INTERVAL;
    waited_idle = 1'b0;
    awaiting_writeback = 1'b0;
    mem_wr = 1'b0;
    mem_wr_addr = '0;
    for (int i = 0; i < DEPTH; i++) begin
      mem_data[i] = upset_random.next64();
      mem_err[i] = 0;
    end
    busy_other = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    $display("[scrub] running %0d cycles with random upsets and writes", CYCLES);

    // Upset random words while the scrubber runs
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (upset_random.draw(41) == 0) mem_err[upset_random.draw(DEPTH)] = 1 + upset_random.draw(2);
    end

    $display("[scrub] reads %0d, write-backs %0d, dropped %0d, corrected %0d, uncorrectable %0d", reads,
             writebacks, dropped, corr_seen, unc_seen);
    foreach (ak_tb_pkg::sources[i])
      $display("[scrub] source %s: %0d draws", ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    if (reads < CYCLES / (INTERVAL + LATENCY + 8)) fail("scrubber made too few reads");
    if (writebacks == 0 || corr_seen == 0 || unc_seen == 0) fail("a case was not exercised");
    if (writebacks > corr_seen) fail("more write-backs than corrected reads");
    $display("TEST PASSED");
    $finish;
  end

endmodule
