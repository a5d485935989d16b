// Netlist reset and upset testbench
`timescale 1ns / 1ps
module tb_ak_netlist;

`include "ak_pdc_defs.vh"
`include "ak_csr_regs.vh"
`ifndef AK_NETLIST_GATES
`include "ak_netlist_upset.svh"
`endif

  localparam integer RESET_CYCLES = 8;
  localparam integer PERIOD = 12;
  localparam integer UPSET_HOLD = 40;
  localparam [31:0] TEST_LATENCY = 32'd12;
  localparam [31:0] TEST_WINDOW = 32'd10;

  reg ak_clk = 1'b0;
  reg ak_rst_n = 1'b1;
  always #5 ak_clk = ~ak_clk;

  // APB master
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [15:0] paddr = 16'h0;
  reg [31:0] pwdata = 32'h0;
  reg [3:0] pstrb = 4'h0;
  reg [2:0] pprot = 3'h0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire busy;
  reg strobe = 1'b0;
  reg mark = 1'b0;
  integer cycle = 0;
  integer release_cycle = 1 << 30;

`ifdef AK_NETLIST_CSR
  // Models of the units around ak_csr
  reg [3:0] sweep_done = 4'h0;
  wire strobe_out, ready, swap_req, resync_hold, resync_close, resync_rebuild, resync_restart, tbl_we;
  wire [11:0] cn;
  wire [15:0] cfg_link_enable, cfg_link_format, cfg_hit_mode, cfg_mon_period, cfg_scrub_interval;
  wire [4:0] cfg_window;
  wire [9:0] cfg_latency;
  wire [6:0] cfg_mrg_busy;
  wire [5:0] cfg_l1_busy;
  wire [7:0] cfg_starve;
  wire cfg_scrub_enable;
  wire [11:0] swap_cn;
  wire [3:0] tbl_req;
  wire [2:0] tbl_sel;
  wire [23:0] tbl_idx;
  wire [63:0] tbl_wdata;

  ak_csr dut (
      .ak_clk(ak_clk), .ak_rst_n(ak_rst_n),
      .ak_psel_i(psel), .ak_penable_i(penable), .ak_pwrite_i(pwrite), .ak_paddr_i(paddr),
      .ak_pwdata_i(pwdata), .ak_pstrb_i(pstrb), .ak_pprot_i(pprot), .ak_prdata_o(prdata),
      .ak_pready_o(pready), .ak_pslverr_o(pslverr), .ak_irq_o(irq), .ak_busy_o(busy),
      .ak_bx_strobe_i(strobe), .ak_bx_mark_i(1'b0), .ak_strobe(strobe_out), .ak_cn(cn), .ak_ready(ready),
      .ak_sweep_done(sweep_done),
      .ak_cfg_link_enable(cfg_link_enable), .ak_cfg_link_format(cfg_link_format), .ak_cfg_hit_mode(cfg_hit_mode),
      .ak_cfg_window(cfg_window), .ak_cfg_latency(cfg_latency), .ak_cfg_mrg_busy(cfg_mrg_busy),
      .ak_cfg_l1_busy(cfg_l1_busy), .ak_cfg_starve(cfg_starve), .ak_cfg_mon_period(cfg_mon_period),
      .ak_cfg_scrub_enable(cfg_scrub_enable), .ak_cfg_scrub_interval(cfg_scrub_interval),
      .ak_swap_req(swap_req), .ak_swap_cn(swap_cn), .ak_swap_done(1'b0),
      .ak_resync_hold(resync_hold), .ak_resync_close(resync_close), .ak_resync_rebuild(resync_rebuild),
      .ak_resync_restart(resync_restart),
      .ak_front_idle(1'b1), .ak_wr_idle(1'b1), .ak_zrd_idle(1'b1), .ak_l1_idle(1'b1), .ak_rebuild_done(1'b0),
      .ak_mrg_busy(1'b0), .ak_l1_busy(1'b0), .ak_store_used(13'd0), .ak_retired(13'd0), .ak_retired_evt(1'b0),
      .ak_hmap_idle(1'b1), .ak_hmap_swap_evt(1'b0), .ak_cnt_evt(25'd0), .ak_late_evt(1'b0),
      .ak_ecc_corr_evt({AK_ECC_SOURCES{1'b0}}), .ak_ecc_unc_evt({AK_ECC_SOURCES{1'b0}}),
      .ak_discard_evt(16'd0), .ak_masked_evt({16 * AK_MASKED_W{1'b0}}), .ak_link_evt(128'd0),
      .ak_log_valid(24'd0), .ak_log({24 * 38{1'b0}}), .ak_log_drop({AK_WR_LOG_DROP_W{1'b0}}), .ak_l1_log_drop(1'b0),
      .ak_tbl_req(tbl_req), .ak_tbl_we(tbl_we), .ak_tbl_sel(tbl_sel), .ak_tbl_idx(tbl_idx),
      .ak_tbl_wdata(tbl_wdata), .ak_tbl_ack(4'h0), .ak_tbl_rdata(256'd0), .ak_tbl_corr(4'h0), .ak_tbl_unc(4'h0)
  );

  // Report the sweep done a while after the release edge
  always @(posedge ak_clk) if (cycle == release_cycle + 60) sweep_done <= 4'hF;

  wire [7:0] zone_tvalid = 8'h00;
  wire ro_tvalid = 1'b0;
  wire [11:0] unit_control = {strobe_out, ready, swap_req, resync_hold, resync_close, resync_rebuild, resync_restart,
                              tbl_we, tbl_req};
  localparam UNIT_CONTROL_NAMES = "ak_strobe ak_ready ak_swap_req ak_resync_* ak_tbl_we ak_tbl_req";
`else
  reg [511:0] link_data = 512'h0;
  reg [15:0] link_valid = 16'h0;
  reg l1a_valid = 1'b0;
  reg [9:0] l1a_crossing = 10'h0;
  wire [7:0] zone_tvalid;
  wire [511:0] zone_tdata;
  wire [7:0] zone_tlast;
  wire ro_tvalid;
  wire [63:0] ro_tdata;
  wire ro_tlast;

  ak_pdc dut (
      .ak_clk(ak_clk), .ak_rst_n(ak_rst_n),
      .ak_link_data_i(link_data), .ak_link_valid_i(link_valid),
      .ak_bx_strobe_i(strobe), .ak_bx_mark_i(mark), .ak_l1a_valid_i(l1a_valid), .ak_l1a_crossing_i(l1a_crossing),
      .ak_busy_o(busy),
      .ak_zone_tvalid_o(zone_tvalid), .ak_zone_tready_i(8'hFF), .ak_zone_tdata_o(zone_tdata),
      .ak_zone_tlast_o(zone_tlast),
      .ak_ro_tvalid_o(ro_tvalid), .ak_ro_tready_i(1'b1), .ak_ro_tdata_o(ro_tdata), .ak_ro_tlast_o(ro_tlast),
      .ak_psel_i(psel), .ak_penable_i(penable), .ak_pwrite_i(pwrite), .ak_paddr_i(paddr),
      .ak_pwdata_i(pwdata), .ak_pstrb_i(pstrb), .ak_pprot_i(pprot), .ak_prdata_o(prdata),
      .ak_pready_o(pready), .ak_pslverr_o(pslverr), .ak_irq_o(irq)
  );

  wire [11:0] unit_control = 12'h0;
  localparam UNIT_CONTROL_NAMES = "";
`endif

  integer errors = 0;
  integer checked = 0;
  integer first_known = -1;
  reg checking = 1'b0;
  string test;
  integer run_cycles;
  reg model_run = 1'b0;
  integer strobes = 0;
  integer accepts = 0;

  always @(posedge ak_clk) cycle <= cycle + 1;

  // Count the cycles in which each stream was valid
  integer zone_valid_cycles = 0;
  integer readout_valid_cycles = 0;
  always @(negedge ak_clk) begin
    if (zone_tvalid !== 8'h00 && zone_tvalid !== 8'hxx) zone_valid_cycles = zone_valid_cycles + 1;
    if (ro_tvalid === 1'b1) readout_valid_cycles = readout_valid_cycles + 1;
  end

  task fail(input string reason);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("[netlist] check failed at cycle %0d: %0s", cycle, reason);
    end
  endtask

  // Control outputs, one bit each
  wire [18:0] control = {pready, pslverr, busy, irq, zone_tvalid, ro_tvalid, 6'h0};

  function [8*24-1:0] control_name(input integer bit_index);
    begin
      case (bit_index)
        18: control_name = "ak_pready_o";
        17: control_name = "ak_pslverr_o";
        16: control_name = "ak_busy_o";
        15: control_name = "ak_irq_o";
        6: control_name = "ak_ro_tvalid_o";
        default: control_name = (bit_index >= 7 && bit_index <= 14) ? "ak_zone_tvalid_o" : "";
      endcase
    end
  endfunction

  // Check every control output known at each falling edge once checking starts
  integer bit_index;
  always @(negedge ak_clk) begin
    if (checking) begin
      checked = checked + 1;
      for (bit_index = 6; bit_index < 19; bit_index = bit_index + 1)
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1)
          fail($sformatf("%0s unknown", control_name(bit_index)));
      if (^unit_control === 1'bx) fail($sformatf("a unit control output unknown (%0s)", UNIT_CONTROL_NAMES));
    end
  end

  // Compare the control outputs with the reset table
  task check_reset_values(input string phase);
    begin
      if (pready !== 1'b0) fail($sformatf("ak_pready_o not 0 %0s", phase));
      if (pslverr !== 1'b0) fail($sformatf("ak_pslverr_o not 0 %0s", phase));
      if (busy !== 1'b1) fail($sformatf("ak_busy_o not 1 %0s", phase));
      if (irq !== 1'b0) fail($sformatf("ak_irq_o not 0 %0s", phase));
      if (zone_tvalid !== 8'h00) fail($sformatf("ak_zone_tvalid_o not 0 %0s", phase));
      if (ro_tvalid !== 1'b0) fail($sformatf("ak_ro_tvalid_o not 0 %0s", phase));
    end
  endtask

  // Strobes every PERIOD cycles after the release edge
  always @(negedge ak_clk) begin
    if (!model_run) begin
      strobe <= cycle > release_cycle && (cycle - release_cycle) % PERIOD == 0;
      if (cycle > release_cycle && (cycle - release_cycle) % PERIOD == 0) strobes = strobes + 1;
    end
  end

`ifndef AK_NETLIST_CSR
  // Accepts and discarded link words during the sweep
  always @(negedge ak_clk) begin
    if (!model_run) begin
      l1a_valid <= cycle > release_cycle + 40 && (cycle - release_cycle) % 97 == 0;
      if (cycle > release_cycle + 40 && (cycle - release_cycle) % 97 == 0) accepts = accepts + 1;
      l1a_crossing <= strobes[9:0];
      link_valid <= cycle > release_cycle ? {16{cycle[0]}} : 16'h0;
      link_data <= {16{32'h5A3C_96E1 ^ cycle}};
    end
  end

  // Vectors of the reference-model run, one a cycle, applied at the falling edge before the rising edge
  // that samples them. The stimulus and stream logs take the cycle number of that rising edge, as the
  // logs of the top-level testbench do.
  localparam integer VECTOR_DEPTH = 32768;
  reg [543:0] vector [0:VECTOR_DEPTH-1];
  reg [543:0] applied;
  integer vector_cycles = 0;
  integer stim_fd = 0;
  integer stream_fd = 0;
  integer link_index, zone_index;
  integer beats = 0;
  integer trailers = 0;
  reg logged_rst_n = 1'b1;

  always @(negedge ak_clk) begin
    if (model_run && cycle < vector_cycles) begin
      applied = vector[cycle];
      if (^applied === 1'bx) fail($sformatf("vector %0d unknown", cycle));
      ak_rst_n = applied[541];
      strobe = applied[540];
      mark = applied[539];
      l1a_valid = applied[538];
      l1a_crossing = applied[537:528];
      link_valid = applied[527:512];
      link_data = applied[511:0];
      if (ak_rst_n !== logged_rst_n) $fwrite(stim_fd, "RST %0d %0d\n", cycle, ak_rst_n);
      logged_rst_n = ak_rst_n;
      if (strobe) begin
        $fwrite(stim_fd, "S %0d %0d\n", cycle, mark);
        strobes = strobes + 1;
      end
      if (l1a_valid) begin
        $fwrite(stim_fd, "A %0d %0d\n", cycle, l1a_crossing);
        accepts = accepts + 1;
      end
      for (link_index = 0; link_index < 16; link_index = link_index + 1)
        if (link_valid[link_index])
          $fwrite(stim_fd, "L %0d %0d %08x\n", cycle, link_index, link_data[32*link_index+:32]);
    end
  end

  // Log every beat that the next rising edge takes, with tready held high
  always @(negedge ak_clk) begin
    if (model_run && stream_fd != 0) begin
      for (zone_index = 0; zone_index < 8; zone_index = zone_index + 1)
        if (zone_tvalid[zone_index] === 1'b1) begin
          $fwrite(stream_fd, "Z %0d %0d %016x %0d\n", cycle, zone_index, zone_tdata[64*zone_index+:64],
                  zone_tlast[zone_index]);
          beats = beats + 1;
        end
      if (ro_tvalid === 1'b1) begin
        $fwrite(stream_fd, "R %0d %016x %0d\n", cycle, ro_tdata, ro_tlast);
        beats = beats + 1;
        if (ro_tlast === 1'b1) trailers = trailers + 1;
      end
    end
  end
`endif

  // One APB transfer, driven at falling edges
  task apb(input write, input [15:0] address, input [31:0] wdata, output [31:0] rdata, output error);
    integer waits;
    begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = address;
      pwdata = wdata;
      pstrb = write ? 4'hF : 4'h0;
      @(negedge ak_clk);
      penable = 1'b1;
      waits = 0;
      while (pready !== 1'b1 && waits < 1000) begin
        @(negedge ak_clk);
        waits = waits + 1;
      end
      if (waits >= 1000) fail("APB access never completed");
      rdata = prdata;
      error = pslverr;
`ifndef AK_NETLIST_CSR
      if (model_run && write) $fwrite(stim_fd, "W %0d %x %x %x %0d\n", cycle, address, wdata, pstrb, error);
      if (model_run && !write) $fwrite(stim_fd, "R %0d %x %x %0d\n", cycle, address, rdata, error);
`endif
      @(negedge ak_clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      pstrb = 4'h0;
    end
  endtask

  reg [31:0] data;
  reg error;

  task expect_read(input [15:0] address, input [31:0] mask, input [31:0] expected, input string what);
    begin
      apb(1'b0, address, 32'h0, data, error);
      if (error !== 1'b0) fail($sformatf("%0s: PSLVERR on read", what));
      else if ((data & mask) !== expected)
        fail($sformatf("%0s: read 0x%08x, expected 0x%08x under mask 0x%08x", what, data, expected, mask));
    end
  endtask

  task expect_write(input [15:0] address, input [31:0] value, input expected_error, input string what);
    begin
      apb(1'b1, address, value, data, error);
      if (error !== expected_error) fail($sformatf("%0s: PSLVERR %b, expected %b", what, error, expected_error));
    end
  endtask

  // Reset from unknown state
  task reset_from_unknown;
    integer unknown;
    begin
      repeat (3) @(negedge ak_clk);
      unknown = (^control[18:6] === 1'bx);
      $display("[netlist] before reset: control outputs %b (pready pslverr busy irq zone[7:0] ro)", control[18:6]);
      if (!unknown) $display("[netlist] note: no control output unknown before reset");
      #2 ak_rst_n = 1'b0;
      @(negedge ak_clk);
      checking = 1'b1;
      repeat (RESET_CYCLES) begin
        check_reset_values("in reset");
        @(negedge ak_clk);
      end
      ak_rst_n = 1'b1;
      @(posedge ak_clk);
      check_reset_values("at the first edge after release");
      @(posedge ak_clk);
      release_cycle = cycle;
      @(negedge ak_clk);
      check_reset_values("after the release edge");
      $display("[netlist] reset released at cycle %0d, control outputs checked from cycle %0d", release_cycle,
               release_cycle - RESET_CYCLES - 2);
    end
  endtask

  // Upsets need the cell instances, which the gate-level model of the reference-model run no longer has
`ifndef AK_NETLIST_GATES
  // Flip one flip-flop of a copy, or the same bit of two copies
  reg upset_value_a, upset_value_b;

  task upset_irq(input integer copies);
    begin
      upset_value_a = `AK_UPSET_IRQ_A;
      force `AK_UPSET_IRQ_A = ~upset_value_a;
      if (copies == 2) begin
        upset_value_b = `AK_UPSET_IRQ_B;
        force `AK_UPSET_IRQ_B = ~upset_value_b;
      end
    end
  endtask

  task release_irq;
    begin
      release `AK_UPSET_IRQ_A;
      release `AK_UPSET_IRQ_B;
    end
  endtask

  task upset_latency(input integer copies);
    begin
      upset_value_a = `AK_UPSET_LATENCY_A;
      force `AK_UPSET_LATENCY_A = ~upset_value_a;
      if (copies == 2) begin
        upset_value_b = `AK_UPSET_LATENCY_B;
        force `AK_UPSET_LATENCY_B = ~upset_value_b;
      end
    end
  endtask

  task release_latency;
    begin
      release `AK_UPSET_LATENCY_A;
      release `AK_UPSET_LATENCY_B;
    end
  endtask

  // Watch the interrupt while a copy of IRQ_ENABLE.TMR is upset
  reg irq_watch = 1'b0;
  integer irq_high = 0;
  always @(negedge ak_clk) if (irq_watch && irq === 1'b1) irq_high = irq_high + 1;

  task tmr_upsets;
    integer tmr_before, tmr_during;
    reg [31:0] upset_latency_read;
    begin
      repeat (10) @(negedge ak_clk);
      expect_read(AK_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h0, "IRQ_ENABLE after reset");
      expect_read(AK_REG_IRQ_STATUS, 32'h1 << AK_IRQ_TMR, 32'h0, "IRQ_STATUS.TMR after reset");
      apb(1'b0, AK_REG_TMR_ERRORS, 32'h0, data, error);
      tmr_before = data[15:0];

      // Upset IRQ_ENABLE.TMR in one copy, so the mismatch sets IRQ_STATUS.TMR but no interrupt
      $display("[netlist] upset: %0s", `AK_UPSET_IRQ_A_NAME);
      irq_high = 0;
      irq_watch = 1'b1;
      upset_irq(1);
      expect_read(AK_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h0, "IRQ_ENABLE with one copy upset");
      expect_write(AK_REG_IRQ_ENABLE, 32'h1 << AK_IRQ_RESYNC_DONE, 1'b0, "IRQ_ENABLE write with one copy upset");
      expect_read(AK_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h1 << AK_IRQ_RESYNC_DONE, "IRQ_ENABLE readback with one copy upset");
      repeat (UPSET_HOLD) @(negedge ak_clk);
      expect_read(AK_REG_IRQ_STATUS, 32'h1 << AK_IRQ_TMR, 32'h1 << AK_IRQ_TMR, "IRQ_STATUS.TMR with one copy upset");
      apb(1'b0, AK_REG_TMR_ERRORS, 32'h0, data, error);
      tmr_during = data[15:0];
      if (tmr_during <= tmr_before) fail($sformatf("TMR_ERRORS %0d, %0d before the upset", tmr_during, tmr_before));
      release_irq;
      irq_watch = 1'b0;
      if (irq_high != 0) fail($sformatf("ak_irq_o high in %0d cycles with one copy of IRQ_ENABLE.TMR upset", irq_high));
      $display("[netlist] one copy: IRQ_ENABLE reads the written value, ak_irq_o low, TMR_ERRORS %0d to %0d",
               tmr_before, tmr_during);

      // Clear the status once the mismatch pipeline has drained, and see that no mismatch follows
      repeat (8) @(negedge ak_clk);
      expect_write(AK_REG_IRQ_STATUS, 32'h3F, 1'b0, "IRQ_STATUS clear");
      repeat (20) @(negedge ak_clk);
      expect_read(AK_REG_IRQ_STATUS, 32'h1 << AK_IRQ_TMR, 32'h0, "IRQ_STATUS.TMR after the release");
      expect_read(AK_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h1 << AK_IRQ_RESYNC_DONE, "IRQ_ENABLE after the release");

      // Upset a LATENCY bit in one copy, then use LATENCY in the range check of a WINDOW write
      expect_write(AK_REG_LATENCY, TEST_LATENCY, 1'b0, "LATENCY write");
      $display("[netlist] upset: %0s", `AK_UPSET_LATENCY_A_NAME);
      upset_latency(1);
      expect_read(AK_REG_LATENCY, 32'h3FF, TEST_LATENCY, "LATENCY with one copy upset");
      expect_write(AK_REG_WINDOW, TEST_WINDOW, 1'b0, "WINDOW write checked against LATENCY with one copy upset");
      expect_read(AK_REG_WINDOW, 32'h1F, TEST_WINDOW, "WINDOW with one copy of LATENCY upset");
`ifdef AK_NETLIST_CSR
      if (cfg_latency !== TEST_LATENCY[9:0]) fail("ak_cfg_latency wrong with one copy upset");
`endif
      release_latency;
      $display("[netlist] one copy: LATENCY reads %0d and admits WINDOW %0d", TEST_LATENCY, TEST_WINDOW);

      // Upset the same bit in two copies, which must change the voted value
      expect_write(AK_REG_WINDOW, 32'd8, 1'b0, "WINDOW back to 8");
      expect_write(AK_REG_IRQ_STATUS, 32'h3F, 1'b0, "IRQ_STATUS clear");
      irq_high = 0;
      irq_watch = 1'b1;
      upset_irq(2);
      repeat (4) @(negedge ak_clk);
      irq_watch = 1'b0;
      expect_read(AK_REG_IRQ_ENABLE, 32'h1 << AK_IRQ_TMR, 32'h1 << AK_IRQ_TMR, "IRQ_ENABLE.TMR with two copies upset");
      if (irq_high == 0) fail("ak_irq_o stayed low with two copies of IRQ_ENABLE.TMR upset");
      release_irq;
      expect_write(AK_REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE restore");
      upset_latency(2);
      repeat (2) @(negedge ak_clk);
      apb(1'b0, AK_REG_LATENCY, 32'h0, upset_latency_read, error);
      if (upset_latency_read[9:0] === TEST_LATENCY[9:0]) fail("LATENCY unchanged with two copies upset");
      expect_write(AK_REG_WINDOW, TEST_WINDOW, 1'b1, "WINDOW write with two copies of LATENCY upset");
      release_latency;
      $display("[netlist] two copies: IRQ_ENABLE.TMR and LATENCY %0d follow the upset, WINDOW %0d refused",
               upset_latency_read[9:0], TEST_WINDOW);
    end
  endtask
`endif

`ifndef AK_NETLIST_CSR
  // Replay the vectors from unknown state, checking the registers the testbench can predict
  task model_replay;
    string vector_file, folder;
    integer vector_index;
    begin
      if (!$value$plusargs("vectors=%s", vector_file) || !$value$plusargs("vector_cycles=%d", vector_cycles)
          || vector_cycles > VECTOR_DEPTH)
        $fatal(1, "model run needs +vectors=<file> and +vector_cycles=<count up to %0d>", VECTOR_DEPTH);
      if (!$value$plusargs("dir=%s", folder)) folder = ".";

      // Mark every slot, so a line missing from the file shows in two-state simulation too
      for (vector_index = 0; vector_index < vector_cycles; vector_index = vector_index + 1)
        vector[vector_index] = {1'b1, 543'h0};
      $readmemh(vector_file, vector, 0, vector_cycles - 1);

      // Fail on a slot still marked
      for (vector_index = 0; vector_index < vector_cycles; vector_index = vector_index + 1)
        if (vector[vector_index][543] !== 1'b0)
          fail($sformatf("vector %0d not read from %0s", vector_index, vector_file));
      stim_fd = $fopen({folder, "/stim.log"}, "w");
      stream_fd = $fopen({folder, "/streams.log"}, "w");
      if (stim_fd == 0 || stream_fd == 0) $fatal(1, "cannot write the logs in %0s", folder);
      $fwrite(stim_fd, "# ak_stim 1\n");
      ak_rst_n = vector[0][541];
      logged_rst_n = ak_rst_n;
      $fwrite(stim_fd, "RST 0 %0d\n", ak_rst_n);
      $display("[netlist] model: %0d cycles of %0s, logs in %0s", vector_cycles, vector_file, folder);
`ifdef VERILATOR
      $display("[netlist] model: two-state simulation from random state, so no check here can see an unknown value");
`endif
      model_run = 1'b1;

      // Check the control outputs from the third cycle of reset
      repeat (3) @(negedge ak_clk);
      checking = 1'b1;
      wait (ak_rst_n === 1'b1);
      release_cycle = cycle;
      $display("[netlist] model: reset released at cycle %0d", release_cycle);
      expect_read(AK_REG_ID, 32'hFFFF_FFFF, AK_ID_VALUE, "ID right after the release edge");

      // Wait for the sweep, then read the settings the run uses
      while (cycle < release_cycle + 4200) begin
        repeat (500) @(negedge ak_clk);
        $display("[netlist] model: cycle %0d, busy %b, %0d strobes", cycle, busy, strobes);
        $fflush;
      end
      expect_read(AK_REG_STATUS, 32'h1 << AK_STATUS_READY, 32'h1 << AK_STATUS_READY, "STATUS.READY after the sweep");
      expect_read(AK_REG_WINDOW, 32'hFFFF_FFFF, 32'd8, "WINDOW");
      expect_read(AK_REG_LATENCY, 32'hFFFF_FFFF, 32'd1000, "LATENCY");

      // Run to the end of the vectors and count the accepts
      while (cycle < vector_cycles - 20) begin
        repeat (100) @(negedge ak_clk);
        $display("[netlist] model: cycle %0d, %0d strobes, %0d accepts, %0d beats, %0d events", cycle, strobes,
                 accepts, beats, trailers);
        $fflush;
      end
      expect_read(AK_REG_ACCEPTS, 32'hFFFF_FFFF, accepts, "ACCEPTS");
      while (cycle < vector_cycles) @(negedge ak_clk);
      model_run = 1'b0;
      $fwrite(stim_fd, "E %0d\n", cycle);
      $fclose(stim_fd);
      $fclose(stream_fd);
      $display("[netlist] model: %0d falling edges checked, %0d strobes, %0d accepts, %0d beats, %0d events, %0d errors",
               checked, strobes, accepts, beats, trailers, errors);
    end
  endtask
`endif

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "xreset";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 400;
    if (test == "model") begin
`ifndef AK_NETLIST_CSR
      model_replay;
`else
      $fatal(1, "the model run needs the ak_pdc netlist");
`endif
    end else begin
      $display("[netlist] %0s: %0d cycles after the release edge", test, run_cycles);
      reset_from_unknown;

      // ID in the first cycle after the release edge
      expect_read(AK_REG_ID, 32'hFFFF_FFFF, AK_ID_VALUE, "ID right after the release edge");
      expect_read(AK_REG_STATUS, 32'h1 << AK_STATUS_BUSY, 32'h1 << AK_STATUS_BUSY, "STATUS.BUSY in the sweep");
      expect_write(AK_REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE write");
      expect_write(16'h0FFC, 32'h0, 1'b1, "write to an unmapped address");
`ifndef AK_NETLIST_GATES
      if (test == "tmr") tmr_upsets;
`endif
      if (first_known < 0) first_known = release_cycle;

      // Run on, reading STATUS now and then
      while (cycle < release_cycle + run_cycles) begin
        repeat (50) @(negedge ak_clk);
        apb(1'b0, AK_REG_STATUS, 32'h0, data, error);
        if ((cycle - release_cycle) % 1000 < 55)
          $display("[netlist] cycle %0d after release: STATUS 0x%03x, busy %b, %0d strobes, %0d accepts",
                   cycle - release_cycle, data[11:0], busy, strobes, accepts);
      end
      $display("[netlist] %0s: %0d falling edges checked, %0d strobes, %0d accepts, %0d errors", test, checked,
               strobes, accepts, errors);
      $display("[netlist] %0s: a zone valid in %0d cycles, readout valid in %0d cycles", test, zone_valid_cycles,
               readout_valid_cycles);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", errors);
    $finish;
  end

endmodule
