// =============================================================================
// tb_motion_rebin.sv : motion corrector re-binning unit testbench
// =============================================================================
module tb_motion_rebin;

  `include "ao_motion_defs.vh"

  localparam int LATENCY = AO_MC_REBIN_LATENCY;
  // The registers of the block only change while it is idle, and a word needs
  // more than this many cycles from the screen to this unit.
  localparam int CONFIG_SETTLE = 32;
  localparam int FAIL_PRINT = 30;

  localparam int KIND_WRITTEN = 0;
  localparam int KIND_DROPPED = 1;
  localparam int KIND_MARKER = 2;

  typedef struct {
    int                      number;
    longint                  due;
    int                      kind;
    logic [1:0]              drop;
    logic [AO_MC_PASS_W-1:0] word;
  } expected_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic [    AO_MC_ANGLE_W-1:0] reg_phi0;
  logic [   AO_MC_CCOUNT_W-1:0] reg_crystals;
  logic [   AO_MC_RCOUNT_W-1:0] reg_ring_count;
  logic [    AO_MC_RECIP_W-1:0] reg_ring_recip;
  logic [    AO_MC_RECIP_W-1:0] reg_tof_bin_recip;
  logic [AO_MC_TOF_LIMIT_W-1:0] reg_tof_limit;
  logic                         int_valid;
  logic                         int_marker;
  logic                         int_miss;
  logic [     AO_MC_PASS_W-1:0] int_word;
  logic [      AO_MC_POS_W-1:0] int_p1_x;
  logic [      AO_MC_POS_W-1:0] int_p1_y;
  logic [      AO_MC_POS_W-1:0] int_p1_z;
  logic [      AO_MC_POS_W-1:0] int_p2_x;
  logic [      AO_MC_POS_W-1:0] int_p2_y;
  logic [      AO_MC_POS_W-1:0] int_p2_z;
  logic [   AO_MC_OFFSET_W-1:0] int_offset;
  logic                         reb_valid;
  logic                         reb_marker;
  logic [                  1:0] reb_drop;
  logic [     AO_MC_PASS_W-1:0] reb_word;

  ao_motion_rebin u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_phi0         (reg_phi0),
      .reg_crystals     (reg_crystals),
      .reg_ring_count   (reg_ring_count),
      .reg_ring_recip   (reg_ring_recip),
      .reg_tof_bin_recip(reg_tof_bin_recip),
      .reg_tof_limit    (reg_tof_limit),
      .int_valid        (int_valid),
      .int_marker       (int_marker),
      .int_miss         (int_miss),
      .int_word         (int_word),
      .int_p1_x         (int_p1_x),
      .int_p1_y         (int_p1_y),
      .int_p1_z         (int_p1_z),
      .int_p2_x         (int_p2_x),
      .int_p2_y         (int_p2_y),
      .int_p2_z         (int_p2_z),
      .int_offset       (int_offset),
      .reb_valid        (reb_valid),
      .reb_marker       (reb_marker),
      .reb_drop         (reb_drop),
      .reb_word         (reb_word)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Tallies
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned words = 0;
  int unsigned lost = 0;
  int unsigned field_failed  [string];
  longint      cycle = 0;
  expected_t   pending       [$];
  int          stimulus;
  int          expected_file;

  function automatic void fail(string field, string message);
    failed++;
    if (!field_failed.exists(field)) field_failed[field] = 0;
    field_failed[field]++;
    if (failed <= FAIL_PRINT) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit ok, string field, int number, logic [63:0] seen,
                                logic [63:0] want);
    if (ok) passed++;
    else fail(field, $sformatf("word %0d %s seen %h expected %h", number, field, seen, want));
  endfunction

  // ---------------------------------------------------------------------------
  // Outputs of this cycle
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    expected_t e;

    if (pending.size() == 0 || pending[0].due != cycle) begin
      if (reb_valid !== 1'b0) fail("valid", $sformatf("reb_valid %b with no word due", reb_valid));
      else passed++;
      return;
    end
    e = pending.pop_front();
    if (reb_valid !== 1'b1) begin
      fail("valid", $sformatf("word %0d: reb_valid %b, expected 1", e.number, reb_valid));
      return;
    end
    check(reb_marker === (e.kind == KIND_MARKER), "marker", e.number, 64'(reb_marker),
          64'(e.kind == KIND_MARKER));
    check(reb_drop === e.drop, "drop", e.number, 64'(reb_drop), 64'(e.drop));

    // A dropped event becomes a bubble, so its word is never written
    if (e.kind == KIND_DROPPED) return;
    if (reb_word !== e.word) begin
      fail("word", $sformatf("word %0d: reb_word %h expected %h", e.number, reb_word, e.word));
    end else begin
      passed++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    int_valid  = 1'b0;
    int_marker = 1'b0;
    int_miss   = 1'b0;
    int_word   = '0;
    int_p1_x   = '0;
    int_p1_y   = '0;
    int_p1_z   = '0;
    int_p2_x   = '0;
    int_p2_y   = '0;
    int_p2_z   = '0;
    int_offset = '0;
  endtask

  // One cycle from a falling edge to the next, inputs set by the caller
  task automatic step();
    check_outputs();
    @(negedge clk);
    cycle++;
    idle_inputs();
  endtask

  task automatic idle(int cycles);
    idle_inputs();
    repeat (cycles) step();
  endtask

  task automatic drain();
    while (pending.size() != 0) step();
    idle(4);
  endtask

  task automatic read_expected(output expected_t e);
    if ($fscanf(expected_file, "%d %d %h", e.kind, e.drop, e.word) != 3)
      $fatal(1, "expected file ends or is malformed at word %0d", words);
  endtask

  task automatic word_cycle();
    logic      marker;
    logic      miss;
    expected_t e;
    int        count;
    count = $fscanf(
        stimulus,
        "%h %h %h %h %h %h %h %h %h %h",
        marker,
        miss,
        int_word,
        int_p1_x,
        int_p1_y,
        int_p1_z,
        int_p2_x,
        int_p2_y,
        int_p2_z,
        int_offset
    );
    if (count != 10) $fatal(1, "stimulus malformed at word %0d", words);
    read_expected(e);
    e.number   = words;
    e.due      = cycle + longint'(LATENCY);
    int_valid  = 1'b1;
    int_marker = marker;
    int_miss   = miss;
    pending.push_back(e);
    words++;
    step();
  endtask

  // Words in flight are lost, and nothing may come out until new words arrive
  task automatic reset_cycles(int cycles);
    lost += pending.size();
    pending.delete();
    idle_inputs();
    rst_n = 1'b0;
    @(negedge clk);
    cycle++;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  task automatic configure();
    int count;
    count = $fscanf(
        stimulus,
        "%h %h %h %h %h %h",
        reg_phi0,
        reg_crystals,
        reg_ring_count,
        reg_ring_recip,
        reg_tof_bin_recip,
        reg_tof_limit
    );
    if (count != 6) $fatal(1, "stimulus malformed at a configuration");
    idle(CONFIG_SETTLE);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string folder;
    string command;
    int    cycles;
    bit    ended;

    if (!$value$plusargs("case=%s", folder)) $fatal(1, "no +case=FOLDER given");
    stimulus      = $fopen({folder, "/stimulus.txt"}, "r");
    expected_file = $fopen({folder, "/expected.txt"}, "r");
    if (stimulus == 0 || expected_file == 0) $fatal(1, "case files missing in %s", folder);

    reg_phi0          = AO_MC_PHI0_RESET;
    reg_crystals      = AO_MC_CCOUNT_RESET;
    reg_ring_count    = AO_MC_RCOUNT_RESET;
    reg_ring_recip    = AO_MC_RING_RECIP_RESET;
    reg_tof_bin_recip = AO_MC_BIN_RECIP_RESET;
    reg_tof_limit     = AO_MC_TOF_LIMIT_RESET;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    ended = 1'b0;
    while (!ended) begin
      if ($fscanf(stimulus, "%s", command) != 1) $fatal(1, "stimulus ends without e");
      case (command)
        "w": word_cycle();
        "b": begin
          void'($fscanf(stimulus, "%d", cycles));
          idle(cycles);
        end
        "d": drain();
        "g": configure();
        "r": begin
          void'($fscanf(stimulus, "%d", cycles));
          reset_cycles(cycles);
        end
        "e": ended = 1'b1;
        default: $fatal(1, "unknown stimulus command %s", command);
      endcase
    end
    drain();
    if ($fscanf(expected_file, "%s", command) == 1) $fatal(1, "expected file holds more words");

    foreach (field_failed[field]) begin
      $display("tb_motion_rebin: %0d failures in %s", field_failed[field], field);
    end
    $display("tb_motion_rebin: %0d words, %0d lost to resets", words, lost);
    $display("tb_motion_rebin: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_motion_rebin failed");
    $finish;
  end

endmodule
