// Ackee-PDC testbench package

package ak_tb_pkg;

  localparam logic [31:0] SYNC_WORD = 32'h5A3C_96E1;

  // Clock period in time units, set by the testbench top
  int clock_period = 2;
  int stim_fd = 0;
  int stream_fd = 0;

  // Cycle number of the current rising edge
  function automatic longint now();
    return longint'($time) / clock_period;
  endfunction

  // Draw from 0 to n - 1
  function automatic int unsigned draw(int unsigned n);
    return (n == 0) ? 0 : $urandom % n;
  endfunction

  // True with a chance of per_million / 1e6
  function automatic bit chance(int unsigned per_million);
    return ($urandom % 1000000) < per_million;
  endfunction

  // Uniform in (0, 1)
  function automatic real uniform();
    return (real'($urandom % 16777216) + 0.5) / 16777216.0;
  endfunction

  // Poisson draw by products of uniforms, fine for means below 30
  function automatic int poisson(real mean);
    real limit, product;
    int count;
    limit = $exp(-mean);
    product = uniform();
    count = 0;
    while (product > limit) begin
      product = product * uniform();
      count++;
    end
    return count;
  endfunction

  // CRC-16/IBM-3740 over the bits of one word, most significant first
  function automatic logic [15:0] crc16_step(logic [15:0] crc, logic [31:0] word, int bits);
    for (int i = bits - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ word[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // CRC-32/BZIP2 over one 64-bit beat, without the final XOR
  function automatic logic [31:0] crc32_step(logic [31:0] crc, logic [63:0] beat);
    for (int i = 63; i >= 0; i--) begin
      logic feedback;
      feedback = crc[31] ^ beat[i];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  // Link words
  function automatic logic [31:0] context_word(int ts, int device);
    return {4'h6, 8'(ts), 6'(device), 14'd0};
  endfunction

  function automatic logic [31:0] context_hit(int column, int row, int pulse);
    return {4'h1, 5'(column), 8'(row), 4'(pulse), 11'd0};
  endfunction

  function automatic logic [31:0] context_group(int column, int group, logic [15:0] pulses);
    return {4'h2, 5'(column), 6'(group), 1'b0, pulses};
  endfunction

  function automatic logic [31:0] fixed_td(int ts, int device);
    return {4'h3, 8'(ts), 6'(device), 14'd0};
  endfunction

  function automatic logic [31:0] fixed_hit(int ts, int device, int column, int row, int pulse);
    return {1'b1, 8'(ts), 6'(device), 5'(column), 8'(row), 4'(pulse)};
  endfunction

  function automatic logic [31:0] marker_word(int ts);
    return {4'h7, 4'h0, 8'(ts), 16'h0000};
  endfunction

  // Test result
  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

endpackage
