// Ackee-PDC stimulus logs of two builds

module tb_stim_match;

  string first_path, second_path;
  string first_result, second_result;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // First word of a result file, empty when it cannot be read
  function automatic string result_of(string path);
    int fd;
    string word = "";
    fd = $fopen(path, "r");
    if (fd == 0) return "";
    void'($fscanf(fd, "%s", word));
    $fclose(fd);
    return word;
  endfunction

  // A run that was built and ran, whether it passed or not
  function automatic bit finished(string path);
    string result = result_of(path);
    return result == "PASS" || result == "FAIL";
  endfunction

  function automatic string trimmed(string line);
    if (line.len() > 0 && line[line.len() - 1] == "\n") return line.substr(0, line.len() - 2);
    return line;
  endfunction

  initial begin
    int first_fd, second_fd;
    string first_line, second_line, last_line;
    int first_read, second_read;
    longint lines = 0, link_words = 0, sources = 0, transfers = 0;

    // Both runs must have ended, with their logs complete
    if (!$value$plusargs("first=%s", first_path) || !$value$plusargs("second=%s", second_path))
      fail("give the two stimulus logs with +first= and +second=");
    if (first_path == second_path) fail($sformatf("both logs are %s", first_path));
    if (!$value$plusargs("first_result=%s", first_result) || !$value$plusargs("second_result=%s", second_result))
      fail("give the result files of the two runs with +first_result= and +second_result=");
    if (!finished(first_result)) fail($sformatf("%s holds no result of a finished run", first_result));
    if (!finished(second_result)) fail($sformatf("%s holds no result of a finished run", second_result));
    $display("[match] comparing %s with %s", first_path, second_path);
    first_fd = $fopen(first_path, "r");
    if (first_fd == 0) fail($sformatf("cannot read %s", first_path));
    second_fd = $fopen(second_path, "r");
    if (second_fd == 0) fail($sformatf("cannot read %s", second_path));

    // Compare line by line and stop at the first difference
    forever begin
      first_read = $fgets(first_line, first_fd);
      second_read = $fgets(second_line, second_fd);
      if (first_read == 0 && second_read == 0) break;
      lines++;
      if (first_read == 0) fail($sformatf("%s ends before line %0d, which the other log has", first_path, lines));
      if (second_read == 0) fail($sformatf("%s ends before line %0d, which the other log has", second_path, lines));
      if (first_line != second_line)
        fail($sformatf("line %0d differs: \"%s\" against \"%s\"", lines, trimmed(first_line), trimmed(second_line)));
      if (first_line.substr(0, 1) == "L ") link_words++;
      if (first_line.substr(0, 1) == "W " || first_line.substr(0, 1) == "R ") transfers++;
      if (first_line.len() > 9 && first_line.substr(0, 8) == "# random ") sources++;
      last_line = first_line;
      if (lines % 1000000 == 0) $display("[match] %0d lines equal", lines);
    end
    $fclose(first_fd);
    $fclose(second_fd);

    // Equal logs count only when they are whole and carry the draw counts
    if (last_line.substr(0, 1) != "E ") fail($sformatf("the logs end with \"%s\", not an end record", trimmed(last_line)));
    if (link_words == 0) fail("the logs hold no link word");
    if (sources == 0) fail("the logs hold no draw count of a random source");
    $display("[match] %0d lines equal: %0d link words, %0d APB transfers, %0d random sources", lines, link_words,
             transfers, sources);
    $display("TEST PASSED");
    $finish;
  end

endmodule
