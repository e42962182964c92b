// =============================================================================
// tb_motion_intersect.sv : motion corrector intersection unit testbench
// =============================================================================
module tb_motion_intersect;

  `include "ao_motion_defs.vh"

  localparam int LATENCY = AO_MC_INTERSECT_LATENCY;
  // The registers of the block only change while it is idle, and a word needs
  // more than this many cycles from the screen to this unit.
  localparam int CONFIG_SETTLE = 32;
  localparam int FAIL_PRINT = 30;

  localparam int KIND_KEPT = 0;
  localparam int KIND_MISS = 1;
  localparam int KIND_MARKER = 2;

  typedef struct {
    int                        number;
    longint                    due;
    int                        kind;
    logic [AO_MC_PASS_W-1:0]   word;
    logic [AO_MC_POS_W-1:0]    p1[3];
    logic [AO_MC_POS_W-1:0]    p2[3];
    logic [AO_MC_OFFSET_W-1:0] offset;
  } expected_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic [   AO_MC_RADIUS_W-1:0] reg_radius;
  logic [   AO_MC_RADIUS_W-1:0] reg_fov_radius;
  logic [AO_MC_BIN_WIDTH_W-1:0] reg_tof_bin_width;
  logic                         end_valid;
  logic                         end_marker;
  logic [     AO_MC_PASS_W-1:0] end_word;
  logic [      AO_MC_POS_W-1:0] end_a_x;
  logic [      AO_MC_POS_W-1:0] end_a_y;
  logic [      AO_MC_POS_W-1:0] end_a_z;
  logic [      AO_MC_POS_W-1:0] end_b_x;
  logic [      AO_MC_POS_W-1:0] end_b_y;
  logic [      AO_MC_POS_W-1:0] end_b_z;
  logic [AO_MC_LENGTH_SQ_W-1:0] end_length_sq;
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

  ao_motion_intersect u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_radius       (reg_radius),
      .reg_fov_radius   (reg_fov_radius),
      .reg_tof_bin_width(reg_tof_bin_width),
      .end_valid        (end_valid),
      .end_marker       (end_marker),
      .end_word         (end_word),
      .end_a_x          (end_a_x),
      .end_a_y          (end_a_y),
      .end_a_z          (end_a_z),
      .end_b_x          (end_b_x),
      .end_b_y          (end_b_y),
      .end_b_z          (end_b_z),
      .end_length_sq    (end_length_sq),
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
      .int_offset       (int_offset)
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
    logic [AO_MC_POS_W-1:0] p1_seen[3];
    logic [AO_MC_POS_W-1:0] p2_seen[3];
    string axis[3] = '{"x", "y", "z"};

    if (pending.size() == 0 || pending[0].due != cycle) begin
      if (int_valid !== 1'b0) fail("valid", $sformatf("int_valid %b with no word due", int_valid));
      else passed++;
      return;
    end
    e = pending.pop_front();
    if (int_valid !== 1'b1) begin
      fail("valid", $sformatf("word %0d: int_valid %b, expected 1", e.number, int_valid));
      return;
    end
    check(int_marker === (e.kind == KIND_MARKER), "marker", e.number, 64'(int_marker),
          64'(e.kind == KIND_MARKER));
    if (int_word !== e.word) begin
      fail("word", $sformatf("word %0d: int_word %h expected %h", e.number, int_word, e.word));
    end else begin
      passed++;
    end
    check(int_miss === (e.kind == KIND_MISS), "miss", e.number, 64'(int_miss),
          64'(e.kind == KIND_MISS));

    // A marker and a MISS carry zero numbers
    p1_seen = '{int_p1_x, int_p1_y, int_p1_z};
    p2_seen = '{int_p2_x, int_p2_y, int_p2_z};
    for (int i = 0; i < 3; i++) begin
      check(p1_seen[i] === e.p1[i], {"p1_", axis[i]}, e.number, 64'(p1_seen[i]), 64'(e.p1[i]));
      check(p2_seen[i] === e.p2[i], {"p2_", axis[i]}, e.number, 64'(p2_seen[i]), 64'(e.p2[i]));
    end
    check(int_offset === e.offset, "offset", e.number, 64'(int_offset), 64'(e.offset));
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    end_valid     = 1'b0;
    end_marker    = 1'b0;
    end_word      = '0;
    end_a_x       = '0;
    end_a_y       = '0;
    end_a_z       = '0;
    end_b_x       = '0;
    end_b_y       = '0;
    end_b_z       = '0;
    end_length_sq = '0;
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
    int count;
    count = $fscanf(
        expected_file,
        "%d %h %h %h %h %h %h %h %h",
        e.kind,
        e.word,
        e.p1[0],
        e.p1[1],
        e.p1[2],
        e.p2[0],
        e.p2[1],
        e.p2[2],
        e.offset
    );
    if (count != 9) $fatal(1, "expected file ends or is malformed at word %0d", words);
  endtask

  task automatic word_cycle();
    logic      marker;
    expected_t e;
    int        count;
    count = $fscanf(
        stimulus,
        "%h %h %h %h %h %h %h %h %h",
        marker,
        end_word,
        end_a_x,
        end_a_y,
        end_a_z,
        end_b_x,
        end_b_y,
        end_b_z,
        end_length_sq
    );
    if (count != 9) $fatal(1, "stimulus malformed at word %0d", words);
    read_expected(e);
    e.number   = words;
    e.due      = cycle + longint'(LATENCY);
    end_valid  = 1'b1;
    end_marker = marker;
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
    count = $fscanf(stimulus, "%h %h %h", reg_radius, reg_fov_radius, reg_tof_bin_width);
    if (count != 3) $fatal(1, "stimulus malformed at a configuration");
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

    reg_radius        = AO_MC_RADIUS_RESET;
    reg_fov_radius    = AO_MC_FOV_RESET;
    reg_tof_bin_width = AO_MC_BIN_RESET;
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
      $display("tb_motion_intersect: %0d failures in %s", field_failed[field], field);
    end
    $display("tb_motion_intersect: %0d words, %0d lost to resets", words, lost);
    $display("tb_motion_intersect: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_motion_intersect failed");
    $finish;
  end

endmodule
