// Ackee-PDC transaction model self-tests

module tb_refmodel;
  import ak_tb_pkg::*;

  string log_path;
  string command;

  initial begin
    if (!$value$plusargs("log=%s", log_path)) log_path = "model.log";
    command = $sformatf("python3 dv/refmodel/test_ak_model.py > %s 2>&1", log_path);
    $display("[tb] running %s", command);
    if ($system(command) != 0) fail($sformatf("model self-tests failed, see %s", log_path));
    $display("[tb] model self-tests passed, see %s", log_path);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog in simulated time; the tests themselves run outside the simulation
  initial begin
    #1000000;
    fail("watchdog");
  end

endmodule
