// =============================================================================
// ao_unit_tb.svh : tallies, random numbers and summary of unit testbenches
// =============================================================================
// Included in the body of a unit testbench, which provides SEED and a
// function where() that names the current step for failure messages.

// -----------------------------------------------------------------------------
// Tallies
// -----------------------------------------------------------------------------
localparam int unsigned FAILS_SHOWN = 30;

int unsigned passed = 0;
int unsigned failed = 0;

function automatic void fail(string message);
  failed++;
  if (failed <= FAILS_SHOWN) $display("ERROR @%0t %s: %s", $time, where(), message);
endfunction

function automatic void check(bit ok, string message);
  if (ok) passed++;
  else fail(message);
endfunction

// A run without a single check has verified nothing, so it fails
task automatic finish_test(string name);
  $display("%0d passed, %0d failed", passed, failed);
  if (failed == 0 && passed != 0) begin
    $display("TEST PASSED: %s", name);
    $finish;
  end else begin
    $display("TEST FAILED: %s", name);
    $fatal(1, "test failed");
  end
endtask

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
longint unsigned rng_state;

function automatic int unsigned rand32();
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 7);
  rng_state = rng_state ^ (rng_state << 17);
  return rng_state[31:0];
endfunction

function automatic int unsigned below(int unsigned limit);
  return rand32() % limit;
endfunction

// The first four draws are dropped, because they still show the salt
function automatic void seed_random(longint unsigned salt);
  rng_state = salt ^ longint'(SEED);
  for (int k = 0; k < 4; k++) void'(rand32());
endfunction
