// Control unit testbench
`timescale 1ns / 1ps
module tb_ak_csr;

  `include "ak_pdc_defs.vh"
  `include "ak_csr_regs.vh"

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int CNT_LATE = 13;
  localparam int LOG_PORTS = 24;
  localparam int LOG_W = 38;
  // Writer port of ak_log, as ak_pdc packs the ports
  localparam int LOG_WR_PORT = AK_LINKS + 3;
  localparam int GLOBAL_COUNTERS = 25;
  localparam int L1_PORT = AK_LINKS + 6;
  localparam int LINK_TOTAL = 128;

  // Writer bits in the ECC source vectors, after the translator's bit as ak_pdc packs them
  localparam int ECC_WR_LSB = 1;
  localparam int STROBE_PERIOD = 12;

  logic ak_clk = 1'b0;
  logic ak_rst_n = 1'b0;
  always #5 ak_clk = ~ak_clk;

  // APB master
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire busy;

  // Shared APB driver of the top-level testbench, given the bus while drv_on is set
  logic drv_on = 1'b0;
  logic drv_psel;
  logic drv_penable;
  logic drv_pwrite;
  logic [15:0] drv_paddr;
  logic [31:0] drv_pwdata;
  logic [3:0] drv_pstrb;
  logic [2:0] drv_pprot;
  wire bus_psel = drv_on ? drv_psel : psel;
  wire bus_penable = drv_on ? drv_penable : penable;
  wire bus_pwrite = drv_on ? drv_pwrite : pwrite;
  wire [15:0] bus_paddr = drv_on ? drv_paddr : paddr;
  wire [31:0] bus_pwdata = drv_on ? drv_pwdata : pwdata;
  wire [3:0] bus_pstrb = drv_on ? drv_pstrb : pstrb;
  wire [2:0] bus_pprot = drv_on ? drv_pprot : pprot;

  ak_tb_apb u_drv (
      .clk(ak_clk),
      .rst_n(ak_rst_n),
      .psel(drv_psel),
      .penable(drv_penable),
      .pwrite(drv_pwrite),
      .paddr(drv_paddr),
      .pwdata(drv_pwdata),
      .pstrb(drv_pstrb),
      .pprot(drv_pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // Unit models
  logic strobe_i = 1'b0;
  logic mark_i = 1'b0;
  logic [3:0] sweep_done = '0;
  logic swap_done = 1'b0;
  logic front_idle = 1'b0;
  logic wr_idle = 1'b0;
  logic zrd_idle = 1'b0;
  logic l1_idle = 1'b0;
  logic rebuild_done = 1'b0;
  logic mrg_busy = 1'b0;
  logic l1_busy = 1'b0;
  logic [12:0] store_used = '0;
  logic [12:0] retired = '0;
  logic retired_evt = 1'b0;
  logic hmap_idle = 1'b0;
  logic hmap_swap_evt = 1'b0;
  logic [GLOBAL_COUNTERS-1:0] cnt_evt = '0;
  logic late_evt = 1'b0;
  logic [AK_ECC_SOURCES-1:0] ecc_corr_evt = '0;
  logic [AK_ECC_SOURCES-1:0] ecc_unc_evt = '0;
  logic [15:0] discard_evt = '0;
  logic [16*AK_MASKED_W-1:0] masked_evt = '0;
  logic [LINK_TOTAL-1:0] link_evt = '0;
  logic [LOG_PORTS-1:0] log_valid = '0;
  logic [LOG_PORTS*LOG_W-1:0] log_data = '0;
  logic [AK_WR_LOG_DROP_W-1:0] log_drop = '0;
  logic l1_log_drop = 1'b0;
  logic [3:0] tbl_ack = '0;
  logic [4*64-1:0] tbl_rdata = '0;
  logic [3:0] tbl_corr = '0;
  logic [3:0] tbl_unc = '0;

  wire strobe;
  wire [11:0] cn;
  wire ready;
  wire [15:0] cfg_link_enable;
  wire [15:0] cfg_link_format;
  wire [15:0] cfg_hit_mode;
  wire [4:0] cfg_window;
  wire [9:0] cfg_latency;
  wire [6:0] cfg_mrg_busy;
  wire [5:0] cfg_l1_busy;
  wire [7:0] cfg_starve;
  wire [15:0] cfg_mon_period;
  wire cfg_scrub_enable;
  wire [15:0] cfg_scrub_interval;
  wire swap_req;
  wire [11:0] swap_cn;
  wire resync_hold;
  wire resync_close;
  wire resync_rebuild;
  wire resync_restart;
  wire resync_finish_next;
  logic resync_finish;
  wire [3:0] tbl_req;
  wire tbl_we;
  wire [2:0] tbl_sel;
  wire [23:0] tbl_idx;
  wire [63:0] tbl_wdata;

  ak_csr u_dut (
      .ak_clk(ak_clk),
      .ak_rst_n(ak_rst_n),
      .ak_psel_i(bus_psel),
      .ak_penable_i(bus_penable),
      .ak_pwrite_i(bus_pwrite),
      .ak_paddr_i(bus_paddr),
      .ak_pwdata_i(bus_pwdata),
      .ak_pstrb_i(bus_pstrb),
      .ak_pprot_i(bus_pprot),
      .ak_prdata_o(prdata),
      .ak_pready_o(pready),
      .ak_pslverr_o(pslverr),
      .ak_irq_o(irq),
      .ak_busy_o(busy),
      .ak_bx_strobe_i(strobe_i),
      .ak_bx_mark_i(mark_i),
      .ak_strobe(strobe),
      .ak_cn(cn),
      .ak_ready(ready),
      .ak_sweep_done(sweep_done),
      .ak_cfg_link_enable(cfg_link_enable),
      .ak_cfg_link_format(cfg_link_format),
      .ak_cfg_hit_mode(cfg_hit_mode),
      .ak_cfg_window(cfg_window),
      .ak_cfg_latency(cfg_latency),
      .ak_cfg_mrg_busy(cfg_mrg_busy),
      .ak_cfg_l1_busy(cfg_l1_busy),
      .ak_cfg_starve(cfg_starve),
      .ak_cfg_mon_period(cfg_mon_period),
      .ak_cfg_scrub_enable(cfg_scrub_enable),
      .ak_cfg_scrub_interval(cfg_scrub_interval),
      .ak_swap_req(swap_req),
      .ak_swap_cn(swap_cn),
      .ak_swap_done(swap_done),
      .ak_resync_hold(resync_hold),
      .ak_resync_close(resync_close),
      .ak_resync_rebuild(resync_rebuild),
      .ak_resync_restart(resync_restart),
      .ak_resync_finish_next(resync_finish_next),
      .ak_front_idle(front_idle),
      .ak_wr_idle(wr_idle),
      .ak_zrd_idle(zrd_idle),
      .ak_l1_idle(l1_idle),
      .ak_rebuild_done(rebuild_done),
      .ak_mrg_busy(mrg_busy),
      .ak_l1_busy(l1_busy),
      .ak_store_used(store_used),
      .ak_retired(retired),
      .ak_retired_evt(retired_evt),
      .ak_hmap_idle(hmap_idle),
      .ak_hmap_swap_evt(hmap_swap_evt),
      .ak_cnt_evt(cnt_evt),
      .ak_late_evt(late_evt),
      .ak_ecc_corr_evt(ecc_corr_evt),
      .ak_ecc_unc_evt(ecc_unc_evt),
      .ak_discard_evt(discard_evt),
      .ak_masked_evt(masked_evt),
      .ak_link_evt(link_evt),
      .ak_log_valid(log_valid),
      .ak_log(log_data),
      .ak_log_drop(log_drop),
      .ak_l1_log_drop(l1_log_drop),
      .ak_tbl_req(tbl_req),
      .ak_tbl_we(tbl_we),
      .ak_tbl_sel(tbl_sel),
      .ak_tbl_idx(tbl_idx),
      .ak_tbl_wdata(tbl_wdata),
      .ak_tbl_ack(tbl_ack),
      .ak_tbl_rdata(tbl_rdata),
      .ak_tbl_corr(tbl_corr),
      .ak_tbl_unc(tbl_unc)
  );

  // Test state
  string test_name;
  ak_tb_pkg::ak_tb_random test_random;
  int unsigned cycle = 0;
  int unsigned checks = 0;
  bit strobes_on = 1'b0;
  int mark_every = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic expect_eq(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, want));
  endtask

  // Watchdog and cycle count
  always @(posedge ak_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // Wait for the negedge of a given cycle
  task automatic at_negedge(input int unsigned n);
    if (cycle >= n) fail($sformatf("cycle %0d already passed at %0d", n, cycle));
    do @(negedge ak_clk); while (cycle != n);
  endtask

  // Register transfers
  int unsigned last_setup_cycle;
  logic [11:0] setup_cn;
  int last_waits;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    @(negedge ak_clk);
    last_setup_cycle = cycle;
    setup_cn = ref_cn;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    @(negedge ak_clk);
    penable = 1'b1;
    while (!pready) begin
      @(negedge ak_clk);
      waits++;
      if (waits > 50_000) fail($sformatf("transfer to 0x%04h never completed", addr));
    end
    last_waits = waits;
    rdata = prdata;
    err = pslverr;
    note_commit(write, addr, data, err);
    @(posedge ak_clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write 0x%08h to 0x%04h refused", data, addr));
    if (last_waits != 0) fail($sformatf("write to 0x%04h took %0d wait states", addr, last_waits));
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err);
    if (err) fail($sformatf("read of 0x%04h refused", addr));
  endtask

  task automatic check_reg(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    read_reg(addr, data);
    if (last_waits != 0) fail($sformatf("read of 0x%04h took %0d wait states", addr, last_waits));
    expect_eq($sformatf("register 0x%04h", addr), data, want);
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb);
    logic [31:0] rdata;
    bit err;
    apb(write, addr, data, strb, rdata, err);
    checks++;
    if (!err)
      fail($sformatf(
           "%s of 0x%04h (data 0x%08h, strobes %h) not refused",
           write ? "write" : "read",
           addr,
           data,
           strb
           ));
  endtask

  // Resync reference model: the steps of the specification as level handshakes
  typedef enum int {
    REF_IDLE,
    REF_DRAIN,
    REF_CLOSE,
    REF_FINISH,
    REF_REBUILD,
    REF_MARK
  } ref_state_t;
  ref_state_t ref_state = REF_IDLE;
  ref_state_t ref_next;
  int ref_in_state = 0;
  bit resync_commit = 1'b0;
  bit ref_strobe = 1'b0;
  bit ref_restart = 1'b0;
  logic [11:0] ref_cn = '0;
  int restarts = 0;

  task automatic note_commit(input bit write, input logic [15:0] addr, input logic [31:0] data,
                             input bit err);
    if (write && !err && addr == AK_REG_CTRL && data[AK_CTRL_RESYNC]) resync_commit = 1'b1;
  endtask

  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      ref_state <= REF_IDLE;
      ref_strobe <= 1'b0;
      ref_restart <= 1'b0;
      ref_cn <= '0;
      ref_in_state <= 0;
      resync_commit <= 1'b0;
    end else begin
      ref_strobe  <= strobe_i;
      ref_restart <= strobe_i && mark_i && ref_state == REF_MARK;
      if (ref_restart) ref_cn <= '0;
      else if (ref_strobe) ref_cn <= ref_cn + 12'd1;
      resync_commit <= 1'b0;
      // Idle inputs count from the AK_RESYNC_SETTLE-th cycle after a level changes
      ref_next = ref_state;
      case (ref_state)
        REF_IDLE: if (resync_commit) ref_next = REF_DRAIN;
        REF_DRAIN: if (ref_in_state >= AK_RESYNC_SETTLE - 1 && front_idle) ref_next = REF_CLOSE;
        REF_CLOSE: if (ref_in_state >= AK_RESYNC_SETTLE - 1 && wr_idle) ref_next = REF_FINISH;
        REF_FINISH:
        if (ref_in_state >= AK_RESYNC_SETTLE - 1 && zrd_idle && l1_idle) ref_next = REF_REBUILD;
        REF_REBUILD: if (ref_in_state >= AK_RESYNC_SETTLE - 1 && rebuild_done) ref_next = REF_MARK;
        // A write completed one edge after the marked strobe comes after the restart
        default: if (ref_restart) ref_next = resync_commit ? REF_DRAIN : REF_IDLE;
      endcase
      ref_state <= ref_next;
      ref_in_state <= (ref_next != ref_state) ? 0 : ref_in_state + 1;
      if (ref_restart) restarts <= restarts + 1;
    end
  end

  // Copy the step 4 level as the block does for the zone reader
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) resync_finish <= 1'b0;
    else resync_finish <= resync_finish_next;
  end

  // Compare the shared outputs with the model
  always @(negedge ak_clk) begin
    if (ak_rst_n) begin
      if (strobe !== ref_strobe) fail("ak_strobe differs from the registered port strobe");
      if (cn !== ref_cn) fail($sformatf("ak_cn %0d, expected %0d", cn, ref_cn));
      if (resync_hold !== (ref_state != REF_IDLE)) fail("ak_resync_hold differs from the model");
      if (resync_close !== (ref_state inside {REF_CLOSE, REF_FINISH, REF_REBUILD, REF_MARK}))
        fail("ak_resync_close differs from the model");
      if (resync_rebuild !== (ref_state == REF_REBUILD))
        fail("ak_resync_rebuild differs from the model");
      if (resync_restart !== ref_restart) fail("ak_resync_restart differs from the model");
      if (resync_finish !== (ref_state inside {REF_FINISH, REF_REBUILD, REF_MARK}))
        fail("the copy of ak_resync_finish_next differs from the model");
    end
  end

  // Units answer the resync steps after a few cycles
  int front_delay = 5;
  int wr_delay = 7;
  int zrd_delay = 3;
  int l1_delay = 9;
  int rebuild_delay = 20;
  int front_count = 0;
  int wr_count = 0;
  int zrd_count = 0;
  int l1_count = 0;
  int rebuild_count = 0;
  bit idle_stuck = 1'b0;

  always @(negedge ak_clk) begin
    front_count = resync_hold ? front_count + 1 : 0;
    wr_count = resync_close ? wr_count + 1 : 0;
    zrd_count = (resync_close && wr_idle) ? zrd_count + 1 : 0;
    l1_count = resync_close ? l1_count + 1 : 0;
    rebuild_count = resync_rebuild ? rebuild_count + 1 : 0;
    front_idle <= idle_stuck || (resync_hold && front_count > front_delay);
    wr_idle <= idle_stuck || (resync_close && wr_count > wr_delay);
    zrd_idle <= idle_stuck || (resync_close && zrd_count > zrd_delay);
    l1_idle <= idle_stuck || (resync_close && l1_count > l1_delay);
    if (idle_stuck || (resync_rebuild && rebuild_count > rebuild_delay)) rebuild_done <= 1'b1;
    else if (!resync_rebuild) rebuild_done <= 1'b0;
  end

  // Strobes, every mark_every-th one marked
  int strobe_phase = 0;
  int strobe_number = 0;
  always @(negedge ak_clk) begin
    strobe_i <= 1'b0;
    mark_i   <= 1'b0;
    if (strobes_on) begin
      strobe_phase = strobe_phase + 1;
      if (strobe_phase >= STROBE_PERIOD) begin
        strobe_phase = 0;
        strobe_number++;
        strobe_i <= 1'b1;
        mark_i   <= (mark_every != 0) && (strobe_number % mark_every == 0);
      end
    end
  end

  // Table owners: a memory per table, answered after a random delay
  logic [63:0] tables[5][int];
  bit tables_written[5][int];
  bit owner_busy[4];
  int owner_waits = 0;
  int owner_max_delay = 6;
  logic [1:0] last_ecc;

  function automatic int owner_of(input int table_number);
    case (table_number)
      0, 1: return 0;
      2: return 1;
      3: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic logic [63:0] table_default(input int table_number, input int index);
    return {8'(table_number), 24'(index), ~32'(index * 7 + table_number)};
  endfunction

  function automatic logic [63:0] table_value(input int table_number, input int index);
    if (tables_written[table_number].exists(index)) return tables[table_number][index];
    return table_default(table_number, index);
  endfunction

  for (genvar o = 0; o < 4; o++) begin : g_owner
    ak_tb_pkg::ak_tb_random owner_random;

    initial begin
      owner_random = new($sformatf("owner%0d", o));
      forever begin
        @(negedge ak_clk);
        if (ak_rst_n && tbl_req[o]) begin
          int delay;
          delay = owner_random.draw(owner_max_delay + 1);
          if (owner_of(int'(tbl_sel)) != o)
            fail($sformatf("table %0d sent to owner %0d", tbl_sel, o));
          owner_waits += delay;
          repeat (delay) begin
            @(negedge ak_clk);
            if (!tbl_req[o]) break;
          end
          if (ak_rst_n && tbl_req[o]) begin
            logic [1:0] ecc;
            ecc = 2'(owner_random.draw(3));
            if (tbl_we) begin
              tables[tbl_sel][tbl_idx] = tbl_wdata;
              tables_written[tbl_sel][tbl_idx] = 1'b1;
              ecc = 2'b00;
            end
            tbl_rdata[o*64+:64] <= tbl_we ? 64'hDEAD_BEEF_DEAD_BEEF : table_value(
                int'(tbl_sel), int'(tbl_idx)
            );
            tbl_corr[o] <= ecc == 2'd1;
            tbl_unc[o] <= ecc == 2'd2;
            last_ecc = {ecc == 2'd2, ecc == 2'd1};
            tbl_ack[o] <= 1'b1;
            @(negedge ak_clk);
            tbl_ack[o]  <= 1'b0;
            tbl_corr[o] <= 1'b0;
            tbl_unc[o]  <= 1'b0;
          end
        end
      end
    end
  end

  // Descriptor table requests as owner 3 sees them
  bit desc_watch = 1'b0;
  int desc_requests = 0;
  always @(posedge ak_clk) begin
    if (ak_rst_n && desc_watch) begin
      if (tbl_req[3] && (tbl_sel != AK_TBL_DESC || tbl_we || tbl_idx >= 1024))
        fail($sformatf("owner 3 request: table %0d, write %0d, index %0d", tbl_sel, tbl_we, tbl_idx));
      if (tbl_sel == AK_TBL_DESC && tbl_req != 0 && tbl_req != 4'b1000)
        fail("descriptor request sent to another owner");
      if (tbl_req[3] && tbl_ack[3]) desc_requests++;
    end
  end

  // Reset and bring-up
  task automatic reset_dut(input bit finish_sweep);
    ak_rst_n = 1'b0;
    repeat (4) @(negedge ak_clk);
    ak_rst_n = 1'b1;
    if (finish_sweep) begin
      repeat (8) @(negedge ak_clk);
      sweep_done = 4'hF;
      repeat (3) @(negedge ak_clk);
    end
  endtask

  // Measure the cycles from an input pulse at a negedge to an interrupt, through ak_irq_o
  task automatic measure_irq_latency(input int bit_number, output int latency);
    write_reg(AK_REG_IRQ_ENABLE, 32'd1 << bit_number);
    write_reg(AK_REG_IRQ_STATUS, 32'h3F);
    if (irq) fail("interrupt pending before the measurement");
    pulse_source(bit_number, 0);
    latency = 1;
    while (!irq) begin
      @(negedge ak_clk);
      latency++;
      if (latency > 100) fail("interrupt never raised");
    end
  endtask

  // Drive one event of an interrupt source in this negedge cycle
  task automatic pulse_source(input int bit_number, input int port);
    @(negedge ak_clk);
    case (bit_number)
      AK_IRQ_ERRLOG: begin
        log_valid[port] = 1'b1;
        log_data[port*LOG_W+:LOG_W] = {16'hA000 + 16'(cycle), 5'(port), 5'd3, 12'(cycle)};
      end
      AK_IRQ_RETIRED: retired_evt = 1'b1;
      AK_IRQ_SWAP_DONE: swap_done = 1'b1;
      default: fail("no pulse for that source");
    endcase
    @(negedge ak_clk);
    log_valid   = '0;
    retired_evt = 1'b0;
    swap_done   = 1'b0;
  endtask

  // Log entry helpers
  function automatic logic [LOG_W-1:0] log_entry(input int port, input int serial);
    return {
      16'(serial * 3 + port), 5'(port < 16 ? port : 16 + (port % 8)), 5'(serial % 13), 12'(serial)
    };
  endfunction

  task automatic read_log(output logic [LOG_W-1:0] entry, output bit valid);
    logic [31:0] word0;
    logic [31:0] word1;
    read_reg(AK_REG_ERRLOG0, word0);
    read_reg(AK_REG_ERRLOG1, word1);
    valid = word0[31];
    entry = {word1[15:0], word0[25:21], word0[30:26], word0[11:0]};
  endtask

  // Register map of the specification: address, reset value, writable mask
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset_value;
    string name;
  } reg_t;

  reg_t reset_table[$] = '{
      '{AK_REG_ID, 32'h414B5044, "ID"},
      '{AK_REG_VERSION, 32'h00010000, "VERSION"},
      '{AK_REG_CTRL, 32'h0, "CTRL"},
      '{AK_REG_STATUS, 32'h1, "STATUS"},
      '{AK_REG_LINK_ENABLE, 32'hFFFF, "LINK_ENABLE"},
      '{AK_REG_LINK_FORMAT, 32'h0, "LINK_FORMAT"},
      '{AK_REG_HIT_MODE, 32'h0, "HIT_MODE"},
      '{AK_REG_WINDOW, 32'd8, "WINDOW"},
      '{AK_REG_LATENCY, 32'd1000, "LATENCY"},
      '{AK_REG_MRG_BUSY_THRESH, 32'd48, "MRG_BUSY_THRESH"},
      '{AK_REG_L1_BUSY_THRESH, 32'd24, "L1_BUSY_THRESH"},
      '{AK_REG_STARVE_LIMIT, 32'd16, "STARVE_LIMIT"},
      '{AK_REG_MON_PERIOD, 32'd1024, "MON_PERIOD"},
      '{AK_REG_SCRUB, 32'h00100001, "SCRUB"},
      '{AK_REG_XLT_SWAP_CN, 32'h0, "XLT_SWAP_CN"},
      '{AK_REG_CROSSING, 32'h0, "CROSSING"},
      '{AK_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS"},
      '{AK_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE"},
      '{AK_REG_ERRLOG0, 32'h0, "ERRLOG0"},
      '{AK_REG_ERRLOG1, 32'h0, "ERRLOG1"},
      '{AK_REG_ERRLOG_STATUS, 32'h0, "ERRLOG_STATUS"},
      '{AK_REG_STORE_USED, 32'h0, "STORE_USED"},
      '{AK_REG_STORE_PEAK, 32'h0, "STORE_PEAK"},
      '{AK_REG_RETIRED, 32'h0, "RETIRED"},
      '{AK_REG_TMR_ERRORS, 32'h0, "TMR_ERRORS"},
      '{AK_REG_HMAP_STATUS, 32'h0, "HMAP_STATUS"},
      '{AK_REG_TBL_ADDR, 32'h0, "TBL_ADDR"},
      '{AK_REG_TBL_WDATA_LO, 32'h0, "TBL_WDATA_LO"},
      '{AK_REG_TBL_WDATA_HI, 32'h0, "TBL_WDATA_HI"},
      '{AK_REG_TBL_RDATA_HI, 32'h0, "TBL_RDATA_HI"},
      '{AK_REG_TBL_STATUS, 32'h0, "TBL_STATUS"}
  };

  // Test cases
  task automatic test_regs();
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] last_starve;
    reset_dut(1'b1);
    $display("[%0d] reset values of %0d registers", cycle, reset_table.size());
    foreach (reset_table[i]) check_reg(reset_table[i].addr, reset_table[i].reset_value);
    for (int i = 0; i <= 12; i++) check_reg(AK_REG_FLAG_COUNT + 16'(4 * i), 32'd0);
    for (int a = AK_REG_LATE_HITS; a <= AK_REG_CLOSED; a += 4) check_reg(16'(a), 32'd0);
    for (int l = 0; l < 16; l++)
      for (int k = 0; k < 8; k++) check_reg(AK_REG_LINK_BASE + 16'(32 * l + 4 * k), 32'd0);

    $display("[%0d] read back written values", cycle);
    for (int round = 0; round < 20; round++) begin
      value = test_random.next() & 32'hFFFF;
      write_reg(AK_REG_LINK_ENABLE, value);
      check_reg(AK_REG_LINK_ENABLE, value);
      expect_eq("ak_cfg_link_enable", 32'(cfg_link_enable), value);
      value = test_random.next() & 32'hFFFF;
      write_reg(AK_REG_LINK_FORMAT, value);
      check_reg(AK_REG_LINK_FORMAT, value);
      expect_eq("ak_cfg_link_format", 32'(cfg_link_format), value);
      value = test_random.next() & 32'hFFFF;
      write_reg(AK_REG_HIT_MODE, value);
      check_reg(AK_REG_HIT_MODE, value);
      expect_eq("ak_cfg_hit_mode", 32'(cfg_hit_mode), value);
      value = 1 + test_random.draw(30);
      write_reg(AK_REG_WINDOW, value);
      check_reg(AK_REG_WINDOW, value);
      expect_eq("ak_cfg_window", 32'(cfg_window), value);
      value = 32 + test_random.draw(969);
      write_reg(AK_REG_LATENCY, value);
      check_reg(AK_REG_LATENCY, value);
      expect_eq("ak_cfg_latency", 32'(cfg_latency), value);
      value = test_random.next() & 32'h7F;
      write_reg(AK_REG_MRG_BUSY_THRESH, value);
      check_reg(AK_REG_MRG_BUSY_THRESH, value);
      expect_eq("ak_cfg_mrg_busy", 32'(cfg_mrg_busy), value);
      value = test_random.next() & 32'h3F;
      write_reg(AK_REG_L1_BUSY_THRESH, value);
      check_reg(AK_REG_L1_BUSY_THRESH, value);
      expect_eq("ak_cfg_l1_busy", 32'(cfg_l1_busy), value);
      value = 1 + test_random.draw(255);
      last_starve = value;
      write_reg(AK_REG_STARVE_LIMIT, value);
      check_reg(AK_REG_STARVE_LIMIT, value);
      expect_eq("ak_cfg_starve", 32'(cfg_starve), value);
      value = test_random.next() & 32'hFFFF;
      if (value == 1) value = 2;
      write_reg(AK_REG_MON_PERIOD, value);
      check_reg(AK_REG_MON_PERIOD, value);
      expect_eq("ak_cfg_mon_period", 32'(cfg_mon_period), value);
      value = {16'(8 + test_random.draw(65528)), 15'd0, 1'(test_random.next())};
      write_reg(AK_REG_SCRUB, value);
      check_reg(AK_REG_SCRUB, value);
      expect_eq("ak_cfg_scrub_interval", 32'(cfg_scrub_interval), 32'(value[31:16]));
      expect_eq("ak_cfg_scrub_enable", 32'(cfg_scrub_enable), 32'(value[0]));
      value = test_random.next() & 32'hFFF;
      write_reg(AK_REG_XLT_SWAP_CN, value);
      check_reg(AK_REG_XLT_SWAP_CN, value);
      expect_eq("ak_swap_cn", 32'(swap_cn), value);
      value = test_random.next() & 32'h3F;
      write_reg(AK_REG_IRQ_ENABLE, value);
      check_reg(AK_REG_IRQ_ENABLE, value);
      value = {test_random.next() & 32'h7, 4'd0, 24'(test_random.next())};
      if (value[30:28] > 4) value[30:28] = 3'd4;
      write_reg(AK_REG_TBL_ADDR, value);
      check_reg(AK_REG_TBL_ADDR, value);
      value = test_random.next();
      write_reg(AK_REG_TBL_WDATA_LO, value);
      check_reg(AK_REG_TBL_WDATA_LO, value);
    end
    write_reg(AK_REG_IRQ_ENABLE, 32'd0);

    $display("[%0d] window and latency limits", cycle);
    write_reg(AK_REG_LATENCY, 32'd1000);
    write_reg(AK_REG_WINDOW, 32'd30);
    write_reg(AK_REG_LATENCY, 32'd32);
    expect_error(1'b1, AK_REG_LATENCY, 32'd31, 4'hF);
    expect_error(1'b1, AK_REG_LATENCY, 32'd1001, 4'hF);
    expect_error(1'b1, AK_REG_LATENCY, 32'h0001_0064, 4'hF);
    write_reg(AK_REG_WINDOW, 32'd1);
    write_reg(AK_REG_LATENCY, 32'd3);
    expect_error(1'b1, AK_REG_WINDOW, 32'd2, 4'hF);
    expect_error(1'b1, AK_REG_WINDOW, 32'd0, 4'hF);
    write_reg(AK_REG_LATENCY, 32'd1000);
    expect_error(1'b1, AK_REG_WINDOW, 32'd31, 4'hF);
    expect_error(1'b1, AK_REG_WINDOW, 32'd0, 4'hF);
    check_reg(AK_REG_WINDOW, 32'd1);
    check_reg(AK_REG_LATENCY, 32'd1000);

    $display("[%0d] refused writes leave the registers", cycle);
    write_reg(AK_REG_LINK_ENABLE, 32'h1234);
    expect_error(1'b1, AK_REG_LINK_ENABLE, 32'h0001_FFFF, 4'hF);
    for (int s = 0; s < 15; s++) expect_error(1'b1, AK_REG_LINK_ENABLE, 32'h5555, 4'(s));
    check_reg(AK_REG_LINK_ENABLE, 32'h1234);
    expect_error(1'b1, AK_REG_STARVE_LIMIT, 32'd0, 4'hF);
    expect_error(1'b1, AK_REG_STARVE_LIMIT, 32'd256, 4'hF);
    expect_error(1'b1, AK_REG_MRG_BUSY_THRESH, 32'd128, 4'hF);
    expect_error(1'b1, AK_REG_L1_BUSY_THRESH, 32'd64, 4'hF);
    expect_error(1'b1, AK_REG_MON_PERIOD, 32'h0001_0000, 4'hF);
    expect_error(1'b1, AK_REG_MON_PERIOD, 32'd1, 4'hF);
    expect_error(1'b1, AK_REG_SCRUB, 32'h0000_0001, 4'hF);
    expect_error(1'b1, AK_REG_SCRUB, 32'h0007_0001, 4'hF);
    write_reg(AK_REG_SCRUB, 32'h0008_0000);
    check_reg(AK_REG_SCRUB, 32'h0008_0000);
    expect_error(1'b1, AK_REG_SCRUB, 32'h0010_0002, 4'hF);
    expect_error(1'b1, AK_REG_XLT_SWAP_CN, 32'h1000, 4'hF);
    expect_error(1'b1, AK_REG_IRQ_ENABLE, 32'h40, 4'hF);
    expect_error(1'b1, AK_REG_IRQ_STATUS, 32'h80, 4'hF);
    expect_error(1'b1, AK_REG_CTRL, 32'h10, 4'hF);
    expect_error(1'b1, AK_REG_TBL_ADDR, 32'h5000_0000, 4'hF);
    expect_error(1'b1, AK_REG_TBL_ADDR, 32'h0100_0000, 4'hF);
    check_reg(AK_REG_STARVE_LIMIT, last_starve);

    $display("[%0d] read-only and unmapped addresses", cycle);
    foreach (reset_table[i]) begin
      if (reset_table[i].addr inside {AK_REG_ID, AK_REG_VERSION, AK_REG_STATUS, AK_REG_CROSSING,
                                      AK_REG_ERRLOG0, AK_REG_ERRLOG1, AK_REG_ERRLOG_STATUS,
                                      AK_REG_STORE_USED, AK_REG_RETIRED, AK_REG_TMR_ERRORS,
                                      AK_REG_HMAP_STATUS, AK_REG_TBL_RDATA_HI, AK_REG_TBL_STATUS})
        expect_error(1'b1, reset_table[i].addr, 32'd0, 4'hF);
    end
    expect_error(1'b1, AK_REG_TBL_RDATA_LO, 32'd0, 4'hF);
    expect_error(1'b1, AK_REG_FLAG_COUNT, 32'd0, 4'hF);
    expect_error(1'b1, AK_REG_CLOSED, 32'd0, 4'hF);
    expect_error(1'b1, AK_REG_ACCEPTS_LOST, 32'd0, 4'hF);
    expect_error(1'b1, AK_REG_LINK_BASE + 16'h1FC, 32'd0, 4'hF);
    check_reg(AK_REG_ID, 32'h414B5044);
    check_reg(AK_REG_STATUS, 32'h1);
    check_reg(AK_REG_TBL_STATUS, 32'h0);
    expect_error(1'b0, 16'h0068, 32'd0, 4'h0);
    expect_error(1'b0, 16'h0134, 32'd0, 4'h0);
    expect_error(1'b0, 16'h013C, 32'd0, 4'h0);
    expect_error(1'b0, 16'h0170, 32'd0, 4'h0);
    expect_error(1'b0, 16'h0400, 32'd0, 4'h0);
    expect_error(1'b0, 16'h0818, 32'd0, 4'h0);
    expect_error(1'b0, 16'hFFFC, 32'd0, 4'h0);
    expect_error(1'b0, 16'h0002, 32'd0, 4'h0);
    expect_error(1'b1, 16'h0068, 32'd0, 4'hF);
    expect_error(1'b1, 16'h0011, 32'd0, 4'hF);

    $display("[%0d] status inputs and the store peak", cycle);
    mrg_busy = 1'b1;
    repeat (2) @(negedge ak_clk);
    check_reg(AK_REG_STATUS, 32'h19);
    mrg_busy = 1'b0;
    repeat (2) @(negedge ak_clk);
    l1_busy = 1'b1;
    repeat (2) @(negedge ak_clk);
    check_reg(AK_REG_STATUS, 32'h29);
    l1_busy = 1'b0;
    repeat (2) @(negedge ak_clk);
    retired = 13'd5;
    repeat (2) @(negedge ak_clk);
    check_reg(AK_REG_STATUS, 32'h81);
    check_reg(AK_REG_RETIRED, 32'd5);
    retired = 13'd0;
    store_used = 13'd100;
    repeat (2) @(negedge ak_clk);
    check_reg(AK_REG_STORE_USED, 32'd100);
    store_used = 13'd40;
    repeat (2) @(negedge ak_clk);
    check_reg(AK_REG_STORE_PEAK, 32'd100);
    write_reg(AK_REG_STORE_PEAK, 32'd0);
    check_reg(AK_REG_STORE_PEAK, 32'd40);
    store_used = 13'd4095;
    repeat (2) @(negedge ak_clk);
    check_reg(AK_REG_STORE_PEAK, 32'd4095);
    hmap_idle = 1'b1;
    repeat (2) @(negedge ak_clk);
    check_reg(AK_REG_HMAP_STATUS, 32'd1);
    hmap_idle = 1'b0;
    check_reg(AK_REG_CTRL, 32'd0);
  endtask

  task automatic test_counters();
    int unsigned model_global[GLOBAL_COUNTERS];
    int unsigned model_link[LINK_TOTAL];
    logic [31:0] data;
    reset_dut(1'b1);
    $display("[%0d] random increments of every counter", cycle);
    for (int i = 0; i < GLOBAL_COUNTERS; i++) model_global[i] = 0;
    for (int i = 0; i < LINK_TOTAL; i++) model_link[i] = 0;
    for (int step = 0; step < 3000; step++) begin
      @(negedge ak_clk);
      cnt_evt = test_random.next64() & test_random.next64();
      link_evt = {test_random.next64(), test_random.next64()} & {test_random.next64(), test_random.next64()};
      for (int i = 0; i < GLOBAL_COUNTERS; i++) model_global[i] += cnt_evt[i];
      for (int i = 0; i < LINK_TOTAL; i++) model_link[i] += link_evt[i];
    end
    @(negedge ak_clk);
    cnt_evt  = '0;
    link_evt = '0;
    for (int i = 0; i < 13; i++) check_reg(AK_REG_FLAG_COUNT + 16'(4 * i), model_global[i]);
    for (int i = 13; i < GLOBAL_COUNTERS; i++)
      check_reg(AK_REG_LATE_HITS + 16'(4 * (i - 13)), model_global[i]);
    for (int l = 0; l < 16; l++)
      for (int k = 0; k < 8; k++)
        check_reg(AK_REG_LINK_BASE + 16'(32 * l + 4 * k), model_link[8*l+k]);

    $display("[%0d] simultaneous events of several sources add up", cycle);
    write_reg(AK_REG_CTRL, 32'h8);
    for (int i = 0; i < GLOBAL_COUNTERS; i++) model_global[i] = 0;
    for (int step = 0; step < 2000; step++) begin
      @(negedge ak_clk);
      cnt_evt = test_random.next64() & test_random.next64();
      ecc_corr_evt = AK_ECC_SOURCES'(test_random.next());
      ecc_unc_evt = AK_ECC_SOURCES'(test_random.next());
      discard_evt = 16'(test_random.next());
      late_evt = test_random.draw(2) == 1;
      // Every source at once on some cycles
      if (step % 50 == 0) begin
        cnt_evt = '1;
        late_evt = 1'b1;
        ecc_corr_evt = '1;
        ecc_unc_evt = '1;
        discard_evt = '1;
      end
      for (int l = 0; l < 16; l++)
      masked_evt[l*AK_MASKED_W+:AK_MASKED_W] = (step % 50 == 0) ? AK_MASKED_W'(4) :
          AK_MASKED_W'(test_random.draw(5));
      for (int i = 0; i < GLOBAL_COUNTERS; i++) model_global[i] += cnt_evt[i];
      model_global[CNT_LATE] += late_evt;
      model_global[AK_CNT_ECC_CORR] += $countones(ecc_corr_evt);
      model_global[AK_CNT_ECC_UNC] += $countones(ecc_unc_evt);
      model_global[AK_CNT_SWEEP_DISCARDS] += $countones(discard_evt);
      for (int l = 0; l < 16; l++)
      model_global[AK_CNT_MASKED] += masked_evt[l*AK_MASKED_W+:AK_MASKED_W];
    end
    @(negedge ak_clk);
    cnt_evt = '0;
    late_evt = 1'b0;
    ecc_corr_evt = '0;
    ecc_unc_evt = '0;
    discard_evt = '0;
    masked_evt = '0;
    for (int i = 0; i < 13; i++) check_reg(AK_REG_FLAG_COUNT + 16'(4 * i), model_global[i]);
    for (int i = 13; i < GLOBAL_COUNTERS; i++)
      check_reg(AK_REG_LATE_HITS + 16'(4 * (i - 13)), model_global[i]);
    $display("[%0d] ECC %0d and %0d, discards %0d, masked %0d", cycle,
             model_global[AK_CNT_ECC_CORR], model_global[AK_CNT_ECC_UNC],
             model_global[AK_CNT_SWEEP_DISCARDS], model_global[AK_CNT_MASKED]);

    $display("[%0d] a free list and the descriptor table of the writer in one cycle count two", cycle);
    write_reg(AK_REG_CTRL, 32'h8);
    @(negedge ak_clk);
    ecc_corr_evt[ECC_WR_LSB] = 1'b1;
    ecc_corr_evt[ECC_WR_LSB+AK_WR_ECC_DESC_BIT] = 1'b1;
    ecc_unc_evt[ECC_WR_LSB+AK_FREE_LISTS-1] = 1'b1;
    ecc_unc_evt[ECC_WR_LSB+AK_WR_ECC_DESC_BIT] = 1'b1;
    @(negedge ak_clk);
    ecc_corr_evt = '0;
    ecc_unc_evt = '0;
    repeat (4) @(negedge ak_clk);
    check_reg(AK_REG_ECC_CORRECTED, 32'd2);
    check_reg(AK_REG_ECC_UNCORRECTABLE, 32'd2);

    $display("[%0d] a sum that passes the maximum saturates", cycle);
    write_reg(AK_REG_IRQ_STATUS, 32'h3F);
    u_dut.u_cnt.u_global[AK_CNT_MASKED].u_counter.ak_value = 32'hFFFF_FFD0;
    @(negedge ak_clk);
    for (int l = 0; l < 16; l++) masked_evt[l*AK_MASKED_W+:AK_MASKED_W] = AK_MASKED_W'(4);
    @(negedge ak_clk);
    masked_evt = '0;
    repeat (4) @(negedge ak_clk);
    check_reg(AK_REG_MASKED_HITS, 32'hFFFF_FFFF);
    check_reg(AK_REG_IRQ_STATUS, 32'h2);
    write_reg(AK_REG_IRQ_STATUS, 32'h3F);
    write_reg(AK_REG_CTRL, 32'h8);

    $display("[%0d] hit-map swaps in HMAP_STATUS", cycle);
    for (int i = 0; i < 7; i++) begin
      @(negedge ak_clk);
      hmap_swap_evt = 1'b1;
      @(negedge ak_clk);
      hmap_swap_evt = 1'b0;
    end
    check_reg(AK_REG_HMAP_STATUS, 32'h0007_0000);

    $display("[%0d] clear against increment in one cycle", cycle);
    for (int offset = -1; offset <= 1; offset++) begin
      int unsigned setup;
      write_reg(AK_REG_CTRL, 32'h8);
      check_reg(AK_REG_ACCEPTS, 32'd0);
      setup = cycle + 4;
      fork
        begin
          at_negedge(setup - 1);
          write_reg(AK_REG_CTRL, 32'h8);
          if (last_setup_cycle != setup) fail("clear transfer started late");
        end
        begin
          // The completion cycle of the clear is the one after its setup
          at_negedge(setup + 1 + offset);
          cnt_evt[17] = 1'b1;
          link_evt[8*3+2] = 1'b1;
          @(negedge ak_clk);
          cnt_evt  = '0;
          link_evt = '0;
        end
      join
      check_reg(AK_REG_ACCEPTS, offset > 0 ? 32'd1 : 32'd0);
      check_reg(AK_REG_LINK_BASE + 16'(32 * 3 + 8), offset > 0 ? 32'd1 : 32'd0);
    end
    check_reg(AK_REG_HMAP_STATUS, 32'h0000_0000);

    $display("[%0d] saturation", cycle);
    write_reg(AK_REG_IRQ_STATUS, 32'h3F);
    write_reg(AK_REG_IRQ_ENABLE, 32'h2);
    u_dut.u_cnt.u_global[18].u_counter.ak_value = 32'hFFFF_FFFC;
    u_dut.u_cnt.u_link[77].u_counter.ak_value   = 32'hFFFF_FFFE;
    for (int i = 0; i < 6; i++) begin
      @(negedge ak_clk);
      cnt_evt[18]  = 1'b1;
      link_evt[77] = 1'b1;
      @(negedge ak_clk);
      cnt_evt  = '0;
      link_evt = '0;
    end
    check_reg(AK_REG_EVENTS, 32'hFFFF_FFFF);
    check_reg(AK_REG_LINK_BASE + 16'(32 * 9 + 4 * 5), 32'hFFFF_FFFF);
    check_reg(AK_REG_IRQ_STATUS, 32'h2);
    if (!irq) fail("counter interrupt not raised");
    write_reg(AK_REG_CTRL, 32'h8);
    check_reg(AK_REG_EVENTS, 32'd0);
    check_reg(AK_REG_LINK_BASE + 16'(32 * 9 + 4 * 5), 32'd0);
  endtask

  task automatic test_errlog();
    logic [LOG_W-1:0] sent[$];
    logic [LOG_W-1:0] entry;
    logic [LOG_W-1:0] per_port[LOG_PORTS][$];
    logic [31:0] data;
    bit valid;
    logic [LOG_W-1:0] sent_entry;
    int latency;
    int pushed = 0;
    reset_dut(1'b1);

    $display("[%0d] entries of one source in order", cycle);
    for (int i = 0; i < 20; i++) begin
      @(negedge ak_clk);
      log_valid[5] = 1'b1;
      log_data[5*LOG_W+:LOG_W] = log_entry(5, i);
      sent.push_back(log_entry(5, i));
      @(negedge ak_clk);
      log_valid = '0;
    end
    repeat (10) @(negedge ak_clk);
    check_reg(AK_REG_ERRLOG_STATUS, 32'd20);
    check_reg(AK_REG_STATUS, 32'h41);
    foreach (sent[i]) begin
      read_log(entry, valid);
      if (!valid) fail("log entry not valid");
      expect_eq("log entry crossing and cause", 32'(entry[21:0]), 32'(sent[i][21:0]));
      expect_eq("log entry detail", 32'(entry[37:22]), 32'(sent[i][37:22]));
    end
    read_log(entry, valid);
    if (valid || entry != '0) fail("empty log reads an entry");
    check_reg(AK_REG_ERRLOG_STATUS, 32'd0);

    $display("[%0d] sixteen link entries in one cycle, twice", cycle);
    begin
      logic [LOG_W-1:0] expected[$];
      int seen_round[16];
      for (int round = 0; round < 2; round++) begin
        @(negedge ak_clk);
        for (int p = 0; p < 16; p++) begin
          log_valid[p] = 1'b1;
          log_data[p*LOG_W+:LOG_W] = {16'd0, 5'(p), AK_CAUSE_LONG, 12'(300 + round)};
          expected.push_back({16'd0, 5'(p), AK_CAUSE_LONG, 12'(300 + round)});
        end
      end
      @(negedge ak_clk);
      log_valid = '0;
      repeat (60) @(negedge ak_clk);
      check_reg(AK_REG_ERRLOG_STATUS, 32'd32);
      foreach (seen_round[p]) seen_round[p] = 0;
      for (int i = 0; i < 32; i++) begin
        int found = -1;
        int source;
        read_log(entry, valid);
        if (!valid) fail("link entry missing");
        foreach (expected[k]) if (expected[k] == entry) found = k;
        if (found < 0) fail($sformatf("log entry %h was not sent or came twice", entry));
        expected.delete(found);
        source = int'(entry[21:17]);
        if (int'(entry[11:0]) != 300 + seen_round[source])
          fail($sformatf("entries of link %0d out of order", source));
        seen_round[source]++;
      end
      check_reg(AK_REG_ERRLOG_STATUS, 32'd0);
    end

    $display("[%0d] every source at once, full log and LOST", cycle);
    for (int burst = 0; burst < 3; burst++) begin
      @(negedge ak_clk);
      log_valid = '1;
      for (int p = 0; p < LOG_PORTS; p++) begin
        log_data[p*LOG_W+:LOG_W] = log_entry(p, 100 + burst);
        per_port[p].push_back(log_entry(p, 100 + burst));
        pushed++;
      end
    end
    @(negedge ak_clk);
    log_valid = '0;
    repeat (100) @(negedge ak_clk);
    read_reg(AK_REG_ERRLOG_STATUS, data);
    expect_eq("log fill when full", 32'(data[5:0]), 32'd32);
    expect_eq("entries lost", 32'(data[31:16]), 32'(pushed - 32));
    for (int i = 0; i < 32; i++) begin
      int port;
      read_log(entry, valid);
      if (!valid) fail("log entry not valid");
      port = -1;
      for (int p = 0; p < LOG_PORTS; p++)
      if (per_port[p].size() != 0 && per_port[p][0] == entry) port = p;
      if (port < 0) begin
        // A later entry of a port whose earlier entry was dropped
        for (int p = 0; p < LOG_PORTS; p++)
        for (int k = 0; k < per_port[p].size(); k++)
        if (per_port[p][k] == entry) begin
          port = p;
          per_port[p] = per_port[p][k:$];
        end
      end
      if (port < 0) fail($sformatf("log entry %h was never sent or came out of order", entry));
      void'(per_port[port].pop_front());
    end
    check_reg(AK_REG_STATUS, 32'h1);
    write_reg(AK_REG_CTRL, 32'h4);
    check_reg(AK_REG_ERRLOG_STATUS, 32'd0);

    $display("[%0d] push and pop in one cycle", cycle);
    measure_irq_latency(AK_IRQ_ERRLOG, latency);
    $display("[%0d] a port entry reaches the log %0d cycles after it is sent", cycle, latency);
    for (int offset = -1; offset <= 1; offset++) begin
      int unsigned setup;
      write_reg(AK_REG_CTRL, 32'h4);
      for (int i = 0; i < 32; i++) begin
        @(negedge ak_clk);
        log_valid[7] = 1'b1;
        log_data[7*LOG_W+:LOG_W] = log_entry(7, i);
        @(negedge ak_clk);
        log_valid = '0;
      end
      repeat (10) @(negedge ak_clk);
      check_reg(AK_REG_ERRLOG_STATUS, 32'd32);
      read_reg(AK_REG_ERRLOG0, data);
      // Pop at the completion of the next transfer, the push timed to land with it
      setup = cycle + 10;
      fork
        begin
          at_negedge(setup - 1);
          read_reg(AK_REG_ERRLOG1, data);
          if (last_setup_cycle != setup) fail("pop transfer started late");
        end
        begin
          // The pop lands at the edge after the completion cycle, setup + 1
          at_negedge(setup + 2 - latency + offset);
          log_valid[9] = 1'b1;
          log_data[9*LOG_W+:LOG_W] = log_entry(9, 500);
          @(negedge ak_clk);
          log_valid = '0;
        end
      join
      repeat (10) @(negedge ak_clk);
      read_reg(AK_REG_ERRLOG_STATUS, data);
      expect_eq($sformatf("fill after push and pop, offset %0d", offset), 32'(data[5:0]),
                offset < 0 ? 32'd31 : 32'd32);
      expect_eq($sformatf("lost after push and pop, offset %0d", offset), 32'(data[31:16]),
                offset < 0 ? 32'd1 : 32'd0);
      for (int i = 1; i < 32; i++) begin
        read_log(entry, valid);
        sent_entry = log_entry(7, i);
        expect_eq("entry after the pop", 32'(entry), 32'(sent_entry));
        expect_eq("detail after the pop", 32'(entry[37:22]), 32'(sent_entry[37:22]));
      end
      read_log(entry, valid);
      expect_eq("pushed entry", 32'(valid), offset < 0 ? 32'd0 : 32'd1);
      sent_entry = log_entry(9, 500);
      if (offset >= 0) expect_eq("pushed entry", 32'(entry), 32'(sent_entry));
    end

    $display("[%0d] entries dropped by the writer count in LOST", cycle);
    write_reg(AK_REG_CTRL, 32'h4);
    check_reg(AK_REG_ERRLOG_STATUS, 32'd0);
    begin
      int drops[$] = '{1, 2, 3, 0, 2, 1};
      int total = 0;
      foreach (drops[i]) begin
        @(negedge ak_clk);
        log_drop = AK_WR_LOG_DROP_W'(drops[i]);
        total += drops[i];
      end
      @(negedge ak_clk);
      log_drop = '0;
      repeat (10) @(negedge ak_clk);
      read_reg(AK_REG_ERRLOG_STATUS, data);
      expect_eq("fill after writer drops", 32'(data[5:0]), 32'd0);
      expect_eq("lost after writer drops", 32'(data[31:16]), 32'(total));
    end

    $display("[%0d] writer drops in the cycle of a queue drop and of a full log", cycle);
    write_reg(AK_REG_CTRL, 32'h4);
    for (int i = 0; i < 32; i++) begin
      @(negedge ak_clk);
      log_valid[7] = 1'b1;
      log_data[7*LOG_W+:LOG_W] = log_entry(7, i);
      @(negedge ak_clk);
      log_valid = '0;
    end
    repeat (10) @(negedge ak_clk);
    check_reg(AK_REG_ERRLOG_STATUS, 32'd32);
    for (int i = 0; i < 3; i++) begin
      @(negedge ak_clk);
      log_valid[4] = 1'b1;
      log_data[4*LOG_W+:LOG_W] = log_entry(4, 600 + i);
      log_drop = AK_WR_LOG_DROP_W'(2);
    end
    @(negedge ak_clk);
    log_valid = '0;
    log_drop  = '0;
    repeat (10) @(negedge ak_clk);
    read_reg(AK_REG_ERRLOG_STATUS, data);
    expect_eq("fill with the log full", 32'(data[5:0]), 32'd32);
    expect_eq("lost with queue, log and writer drops", 32'(data[31:16]), 32'd9);

    $display("[%0d] writer drops saturate LOST, and ERRLOG_CLEAR clears it", cycle);
    write_reg(AK_REG_CTRL, 32'h4);
    @(negedge ak_clk);
    log_drop = '1;
    repeat (65535 / ((1 << AK_WR_LOG_DROP_W) - 1) + 2) @(negedge ak_clk);
    log_drop = '0;
    repeat (10) @(negedge ak_clk);
    read_reg(AK_REG_ERRLOG_STATUS, data);
    expect_eq("lost after saturation", 32'(data[31:16]), 32'hFFFF);
    write_reg(AK_REG_CTRL, 32'h4);
    check_reg(AK_REG_ERRLOG_STATUS, 32'd0);
    @(negedge ak_clk);
    log_drop = AK_WR_LOG_DROP_W'(1);
    @(negedge ak_clk);
    log_drop = '0;
    repeat (10) @(negedge ak_clk);
    check_reg(AK_REG_ERRLOG_STATUS, 32'h0001_0000);

    $display("[%0d] entries and drops in the cycle of ERRLOG_CLEAR count after it", cycle);
    begin
      logic [LOG_W-1:0] entry;
      bit valid;
      int seen[int];

      // Setup phase, with an entry and two drops in the cycle before the clear
      @(negedge ak_clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = AK_REG_CTRL;
      pwdata = 32'h4;
      pstrb = 4'hF;
      log_valid[5] = 1'b1;
      log_data[5*LOG_W+:LOG_W] = log_entry(5, 700);
      log_drop = AK_WR_LOG_DROP_W'(2);

      // Access phase, completing the clear, with two entries and one drop in its cycle
      @(negedge ak_clk);
      if (!pready || pslverr) fail("ERRLOG_CLEAR not completed at once");
      penable = 1'b1;
      log_valid[5] = 1'b1;
      log_data[5*LOG_W+:LOG_W] = log_entry(5, 701);
      log_valid[6] = 1'b1;
      log_data[6*LOG_W+:LOG_W] = log_entry(6, 702);
      log_drop = AK_WR_LOG_DROP_W'(1);
      @(posedge ak_clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
      log_valid = '0;
      log_drop = '0;
      repeat (10) @(negedge ak_clk);
      check_reg(AK_REG_ERRLOG_STATUS, 32'h0001_0002);
      for (int i = 0; i < 2; i++) begin
        read_log(entry, valid);
        if (!valid) fail("entry of the clear cycle missing");
        seen[int'(entry[11:0])] = 1;
      end
      if (!seen.exists(701) || !seen.exists(702)) fail("log after the clear holds other entries");
      check_reg(AK_REG_ERRLOG_STATUS, 32'h0001_0000);
    end
  endtask

  // Writer entries at one per cycle while other sources log in the same cycles
  // Sends a writer run beside two entries of each other source, then reads the log back and
  // checks that the writer lost nothing while the log had room and that its entries kept order.
  task automatic writer_run(input int run, input int serial_base, output int lost_want);
    int others[$] = '{0, 3, 9, 15, 16, 18, 20, 22};
    int pushed;
    logic [LOG_W-1:0] entry;
    logic [31:0] data;
    bit valid;
    int writer_next;
    int writer_seen;
    int other_seen;
    logic [LOG_W-1:0] sent[$];

    // Send the writer run, with the other sources in its first two cycles
    write_reg(AK_REG_CTRL, 32'h4);
    check_reg(AK_REG_ERRLOG_STATUS, 32'd0);
    pushed = 0;
    for (int i = 0; i < run; i++) begin
      @(negedge ak_clk);
      log_valid = '0;
      log_valid[LOG_WR_PORT] = 1'b1;
      log_data[LOG_WR_PORT*LOG_W+:LOG_W] = log_entry(LOG_WR_PORT, serial_base + i);
      pushed++;
      if (i < 2) begin
        foreach (others[k]) begin
          log_valid[others[k]] = 1'b1;
          log_data[others[k]*LOG_W+:LOG_W] = log_entry(others[k], serial_base + 100 + i);
          sent.push_back(log_entry(others[k], serial_base + 100 + i));
          pushed++;
        end
      end
    end
    @(negedge ak_clk);
    log_valid = '0;
    repeat (60) @(negedge ak_clk);
    lost_want = (pushed > AK_ERRLOG_DEPTH) ? pushed - AK_ERRLOG_DEPTH : 0;
    $display("[%0d] writer run of %0d beside %0d other entries: %0d expected lost", cycle, run,
             pushed - run, lost_want);
    read_reg(AK_REG_ERRLOG_STATUS, data);
    expect_eq("log fill", 32'(data[5:0]), 32'(pushed - lost_want));
    expect_eq("entries lost", 32'(data[31:16]), 32'(lost_want));

    // Read back: the writer's entries in order from its first, the others as sent
    writer_next = serial_base;
    writer_seen = 0;
    other_seen = 0;
    for (int i = 0; i < pushed - lost_want; i++) begin
      int found;
      read_log(entry, valid);
      if (!valid) fail("log entry missing");
      if (entry == log_entry(LOG_WR_PORT, writer_next)) begin
        writer_next++;
        writer_seen++;
      end else begin
        found = -1;
        foreach (sent[k]) if (sent[k] == entry) found = k;
        if (found < 0) fail($sformatf("log entry %h is neither the next writer entry nor a sent one", entry));
        else sent.delete(found);
        other_seen++;
      end
    end
    $display("[%0d] %0d writer and %0d other entries read back", cycle, writer_seen, other_seen);
    expect_eq("writer entries kept", 32'(writer_seen),
              32'((run < AK_ERRLOG_DEPTH) ? run : AK_ERRLOG_DEPTH));
    check_reg(AK_REG_ERRLOG_STATUS, 32'(lost_want) << 16);
  endtask

  task automatic test_errlog_sources();
    int lost_want;
    reset_dut(1'b1);

    $display("[%0d] writer run that fits the log beside eight other sources", cycle);
    writer_run(16, 0, lost_want);
    if (lost_want != 0) fail("run meant to fit the log does not");

    $display("[%0d] writer run past the log beside eight other sources", cycle);
    writer_run(40, 1000, lost_want);
    if (lost_want == 0) fail("run meant to overflow the log fits");
  endtask

  task automatic test_irq();
    int latency;
    logic [31:0] data;
    reset_dut(1'b1);
    $display("[%0d] interrupt sources and the enable", cycle);
    write_reg(AK_REG_IRQ_ENABLE, 32'h0);
    pulse_source(AK_IRQ_RETIRED, 0);
    pulse_source(AK_IRQ_SWAP_DONE, 0);
    repeat (3) @(negedge ak_clk);
    check_reg(AK_REG_IRQ_STATUS, 32'h14);
    if (irq) fail("interrupt raised while disabled");
    write_reg(AK_REG_IRQ_ENABLE, 32'h10);
    @(negedge ak_clk);
    if (!irq) fail("enabled interrupt not raised");
    write_reg(AK_REG_IRQ_STATUS, 32'h10);
    @(negedge ak_clk);
    if (irq) fail("interrupt stays after its clear");
    check_reg(AK_REG_IRQ_STATUS, 32'h04);
    write_reg(AK_REG_IRQ_STATUS, 32'h3F);
    check_reg(AK_REG_IRQ_STATUS, 32'h00);

    $display("[%0d] set and clear in one cycle", cycle);
    measure_irq_latency(AK_IRQ_RETIRED, latency);
    $display("[%0d] an interrupt source reaches IRQ_STATUS %0d cycles after its pulse", cycle,
             latency);
    for (int offset = -1; offset <= 1; offset++) begin
      int unsigned setup;
      write_reg(AK_REG_IRQ_STATUS, 32'h3F);
      setup = cycle + 10;
      fork
        begin
          at_negedge(setup - 1);
          write_reg(AK_REG_IRQ_STATUS, 32'h04);
          if (last_setup_cycle != setup) fail("clear transfer started late");
        end
        begin
          at_negedge(setup + 2 - latency + offset);
          retired_evt = 1'b1;
          @(negedge ak_clk);
          retired_evt = 1'b0;
        end
      join
      repeat (4) @(negedge ak_clk);
      read_reg(AK_REG_IRQ_STATUS, data);
      expect_eq($sformatf("RETIRED after set and clear, offset %0d", offset), data,
                offset < 0 ? 32'h0 : 32'h4);
      expect_eq("ak_irq_o", 32'(irq), offset < 0 ? 32'h0 : 32'h1);
    end
  endtask

  task automatic test_tmr();
    logic [LOG_W-1:0] entry;
    bit valid;
    reset_dut(1'b1);
    write_reg(AK_REG_IRQ_ENABLE, 32'h20);
    write_reg(AK_REG_WINDOW, 32'd13);
    $display("[%0d] upset one copy of WINDOW", cycle);
    @(negedge ak_clk);
    u_dut.u_cfg.u_window.u_copy1.q = 5'd13 ^ 5'b10100;
    #1;
    expect_eq("voted window during the upset", 32'(cfg_window), 32'd13);
    repeat (2) @(negedge ak_clk);
    expect_eq("repaired copy", 32'(u_dut.u_cfg.u_window.u_copy1.q), 32'd13);
    repeat (10) @(negedge ak_clk);
    check_reg(AK_REG_WINDOW, 32'd13);
    check_reg(AK_REG_TMR_ERRORS, 32'd1);
    check_reg(AK_REG_IRQ_STATUS, 32'h21);
    if (!irq) fail("TMR interrupt not raised");
    read_log(entry, valid);
    if (!valid) fail("no log entry for the TMR correction");
    expect_eq("TMR log cause", 32'(entry[16:12]), 32'(AK_CAUSE_TMR));
    expect_eq("TMR log source", 32'(entry[21:17]), 32'(AK_SRC_CSR));
    expect_eq("TMR log detail", 32'(entry[37:22]), 32'(AK_REG_WINDOW));

    $display("[%0d] upsets of LINK_ENABLE, IRQ_ENABLE and the crossing counter", cycle);
    u_dut.u_cfg.u_link_enable.u_copy2.q = 16'h0F0F;
    repeat (10) @(negedge ak_clk);
    expect_eq("voted link enable", 32'(cfg_link_enable), 32'hFFFF);
    u_dut.u_cfg.u_irq_enable.u_copy0.q = 6'h00;
    repeat (10) @(negedge ak_clk);
    u_dut.u_resync.u_cn.u_copy0.q = 12'hABC;
    repeat (10) @(negedge ak_clk);
    check_reg(AK_REG_TMR_ERRORS, 32'd4);
    check_reg(AK_REG_IRQ_ENABLE, 32'h20);
    check_reg(AK_REG_CROSSING, 32'd0);
    read_log(entry, valid);
    expect_eq("LINK_ENABLE detail", 32'(entry[37:22]), 32'(AK_REG_LINK_ENABLE));
    read_log(entry, valid);
    expect_eq("IRQ_ENABLE detail", 32'(entry[37:22]), 32'(AK_REG_IRQ_ENABLE));
    read_log(entry, valid);
    expect_eq("CROSSING detail", 32'(entry[37:22]), 32'(AK_REG_CROSSING));
    write_reg(AK_REG_CTRL, 32'h8);
    check_reg(AK_REG_TMR_ERRORS, 32'd0);
  endtask

  task automatic table_read(input int table_number, input int index, input bit expect_refused);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [63:0] want;
    bit err;
    apb(1'b0, AK_REG_TBL_RDATA_LO, 32'd0, 4'h0, lo, err);
    checks++;
    if (err != expect_refused)
      fail($sformatf("table %0d read at %0d: error %0d", table_number, index, err));
    if (err) return;
    want = table_value(table_number, index);
    expect_eq($sformatf("table %0d entry %0d low", table_number, index), lo, want[31:0]);
    check_reg(AK_REG_TBL_STATUS, 32'(last_ecc));
    read_reg(AK_REG_TBL_RDATA_HI, hi);
    expect_eq($sformatf("table %0d entry %0d high", table_number, index), hi, want[63:32]);
  endtask

  task automatic table_write(input int table_number, input int index, input logic [63:0] value,
                             input bit expect_refused);
    logic [31:0] rdata;
    bit err;
    write_reg(AK_REG_TBL_WDATA_LO, value[31:0]);
    apb(1'b1, AK_REG_TBL_WDATA_HI, value[63:32], 4'hF, rdata, err);
    checks++;
    if (err != expect_refused)
      fail($sformatf("table %0d write at %0d: error %0d", table_number, index, err));
  endtask

  task automatic test_table();
    int limits[5] = '{2048, 2048, 8192, 8192, 1024};
    logic [63:0] value;
    int waits_seen = 0;
    reset_dut(1'b1);
    $display("[%0d] random table accesses with auto-increment", cycle);
    for (int round = 0; round < 150; round++) begin
      int table_number = test_random.draw(5);
      int index = test_random.draw(limits[table_number]);
      int length = 1 + test_random.draw(5);
      if (test_random.draw(4) == 0) index = limits[table_number] - 1 - test_random.draw(3);
      write_reg(AK_REG_TBL_ADDR, {4'(table_number), 4'd0, 24'(index)});
      for (int i = 0; i < length; i++) begin
        bit beyond = (index + i) >= limits[table_number];
        if (test_random.draw(2) == 0) begin
          bit read_only = !(table_number inside {0, 2});
          value = test_random.next64();
          table_write(table_number, index + i, value, beyond || read_only);
          waits_seen += last_waits;
          if (beyond || read_only) begin
            check_reg(AK_REG_TBL_ADDR, {4'(table_number), 4'd0, 24'(index + i)});
            break;
          end
          if (!tables_written[table_number].exists(
                  index + i
              ) || tables[table_number][index+i] != value)
            fail("table write not seen by the owner");
          check_reg(AK_REG_TBL_WDATA_HI, value[63:32]);
        end else begin
          table_read(table_number, index + i, beyond);
          waits_seen += last_waits;
          if (beyond) begin
            check_reg(AK_REG_TBL_ADDR, {4'(table_number), 4'd0, 24'(index + i)});
            break;
          end
        end
        check_reg(AK_REG_TBL_ADDR, {4'(table_number), 4'd0, 24'(index + i + 1)});
      end
    end
    if (waits_seen == 0) fail("no table access waited");
    $display("[%0d] %0d wait states in table accesses", cycle, waits_seen);

    $display("[%0d] index wraps at 24 bits and refused accesses do not advance", cycle);
    write_reg(AK_REG_TBL_ADDR, 32'h20FF_FFFF);
    table_read(2, 24'hFFFFFF, 1'b1);
    check_reg(AK_REG_TBL_ADDR, 32'h20FF_FFFF);
    read_reg(AK_REG_TBL_RDATA_HI, value[31:0]);
    check_reg(AK_REG_TBL_ADDR, 32'h2000_0000);

    $display("[%0d] descriptor table: reads reach owner 3 only, writes never leave", cycle);
    desc_watch = 1'b1;
    desc_requests = 0;
    write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'd0, 24'd1021});
    for (int i = 0; i < 3; i++) begin
      table_read(AK_TBL_DESC, 1021 + i, 1'b0);
    end
    check_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'd0, 24'd1024});
    table_read(AK_TBL_DESC, 1024, 1'b1);
    check_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'd0, 24'd1024});
    write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'd0, 24'd17});
    table_write(AK_TBL_DESC, 17, 64'h0123_4567_89AB_CDEF, 1'b1);
    check_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'd0, 24'd17});
    for (int i = 0; i < 40; i++) begin
      int index = test_random.draw(1024);
      write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'd0, 24'(index)});
      table_read(AK_TBL_DESC, index, 1'b0);
    end
    expect_eq("descriptor requests", desc_requests, 43);

    $display("[%0d] descriptor read held while its owner sweeps", cycle);
    sweep_done[3] = 1'b0;
    reset_dut(1'b0);
    sweep_done = 4'b0111;
    repeat (12) @(negedge ak_clk);
    write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_DESC), 4'd0, 24'd5});
    fork
      table_read(AK_TBL_DESC, 5, 1'b0);
      begin
        repeat (100) begin
          @(negedge ak_clk);
          if (tbl_req != 0) fail("descriptor request during the sweep");
        end
        sweep_done = 4'hF;
      end
    join
    expect_eq("descriptor requests after the sweep", desc_requests, 44);
    desc_watch = 1'b0;
  endtask

  task automatic test_sweep();
    logic [31:0] data;
    bit err;
    int unsigned start;
    reset_dut(1'b0);
    $display("[%0d] register access during the sweep", cycle);
    check_reg(AK_REG_STATUS, 32'h8);
    if (!busy) fail("busy low during the sweep");
    write_reg(AK_REG_TBL_ADDR, 32'h2000_0010);
    $display("[%0d] table write held until the sweep ends", cycle);
    start = cycle;
    fork
      table_write(2, 16, 64'h0123_4567_89AB_CDEF, 1'b0);
      begin
        wait (psel && penable && paddr == AK_REG_TBL_WDATA_HI);
        repeat (200) begin
          @(negedge ak_clk);
          if (tbl_req != 0) fail("table request during the sweep");
          if (pready) fail("table access completed during the sweep");
        end
        sweep_done = 4'b0111;
        repeat (20) @(negedge ak_clk);
        if (tbl_req != 0) fail("table request before every owner finished");
        sweep_done = 4'hF;
      end
    join
    if (cycle - start < 220) fail("table write completed before the sweep ended");
    if (tables[2][16] != 64'h0123_4567_89AB_CDEF) fail("held table write lost");
    repeat (3) @(negedge ak_clk);
    check_reg(AK_REG_STATUS, 32'h1);
    if (busy) fail("busy high after the sweep");
  endtask

  task automatic test_reset();
    logic [31:0] data;
    bit err;
    int waits;
    $display("[%0d] transfer in the first cycle after reset", cycle);
    ak_rst_n = 1'b0;
    repeat (3) @(negedge ak_clk);
    // Release the reset at an edge and present the setup phase in the cycle after it
    @(posedge ak_clk);
    #1 ak_rst_n = 1'b1;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = AK_REG_LINK_FORMAT;
    pwdata = 32'h00AA;
    pstrb  = 4'hF;
    @(posedge ak_clk);
    #1 penable = 1'b1;
    @(negedge ak_clk);
    if (!pready || pslverr) fail("first transfer after reset waited or was refused");
    @(posedge ak_clk);
    #1 psel = 1'b0;
    penable = 1'b0;
    check_reg(AK_REG_LINK_FORMAT, 32'h00AA);

    $display("[%0d] transfer presented during reset", cycle);
    ak_rst_n = 1'b0;
    @(negedge ak_clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = AK_REG_ID;
    @(negedge ak_clk);
    penable = 1'b1;
    repeat (5) begin
      @(negedge ak_clk);
      if (pready || pslverr || prdata != 0 || irq || !busy) fail("outputs not quiet in reset");
    end
    ak_rst_n = 1'b1;
    waits = 0;
    while (!pready) begin
      @(negedge ak_clk);
      if (++waits > 3) fail("held transfer not completed after reset");
    end
    expect_eq("ID after reset", prdata, 32'h414B5044);
    @(posedge ak_clk);
    #1 psel = 1'b0;
    penable = 1'b0;

    $display("[%0d] reset in the middle of a table access", cycle);
    sweep_done = 4'hF;
    owner_max_delay = 40;
    repeat (4) @(negedge ak_clk);
    write_reg(AK_REG_TBL_ADDR, 32'h0000_0005);
    @(negedge ak_clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = AK_REG_TBL_RDATA_LO;
    @(negedge ak_clk);
    penable = 1'b1;
    wait (tbl_req != 0);
    @(negedge ak_clk);
    ak_rst_n = 1'b0;
    repeat (3) begin
      @(negedge ak_clk);
      if (pready || pslverr || tbl_req != 0 || !busy) fail("outputs not quiet in reset");
    end
    owner_max_delay = 6;
    ak_rst_n = 1'b1;
    waits = 0;
    while (!pready) begin
      @(negedge ak_clk);
      if (++waits > 200) fail("table access not completed after reset");
    end
    if (pslverr) fail("table access after reset refused");
    expect_eq("table 0 entry 0 after reset", prdata, table_value(0, 0) & 32'hFFFF_FFFF);
    @(posedge ak_clk);
    #1 psel = 1'b0;
    penable = 1'b0;
    check_reg(AK_REG_TBL_ADDR, 32'h0);
  endtask

  task automatic test_resync();
    logic [31:0] data;
    int waited;
    reset_dut(1'b1);
    strobes_on = 1'b1;
    mark_every = 40;
    write_reg(AK_REG_IRQ_ENABLE, 32'h08);
    repeat (300) @(negedge ak_clk);
    read_reg(AK_REG_CROSSING, data);
    expect_eq("CROSSING", data, 32'(setup_cn));
    for (int round = 0; round < 3; round++) begin
      front_delay = test_random.draw(31);
      wr_delay = test_random.draw(31);
      zrd_delay = test_random.draw(31);
      l1_delay = test_random.draw(31);
      rebuild_delay = 20 + test_random.draw(281);
      $display("[%0d] resync %0d from crossing %0d", cycle, round, cn);
      write_reg(AK_REG_CTRL, 32'h1);
      check_reg(AK_REG_STATUS, 32'h0B);
      check_reg(AK_REG_CTRL, 32'h1);
      // A second request is ignored
      write_reg(AK_REG_CTRL, 32'h1);
      waited = 0;
      while (!resync_rebuild) begin
        @(negedge ak_clk);
        if (++waited > 2000) fail("resync never reached the rebuild");
        if (ref_state == REF_IDLE) fail("resync restarted or ended early");
      end
      if (!busy) fail("busy low during the resync");
      write_reg(AK_REG_CTRL, 32'h1);
      while (ref_state != REF_MARK) @(negedge ak_clk);
      check_reg(AK_REG_STATUS, 32'h10B);
      $display("[%0d] waiting for the marked strobe", cycle);
      waited = 0;
      while (!resync_restart) begin
        @(negedge ak_clk);
        if (++waited > 40 * STROBE_PERIOD + 10) fail("no restart at the marked strobe");
      end
      @(negedge ak_clk);
      expect_eq("crossing after the restart", 32'(cn), 32'd0);
      if (!irq) fail("RESYNC_DONE interrupt not raised");
      check_reg(AK_REG_IRQ_STATUS, 32'h08);
      write_reg(AK_REG_IRQ_STATUS, 32'h08);
      check_reg(AK_REG_STATUS, 32'h01);
      repeat (100) @(negedge ak_clk);
      read_reg(AK_REG_CROSSING, data);
      expect_eq("CROSSING after the restart", data, 32'(setup_cn));
    end
    expect_eq("restarts", restarts, 3);

    $display("[%0d] idle inputs high before the levels rise", cycle);
    idle_stuck = 1'b1;
    repeat (20) @(negedge ak_clk);
    begin
      int unsigned hold_rise;
      int unsigned close_rise;
      int unsigned rebuild_rise;
      int unsigned rebuild_fall;
      fork
        write_reg(AK_REG_CTRL, 32'h1);
        begin
          wait (resync_hold);
          hold_rise = cycle;
          wait (resync_close);
          close_rise = cycle;
          wait (resync_rebuild);
          rebuild_rise = cycle;
          wait (!resync_rebuild);
          rebuild_fall = cycle;
        end
      join
      $display("[%0d] drain %0d, close and finish %0d, rebuild %0d cycles", cycle,
               close_rise - hold_rise, rebuild_rise - close_rise, rebuild_fall - rebuild_rise);
      if (close_rise - hold_rise < AK_RESYNC_SETTLE) fail("drain left before the level settled");
      if (rebuild_rise - close_rise < 2 * AK_RESYNC_SETTLE)
        fail("close or finish left before the level settled");
      if (rebuild_fall - rebuild_rise < AK_RESYNC_SETTLE)
        fail("rebuild left before the level settled");
      while (!resync_restart) @(negedge ak_clk);
      @(negedge ak_clk);
    end
    idle_stuck = 1'b0;
    expect_eq("restarts", restarts, 4);
    repeat (3) @(negedge ak_clk);
    if (busy) fail("busy high after the resync");
    strobes_on = 1'b0;
  endtask

  // Note the cycle of every restart pulse
  int unsigned restart_cycle = 0;
  always @(negedge ak_clk) if (resync_restart) restart_cycle = cycle;

  // Complete a CTRL.RESYNC write a given number of edges after the next marked strobe. A
  // transfer started at a rising edge completes two edges later.
  task automatic write_after_mark(input int distance);
    int waited = 0;
    while (ref_state != REF_MARK) begin
      @(negedge ak_clk);
      if (++waited > 5000) fail("resync never reached the wait for the mark");
    end
    // Find the strobe before the marked one, still waiting for the mark
    forever begin
      @(posedge ak_clk);
      if (ref_state != REF_MARK) fail("the marked strobe came before the write could be placed");
      if (strobe_i && (strobe_number + 1) % mark_every == 0) break;
    end
    repeat (STROBE_PERIOD + distance - 2) @(posedge ak_clk);
    write_reg(AK_REG_CTRL, 32'h1);
    repeat (2) @(negedge ak_clk);
    expect_eq("edges from the restart to the write", last_setup_cycle + 2 - restart_cycle,
              32'(distance));
  endtask

  // A write on the marked strobe's edge falls in the resync it ends, and one from the next
  // edge on starts a new resync
  task automatic test_resync_again();
    logic [31:0] data;
    int waited;
    reset_dut(1'b1);
    strobes_on = 1'b1;
    mark_every = 8;
    write_reg(AK_REG_IRQ_ENABLE, 32'h08);
    repeat (100) @(negedge ak_clk);

    $display("[%0d] write on the marked edge", cycle);
    write_reg(AK_REG_CTRL, 32'h1);
    write_after_mark(0);
    if (resync_hold) fail("a write on the marked edge started a resync");
    check_reg(AK_REG_STATUS, 32'h01);
    expect_eq("restarts", restarts, 1);

    for (int distance = 1; distance <= 3; distance++) begin
      $display("[%0d] write %0d edges after the marked strobe", cycle, distance);
      write_reg(AK_REG_IRQ_STATUS, 32'h08);
      write_reg(AK_REG_CTRL, 32'h1);
      write_after_mark(distance);
      if (!resync_hold) fail($sformatf("no resync after a write %0d edges after the restart", distance));
      check_reg(AK_REG_STATUS, 32'h0B);
      read_reg(AK_REG_IRQ_STATUS, data);
      expect_eq("IRQ_STATUS.RESYNC_DONE", 32'(data[AK_IRQ_RESYNC_DONE]), 32'd1);
      waited = 0;
      while (!resync_restart) begin
        @(negedge ak_clk);
        if (++waited > 2000) fail("the new resync never restarted");
      end
      repeat (3) @(negedge ak_clk);
      check_reg(AK_REG_STATUS, 32'h01);
    end
    expect_eq("restarts", restarts, 7);
    strobes_on = 1'b0;
  endtask

  // Accepts that get no event: ACCEPTS_LOST counts the trigger unit's pulses and clears with the
  // other counters, its entries pass the unit's log port, and its own drops count as lost
  task automatic test_accepts_lost();
    logic [LOG_W-1:0] want[$];
    logic [LOG_W-1:0] entry;
    logic [31:0] data;
    bit valid;
    reset_dut(1'b1);
    $display("[%0d] seven lost accepts, each counted and logged", cycle);
    for (int i = 0; i < 7; i++) begin
      @(negedge ak_clk);
      cnt_evt[AK_CNT_ACCEPTS_LOST] = 1'b1;
      log_valid[L1_PORT] = 1'b1;
      log_data[L1_PORT*LOG_W+:LOG_W] = {16'(10'h3A0 + i), AK_SRC_L1, 5'(AK_FLAG_TRIG_OVERFLOW), 12'(2000 + i)};
      want.push_back(log_data[L1_PORT*LOG_W+:LOG_W]);
      @(negedge ak_clk);
      cnt_evt = '0;
      log_valid = '0;
    end
    repeat (4) @(negedge ak_clk);
    check_reg(AK_REG_ACCEPTS_LOST, 32'd7);
    check_reg(AK_REG_ACCEPTS, 32'd0);
    check_reg(AK_REG_CLOSED, 32'd0);
    check_reg(AK_REG_ERRLOG_STATUS, 32'd7);
    foreach (want[i]) begin
      read_log(entry, valid);
      if (!valid) fail($sformatf("error log empty after %0d of 7 lost accepts", i));
      expect_eq($sformatf("lost accept entry %0d, crossing", i), 32'(entry[11:0]), 32'(want[i][11:0]));
      expect_eq($sformatf("lost accept entry %0d, cause", i), 32'(entry[16:12]), 32'(AK_FLAG_TRIG_OVERFLOW));
      expect_eq($sformatf("lost accept entry %0d, source", i), 32'(entry[21:17]), 32'(AK_SRC_L1));
      expect_eq($sformatf("lost accept entry %0d, detail", i), 32'(entry[37:22]), 32'(want[i][37:22]));
    end

    $display("[%0d] drops of the trigger unit's own entries add to LOST, beside the writer's", cycle);
    for (int i = 0; i < 3; i++) begin
      @(negedge ak_clk);
      l1_log_drop = 1'b1;
      @(negedge ak_clk);
      l1_log_drop = 1'b0;
    end
    @(negedge ak_clk);
    l1_log_drop = 1'b1;
    log_drop = AK_WR_LOG_DROP_W'(2);
    @(negedge ak_clk);
    l1_log_drop = 1'b0;
    log_drop = '0;
    repeat (3) @(negedge ak_clk);
    read_reg(AK_REG_ERRLOG_STATUS, data);
    expect_eq("ERRLOG_STATUS.LOST", data[31:16], 32'd6);

    $display("[%0d] COUNTER_CLEAR clears ACCEPTS_LOST", cycle);
    for (int i = 0; i < 5; i++) begin
      @(negedge ak_clk);
      cnt_evt[AK_CNT_ACCEPTS_LOST] = 1'b1;
    end
    @(negedge ak_clk);
    cnt_evt = '0;
    repeat (3) @(negedge ak_clk);
    check_reg(AK_REG_ACCEPTS_LOST, 32'd12);
    write_reg(AK_REG_CTRL, 32'h1 << AK_CTRL_COUNTER_CLEAR);
    repeat (3) @(negedge ak_clk);
    check_reg(AK_REG_ACCEPTS_LOST, 32'd0);

    $display("[%0d] a quarantine that adds no page sets STATUS.RETIRED until the resync rebuild", cycle);
    retired = 13'd0;
    pulse_source(AK_IRQ_RETIRED, 0);
    repeat (40) @(negedge ak_clk);
    check_reg(AK_REG_RETIRED, 32'd0);
    read_reg(AK_REG_STATUS, data);
    expect_eq("STATUS.RETIRED", 32'(data[AK_STATUS_RETIRED]), 32'd1);
    read_reg(AK_REG_IRQ_STATUS, data);
    expect_eq("IRQ_STATUS.RETIRED", 32'(data[AK_IRQ_RETIRED]), 32'd1);
    strobes_on = 1'b1;
    mark_every = 10;
    write_reg(AK_REG_CTRL, 32'h1 << AK_CTRL_RESYNC);
    begin
      int waited = 0;
      while (!resync_restart) begin
        @(negedge ak_clk);
        if (++waited > 20000) fail("no restart after the resync");
      end
    end
    repeat (3) @(negedge ak_clk);
    read_reg(AK_REG_STATUS, data);
    expect_eq("STATUS.RETIRED after the resync", 32'(data[AK_STATUS_RETIRED]), 32'd0);
    strobes_on = 1'b0;
  endtask

  task automatic test_swap();
    reset_dut(1'b1);
    write_reg(AK_REG_IRQ_ENABLE, 32'h10);
    write_reg(AK_REG_XLT_SWAP_CN, 32'd300);
    $display("[%0d] translator swap request", cycle);
    fork
      write_reg(AK_REG_CTRL, 32'h2);
      begin
        int waited = 0;
        while (!swap_req) begin
          @(negedge ak_clk);
          if (++waited > 10) fail("no swap request");
        end
        expect_eq("swap crossing", 32'(swap_cn), 32'd300);
        @(negedge ak_clk);
        if (swap_req) fail("swap request longer than one cycle");
      end
    join
    check_reg(AK_REG_STATUS, 32'h05);
    check_reg(AK_REG_CTRL, 32'h02);
    expect_error(1'b1, AK_REG_CTRL, 32'h2, 4'hF);
    expect_error(1'b1, AK_REG_CTRL, 32'hA, 4'hF);
    repeat (20) begin
      @(negedge ak_clk);
      if (swap_req) fail("refused swap sent");
    end

    $display("[%0d] shadow writes refused with no wait state while the swap is pending", cycle);
    fork
      begin
        for (int i = 0; i < 8; i++) begin
          write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'd0, 24'(40 + i)});
          table_write(AK_TBL_XLT_SHADOW, 40 + i, test_random.next64(), 1'b1);
          if (last_waits != 0) fail($sformatf("refused write took %0d wait states", last_waits));
          check_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'd0, 24'(40 + i)});
          if (tables_written[AK_TBL_XLT_SHADOW].exists(40 + i)) fail("refused write reached the translator");
        end
      end
      begin
        forever begin
          @(negedge ak_clk);
          if (tbl_req != 0) fail("table request for a refused write");
        end
      end
    join_any
    disable fork;
    write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'd0, 24'd40});
    table_read(AK_TBL_XLT_SHADOW, 40, 1'b0);
    write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_ACTIVE), 4'd0, 24'd40});
    table_read(AK_TBL_XLT_ACTIVE, 40, 1'b0);
    write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_MASK), 4'd0, 24'd40});
    table_write(AK_TBL_MASK, 40, 64'h55, 1'b0);
    if (tables[AK_TBL_MASK][40] != 64'h55) fail("mask write during the swap not made");

    pulse_source(AK_IRQ_SWAP_DONE, 0);
    @(negedge ak_clk);
    check_reg(AK_REG_STATUS, 32'h01);
    check_reg(AK_REG_IRQ_STATUS, 32'h10);
    if (!irq) fail("SWAP_DONE interrupt not raised");

    $display("[%0d] shadow write made once the swap is done", cycle);
    write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'd0, 24'd41});
    table_write(AK_TBL_XLT_SHADOW, 41, 64'h1234_5678, 1'b0);
    if (tables[AK_TBL_XLT_SHADOW][41] != 64'h1234_5678) fail("shadow write after the swap not made");
    check_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'd0, 24'd42});

    write_reg(AK_REG_CTRL, 32'h2);
    check_reg(AK_REG_STATUS, 32'h05);

    $display("[%0d] a write in the first transfer after CTRL.SWAP is refused", cycle);
    pulse_source(AK_IRQ_SWAP_DONE, 0);
    repeat (2) @(negedge ak_clk);
    write_reg(AK_REG_TBL_ADDR, {4'(AK_TBL_XLT_SHADOW), 4'd0, 24'd50});
    write_reg(AK_REG_TBL_WDATA_LO, 32'h0);
    write_reg(AK_REG_CTRL, 32'h2);
    begin
      logic [31:0] rdata;
      bit err;
      apb(1'b1, AK_REG_TBL_WDATA_HI, 32'h1, 4'hF, rdata, err);
      if (!err || last_waits != 0) fail("write right after CTRL.SWAP not refused at once");
    end
    if (tables_written[AK_TBL_XLT_SHADOW].exists(50)) fail("refused write reached the translator");
  endtask

  // Counter events in every cycle while events_on is set
  bit events_on = 1'b0;
  ak_tb_pkg::ak_tb_random events_random;

  initial events_random = new("events");

  always @(negedge ak_clk) begin
    if (events_on) begin
      cnt_evt <= GLOBAL_COUNTERS'(events_random.next()) | GLOBAL_COUNTERS'(1);
      link_evt <= {events_random.next64(), events_random.next64()};
      discard_evt <= 16'(events_random.next());
    end
  end

  // Check that a transfer of the shared driver completed at the given edge, with no wait state
  task automatic expect_done(input string what, input longint want);
    checks++;
    if (u_drv.done_at != want)
      fail($sformatf("%s completed at cycle %0d, expected %0d", what, u_drv.done_at, want));
  endtask

  task automatic test_apb_chain();
    localparam logic [31:0] CLEAR = 32'h1 << AK_CTRL_COUNTER_CLEAR;
    logic [31:0] data;
    logic [31:0] last;
    longint start;
    bit err;
    reset_dut(1'b1);
    ak_tb_pkg::clock_period = 10;
    u_drv.timeout = 50;
    drv_on = 1'b1;
    strobes_on = 1'b1;
    events_on = 1'b1;
    repeat (20) @(negedge ak_clk);

    $display("[%0d] counter clears chained back to back through the shared driver", cycle);
    start = ak_tb_pkg::now();
    u_drv.write(AK_REG_CTRL, CLEAR, err);
    if (err) fail("first counter clear refused");
    expect_done("first counter clear", start + 2);
    for (int clear = 1; clear <= 60; clear++) begin
      u_drv.write_next(AK_REG_CTRL, CLEAR, err);
      if (err) fail($sformatf("chained counter clear %0d refused", clear));
      expect_done($sformatf("chained counter clear %0d", clear), start + 2 + 2 * clear);
    end

    $display("[%0d] reads chained after a clear and after each other", cycle);
    u_drv.read_next(AK_REG_ID, data, err);
    if (err) fail("chained read of ID refused");
    expect_eq("ID after the clears", data, 32'h414B5044);
    expect_done("chained read of ID", start + 124);
    for (int read = 0; read < 20; read++) begin
      last = data;
      u_drv.read_next(AK_REG_FLAG_COUNT, data, err);
      if (err) fail("chained read of FLAG_COUNT refused");
      expect_done($sformatf("chained read %0d", read), start + 126 + 2 * read);
      checks++;
      if (read == 0 && data > 8) fail($sformatf("FLAG_COUNT %0d four cycles after the last clear", data));
      if (read > 0 && data != last + 2) fail($sformatf("FLAG_COUNT %0d two cycles after %0d", data, last));
    end

    $display("[%0d] a clear chained after the reads, then a new chain", cycle);
    u_drv.write_next(AK_REG_CTRL, CLEAR, err);
    if (err) fail("clear after the reads refused");
    expect_done("clear after the reads", start + 166);
    repeat (3) @(negedge ak_clk);
    start = ak_tb_pkg::now();
    u_drv.write(AK_REG_CTRL, CLEAR, err);
    if (err) fail("clear of the new chain refused");
    expect_done("clear of the new chain", start + 2);
    for (int clear = 1; clear <= 2; clear++) begin
      u_drv.write_next(AK_REG_CTRL, CLEAR, err);
      if (err) fail($sformatf("chained clear %0d of the new chain refused", clear));
      expect_done($sformatf("chained clear %0d of the new chain", clear), start + 2 + 2 * clear);
    end

    events_on = 1'b0;
    @(negedge ak_clk);
    cnt_evt = '0;
    link_evt = '0;
    discard_evt = '0;
    checks++;
    if (u_drv.waits != 0) fail($sformatf("%0d wait states in the chained transfers", u_drv.waits));
    $display("[%0d] %0d writes and %0d reads, no wait state", cycle, u_drv.writes, u_drv.reads);
    drv_on = 1'b0;
  endtask

  initial begin
    test_random = new("test");
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    $display("[0] csr test %s", test_name);
    case (test_name)
      "regs": test_regs();
      "counters": test_counters();
      "errlog": test_errlog();
      "errlog_sources": test_errlog_sources();
      "irq": test_irq();
      "tmr": test_tmr();
      "table": test_table();
      "sweep": test_sweep();
      "reset": test_reset();
      "resync": test_resync();
      "resync_again": test_resync_again();
      "swap": test_swap();
      "accepts_lost": test_accepts_lost();
      "apb_chain": test_apb_chain();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (5) @(negedge ak_clk);
    $display("[%0d] %0d checks", cycle, checks);
    foreach (ak_tb_pkg::sources[i])
      $display("[%0d] source %s: %0d draws", cycle, ak_tb_pkg::sources[i].name, ak_tb_pkg::sources[i].draws);
    $display("TEST PASSED");
    $finish;
  end

endmodule
