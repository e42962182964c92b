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
endclass
