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

  // Test seed of the run, 1 when +seed is not given
  function automatic int unsigned test_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // Every random source of the run, for the draw counts at the end of the stimulus log
  typedef class ak_tb_random;
  ak_tb_random sources[$];

  // Random source of one stimulus process, seeded from the test seed and the source name. Every source
  // has its own SplitMix64 state, so its draws do not depend on how Verilator orders or optimises the
  // other processes, and a method call is never dropped or merged the way a bare $urandom is.
  class ak_tb_random;
    string           name;
    longint unsigned state;
    longint unsigned draws;

    function new(string source);
      longint unsigned hash = 64'hCBF2_9CE4_8422_2325;
      name = source;
      for (int i = 0; i < source.len(); i++) hash = (hash ^ 64'(source[i])) * 64'h0000_0100_0000_01B3;
      state = mix(hash ^ mix(64'(test_seed())));
      draws = 0;
      sources.push_back(this);
    endfunction

    static function longint unsigned mix(longint unsigned value);
      value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
      return value ^ (value >> 31);
    endfunction

    function int unsigned next();
      state += 64'h9E37_79B9_7F4A_7C15;
      draws++;
      return 32'(mix(state) >> 32);
    endfunction

    // Two draws, the first in the low half
    function logic [63:0] next64();
      logic [63:0] value;
      value[31:0] = next();
      value[63:32] = next();
      return value;
    endfunction

    // Draw from 0 to n - 1, one draw even when n is 0
    function int unsigned draw(int unsigned n);
      int unsigned value = next();
      return (n == 0) ? 0 : value % n;
    endfunction

    // True with a chance of per_million / 1e6
    function bit chance(int unsigned per_million);
      return (next() % 1000000) < per_million;
    endfunction

    // Uniform in (0, 1)
    function real uniform();
      return (real'(next() >> 8) + 0.5) / 16777216.0;
    endfunction

    // Poisson draw by products of uniforms, fine for means below 30
    function int poisson(real mean);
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
  endclass

  // Draw count and state of every random source, one sorted line each, for comparing two builds
  function automatic void random_lines(ref string lines[$]);
    lines.delete();
    foreach (sources[i])
      lines.push_back($sformatf("# random %s %0d %016x", sources[i].name, sources[i].draws, sources[i].state));
    lines.sort();
  endfunction

  function automatic void print_random();
    string lines[$];
    random_lines(lines);
    foreach (lines[i]) $display("%s", lines[i]);
  endfunction

  // Draw from 0 to n - 1 from the shared $urandom stream, for the unit testbenches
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
