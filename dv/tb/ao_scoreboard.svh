// =============================================================================
// ao_scoreboard.svh : check and error tally
// =============================================================================
class ao_scoreboard;
  int unsigned passed;
  int unsigned failed;
  int unsigned report_limit;
  string       where;

  function new();
    passed = 0;
    failed = 0;
    report_limit = 40;
    where = "";
  endfunction

  function void pass();
    passed++;
  endfunction

  function void fail(string message);
    failed++;
    if (failed <= report_limit) $display("ERROR @%0t %s: %s", $time, where, message);
    else if (failed == report_limit + 1) $display("ERROR further errors are not shown");
  endfunction

  function void check(bit ok, string message);
    if (ok) pass();
    else fail(message);
  endfunction

  function void note(string message);
    $display("NOTE  @%0t %s: %s", $time, where, message);
  endfunction

  // A run without a single check has verified nothing, so it fails
  task finish(string case_name, int unsigned port_failures, string tally);
    if (port_failures != 0) fail($sformatf("%0d port protocol assertions failed", port_failures));
    if (passed == 0 && failed == 0) fail("no check ran");
    $display("%s", tally);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("TEST PASSED: %s (%0d checks)", case_name, passed);
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", case_name, failed);
      $fatal(1, "test failed");
    end
  endtask
endclass
