// =============================================================================
// ao_motion_script.svh : motion corrector case script interpreter
// =============================================================================
class ao_motion_script;
  ao_scoreboard             sb;
  ao_axil_master            axil;
  ao_motion_driver          events;
  ao_motion_driver          poses;
  ao_motion_sink            sink;
  virtual ao_sys_if         sys;

  string                    dir;
  string                    file;
  int unsigned              line_no;
  string                    line;
  string                    tokens          [$];
  logic             [255:0] values          [$];
  bit                       ended;
  bit                       broken;

  // The first register access after a reset is offered without a gap, so
  // that it lands in the release cycle
  bit                       after_reset;

  // Counter deposit, carried out by the testbench top
  bit                       deposit_pending;
  bit                       deposit_done;
  int unsigned              deposit_index;
  logic             [ 47:0] deposit_value;

  // Throughput window
  bit                       measuring;
  longint unsigned          measure_words;
  longint unsigned          measure_cycle;

  // Latency check
  bit                       timing;
  longint unsigned          latency;

  // Output stall
  longint unsigned          stall_taken;

  // Reads of a write and read pair that saw the old and the new value
  int unsigned              rw_before;
  int unsigned              rw_same;
  int unsigned              rw_after;

  localparam int unsigned RELEASE_CYCLES = 2;
  localparam int unsigned COUNTERS = 22;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam longint unsigned HELD_CYCLES = 256;
  localparam int unsigned EVENT_DIGITS = 32;
  localparam int unsigned POSE_DIGITS = 64;

  function new(ao_scoreboard sb, ao_axil_master axil, ao_motion_driver events,
               ao_motion_driver poses, ao_motion_sink sink, virtual ao_sys_if sys);
    this.sb         = sb;
    this.axil       = axil;
    this.events     = events;
    this.poses      = poses;
    this.sink       = sink;
    this.sys        = sys;
    ended           = 1'b0;
    broken          = 1'b0;
    after_reset     = 1'b0;
    deposit_pending = 1'b0;
    deposit_done    = 1'b0;
    measuring       = 1'b0;
    timing          = 1'b0;
    stall_taken     = 0;
    rw_before       = 0;
    rw_same         = 0;
    rw_after        = 0;
    line_no         = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Text helpers
  // ---------------------------------------------------------------------------
  static function bit is_space(byte c);
    return c == 8'h20 || c == 8'h09 || c == 8'h0a || c == 8'h0d;
  endfunction

  // Words of a line, up to a '#'
  static function void split(string text, ref string words[$]);
    int start;
    int stop;
    words.delete();
    stop = text.len();
    for (int i = 0; i < text.len(); i++) begin
      if (text.getc(i) == 8'h23) begin
        stop = i;
        break;
      end
    end
    start = -1;
    for (int i = 0; i <= stop; i++) begin
      if (i == stop || is_space(text.getc(i))) begin
        if (start >= 0) words.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  static function bit is_hex(byte c);
    return (c >= 8'h30 && c <= 8'h39) || (c >= 8'h61 && c <= 8'h66) || (c >= 8'h41 && c <= 8'h46);
  endfunction

  static function bit parse_hex(string text, int unsigned digits_max, output logic [255:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > digits_max) return 1'b0;
    for (int i = 0; i < text.len(); i++) if (!is_hex(text.getc(i))) return 1'b0;
    return $sscanf(text, "%h", value) == 1;
  endfunction

  static function bit parse_dec(string text, output longint unsigned value);
    value = 0;
    if (text.len() == 0 || text.len() > 18) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte c;
      c = text.getc(i);
      if (c < 8'h30 || c > 8'h39) return 1'b0;
      value = value * 10 + 64'(c[3:0]);
    end
    return 1'b1;
  endfunction

  // A decimal with an optional fraction, kept in millionths
  static function bit parse_fraction(string text, output longint unsigned millionths);
    longint unsigned whole;
    longint unsigned part;
    int              point;
    int              digits;

    millionths = 0;
    point = -1;
    for (int i = 0; i < text.len(); i++) if (text.getc(i) == 8'h2e) point = i;
    if (point < 0) begin
      if (!parse_dec(text, whole)) return 1'b0;
      millionths = whole * 1_000_000;
      return 1'b1;
    end
    digits = text.len() - point - 1;
    if (point == 0 || digits == 0 || digits > 6) return 1'b0;
    if (!parse_dec(text.substr(0, point - 1), whole)) return 1'b0;
    if (!parse_dec(text.substr(point + 1, text.len() - 1), part)) return 1'b0;
    for (int i = digits; i < 6; i++) part = part * 10;
    millionths = whole * 1_000_000 + part;
    return 1'b1;
  endfunction

  static function string resp_name(logic [1:0] resp);
    case (resp)
      2'b00:   return "OKAY";
      2'b01:   return "EXOKAY";
      2'b10:   return "SLVERR";
      2'b11:   return "DECERR";
      default: return "X";
    endcase
  endfunction

  function string path_of(string name);
    return {dir, "/", name};
  endfunction

  // ---------------------------------------------------------------------------
  // Argument checks
  // ---------------------------------------------------------------------------
  function void syntax(string message);
    sb.fail($sformatf("%s in '%s'", message, line));
    broken = 1'b1;
  endfunction

  function bit arity(int unsigned low, int unsigned high);
    if (tokens.size() < low + 1 || tokens.size() > high + 1) begin
      syntax($sformatf("'%s' takes %0d to %0d arguments", tokens[0], low, high));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit arg_hex(int unsigned index, int unsigned digits_max, output logic [255:0] value);
    if (!parse_hex(tokens[index], digits_max, value)) begin
      syntax($sformatf("bad hex number '%s'", tokens[index]));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit arg_dec(int unsigned index, output longint unsigned value);
    if (!parse_dec(tokens[index], value)) begin
      syntax($sformatf("bad decimal number '%s'", tokens[index]));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit arg_resp(int unsigned index, output logic [1:0] resp);
    logic [255:0] value;
    if (!parse_hex(tokens[index], 1, value) || (value != 0 && value != 2)) begin
      syntax($sformatf("response '%s' is neither 0 nor 2", tokens[index]));
      return 1'b0;
    end
    resp = value[1:0];
    return 1'b1;
  endfunction

  function bit arg_nogap(int unsigned index, output bit nogap);
    nogap = 1'b0;
    if (tokens.size() <= index) return 1'b1;
    if (tokens[index] != "nogap") begin
      syntax($sformatf("expected 'nogap', found '%s'", tokens[index]));
      return 1'b0;
    end
    nogap = 1'b1;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Data files
  // ---------------------------------------------------------------------------
  // One word of DIGITS hex digits a line. Every file named by a command must
  // exist, because the model writes each one, empty or not.
  function bit load(string name, int unsigned digits);
    int                  fd;
    int unsigned         number;
    string               text;
    string               fields [$];
    logic        [255:0] value;
    string               full;

    values.delete();
    full = path_of(name);
    fd   = $fopen(full, "r");
    if (fd == 0) begin
      syntax($sformatf("cannot open %s", full));
      return 1'b0;
    end
    number = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      number++;
      split(text, fields);
      if (fields.size() == 0) continue;
      if (fields.size() != 1 || fields[0].len() != digits || !parse_hex(
              fields[0], digits, value
          )) begin
        syntax($sformatf("%s:%0d is not a line of %0d hex digits", full, number, digits));
        $fclose(fd);
        return 1'b0;
      end
      values.push_back(value);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Register commands
  // ---------------------------------------------------------------------------
  // Zero gap for the access right after a reset, then the run's own setting
  task automatic write_once(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [1:0] resp, output bit aborted);
    int unsigned gap_pct;
    gap_pct = axil.gap_pct;
    if (after_reset) axil.gap_pct = 0;
    after_reset = 1'b0;
    axil.write(16'(addr), data, strb, resp, aborted);
    axil.gap_pct = gap_pct;
  endtask

  task automatic read_once(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                           output bit ok);
    int unsigned gap_pct;
    bit          aborted;
    gap_pct = axil.gap_pct;
    if (after_reset) axil.gap_pct = 0;
    after_reset = 1'b0;
    axil.read(16'(addr), data, resp, aborted);
    axil.gap_pct = gap_pct;
    ok = !aborted;
    if (aborted) sb.fail($sformatf("read %03h lost to reset", addr));
  endtask

  task automatic cmd_write();
    logic [255:0] addr;
    logic [255:0] data;
    logic [255:0] strb;
    logic [  1:0] want;
    logic [  1:0] resp;
    bit           aborted;

    if (!arity(
            4, 4
        ) || !arg_hex(
            1, 3, addr
        ) || !arg_hex(
            2, 8, data
        ) || !arg_hex(
            3, 1, strb
        ) || !arg_resp(
            4, want
        ))
      return;
    write_once(addr[11:0], data[31:0], strb[3:0], resp, aborted);
    sb.check(!aborted && resp === want, $sformatf(
             "write %03h <- %08h strobes %1h answered %s, expected %s",
             addr[11:0],
             data[31:0],
             strb[3:0],
             aborted ? "nothing (reset)" : resp_name(
                 resp
             ),
             resp_name(
                 want
             )
             ));
  endtask

  task automatic cmd_read();
    logic [255:0] addr;
    logic [255:0] want;
    logic [255:0] mask;
    logic [  1:0] want_resp;
    logic [ 31:0] data;
    logic [  1:0] resp;
    bit           ok;

    if (!arity(
            4, 4
        ) || !arg_hex(
            1, 3, addr
        ) || !arg_hex(
            2, 8, want
        ) || !arg_hex(
            3, 8, mask
        ) || !arg_resp(
            4, want_resp
        ))
      return;
    read_once(addr[11:0], data, resp, ok);
    if (!ok) return;
    sb.check(resp === want_resp && (data & mask[31:0]) === want[31:0], $sformatf(
             "read %03h gave %08h %s, expected %08h under mask %08h, %s",
             addr[11:0],
             data,
             resp_name(
                 resp
             ),
             want[31:0],
             mask[31:0],
             resp_name(
                 want_resp
             )
             ));
  endtask

  task automatic cmd_poll();
    logic            [255:0] addr;
    logic            [255:0] want;
    logic            [255:0] mask;
    longint unsigned         limit;
    longint unsigned         start;
    logic            [ 31:0] data;
    logic            [  1:0] resp;
    bit                      ok;

    if (!arity(
            4, 4
        ) || !arg_hex(
            1, 3, addr
        ) || !arg_hex(
            2, 8, want
        ) || !arg_hex(
            3, 8, mask
        ) || !arg_dec(
            4, limit
        ))
      return;
    start = sys.cycle;
    forever begin
      read_once(addr[11:0], data, resp, ok);
      if (!ok) return;
      if (resp === RESP_OKAY && (data & mask[31:0]) === want[31:0]) begin
        sb.pass();
        return;
      end
      if (sys.cycle - start > limit) begin
        sb.fail($sformatf(
                "poll %03h for %08h under mask %08h: %08h %s after %0d cycles",
                addr[11:0],
                want[31:0],
                mask[31:0],
                data,
                resp_name(
                    resp
                ),
                sys.cycle - start
                ));
        return;
      end
    end
  endtask

  // A write and a read offered together. The read returns the value before
  // the write when its address was taken no later than the edge of the
  // write's later transfer, and the value after it otherwise.
  task automatic cmd_rw();
    logic [255:0] waddr;
    logic [255:0] wdata;
    logic [255:0] strb;
    logic [255:0] raddr;
    logic [255:0] old_value;
    logic [255:0] new_value;
    logic [ 31:0] want;
    logic [ 31:0] data;
    logic [  1:0] wresp;
    logic [  1:0] rresp;
    bit           waborted;
    bit           raborted;
    bit           read_first;

    if (!arity(
            6, 6
        ) || !arg_hex(
            1, 3, waddr
        ) || !arg_hex(
            2, 8, wdata
        ) || !arg_hex(
            3, 1, strb
        ) || !arg_hex(
            4, 3, raddr
        ) || !arg_hex(
            5, 8, old_value
        ) || !arg_hex(
            6, 8, new_value
        ))
      return;
    after_reset = 1'b0;
    fork
      axil.write(16'(waddr[11:0]), wdata[31:0], strb[3:0], wresp, waborted);
      axil.read(16'(raddr[11:0]), data, rresp, raborted);
    join
    if (waborted || raborted) begin
      sb.fail("write and read lost to reset");
      return;
    end
    read_first = axil.ar_time <= axil.write_time;
    want   = read_first ? old_value[31:0] : new_value[31:0];
    if (axil.ar_time == axil.write_time) rw_same++;
    else if (read_first) rw_before++;
    else rw_after++;
    sb.check(wresp === RESP_OKAY && rresp === RESP_OKAY && data === want, $sformatf(
             "write %03h <- %08h with read %03h %s it: %08h %s/%s, expected %08h",
             waddr[11:0],
             wdata[31:0],
             raddr[11:0],
             read_first ? "no later than" : "after",
             data,
             resp_name(
                 wresp
             ),
             resp_name(
                 rresp
             ),
             want
             ));
  endtask

  // The testbench top writes the counter flops at the next falling edge
  task automatic cmd_deposit();
    longint unsigned         index;
    logic            [255:0] value;

    if (!arity(2, 2) || !arg_dec(1, index) || !arg_hex(2, 12, value)) return;
    if (index >= 64'(COUNTERS)) begin
      syntax("counter index out of range");
      return;
    end
    deposit_index   = int'(index);
    deposit_value   = value[47:0];
    deposit_done    = 1'b0;
    deposit_pending = 1'b1;
    @(posedge sys.aclk);
    @(posedge sys.aclk);
    if (deposit_pending) begin
      deposit_pending = 1'b0;
      sb.fail($sformatf("counter %0d could not be deposited", index));
      return;
    end
    sb.check(deposit_done, $sformatf("counter %0d deposit not carried out", index));
  endtask

  task automatic cmd_irq();
    longint unsigned level;
    if (!arity(1, 1) || !arg_dec(1, level)) return;
    if (level > 1) begin
      syntax("irq level is neither 0 nor 1");
      return;
    end
    @(posedge sys.aclk);
    sb.check(sys.irq === 1'(level), $sformatf("irq is %b, expected %0d", sys.irq, level));
  endtask

  // ---------------------------------------------------------------------------
  // Stream commands
  // ---------------------------------------------------------------------------
  task automatic cmd_events();
    bit nogap;
    if (!arity(1, 2) || !arg_nogap(2, nogap)) return;
    if (!load({"events_", tokens[1], ".hex"}, EVENT_DIGITS)) return;
    foreach (values[k]) events.push(values[k], nogap);
  endtask

  task automatic cmd_poses();
    bit nogap;
    if (!arity(1, 2) || !arg_nogap(2, nogap)) return;
    if (!load({"poses_", tokens[1], ".hex"}, POSE_DIGITS)) return;
    foreach (values[k]) poses.push(values[k], nogap);
  endtask

  task automatic cmd_expect();
    if (!arity(1, 1)) return;
    if (!load({"out_", tokens[1], ".hex"}, EVENT_DIGITS)) return;
    foreach (values[k]) sink.push(values[k][127:0]);
  endtask

  task automatic cmd_expect_done();
    longint unsigned limit;
    longint unsigned start;
    if (!arity(1, 1) || !arg_dec(1, limit)) return;
    start = sys.cycle;
    while (sink.pending() && sys.cycle - start <= limit) @(posedge sys.aclk);
    sb.check(!sink.pending(), $sformatf(
             "%0d output words not received within %0d cycles", sink.expected.size(), limit));
    if (timing) check_latency();
  endtask

  task automatic cmd_stall();
    longint unsigned percent;
    if (!arity(1, 1) || !arg_dec(1, percent)) return;
    if (percent > 100) begin
      syntax("stall above 100 percent");
      return;
    end
    sink.stall_pct = int'(percent);
    stall_taken    = events.taken;
  endtask

  // With the output held since the last 'stall', the event input must stop
  // only once the FIFO is full, after at least WORDS words. The specification
  // leaves open whether the word read from the FIFO into the output stage
  // frees its entry, so the count is a lower bound and is printed.
  task automatic cmd_held();
    longint unsigned words;
    longint unsigned limit;
    longint unsigned start;
    longint unsigned taken;
    if (!arity(2, 2) || !arg_dec(1, words) || !arg_dec(2, limit)) return;
    start = sys.cycle;
    while (events.held_cycles < HELD_CYCLES && sys.cycle - start <= limit) @(posedge sys.aclk);
    taken = events.taken - stall_taken;
    if (events.held_cycles < HELD_CYCLES) begin
      sb.fail($sformatf("event input not held for %0d cycles within %0d cycles, %0d words taken",
                        HELD_CYCLES, limit, taken));
      return;
    end
    $display("HELD event input stopped after %0d words, at least %0d expected", taken, words);
    sb.check(taken >= words, $sformatf(
             "event input held after %0d words, expected at least %0d", taken, words));
  endtask

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  // Every event word taken from here on must show its output word exactly
  // LATENCY cycles later; the pairs are compared at the next expect_done.
  task automatic cmd_latency();
    if (!arity(1, 1) || !arg_dec(1, latency)) return;
    events.stamps.delete();
    sink.stamps.delete();
    events.stamping = 1'b1;
    sink.stamping   = 1'b1;
    timing          = 1'b1;
  endtask

  function void check_latency();
    timing          = 1'b0;
    events.stamping = 1'b0;
    sink.stamping   = 1'b0;
    if (events.stamps.size() == 0 || events.stamps.size() != sink.stamps.size()) begin
      sb.fail($sformatf("latency: %0d words taken, %0d shown", events.stamps.size(),
                        sink.stamps.size()));
      return;
    end
    foreach (events.stamps[k]) begin
      sb.check(sink.stamps[k] - events.stamps[k] == latency, $sformatf(
               "latency of word %0d is %0d cycles, expected %0d",
               k,
               sink.stamps[k] - events.stamps[k],
               latency
               ));
      $display("LATENCY word %0d taken in cycle %0d, shown in cycle %0d, %0d cycles", k,
               events.stamps[k], sink.stamps[k], sink.stamps[k] - events.stamps[k]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Control commands
  // ---------------------------------------------------------------------------
  // The queues are dropped just before the release, so that a word taken on
  // the edge at which aresetn fell is still popped and compared.
  task automatic cmd_reset();
    longint unsigned cycles;
    int unsigned     event_left;
    int unsigned     pose_left;
    int unsigned     out_left;

    if (!arity(1, 1) || !arg_dec(1, cycles)) return;
    if (cycles == 0) begin
      syntax("reset of zero cycles");
      return;
    end
    if (timing) begin
      syntax("reset during a latency check");
      return;
    end
    sys.aresetn <= 1'b0;
    repeat (int'(cycles)) @(posedge sys.aclk);
    event_left = events.clear();
    pose_left  = poses.clear();
    out_left   = sink.drop();
    sb.note($sformatf("reset dropped %0d event words, %0d poses and %0d expected output words",
                      event_left, pose_left, out_left));
    sys.aresetn <= 1'b1;
    repeat (RELEASE_CYCLES) @(posedge sys.aclk);
    after_reset = 1'b1;
  endtask

  task automatic cmd_wait_cycles();
    longint unsigned cycles;
    if (!arity(1, 1) || !arg_dec(1, cycles)) return;
    repeat (int'(cycles)) @(posedge sys.aclk);
  endtask

  task automatic cmd_measure_start();
    if (!arity(0, 0)) return;
    measuring     = 1'b1;
    measure_words = events.taken;
    measure_cycle = sys.cycle;
  endtask

  // The window starts with the command and ends with the last word taken
  task automatic cmd_measure_stop();
    longint unsigned minimum;
    longint unsigned words;
    longint unsigned cycles;
    real             rate;

    if (!arity(1, 1)) return;
    if (!parse_fraction(tokens[1], minimum)) begin
      syntax($sformatf("bad rate '%s'", tokens[1]));
      return;
    end
    if (!measuring) begin
      syntax("measure_stop without measure_start");
      return;
    end
    measuring = 1'b0;
    words     = events.taken - measure_words;
    cycles    = sys.cycle - measure_cycle;
    rate      = cycles == 0 ? 0.0 : real'(words) / real'(cycles);
    $display("MEASURE %0d words in %0d cycles, %0.4f words a cycle, minimum %s", words, cycles,
             rate, tokens[1]);
    sb.check(cycles != 0 && words * 1_000_000 >= minimum * cycles, $sformatf(
             "throughput %0.4f words a cycle below %s", rate, tokens[1]));
  endtask

  task automatic cmd_end();
    if (!arity(0, 0)) return;
    sb.check(!sink.pending(), $sformatf(
             "%0d output words never arrived", sink.expected.size()));
    sb.check(!events.busy() && !poses.busy(), $sformatf(
             "%0d event words and %0d poses never taken", events.queue.size(), poses.queue.size()));
    if (timing) check_latency();
    if (measuring) syntax("measure_start without measure_stop");
    if (rw_before + rw_same + rw_after != 0)
      $display("RW %0d reads taken before the write's edge, %0d on it and %0d after it",
               rw_before, rw_same, rw_after);
    repeat (DRAIN_CYCLES) @(posedge sys.aclk);
    ended = 1'b1;
  endtask

  task automatic execute();
    case (tokens[0])
      "write":         cmd_write();
      "read":          cmd_read();
      "poll":          cmd_poll();
      "rw":            cmd_rw();
      "irq":           cmd_irq();
      "deposit":       cmd_deposit();
      "events":        cmd_events();
      "poses":         cmd_poses();
      "wait_events":   if (arity(0, 0)) while (events.busy()) @(posedge sys.aclk);
      "wait_poses":    if (arity(0, 0)) while (poses.busy()) @(posedge sys.aclk);
      "wait_cycles":   cmd_wait_cycles();
      "expect":        cmd_expect();
      "expect_done":   cmd_expect_done();
      "stall":         cmd_stall();
      "held":          cmd_held();
      "latency":       cmd_latency();
      "reset":         cmd_reset();
      "measure_start": cmd_measure_start();
      "measure_stop":  cmd_measure_stop();
      "end":           cmd_end();
      default:         syntax($sformatf("unknown command '%s'", tokens[0]));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  task automatic run(string path);
    int fd;
    int slash;

    slash = -1;
    for (int i = 0; i < path.len(); i++) if (path.getc(i) == 8'h2f) slash = i;
    dir = slash < 0 ? "." : (slash == 0 ? "" : path.substr(0, slash - 1));
    file = slash < 0 ? path : path.substr(slash + 1, path.len() - 1);
    sb.where = file;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      sb.fail($sformatf("cannot open script %s", path));
      broken = 1'b1;
      return;
    end
    while (!ended && !broken && $fgets(
        line, fd
    ) != 0) begin
      line_no++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      while (line.len() != 0 && is_space(
          line.getc(line.len() - 1)
      ))
      line = line.substr(0, line.len() - 2);
      sb.where = $sformatf("%s:%0d", file, line_no);
      execute();
    end
    $fclose(fd);
    if (!ended && !broken) sb.fail("script ends without 'end'");
  endtask
endclass
