// =============================================================================
// ao_tb_common.svh : constants and helpers of both testbenches
// =============================================================================
localparam logic [1:0] RESP_OKAY = 2'b00;
localparam logic [1:0] RESP_SLVERR = 2'b10;

// One in PERCENT cycles, or zero cycles when PERCENT is zero
function automatic bit chance(int unsigned percent);
  return ($urandom % 100) < percent;
endfunction

// Case name from the path of its script, the folder above the file
function automatic string case_of(string path);
  int slashes[$];
  for (int i = 0; i < path.len(); i++) if (path.getc(i) == 8'h2f) slashes.push_back(i);
  if (slashes.size() == 0) return path;
  if (slashes.size() == 1) return path.substr(0, slashes[0] - 1);
  return path.substr(slashes[slashes.size()-2] + 1, slashes[slashes.size()-1] - 1);
endfunction
