// Ackee-PDC stimulus logger

module ak_tb_logger (
  input logic         clk,
  input logic         rst_n,
  input logic [511:0] link_data,
  input logic [15:0]  link_valid,
  input logic         strobe,
  input logic         mark,
  input logic         l1a_valid,
  input logic [9:0]   l1a_crossing
);
  import ak_tb_pkg::*;

  logic sampled_rst_n = 1'b0;
  bit   started = 1'b0;
  longint records = 0;

  task automatic open_log(string path);
    stim_fd = $fopen(path, "w");
    if (stim_fd == 0) fail($sformatf("cannot write %s", path));
    $fwrite(stim_fd, "# ak_stim 1\n");
  endtask

  // Close at the next falling edge, so the records of the last rising edge are written in any process order,
  // and end with the draw count and state of every random source
  task automatic close_log();
    longint last;
    string lines[$];
    if (stim_fd == 0) return;
    @(negedge clk);
    last = now() - 1;
    random_lines(lines);
    foreach (lines[i]) $fwrite(stim_fd, "%s\n", lines[i]);
    $fwrite(stim_fd, "E %0d\n", last);
    $fclose(stim_fd);
    stim_fd = 0;
  endtask

  // Backdoor upset: memory name, word index, flipped bits and the word before the flip
  task automatic upset(string memory, int index, logic [71:0] flips, logic [63:0] original);
    if (stim_fd != 0) $fwrite(stim_fd, "U %0d %s %0d %x %x\n", now(), memory, index, flips, original);
    records++;
  endtask

  // Values sampled at each rising edge, as the DUT samples them
  always @(posedge clk) begin
    if (stim_fd != 0) begin
      if (!started || rst_n != sampled_rst_n) begin
        $fwrite(stim_fd, "RST %0d %0d\n", now(), rst_n);
        records++;
      end
      started = 1'b1;
      sampled_rst_n = rst_n;
      if (strobe) $fwrite(stim_fd, "S %0d %0d\n", now(), mark);
      if (l1a_valid) $fwrite(stim_fd, "A %0d %0d\n", now(), l1a_crossing);
      for (int link = 0; link < 16; link++)
        if (link_valid[link]) $fwrite(stim_fd, "L %0d %0d %08x\n", now(), link, link_data[32*link +: 32]);
      records += strobe + l1a_valid + $countones(link_valid);
    end
  end

endmodule
