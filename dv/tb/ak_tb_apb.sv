// Ackee-PDC APB4 driver

module ak_tb_apb (
  input  logic        clk,
  input  logic        rst_n,
  output logic        psel,
  output logic        penable,
  output logic        pwrite,
  output logic [15:0] paddr,
  output logic [31:0] pwdata,
  output logic [3:0]  pstrb,
  output logic [2:0]  pprot,
  input  logic [31:0] prdata,
  input  logic        pready,
  input  logic        pslverr
);
  import ak_tb_pkg::*;

  int timeout = 200000;
  int writes = 0;
  int reads = 0;
  int errors = 0;
  int waits = 0;
  longint done_at = -1;

  // Hold PSEL from the setup phase to the completing edge through two counters. Verilator 5.052 with
  // --timing keeps the first of two non-blocking writes to one variable in a time step, so a chained
  // setup that wrote PSEL high after the completion wrote it low left the bus idle and hung the transfer.
  int started = 0;
  int completed = 0;
  assign psel = (started != completed);

  initial begin
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // One transfer, logged at its completing edge. A chained transfer drives its setup phase in the cycle
  // right after the previous transfer completed, as APB4 allows after an access phase with PREADY.
  task automatic transfer(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                          input logic [3:0] strobes, output logic [31:0] rdata, output bit error,
                          input bit chained = 1'b0);
    int held = 0;
    if (!chained) @(posedge clk);
    else if (now() != done_at)
      fail($sformatf("APB access to 0x%03x chained at cycle %0d, the last transfer completed at cycle %0d", address,
                     now(), done_at));
    started <= started + 1;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? wdata : 32'h0;
    pstrb <= write ? strobes : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      if (++held > timeout) fail($sformatf("APB access to 0x%03x held for %0d cycles", address, timeout));
    end while (!pready);
    waits += held - 1;
    rdata = prdata;
    error = pslverr;
    if (error) errors++;
    if (write && stim_fd != 0)
      $fwrite(stim_fd, "W %0d %x %x %x %0d\n", now(), address, wdata, strobes, error);
    if (!write && stim_fd != 0)
      $fwrite(stim_fd, "R %0d %x %x %0d\n", now(), address, rdata, error);
    done_at = now();
    completed <= completed + 1;
    penable <= 1'b0;
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    transfer(1'b1, address, data, 4'hF, unused, error);
    writes++;
  endtask

  task automatic write_strobes(input logic [15:0] address, input logic [31:0] data, input logic [3:0] strobes,
                               output bit error);
    logic [31:0] unused;
    transfer(1'b1, address, data, strobes, unused, error);
    writes++;
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data, output bit error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
    reads++;
  endtask

  // Transfers with no idle cycle after the previous one
  task automatic write_next(input logic [15:0] address, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    transfer(1'b1, address, data, 4'hF, unused, error, 1'b1);
    writes++;
  endtask

  task automatic read_next(input logic [15:0] address, output logic [31:0] data, output bit error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error, 1'b1);
    reads++;
  endtask

  // Table write through TBL_ADDR and the two data registers
  task automatic table_write(input int table_number, input int index, input logic [63:0] value, output bit error);
    bit step_error;
    write(16'h800, {4'(table_number), 4'h0, 24'(index)}, error);
    write(16'h804, value[31:0], step_error);
    error |= step_error;
    write(16'h808, value[63:32], step_error);
    error |= step_error;
  endtask

endmodule
