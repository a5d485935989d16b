// Event store testbench
module tb_sto;

  import ak_tb_pkg::ak_tb_random;
  import ak_tb_pkg::print_random;

  `include "ak_pdc_defs.vh"
  `include "ak_secded.vh"
  `include "tb_store_lib.svh"

  localparam int PORTS = 4;
  localparam int NB = AK_BANKS;
  localparam int AW = AK_BANK_ADDR_W;
  localparam int DEPTH = AK_BANK_DEPTH;
  localparam int P_ZRD = 0;
  localparam int P_WRQ = 1;
  localparam int P_FL = 2;
  localparam int P_L1 = 3;
  localparam longint WATCHDOG = 3_000_000;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  logic [AK_CN_W-1:0] ak_cn = '0;
  logic [7:0] cfg_starve = AK_DEFAULT_STARVE;
  logic cfg_scrub_enable = 1'b0;
  logic [15:0] cfg_scrub_interval = AK_DEFAULT_SCRUB_INTERVAL;

  always #5 ak_clk = ~ak_clk;

  // Requesters, one per port and bank
  logic req[PORTS][NB];
  logic we[PORTS][NB];
  logic [AW-1:0] addr[PORTS][NB];
  logic [63:0] wdata[PORTS][NB];
  logic [NB-1:0] p_req[PORTS];
  logic [NB-1:0] p_we[PORTS];
  logic [NB*AW-1:0] p_addr[PORTS];
  logic [NB*64-1:0] p_wdata[PORTS];
  wire [NB-1:0] p_gnt[PORTS];
  wire [NB-1:0] p_rvalid[PORTS];
  wire [NB*64-1:0] p_rdata[PORTS];
  wire [NB-1:0] p_corr[PORTS];
  wire [NB-1:0] p_unc[PORTS];
  wire sto_ecc_corr;
  wire sto_ecc_unc;
  wire sto_log_valid;
  wire [37:0] sto_log;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int b = 0; b < NB; b++) begin
        p_req[p][b] = req[p][b];
        p_we[p][b] = we[p][b];
        p_addr[p][b*AW+:AW] = addr[p][b];
        p_wdata[p][b*64+:64] = wdata[p][b];
      end
    end
  end

  ak_sto dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_cn(ak_cn),
      .ak_cfg_starve(cfg_starve),
      .ak_cfg_scrub_enable(cfg_scrub_enable),
      .ak_cfg_scrub_interval(cfg_scrub_interval),
      .ak_zrd_req(p_req[P_ZRD]),
      .ak_zrd_we(p_we[P_ZRD]),
      .ak_zrd_addr(p_addr[P_ZRD]),
      .ak_zrd_wdata(p_wdata[P_ZRD]),
      .ak_zrd_gnt(p_gnt[P_ZRD]),
      .ak_zrd_rvalid(p_rvalid[P_ZRD]),
      .ak_zrd_rdata(p_rdata[P_ZRD]),
      .ak_zrd_corr(p_corr[P_ZRD]),
      .ak_zrd_unc(p_unc[P_ZRD]),
      .ak_wrq_req(p_req[P_WRQ]),
      .ak_wrq_we(p_we[P_WRQ]),
      .ak_wrq_addr(p_addr[P_WRQ]),
      .ak_wrq_wdata(p_wdata[P_WRQ]),
      .ak_wrq_gnt(p_gnt[P_WRQ]),
      .ak_wrq_rvalid(p_rvalid[P_WRQ]),
      .ak_wrq_rdata(p_rdata[P_WRQ]),
      .ak_wrq_corr(p_corr[P_WRQ]),
      .ak_wrq_unc(p_unc[P_WRQ]),
      .ak_fl_req(p_req[P_FL]),
      .ak_fl_we(p_we[P_FL]),
      .ak_fl_addr(p_addr[P_FL]),
      .ak_fl_wdata(p_wdata[P_FL]),
      .ak_fl_gnt(p_gnt[P_FL]),
      .ak_fl_rvalid(p_rvalid[P_FL]),
      .ak_fl_rdata(p_rdata[P_FL]),
      .ak_fl_corr(p_corr[P_FL]),
      .ak_fl_unc(p_unc[P_FL]),
      .ak_l1_req(p_req[P_L1]),
      .ak_l1_we(p_we[P_L1]),
      .ak_l1_addr(p_addr[P_L1]),
      .ak_l1_wdata(p_wdata[P_L1]),
      .ak_l1_gnt(p_gnt[P_L1]),
      .ak_l1_rvalid(p_rvalid[P_L1]),
      .ak_l1_rdata(p_rdata[P_L1]),
      .ak_l1_corr(p_corr[P_L1]),
      .ak_l1_unc(p_unc[P_L1]),
      .ak_sto_ecc_corr(sto_ecc_corr),
      .ak_sto_ecc_unc(sto_ecc_unc),
      .ak_sto_log_valid(sto_log_valid),
      .ak_sto_log(sto_log)
  );

  // Bank contents as the specification defines them
  logic [63:0] shadow[NB][DEPTH];

  // Reads awaiting their return
  int exp_due[PORTS][NB][$];
  logic [63:0] exp_data[PORTS][NB][$];
  logic exp_corr[PORTS][NB][$];
  logic exp_unc[PORTS][NB][$];
  logic exp_check[PORTS][NB][$];

  // Arbitration model
  int refused[PORTS][NB];
  bit starved[PORTS][NB];
  bit model_on = 1'b0;

  // Place of each starved requester among those starved with it, and how many were starved at once
  int starve_rank[PORTS][NB];
  int starved_at_once[PORTS + 1];
  int starved_grants = 0;

  // Random traffic settings
  real load = 0.0;
  real write_share = 0.5;
  int window = 64;
  bit port_on[PORTS] = '{1'b1, 1'b1, 1'b1, 1'b1};
  bit bank_on[NB] = '{1'b1, 1'b1, 1'b1, 1'b1};

  int cycle = 0;
  longint grants[PORTS];
  longint reads_checked = 0;
  int max_wait[PORTS];
  int wait_now[PORTS][NB];

  // Scrub monitor
  int scrub_reads[NB];
  int last_scrub_read[NB];
  int scrub_gap_min[NB];
  int scrub_gap_max[NB];
  int log_count = 0;
  logic [37:0] log_seen[$];
  int corr_pulses = 0;
  int unc_pulses = 0;

  // Random sources: the request driver and the test sequence
  ak_tb_random request_random = new("requests");
  ak_tb_random test_random = new("test");

  function automatic bit chance(ak_tb_random source, real p);
    return source.draw(1000000) < int'(p * 1_000_000.0);
  endfunction

  task automatic clear_requests();
    for (int p = 0; p < PORTS; p++) begin
      for (int b = 0; b < NB; b++) begin
        req[p][b] = 1'b0;
        we[p][b] = 1'b0;
        addr[p][b] = '0;
        wdata[p][b] = '0;
        refused[p][b] = 0;
        starved[p][b] = 1'b0;
        starve_rank[p][b] = 0;
        wait_now[p][b] = 0;
        exp_due[p][b].delete();
        exp_data[p][b].delete();
        exp_corr[p][b].delete();
        exp_unc[p][b].delete();
        exp_check[p][b].delete();
      end
    end
  endtask

  // Expected grant of one bank
  function automatic int model_grant(int b);
    int pick;
    pick = -1;
    for (int p = 0; p < PORTS; p++) begin
      if (req[p][b] && starved[p][b] && (pick < 0 || refused[p][b] > refused[pick][b])) pick = p;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (pick < 0 && req[p][b]) pick = p;
    end
    return pick;
  endfunction

  // Drive, settle and check every cycle
  event sampled;

  bit   granted [PORTS][NB];

  always begin
    @(negedge ak_clk);
    generate_requests();
    #4;
    sample ();
    ->sampled;
    #2;
    for (int p = 0; p < PORTS; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (granted[p][b]) req[p][b] = 1'b0;
      end
    end
  end

  task automatic step();
    @(sampled);
  endtask

  task automatic generate_requests();
    if (load > 0.0) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int b = 0; b < NB; b++) begin
          if (!req[p][b] && port_on[p] && bank_on[b] && chance(request_random, load)) begin
            req[p][b] = 1'b1;
            we[p][b] = (p == P_WRQ || p == P_FL) ? chance(request_random, write_share) :
                                                    chance(request_random, write_share / 4.0);
            addr[p][b] = AW'(request_random.draw(window));
            wdata[p][b] = request_random.next64();
          end
        end
      end
    end
  endtask

  // True when port q of a bank began its refusals before port p, or in the same cycle at higher priority
  function automatic bit ahead_of(int q, int p, int b);
    return q != p && req[q][b] && (refused[q][b] > refused[p][b] || (refused[q][b] == refused[p][b] && q < p));
  endfunction

  // Starved requesters go in the order their refusals began, the i-th refused at most limit + i - 1 cycles
  task automatic check_starved(int b);
    int count;
    count = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (!req[p][b] || refused[p][b] < cfg_starve) continue;
      count++;
      if (refused[p][b] == cfg_starve) begin
        starve_rank[p][b] = 1;
        for (int q = 0; q < PORTS; q++) if (ahead_of(q, p, b)) starve_rank[p][b]++;
      end
      if (p_gnt[p][b]) begin
        starved_grants++;
        for (int q = 0; q < PORTS; q++) begin
          if (ahead_of(q, p, b))
            tb_fail($sformatf(
                    "bank %0d cycle %0d: starved port %0d granted ahead of port %0d, refused %0d and %0d cycles",
                    b,
                    cycle,
                    p,
                    q,
                    refused[p][b],
                    refused[q][b]
                    ));
        end
      end else if (refused[p][b] >= cfg_starve + starve_rank[p][b] - 1) begin
        tb_fail($sformatf(
                "bank %0d cycle %0d: port %0d refused %0d cycles, starved in place %0d at limit %0d",
                b,
                cycle,
                p,
                refused[p][b] + 1,
                starve_rank[p][b],
                cfg_starve
                ));
      end
    end
    starved_at_once[count]++;
  endtask

  task automatic sample ();
    cycle++;
    for (int p = 0; p < PORTS; p++) for (int b = 0; b < NB; b++) granted[p][b] = 1'b0;
    if (!ak_rst_n) return;
    if (cycle > WATCHDOG) tb_fail("watchdog expired");

    // Returns
    for (int p = 0; p < PORTS; p++) begin
      for (int b = 0; b < NB; b++) begin
        if (p_rvalid[p][b]) begin
          if (exp_due[p][b].size() == 0)
            tb_fail($sformatf("port %0d bank %0d unexpected return", p, b));
          if (exp_due[p][b][0] != cycle)
            tb_fail(
                $sformatf(
                "port %0d bank %0d return at cycle %0d, expected %0d", p, b, cycle, exp_due[p][b][0]
                ));
          if (exp_check[p][b][0]) begin
            if (p_rdata[p][b*64+:64] !== exp_data[p][b][0])
              tb_fail($sformatf(
                      "port %0d bank %0d read %h, expected %h",
                      p,
                      b,
                      p_rdata[p][b*64+:64],
                      exp_data[p][b][0]
                      ));
            if (p_corr[p][b] !== exp_corr[p][b][0] || p_unc[p][b] !== exp_unc[p][b][0])
              tb_fail($sformatf(
                      "port %0d bank %0d ECC result %b%b, expected %b%b",
                      p,
                      b,
                      p_corr[p][b],
                      p_unc[p][b],
                      exp_corr[p][b][0],
                      exp_unc[p][b][0]
                      ));
          end
          reads_checked++;
          void'(exp_due[p][b].pop_front());
          void'(exp_data[p][b].pop_front());
          void'(exp_corr[p][b].pop_front());
          void'(exp_unc[p][b].pop_front());
          void'(exp_check[p][b].pop_front());
        end else if (exp_due[p][b].size() != 0 && exp_due[p][b][0] <= cycle) begin
          tb_fail($sformatf(
                  "port %0d bank %0d read due at cycle %0d not returned", p, b, exp_due[p][b][0]));
        end
      end
    end

    // Grants against the model
    for (int b = 0; b < NB; b++) begin
      int pick;
      pick = model_grant(b);
      for (int p = 0; p < PORTS; p++) begin
        if (p_gnt[p][b] && !req[p][b])
          tb_fail($sformatf("port %0d bank %0d granted without request", p, b));
        if (model_on && (p_gnt[p][b] != (pick == p)))
          tb_fail($sformatf(
                  "bank %0d cycle %0d: port %0d grant %0d, model picks port %0d",
                  b,
                  cycle,
                  p,
                  p_gnt[p][b],
                  pick
                  ));
      end
      check_starved(b);
      for (int p = 0; p < PORTS; p++) begin
        if (req[p][b] && !p_gnt[p][b]) begin
          refused[p][b]++;
          starved[p][b] = refused[p][b] >= cfg_starve;
          wait_now[p][b]++;
        end else begin
          refused[p][b] = 0;
          starved[p][b] = 1'b0;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (p_gnt[p][b]) begin
          grants[p]++;
          if (wait_now[p][b] > max_wait[p]) max_wait[p] = wait_now[p][b];
          wait_now[p][b] = 0;
          if (we[p][b]) begin
            shadow[b][addr[p][b]] = wdata[p][b];
          end else begin
            exp_due[p][b].push_back(cycle + 3);
            exp_data[p][b].push_back(shadow[b][addr[p][b]]);
            exp_corr[p][b].push_back(1'b0);
            exp_unc[p][b].push_back(1'b0);
            exp_check[p][b].push_back(1'b1);
          end
          granted[p][b] = 1'b1;
        end
      end
    end

    // Scrub reads are the accesses no port was granted
    for (int b = 0; b < NB; b++) begin
      logic en;
      logic wr;
      logic any;
      case (b)
        0: begin
          en = dut.u_bank[0].access;
          wr = dut.u_bank[0].write;
        end
        1: begin
          en = dut.u_bank[1].access;
          wr = dut.u_bank[1].write;
        end
        2: begin
          en = dut.u_bank[2].access;
          wr = dut.u_bank[2].write;
        end
        default: begin
          en = dut.u_bank[3].access;
          wr = dut.u_bank[3].write;
        end
      endcase
      any = p_gnt[0][b] | p_gnt[1][b] | p_gnt[2][b] | p_gnt[3][b];
      if (en && !any) begin
        if (!cfg_scrub_enable && !wr) tb_fail($sformatf("bank %0d scrub read while disabled", b));
        if (!wr) begin
          if (scrub_reads[b] > 0) begin
            int gap;
            gap = cycle - last_scrub_read[b];
            if (gap < scrub_gap_min[b]) scrub_gap_min[b] = gap;
            if (gap > scrub_gap_max[b]) scrub_gap_max[b] = gap;
          end
          scrub_reads[b]++;
          last_scrub_read[b] = cycle;
        end
      end
    end

    if (sto_log_valid) log_seen.push_back(sto_log);
    if (sto_ecc_corr) corr_pulses++;
    if (sto_ecc_unc) unc_pulses++;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    load = 0.0;
    for (int n = 0; n < 2000; n++) begin
      bit busy;
      busy = 1'b0;
      for (int p = 0; p < PORTS; p++)
      for (int b = 0; b < NB; b++) busy |= req[p][b] || exp_due[p][b].size() != 0;
      if (!busy) return;
      step();
    end
    tb_fail("requests did not drain");
  endtask

  task automatic reset_dut();
    @(negedge ak_clk);
    ak_rst_n = 1'b0;
    clear_requests();
    repeat (3) @(negedge ak_clk);
    ak_rst_n = 1'b1;
  endtask

  // Write every word of every bank with zero data through the fl port
  task automatic sweep();
    $display("[tb_sto] sweep through the fl port");
    model_on = 1'b1;
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge ak_clk);
      for (int b = 0; b < NB; b++) begin
        req[P_FL][b] = 1'b1;
        we[P_FL][b] = 1'b1;
        addr[P_FL][b] = AW'(a);
        wdata[P_FL][b] = '0;
      end
      step();
      for (int b = 0; b < NB; b++)
      if (!granted[P_FL][b]) tb_fail("sweep write not granted at once");
    end
  endtask

  // One port access, waiting for its grant
  task automatic access (int p, int b, bit w, int a, logic [63:0] d);
    @(negedge ak_clk);
    req[p][b] = 1'b1;
    we[p][b] = w;
    addr[p][b] = AW'(a);
    wdata[p][b] = d;
    step();
    while (!granted[p][b]) step();
  endtask

  // Write and let it reach the array
  // The bank takes an access in the cycle after its grant.
  task automatic write_word(int p, int b, int a, logic [63:0] d);
    access (p, b, 1'b1, a, d);
    repeat (2) step();
  endtask

  // Read and expect a result
  task automatic read_expect(int p, int b, int a, logic [63:0] d, logic c, logic u);
    int due;
    access (p, b, 1'b0, a, '0);
    due = exp_due[p][b][$];
    exp_data[p][b][$] = d;
    exp_corr[p][b][$] = c;
    exp_unc[p][b][$] = u;
    while (exp_due[p][b].size() != 0) step();
  endtask

  function automatic logic [71:0] mem_word(int b, int a);
    case (b)
      0: return dut.u_bank[0].u_ram.mem[a];
      1: return dut.u_bank[1].u_ram.mem[a];
      2: return dut.u_bank[2].u_ram.mem[a];
      default: return dut.u_bank[3].u_ram.mem[a];
    endcase
  endfunction

  task automatic mem_flip(int b, int a, int bit_index);
    case (b)
      0: dut.u_bank[0].u_ram.mem[a][bit_index] = ~dut.u_bank[0].u_ram.mem[a][bit_index];
      1: dut.u_bank[1].u_ram.mem[a][bit_index] = ~dut.u_bank[1].u_ram.mem[a][bit_index];
      2: dut.u_bank[2].u_ram.mem[a][bit_index] = ~dut.u_bank[2].u_ram.mem[a][bit_index];
      default: dut.u_bank[3].u_ram.mem[a][bit_index] = ~dut.u_bank[3].u_ram.mem[a][bit_index];
    endcase
  endtask

  // Random traffic from every port with the arbitration and data model
  task automatic test_arb();
    int limits[4] = '{16, 1, 3, 255};
    sweep();
    for (int k = 0; k < 4; k++) begin
      cfg_starve = 8'(limits[k]);
      load = (k == 0) ? 0.6 : 0.9;
      window = (k == 2) ? 8 : 64;
      for (int p = 0; p < PORTS; p++) max_wait[p] = 0;
      $display("[tb_sto] random traffic, starvation limit %0d, load %0.2f, %0d words", limits[k],
               load, window);
      run(20000);
      $display("[tb_sto]   grants zrd %0d wrq %0d fl %0d l1 %0d, longest waits %0d %0d %0d %0d",
               grants[0], grants[1], grants[2], grants[3], max_wait[0], max_wait[1], max_wait[2],
               max_wait[3]);
      for (int p = 0; p < PORTS; p++) begin
        if (max_wait[p] > limits[k] + PORTS - 1)
          tb_fail($sformatf("port %0d waited %0d cycles beyond the starvation limit", p, max_wait[p]
                  ));
      end
      drain();
    end

    // Every port asks for one bank every cycle
    for (int k = 0; k < 3; k++) begin
      int l1_before;
      cfg_starve = 8'(limits[k]);
      load = 1.0;
      write_share = 0.3;
      for (int b = 1; b < NB; b++) bank_on[b] = 1'b0;
      l1_before = int'(grants[P_L1]);
      for (int p = 0; p < PORTS; p++) max_wait[p] = 0;
      $display("[tb_sto] saturated bank 0, starvation limit %0d", limits[k]);
      run(4000);
      $display("[tb_sto]   l1 took %0d grants, longest wait %0d", int'(grants[P_L1]) - l1_before,
               max_wait[P_L1]);
      if (int'(grants[P_L1]) - l1_before < 4000 / (limits[k] + PORTS))
        tb_fail("l1 starved on a saturated bank");
      if (max_wait[P_L1] < limits[k])
        tb_fail("l1 never reached the starvation limit on a saturated bank");
      if (max_wait[P_L1] > limits[k] + PORTS - 1) tb_fail("l1 waited beyond the starvation limit");
      drain();
      for (int b = 1; b < NB; b++) bank_on[b] = 1'b1;
    end
    write_share = 0.5;

    // Read after write on one word, back to back
    $display("[tb_sto] read after write, back to back");
    for (int n = 0; n < 200; n++) begin
      int b;
      int a;
      logic [63:0] d;
      b = test_random.draw(NB);
      a = test_random.draw(DEPTH);
      d = test_random.next64();
      @(negedge ak_clk);
      req[P_WRQ][b] = 1'b1;
      we[P_WRQ][b] = 1'b1;
      addr[P_WRQ][b] = AW'(a);
      wdata[P_WRQ][b] = d;
      req[P_L1][b] = 1'b1;
      we[P_L1][b] = 1'b0;
      addr[P_L1][b] = AW'(a);
      step();
      drain();
    end
    $display("[tb_sto] %0d reads checked", reads_checked);
  endtask

  // The zone reader holds a bank back to back while the other three ports start waiting at the given
  // offsets, and the bank's scrubber waits for an idle cycle
  task automatic starve_round(int b, int offsets[PORTS]);
    bit done[PORTS];
    int reads_before;
    int start;
    for (int p = 0; p < PORTS; p++) done[p] = (p == P_ZRD);
    start = cycle;
    reads_before = scrub_reads[b];
    for (int t = 0; !(done[P_WRQ] && done[P_FL] && done[P_L1]); t++) begin
      @(negedge ak_clk);
      if (!req[P_ZRD][b]) begin
        req[P_ZRD][b]  = 1'b1;
        we[P_ZRD][b]   = 1'b0;
        addr[P_ZRD][b] = AW'(test_random.draw(window));
      end
      for (int p = 1; p < PORTS; p++) begin
        if (t == offsets[p]) begin
          req[p][b] = 1'b1;
          we[p][b] = (p != P_L1);
          addr[p][b] = AW'(test_random.draw(window));
          wdata[p][b] = test_random.next64();
        end
      end
      step();
      for (int p = 1; p < PORTS; p++) if (granted[p][b]) done[p] = 1'b1;
      if (cycle - start > 4 * 255 + 16) tb_fail("starved ports never granted");
    end
    drain();
    run(3 * cfg_scrub_interval);
    if (scrub_reads[b] == reads_before)
      tb_fail($sformatf("bank %0d scrubber got no cycle after the ports let go", b));
  endtask

  // Several starved requesters on one bank, in directed rounds and at full load
  task automatic test_starve();
    int limits[4] = '{16, 1, 3, 255};
    int patterns[9][3] = '{
        '{0, 0, 0},
        '{1, 0, 0},
        '{0, 1, 0},
        '{0, 0, 1},
        '{1, 1, 0},
        '{2, 1, 0},
        '{1, 0, 1},
        '{2, 0, 1},
        '{0, 2, 1}
    };
    sweep();
    window = 16;
    cfg_scrub_interval = 16'd8;
    cfg_scrub_enable = 1'b1;
    for (int k = 0; k < 4; k++) begin
      cfg_starve = 8'(limits[k]);
      for (int n = 0; n <= PORTS; n++) starved_at_once[n] = 0;
      $display("[tb_sto] five requesters on one bank, starvation limit %0d", limits[k]);
      for (int b = 0; b < NB; b++) begin
        foreach (patterns[i]) begin
          int offsets[PORTS];
          offsets[P_ZRD] = 0;
          for (int p = 1; p < PORTS; p++) offsets[p] = patterns[i][p-1];
          starve_round(b, offsets);
        end
      end
      $display("[tb_sto]   directed: cycles with 0 to 4 starved at once %0d %0d %0d %0d %0d",
               starved_at_once[0], starved_at_once[1], starved_at_once[2], starved_at_once[3],
               starved_at_once[4]);
      if (starved_at_once[3] == 0) tb_fail("three requesters were never starved at once");
      if (starved_at_once[4] != 0) tb_fail("four requesters starved at once");

      // Every port at full load on one bank
      if (limits[k] < 255) begin
        for (int n = 0; n <= PORTS; n++) starved_at_once[n] = 0;
        load = 1.0;
        write_share = 0.3;
        for (int b = 1; b < NB; b++) bank_on[b] = 1'b0;
        run(4000);
        load = 0.0;
        drain();
        for (int b = 1; b < NB; b++) bank_on[b] = 1'b1;
        write_share = 0.5;
        $display("[tb_sto]   saturated: cycles with 0 to 4 starved at once %0d %0d %0d %0d %0d",
                 starved_at_once[0], starved_at_once[1], starved_at_once[2], starved_at_once[3],
                 starved_at_once[4]);
        if (starved_at_once[4] != 0) tb_fail("four requesters starved at once");
      end
    end
    cfg_scrub_enable = 1'b0;
    $display("[tb_sto] %0d grants to starved ports checked against their place", starved_grants);
  endtask

  // Single and double upsets through the RAM array
  task automatic test_ecc();
    sweep();
    cfg_scrub_enable = 1'b0;
    $display("[tb_sto] single upsets in every bit");
    for (int i = 0; i < 72; i++) begin
      int b;
      int a;
      logic [63:0] d;
      b = i % NB;
      a = test_random.draw(DEPTH);
      d = test_random.next64();
      write_word(P_WRQ, b, a, d);
      if (mem_word(b, a) !== tb_encode(d))
        tb_fail($sformatf("bank %0d word %0d not encoded as specified", b, a));
      mem_flip(b, a, i);
      read_expect(i % PORTS, b, a, d, 1'b1, 1'b0);
      if (mem_word(b, a) === tb_encode(d)) tb_fail("a port read wrote the word back");
    end
    $display("[tb_sto] double upsets");
    for (int n = 0; n < 200; n++) begin
      int b;
      int a;
      int i;
      int j;
      logic [63:0] d;
      logic [71:0] code;
      b = test_random.draw(NB);
      a = test_random.draw(DEPTH);
      i = test_random.draw(72);
      j = (i + 1 + test_random.draw(71)) % 72;
      d = test_random.next64();
      write_word(P_FL, b, a, d);
      mem_flip(b, a, i);
      mem_flip(b, a, j);
      code = mem_word(b, a);
      read_expect(test_random.draw(PORTS), b, a, code[63:0], 1'b0, 1'b1);
    end
    if (log_seen.size() != 0) tb_fail("port reads produced store log entries");
  endtask

  // Scrubber write-back, results and the dropped write-back
  task automatic test_scrub();
    int planted_corr[NB][$];
    int planted_unc[NB][$];
    logic [63:0] planted_data[NB][DEPTH];
    int expect_logs;
    sweep();
    ak_cn = 12'h5A5;
    cfg_scrub_interval = 16'd1;
    $display("[tb_sto] scrub pass over upsets");
    for (int b = 0; b < NB; b++) begin
      for (int n = 0; n < 6; n++) begin
        int a;
        logic [63:0] d;
        a = 100 + 500 * n + 7 * b;
        d = test_random.next64();
        write_word(P_WRQ, b, a, d);
        planted_data[b][a] = d;
        mem_flip(b, a, test_random.draw(72));
        if (n == 5) begin
          mem_flip(b, a, (a % 2 == 0) ? 64 : 0);
          if (mem_word(b, a) == tb_encode(d)) mem_flip(b, a, 10);
          planted_unc[b].push_back(a);
        end else begin
          planted_corr[b].push_back(a);
        end
      end
    end
    log_seen.delete();
    cfg_scrub_enable = 1'b1;
    run(DEPTH * 8);
    cfg_scrub_enable = 1'b0;
    run(20);
    for (int b = 0; b < NB; b++) begin
      $display("[tb_sto]   bank %0d: %0d scrub reads, gap %0d to %0d cycles", b, scrub_reads[b],
               scrub_gap_min[b], scrub_gap_max[b]);
      if (scrub_reads[b] < DEPTH) tb_fail("scrubber did not cover the bank");
      foreach (planted_corr[b][k]) begin
        int a;
        a = planted_corr[b][k];
        if (mem_word(b, a) !== tb_encode(planted_data[b][a]))
          tb_fail($sformatf("bank %0d word %0d not written back corrected", b, a));
      end
    end
    expect_logs = 0;
    for (int b = 0; b < NB; b++) begin
      foreach (planted_corr[b][k]) begin
        int found;
        found = 0;
        foreach (log_seen[e]) begin
          if (log_seen[e] == {2'b00, 2'(b), 12'(planted_corr[b][k]), AK_SRC_STO, 5'(AK_FLAG_ECC_CORR),
                              12'h5A5})
            found++;
        end
        if (found == 0)
          tb_fail($sformatf("no corrected log entry for bank %0d word %0d", b, planted_corr[b][k]));
        expect_logs++;
      end
      foreach (planted_unc[b][k]) begin
        int found;
        found = 0;
        foreach (log_seen[e]) begin
          if (log_seen[e] == {2'b00, 2'(b), 12'(planted_unc[b][k]), AK_SRC_STO, 5'(AK_FLAG_ECC_UNC),
                              12'h5A5})
            found++;
        end
        if (found == 0)
          tb_fail($sformatf("no uncorrectable log entry for bank %0d word %0d", b, planted_unc[b][k]
                  ));
        expect_logs++;
      end
    end
    $display("[tb_sto]   %0d log entries, %0d corrected and %0d uncorrectable pulses",
             log_seen.size(), corr_pulses, unc_pulses);
    if (corr_pulses + unc_pulses != log_seen.size())
      tb_fail("counter pulses differ from log entries");
    foreach (log_seen[e]) begin
      if (log_seen[e][16:12] == 5'(AK_FLAG_ECC_CORR) && log_seen[e][11:0] != 12'h5A5)
        tb_fail("log entry without the current crossing");
    end
    if (log_seen.size() < expect_logs) tb_fail("log entries lost");

    // A port write after the scrub read drops the write-back
    $display("[tb_sto] port write after the scrub read");
    for (int d = 0; d <= 6; d++) begin
      int b;
      int a;
      int seen;
      logic [63:0] old_data;
      logic [63:0] new_data;
      b = d % NB;
      a = 3000 + d;
      old_data = test_random.next64();
      new_data = ~old_data;
      write_word(P_WRQ, b, a, old_data);
      mem_flip(b, a, 5);
      log_seen.delete();
      cfg_scrub_enable = 1'b1;
      seen = -1;
      for (int n = 0; n < DEPTH * 8 && seen < 0; n++) begin
        step();
        case (b)
          0:
          if (dut.u_bank[0].access && !dut.u_bank[0].write && dut.u_bank[0].addr == AW'(a))
            seen = cycle;
          1:
          if (dut.u_bank[1].access && !dut.u_bank[1].write && dut.u_bank[1].addr == AW'(a))
            seen = cycle;
          2:
          if (dut.u_bank[2].access && !dut.u_bank[2].write && dut.u_bank[2].addr == AW'(a))
            seen = cycle;
          default:
          if (dut.u_bank[3].access && !dut.u_bank[3].write && dut.u_bank[3].addr == AW'(a))
            seen = cycle;
        endcase
      end
      if (seen < 0) tb_fail("scrubber never read the planted word");
      cfg_scrub_enable = 1'b0;
      if (d > 0) begin
        repeat (d - 1) step();
        access (P_WRQ, b, 1'b1, a, new_data);
        if (cycle != seen + d) tb_fail("port write not granted at the planned cycle");
      end
      run(20);
      if (d == 0) begin
        if (mem_word(b, a) !== tb_encode(old_data))
          tb_fail("scrubber did not write back the corrected word");
      end else begin
        if (mem_word(b, a) !== tb_encode(new_data))
          tb_fail($sformatf(
                  "write %0d cycles after the scrub read was overwritten by the write-back", d));
      end
      begin
        int found;
        found = 0;
        foreach (log_seen[e]) begin
          if (log_seen[e][37:17] == {2'b00, 2'(b), 12'(a), AK_SRC_STO}) begin
            if (log_seen[e][16:12] != 5'(AK_FLAG_ECC_CORR))
              tb_fail("planted word not logged as corrected");
            found++;
          end
        end
        if (found != 1) tb_fail($sformatf("planted word logged %0d times, expected once", found));
      end
      $display("[tb_sto]   write %0d cycles after the scrub read: word holds the %s data", d,
               (d == 0) ? "corrected" : "new");
    end
  endtask

  // Spacing of scrub reads on idle banks
  task automatic test_scrub_rate();
    int intervals[2] = '{16, 8};
    sweep();
    foreach (intervals[k]) begin
      cfg_scrub_interval = 16'(intervals[k]);
      for (int b = 0; b < NB; b++) begin
        scrub_reads[b]   = 0;
        scrub_gap_min[b] = 1 << 30;
        scrub_gap_max[b] = 0;
      end
      cfg_scrub_enable = 1'b1;
      run(4000);
      cfg_scrub_enable = 1'b0;
      run(40);
      for (int b = 0; b < NB; b++) begin
        $display("[tb_sto] interval %0d bank %0d: %0d scrub reads, gap %0d to %0d cycles",
                 intervals[k], b, scrub_reads[b], scrub_gap_min[b], scrub_gap_max[b]);
        if (scrub_gap_min[b] != intervals[k] || scrub_gap_max[b] != intervals[k])
          tb_fail($sformatf(
                  "idle bank scrubbed every %0d to %0d cycles, interval %0d",
                  scrub_gap_min[b],
                  scrub_gap_max[b],
                  intervals[k]
                  ));
      end
    end
  endtask

  // Three-cycle return while other banks are busy
  initial begin
    string name;
    for (int p = 0; p < PORTS; p++) grants[p] = 0;
    for (int b = 0; b < NB; b++) begin
      scrub_reads[b]   = 0;
      scrub_gap_min[b] = 1 << 30;
      scrub_gap_max[b] = 0;
    end
    clear_requests();
    if (!$value$plusargs("test=%s", name)) name = "arb";
    $display("[tb_sto] test %s", name);
    reset_dut();
    case (name)
      "arb": test_arb();
      "ecc": test_ecc();
      "starve": test_starve();
      "scrub": test_scrub();
      "scrub_rate": test_scrub_rate();
      default: tb_fail({"unknown test ", name});
    endcase
    drain();
    $display("[tb_sto] %0d cycles", cycle);
    print_random();
    $display("TEST PASSED");
    $finish;
  end

endmodule
