// Noisy-pixel mask unit test
module tb_ak_mon_mask;

`include "ak_pdc_defs.vh"
`include "ak_front_defs.vh"

  localparam int WATCHDOG = 400000;
  localparam int PORTS = 16;
  localparam int WORDS = 8192;
  localparam int RACE = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [11:0] cn = 12'd77;
  logic scrub_enable = 1'b0;
  logic [15:0] scrub_interval = 16'd4;
  wire [PORTS-1:0] mask_req;
  wire [PORTS*13-1:0] mask_addr;
  logic [PORTS-1:0] mask_gnt;
  logic [PORTS-1:0] mask_rvalid;
  logic [PORTS*64-1:0] mask_rdata;
  logic [PORTS-1:0] mask_corr;
  logic [PORTS-1:0] mask_unc;
  logic mask_flush;
  logic tbl_req = 1'b0;
  logic tbl_we = 1'b0;
  logic [2:0] tbl_sel = 3'd2;
  logic [23:0] tbl_idx = '0;
  logic [63:0] tbl_wdata = '0;
  logic tbl_ack;
  logic [63:0] tbl_rdata;
  logic tbl_corr;
  logic tbl_unc;
  logic mask_ready;
  logic [3:0] corr_evt;
  logic [3:0] unc_evt;
  logic log_valid;
  logic [37:0] log_entry;

  ak_mon_mask u_dut (
      .ak_clk(clk),
      .ak_rst_n(rst_n),
      .ak_cn(cn),
      .ak_cfg_scrub_enable(scrub_enable),
      .ak_cfg_scrub_interval(scrub_interval),
      .ak_mask_req(mask_req),
      .ak_mask_addr(mask_addr),
      .ak_mask_gnt(mask_gnt),
      .ak_mask_rvalid(mask_rvalid),
      .ak_mask_rdata(mask_rdata),
      .ak_mask_corr(mask_corr),
      .ak_mask_unc(mask_unc),
      .ak_mask_flush(mask_flush),
      .ak_tbl_req(tbl_req),
      .ak_tbl_we(tbl_we),
      .ak_tbl_sel(tbl_sel),
      .ak_tbl_idx(tbl_idx),
      .ak_tbl_wdata(tbl_wdata),
      .ak_tbl_ack(tbl_ack),
      .ak_tbl_rdata(tbl_rdata),
      .ak_tbl_corr(tbl_corr),
      .ak_tbl_unc(tbl_unc),
      .ak_mask_ready(mask_ready),
      .ak_mask_corr_evt(corr_evt),
      .ak_mask_unc_evt(unc_evt),
      .ak_mask_log_valid(log_valid),
      .ak_mask_log(log_entry)
  );

  // Reference contents, indexed by port address {bank, word}
  logic [63:0] ref_mem[WORDS];
  logic [63:0] old_mem[WORDS];
  int written_at[WORDS];
  int cycle = 0;
  int ports_pct = 0;
  bit allow_corr = 0;
  bit direct_go = 0;
  logic [12:0] direct_addr;
  int corr_lookups;
  int lookups, table_writes, table_reads, flushes, corr_events, unc_events;
  logic [37:0] logq[$];
  ak_tb_pkg::ak_tb_random table_random;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
    if (rst_n) begin
      if (mask_flush && mask_ready) flushes++;
      corr_events += $countones(corr_evt);
      unc_events += $countones(unc_evt);
      if (log_valid) logq.push_back(log_entry);
    end
  end

  function automatic logic [12:0] port_addr(input logic [12:0] index);
    return {index[8:7], index[12:9], index[6:0]};
  endfunction

  // Lookup ports, checked against the reference. Random traffic keeps one read in flight per port,
  // and a burst sends a read in every cycle in which the port holds a credit. A read sent after the
  // write of its word has completed must return the new word, and an earlier one may return either
  // word while the write is recent.
  int strict_recent = 0;
  int burst_reads = 0;
  int burst_port_bank = -1;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic req_q;
    logic [12:0] addr_q;
    logic [12:0] sent_addr[$];
    int sent_cycle[$];
    logic [12:0] wait_addr[$];
    int wait_due[$];
    logic [63:0] wait_expect[$];
    logic [63:0] wait_alt[$];
    bit wait_racy[$];
    int credit_after;
    int credit_worst;
    int burst_left = 0;
    int burst_last_answer;
    int burst_stalls;
    ak_tb_pkg::ak_tb_random port_random;

    initial port_random = new($sformatf("port%0d", p));

    assign mask_req[p] = req_q;
    assign mask_addr[p*13+:13] = addr_q;

    function automatic bit idle();
      return sent_addr.size() == 0 && wait_addr.size() == 0;
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        req_q <= 1'b0;
        sent_addr.delete();
        sent_cycle.delete();
        wait_addr.delete();
        wait_due.delete();
        wait_expect.delete();
        wait_alt.delete();
        wait_racy.delete();
        burst_left = 0;
      end else begin
        req_q <= 1'b0;

        // Check each answer in order, AK_MASK_ANSWER_DELAY cycles after its credit
        if (mask_rvalid[p]) begin
          logic [63:0] got;
          logic [12:0] a;
          got = mask_rdata[p*64+:64];
          if (wait_addr.size() == 0 || cycle != wait_due[0])
            fail($sformatf("port %0d: data at cycle %0d, due %0d", p, cycle, wait_addr.size() ? wait_due[0] : -1));
          a = wait_addr.pop_front();
          void'(wait_due.pop_front());
          if (got !== wait_expect[0] && !(wait_racy[0] && got === wait_alt[0]))
            fail($sformatf("port %0d: word %h read %h, expected %h", p, a, got, wait_expect[0]));
          void'(wait_expect.pop_front());
          void'(wait_alt.pop_front());
          void'(wait_racy.pop_front());
          if (mask_unc[p] || (mask_corr[p] && !allow_corr)) fail($sformatf("port %0d: ECC flag on a clean word", p));
          if (mask_corr[p]) corr_lookups++;
          lookups++;
          burst_last_answer = cycle;
        end

        // Take the credit back for the oldest read and note the word it must return
        if (mask_gnt[p]) begin
          logic [12:0] a;
          int at;
          bit recent;
          if (sent_addr.size() == 0) fail($sformatf("port %0d: credit returned with no request queued", p));
          a = sent_addr.pop_front();
          at = sent_cycle.pop_front();
          credit_after = cycle - at;
          if (credit_after > credit_worst) credit_worst = credit_after;
          recent = (cycle - written_at[a]) < RACE;
          if (recent && at >= written_at[a]) strict_recent++;
          wait_addr.push_back(a);
          wait_due.push_back(cycle + AK_MASK_ANSWER_DELAY);
          wait_expect.push_back(ref_mem[a]);
          wait_alt.push_back(old_mem[a]);
          wait_racy.push_back(recent && at < written_at[a]);
        end

        // Send a burst read while a credit is left, else one read at a time
        if (burst_left > 0) begin
          if (sent_addr.size() < AK_MASK_CREDITS) begin
            logic [12:0] a;
            a[12:11] = (burst_port_bank >= 0) ? 2'(burst_port_bank) : 2'(port_random.next());
            a[10:0] = 11'(port_random.next());
            req_q <= 1'b1;
            addr_q <= a;
            sent_addr.push_back(a);
            sent_cycle.push_back(cycle);
            burst_left--;
            burst_reads++;
          end else begin
            burst_stalls++;
          end
        end else if (idle() && p == 9 && direct_go) begin
          req_q <= 1'b1;
          addr_q <= direct_addr;
          sent_addr.push_back(direct_addr);
          sent_cycle.push_back(cycle);
          direct_go = 0;
        end else if (idle() && port_random.draw(100) < ports_pct) begin
          logic [12:0] a;
          a = (port_random.draw(4) == 0) ? 13'(port_random.next()) : 13'(port_random.draw(64));
          req_q <= 1'b1;
          addr_q <= a;
          sent_addr.push_back(a);
          sent_cycle.push_back(cycle);
        end
      end
    end
  end

  // Table accesses, driven and sampled on the falling edge
  task automatic tbl_access(input bit we, input logic [12:0] index, input logic [63:0] wdata,
                            output logic [63:0] rdata, output bit corr, output bit unc);
    @(negedge clk);
    tbl_req = 1'b1;
    tbl_we = we;
    tbl_sel = 3'd2;
    tbl_idx = {11'd0, index};
    tbl_wdata = wdata;
    do @(negedge clk); while (!tbl_ack);
    // A write flushes the clusterizer tags in the cycle of its ack, the cycle after the RAM write
    if (we && mask_ready && !mask_flush) fail($sformatf("table write of %h acknowledged without a flush", index));
    rdata = tbl_rdata;
    corr = tbl_corr;
    unc = tbl_unc;
    // Drop the request at the edge that ends the ack, as a registered master does
    @(posedge clk);
    tbl_req <= 1'b0;
    if (we) begin
      logic [12:0] a = port_addr(index);
      old_mem[a] = ref_mem[a];
      ref_mem[a] = wdata;
      written_at[a] = cycle;
      table_writes++;
    end else begin
      table_reads++;
    end
  endtask

  task automatic tbl_write(input logic [12:0] index, input logic [63:0] wdata);
    logic [63:0] r;
    bit c, u;
    tbl_access(1, index, wdata, r, c, u);
  endtask

  task automatic tbl_check(input logic [12:0] index, input logic [63:0] expect_data, input bit expect_corr,
                           input bit expect_unc);
    logic [63:0] r;
    bit c, u;
    tbl_access(0, index, 64'd0, r, c, u);
    if (r !== expect_data || c != expect_corr || u != expect_unc)
      fail($sformatf("table read %h: %h corr %0d unc %0d, expected %h %0d %0d", index, r, c, u, expect_data,
                     expect_corr, expect_unc));
  endtask

  // Flip RAM bits of one word through the bank's mem array
  task automatic upset(input logic [12:0] index, input int bit_a, input int bit_b);
    logic [12:0] a = port_addr(index);
    int w = int'(a[10:0]);
    case (a[12:11])
      2'd0: begin
        u_dut.u_bank[0].u_ram.mem[w][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_bank[0].u_ram.mem[w][bit_b] ^= 1'b1;
      end
      2'd1: begin
        u_dut.u_bank[1].u_ram.mem[w][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_bank[1].u_ram.mem[w][bit_b] ^= 1'b1;
      end
      2'd2: begin
        u_dut.u_bank[2].u_ram.mem[w][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_bank[2].u_ram.mem[w][bit_b] ^= 1'b1;
      end
      default: begin
        u_dut.u_bank[3].u_ram.mem[w][bit_a] ^= 1'b1;
        if (bit_b >= 0) u_dut.u_bank[3].u_ram.mem[w][bit_b] ^= 1'b1;
      end
    endcase
  endtask

  function automatic logic [71:0] raw_word(input logic [12:0] index);
    logic [12:0] a = port_addr(index);
    int w = int'(a[10:0]);
    case (a[12:11])
      2'd0: return u_dut.u_bank[0].u_ram.mem[w];
      2'd1: return u_dut.u_bank[1].u_ram.mem[w];
      2'd2: return u_dut.u_bank[2].u_ram.mem[w];
      default: return u_dut.u_bank[3].u_ram.mem[w];
    endcase
  endfunction

  task automatic quiesce();
    ports_pct = 0;
    repeat (20) @(negedge clk);
  endtask

  // Reset and sweep: table access held, ready after exactly one pass
  task automatic reset_and_sweep(input bit mid_traffic);
    int waited = 0;
    rst_n = 1'b0;
    tbl_req = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < WORDS; i++) begin
      ref_mem[i] = 64'd0;
      old_mem[i] = 64'd0;
      written_at[i] = -1000;
    end
    // A table write issued at once must wait for the sweep and survive it
    fork
      tbl_write(13'h0155, 64'hA5A5_0000_1234_5678);
      begin
        while (!mask_ready) begin
          @(negedge clk);
          waited++;
          if (tbl_ack) fail("table access completed during the sweep");
        end
      end
    join
    if (waited != AK_MASK_BANK_DEPTH) fail($sformatf("ready after %0d cycles", waited));
    tbl_check(13'h0155, 64'hA5A5_0000_1234_5678, 0, 0);
    $display("[mask] sweep: ready after %0d cycles%s", waited, mid_traffic ? " (reset in traffic)" : "");
  endtask

  // Random lookups from every port against random table traffic
  task automatic random_traffic(input int accesses);
    ports_pct = 40;
    for (int i = 0; i < accesses; i++) begin
      logic [12:0] index;
      if (table_random.draw(2) != 0) index = 13'(table_random.next());
      else
        index = {4'(table_random.draw(2)), 2'(table_random.next()), 5'(table_random.draw(2)), 2'(table_random.next())};
      if (table_random.draw(3) != 0) begin
        tbl_write(index, table_random.next64());
      end else begin
        tbl_read_check(index);
      end
      repeat (table_random.draw(8)) @(negedge clk);
    end
  endtask

  task automatic tbl_read_check(input logic [12:0] index);
    logic [63:0] r;
    bit c, u;
    logic [12:0] a = port_addr(index);
    tbl_access(0, index, 64'd0, r, c, u);
    if (r !== ref_mem[a] && !((cycle - written_at[a]) < RACE && r === old_mem[a]))
      fail($sformatf("table read %h: %h, expected %h", index, r, ref_mem[a]));
    if (c || u) fail("table read flagged a clean word");
  endtask

  // Upsets of one and two bits, seen by table reads, lookups, events and the log
  task automatic ecc_cases();
    logic [12:0] index = 13'h1ABC;
    logic [12:0] a = port_addr(index);
    logic [71:0] clean;
    logic [37:0] e;
    int c0, u0;
    quiesce();
    tbl_write(index, 64'h0123_4567_89AB_CDEF);
    repeat (5) @(negedge clk);
    logq.delete();
    c0 = corr_events;
    u0 = unc_events;
    clean = raw_word(index);
    upset(index, 17, -1);
    tbl_check(index, 64'h0123_4567_89AB_CDEF, 1, 0);
    repeat (5) @(negedge clk);
    if (corr_events != c0 + 1 || unc_events != u0) fail("one corrected event expected");
    if (logq.size() != 1) fail($sformatf("%0d log entries after a corrected read", logq.size()));
    e = logq.pop_front();
    if (e[37:22] != {3'd0, index} || e[21:17] != AK_SRC_MON || e[16:12] != 5'(AK_FLAG_ECC_CORR) || e[11:0] != cn)
      fail($sformatf("log entry %h for a corrected read of %h", e, index));
    // Look the word up from port 9
    allow_corr = 1;
    corr_lookups = 0;
    direct_addr = a;
    direct_go = 1;
    repeat (20) @(negedge clk);
    if (corr_lookups != 1) fail("lookup of a corrected word not flagged");
    allow_corr = 0;
    repeat (5) @(negedge clk);
    if (corr_events != c0 + 2) fail("corrected lookup not counted");
    // Two bits make the word uncorrectable: data as read
    tbl_write(index, 64'h0123_4567_89AB_CDEF);
    repeat (5) @(negedge clk);
    logq.delete();
    upset(index, 3, 40);
    tbl_check(index, 64'h0123_4567_89AB_CDEF ^ (64'd1 << 3) ^ (64'd1 << 40), 0, 1);
    repeat (5) @(negedge clk);
    if (unc_events != u0 + 1) fail("uncorrectable read not counted");
    if (logq.size() != 1 || logq[0][16:12] != 5'(AK_FLAG_ECC_UNC)) fail("uncorrectable read not logged");
    // A table write repairs the word
    tbl_write(index, 64'hFEDC_BA98_7654_3210);
    tbl_check(index, 64'hFEDC_BA98_7654_3210, 0, 0);
    // A check-bit upset is corrected too
    upset(index, 66, -1);
    tbl_check(index, 64'hFEDC_BA98_7654_3210, 1, 0);
    tbl_write(index, 64'hFEDC_BA98_7654_3210);
    repeat (3) @(negedge clk);
    clean = raw_word(index);
    $display("[mask] ECC: corrected and uncorrectable reads, events and log entries checked");

    // The scrubber repairs a single upset on its own
    upset(index, 29, -1);
    scrub_enable = 1'b1;
    allow_corr = 1;
    ports_pct = 20;
    for (int t = 0; t < 60000 && raw_word(index) !== clean; t++) @(negedge clk);
    if (raw_word(index) !== clean) fail("scrubber left a corrected word in place");
    scrub_enable = 1'b0;
    quiesce();
    allow_corr = 0;
    $display("[mask] scrub: word repaired at cycle %0d, %0d corrected events", cycle, corr_events);
  endtask

  // Table write placed in each cycle from the scrub read of a corrected word to
  // just after its write-back: the written value must survive
  task automatic scrub_meets_write();
    quiesce();
    scrub_enable = 1'b0;
    for (int k = 0; k < 7; k++) begin
      logic [10:0] word;
      logic [12:0] index;
      logic [63:0] old_value;
      logic [63:0] new_value;
      int read_at, write_at, waited;
      old_value = table_random.next64();
      new_value = table_random.next64();
      repeat (20) @(negedge clk);
      word = u_dut.u_bank[0].u_scrub.addr_q + 11'd3;
      index = {word[10:7], 2'd0, word[6:0]};
      tbl_write(index, old_value);
      upset(index, 5 + k, -1);
      scrub_enable = 1'b1;
      waited = 0;
      do begin
        @(negedge clk);
        if (++waited > 200) fail("scrubber did not reach the upset word");
      end while (!(u_dut.u_bank[0].scrub_go && !u_dut.u_bank[0].scrub_we && u_dut.u_bank[0].scrub_addr == word));
      read_at = cycle;
      repeat (k) @(negedge clk);
      // Drive the write by hand so that its grant falls k + 1 cycles after the scrub read
      tbl_req = 1'b1;
      tbl_we = 1'b1;
      tbl_idx = {11'd0, index};
      tbl_wdata = new_value;
      @(posedge clk);
      #1 write_at = cycle;
      do @(negedge clk); while (!tbl_ack);
      if (!mask_flush) fail("table write acknowledged without a flush");
      @(posedge clk);
      tbl_req <= 1'b0;
      old_mem[port_addr(index)] = ref_mem[port_addr(index)];
      ref_mem[port_addr(index)] = new_value;
      written_at[port_addr(index)] = cycle;
      repeat (12) @(negedge clk);
      scrub_enable = 1'b0;
      tbl_check(index, new_value, 0, 0);
      $display("[mask] scrub read at %0d, table write granted %0d cycles later: written word kept", read_at,
               write_at - read_at);
    end
  endtask

  // Send one read to each idle bank from port 9. The port register holds a request for one cycle,
  // and the bank takes it from there when its port queue is empty, so the credit is back two
  // cycles after the request and the answer AK_MASK_ANSWER_DELAY cycles after that.
  task automatic idle_bank_reads();
    quiesce();
    for (int b = 0; b < 4; b++) begin
      direct_addr = {2'(b), 11'(table_random.next())};
      direct_go = 1;
      repeat (10) @(negedge clk);
      if (direct_go || !g_port[9].idle()) fail($sformatf("read of bank %0d not answered", b));
      if (g_port[9].credit_after != 3)
        fail($sformatf("read of idle bank %0d: credit back %0d cycles after the request, expected 2",
                       b, g_port[9].credit_after - 1));
    end
    $display("[mask] idle banks: every read taken in the cycle after its request, answered %0d cycles after it",
             AK_MASK_ANSWER_DELAY + 2);
  endtask

  // Bursts: port 9 alone sends a read in every cycle while a credit is left, first to banks at
  // random, then with port 10 on one bank
  task automatic burst_cases();
    localparam int BURST = 64;
    int start;
    quiesce();
    burst_port_bank = -1;
    g_port[9].burst_stalls = 0;
    g_port[9].credit_worst = 0;
    start = cycle;
    g_port[9].burst_left = BURST;
    repeat (BURST + 20) @(negedge clk);
    if (g_port[9].burst_left != 0 || !g_port[9].idle()) fail("burst of port 9 not answered");
    if (g_port[9].burst_stalls != 0)
      fail($sformatf("burst of port 9 waited %0d cycles for a credit", g_port[9].burst_stalls));
    if (g_port[9].credit_worst != 3)
      fail($sformatf("burst of port 9: a credit came back %0d cycles after its request, expected 2",
                     g_port[9].credit_worst - 1));
    if (g_port[9].burst_last_answer - start != BURST + AK_MASK_ANSWER_DELAY + 2)
      fail($sformatf("burst of %0d reads took %0d cycles from the first request to the last answer", BURST,
                     g_port[9].burst_last_answer - start - 1));
    $display("[mask] burst: %0d reads from one port in %0d cycles, the last answered %0d cycles after the first request",
             BURST, BURST, BURST + AK_MASK_ANSWER_DELAY + 1);

    // Two ports share bank 2, so each waits for credits and the bank takes a read in every cycle
    burst_port_bank = 2;
    g_port[9].burst_stalls = 0;
    g_port[10].burst_stalls = 0;
    g_port[9].credit_worst = 0;
    g_port[10].credit_worst = 0;
    start = cycle;
    g_port[9].burst_left = BURST;
    g_port[10].burst_left = BURST;
    repeat (2 * BURST + 20) @(negedge clk);
    if (g_port[9].burst_left != 0 || g_port[10].burst_left != 0 || !g_port[9].idle() || !g_port[10].idle())
      fail("bursts of ports 9 and 10 on bank 2 not answered");
    if (g_port[9].burst_stalls == 0 || g_port[10].burst_stalls == 0) fail("shared bank left a port without a wait");
    if (g_port[9].burst_last_answer - start > 2 * BURST + 8 || g_port[10].burst_last_answer - start > 2 * BURST + 8)
      fail($sformatf("bursts on one bank ended %0d and %0d cycles after they began, beyond one read per cycle",
                     g_port[9].burst_last_answer - start, g_port[10].burst_last_answer - start));
    $display("[mask] shared bank: %0d reads of two ports answered within %0d cycles, credits back within %0d cycles",
             2 * BURST, 2 * BURST + 8,
             (g_port[9].credit_worst > g_port[10].credit_worst ? g_port[9].credit_worst : g_port[10].credit_worst) - 1);
    burst_port_bank = -1;
  endtask

  // A read of a word sent from each cycle of its table write on: once the write has completed, the
  // read returns the new word
  task automatic write_race();
    int strict_before = strict_recent;
    quiesce();
    for (int k = 0; k < 6; k++) begin
      logic [12:0] index = {4'(table_random.draw(16)), 2'(k), 7'(table_random.next())};
      tbl_write(index, table_random.next64());
      repeat (10) @(negedge clk);
      direct_addr = port_addr(index);
      fork
        tbl_write(index, table_random.next64());
        begin
          @(negedge clk);
          repeat (k) @(negedge clk);
          direct_go = 1;
        end
      join
      repeat (10) @(negedge clk);
      if (direct_go || !g_port[9].idle()) fail("read beside a table write not answered");
    end
    if (strict_recent - strict_before < 3)
      fail($sformatf("only %0d reads sent after a write checked for the new word", strict_recent - strict_before));
    $display("[mask] reads beside table writes: %0d sent after the write returned the new word",
             strict_recent - strict_before);
  endtask

  initial begin
    table_random = new("table");
    $display("[mask] reset from random state");
    reset_and_sweep(0);
    $display("[mask] lookups from every port with table traffic");
    random_traffic(1500);
    quiesce();
    for (int i = 0; i < 200; i++) tbl_read_check(13'(table_random.next()));
    $display("[mask] %0d lookups, %0d table writes, %0d reads, %0d flushes", lookups, table_writes, table_reads, flushes);
    if (flushes < table_writes) fail("a table write sent no flush");
    idle_bank_reads();
    burst_cases();
    write_race();
    ecc_cases();
    scrub_meets_write();
    $display("[mask] reset in the middle of traffic");
    ports_pct = 50;
    repeat (100) @(negedge clk);
    reset_and_sweep(1);
    random_traffic(300);
    quiesce();
    if (lookups < 20000) fail($sformatf("only %0d lookups", lookups));
    $display("[mask] %0d lookups, %0d table writes, %0d reads, %0d reads sent just after a write of their word",
             lookups, table_writes, table_reads, strict_recent);
    foreach (ak_tb_pkg::sources[i])
      $display("[mask] source %s: %0d draws", ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    $display("TEST PASSED");
    $finish;
  end

endmodule
