// =============================================================================
// ao_sorter_script.svh : sorter case script interpreter
// =============================================================================
class ao_sorter_script;
  ao_scoreboard             sb;
  ao_axil_master            axil;
  ao_sorter_driver          drivers         [$];
  ao_sorter_sink            prompt;
  ao_sorter_sink            delayed;
  virtual ao_sys_if         sys;
  int unsigned              inputs;

  string                    dir;
  string                    file;
  int unsigned              line_no;
  string                    split_next;
  string                    line;
  string                    tokens          [$];
  logic             [127:0] values          [$];
  bit                       ended;
  bit                       broken;

  // Counter deposit, carried out by the testbench top
  bit                       deposit_pending;
  bit                       deposit_done;
  int unsigned              deposit_index;
  logic             [ 47:0] deposit_value;

  // Throughput window
  bit                       measuring;
  longint unsigned          measure_words;
  longint unsigned          measure_cycle;

  localparam int unsigned STREAMS = 8;
  localparam int unsigned RELEASE_CYCLES = 2;
  localparam int unsigned COUNTERS = 146;
  localparam int unsigned DRAIN_CYCLES = 64;

  function new(ao_scoreboard sb, ao_axil_master axil, ao_sorter_driver drivers[$],
               ao_sorter_sink prompt, ao_sorter_sink delayed, virtual ao_sys_if sys);
    this.sb         = sb;
    this.axil       = axil;
    this.drivers    = drivers;
    this.prompt     = prompt;
    this.delayed    = delayed;
    this.sys        = sys;
    inputs          = drivers.size();
    ended           = 1'b0;
    broken          = 1'b0;
    deposit_pending = 1'b0;
    deposit_done    = 1'b0;
    measuring       = 1'b0;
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

  static function bit parse_hex(string text, int unsigned digits_max, output logic [127:0] value);
    value = '0;
    if (text.len() == 0 || text.len() > digits_max) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte        c;
      logic [3:0] nibble;
      c = text.getc(i);
      if (c >= 8'h30 && c <= 8'h39) nibble = c[3:0];
      else if (c >= 8'h61 && c <= 8'h66) nibble = c[3:0] + 4'd9;
      else if (c >= 8'h41 && c <= 8'h46) nibble = c[3:0] + 4'd9;
      else return 1'b0;
      value = {value[123:0], nibble};
    end
    return 1'b1;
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

  function bit arg_hex(int unsigned index, int unsigned digits_max, output logic [127:0] value);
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
    logic [127:0] value;
    if (!parse_hex(tokens[index], 1, value) || (value != 0 && value != 2)) begin
      syntax($sformatf("response '%s' is neither 0 nor 2", tokens[index]));
      return 1'b0;
    end
    resp = value[1:0];
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Data files
  // ---------------------------------------------------------------------------
  // One word of DIGITS hex digits a line. A missing file holds no words.
  function bit load(string name, int unsigned digits, output bit found);
    int                  fd;
    int unsigned         number;
    string               text;
    string               fields [$];
    logic        [127:0] value;
    string               full;

    values.delete();
    full  = path_of(name);
    fd    = $fopen(full, "r");
    found = fd != 0;
    if (!found) return 1'b1;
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
  task automatic cmd_write();
    logic [127:0] addr;
    logic [127:0] data;
    logic [127:0] strb;
    logic [  1:0] want;
    logic [  1:0] resp;
    bit           aborted;

    strb = 128'hf;
    if (!arity(3, 4) || !arg_hex(1, 3, addr) || !arg_hex(2, 8, data) || !arg_resp(3, want)) return;
    if (tokens.size() == 5 && !arg_hex(4, 1, strb)) return;
    axil.write(16'(addr[11:0]), data[31:0], strb[3:0], resp, aborted);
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

  task automatic read_once(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                           output bit ok);
    bit aborted;
    axil.read(16'(addr), data, resp, aborted);
    ok = !aborted;
    if (aborted) sb.fail($sformatf("read %03h lost to reset", addr));
  endtask

  task automatic cmd_read();
    logic [127:0] addr;
    logic [127:0] want;
    logic [127:0] mask;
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
    logic            [127:0] addr;
    logic            [127:0] want;
    logic            [127:0] mask;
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

  // The testbench top writes the counter flops at the next falling edge
  task automatic cmd_deposit();
    longint unsigned         index;
    logic            [127:0] value;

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

  // ---------------------------------------------------------------------------
  // Stream commands
  // ---------------------------------------------------------------------------
  task automatic cmd_feed();
    bit nogap;
    bit found;

    if (!arity(1, 2)) return;
    nogap = 1'b0;
    if (tokens.size() == 3) begin
      if (tokens[2] != "nogap") begin
        syntax($sformatf("expected 'nogap', found '%s'", tokens[2]));
        return;
      end
      nogap = 1'b1;
    end
    for (int unsigned n = 0; n < STREAMS; n++) begin
      string name;
      name = $sformatf("in%0d_%s.hex", n, tokens[1]);
      if (!load(name, 16, found)) return;
      if (n >= inputs) begin
        if (found && values.size() != 0)
          syntax($sformatf("%s holds words for input %0d of a %0d-input sorter", name, n, inputs));
        continue;
      end
      if (values.size() != 0) drivers[n].mark_feed();
      foreach (values[k]) drivers[n].push(values[k][63:0], nogap);
    end
  endtask

  function bit fed();
    foreach (drivers[n]) if (drivers[n].busy()) return 1'b0;
    return 1'b1;
  endfunction

  task automatic cmd_expect();
    bit found;
    if (!arity(1, 1)) return;
    if (!load({"prompt_", tokens[1], ".hex"}, 32, found)) return;
    if (!found) sb.note({"no file prompt_", tokens[1], ".hex, no prompt words expected"});
    foreach (values[k]) prompt.push(values[k]);
    if (!load({"delayed_", tokens[1], ".hex"}, 32, found)) return;
    if (!found) sb.note({"no file delayed_", tokens[1], ".hex, no delayed words expected"});
    foreach (values[k]) delayed.push(values[k]);
  endtask

  task automatic cmd_expect_done();
    longint unsigned limit;
    longint unsigned start;
    if (!arity(1, 1) || !arg_dec(1, limit)) return;
    start = sys.cycle;
    while ((prompt.pending() || delayed.pending()) && sys.cycle - start <= limit)
      @(posedge sys.aclk);
    sb.check(!prompt.pending() && !delayed.pending(), $sformatf(
             "%0d prompt and %0d delayed words not received within %0d cycles",
             prompt.expected.size(),
             delayed.expected.size(),
             limit
             ));
  endtask

  task automatic cmd_stall();
    longint unsigned prompt_pct;
    longint unsigned delayed_pct;
    if (!arity(2, 2) || !arg_dec(1, prompt_pct) || !arg_dec(2, delayed_pct)) return;
    if (prompt_pct > 100 || delayed_pct > 100) begin
      syntax("stall above 100 percent");
      return;
    end
    prompt.stall_pct  = int'(prompt_pct);
    delayed.stall_pct = int'(delayed_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Control commands
  // ---------------------------------------------------------------------------
  // The queues are dropped just before the release, so that a word taken on
  // the edge at which aresetn fell is still popped and compared.
  task automatic cmd_reset();
    longint unsigned cycles;
    int unsigned     words;
    int unsigned     prompt_left;
    int unsigned     delayed_left;

    if (!arity(1, 1) || !arg_dec(1, cycles)) return;
    if (cycles == 0) begin
      syntax("reset of zero cycles");
      return;
    end
    sys.aresetn <= 1'b0;
    repeat (int'(cycles)) @(posedge sys.aclk);
    words = 0;
    foreach (drivers[n]) words += drivers[n].clear();
    prompt_left  = prompt.drop();
    delayed_left = delayed.drop();
    sb.note($sformatf(
            "reset dropped %0d single words, %0d prompt and %0d delayed words expected",
            words,
            prompt_left,
            delayed_left
            ));
    sys.aresetn <= 1'b1;
    repeat (RELEASE_CYCLES) @(posedge sys.aclk);
  endtask

  task automatic cmd_wait_cycles();
    longint unsigned cycles;
    if (!arity(1, 1) || !arg_dec(1, cycles)) return;
    repeat (int'(cycles)) @(posedge sys.aclk);
  endtask

  function longint unsigned words_taken();
    longint unsigned total;
    total = 0;
    foreach (drivers[n]) total += drivers[n].taken;
    return total;
  endfunction

  task automatic cmd_measure_start();
    if (!arity(0, 0)) return;
    measuring     = 1'b1;
    measure_words = words_taken();
    measure_cycle = sys.cycle;
  endtask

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
    words     = words_taken() - measure_words;
    cycles    = sys.cycle - measure_cycle;
    rate      = cycles == 0 ? 0.0 : real'(words) / real'(cycles);
    $display("MEASURE %0d words in %0d cycles, %0.4f words a cycle, minimum %s", words, cycles,
             rate, tokens[1]);
    sb.check(cycles != 0 && words * 1_000_000 >= minimum * cycles, $sformatf(
             "throughput %0.4f words a cycle below %s", rate, tokens[1]));
  endtask

  // The words an input takes before it stalls are the design's choice, so a
  // case can carry one script for every count. The count of the input's last
  // feed taken so far picks the script, which runs in place of this line.
  task automatic cmd_split();
    longint unsigned index;
    longint unsigned taken;
    string           name;
    int              fd;

    if (!arity(2, 2) || !arg_dec(1, index)) return;
    if (index >= 64'(inputs)) begin
      syntax($sformatf("input %0d of a %0d-input sorter", index, inputs));
      return;
    end
    if (drivers[index].taken < drivers[index].feed_start) begin
      sb.fail($sformatf("input %0d has not taken its earlier feeds", index));
      broken = 1'b1;
      return;
    end
    taken = drivers[index].taken_of_feed();
    name  = $sformatf("%s_%0d.txt", tokens[2], taken);
    fd    = $fopen(path_of(name), "r");
    if (fd == 0) begin
      sb.fail(
          $sformatf(
          "input %0d took %0d words of its feed, and the case has no script %s", index, taken, name
          ));
      broken = 1'b1;
      return;
    end
    $fclose(fd);
    sb.note($sformatf("input %0d took %0d words of its feed, going on in %s", index, taken, name));
    split_next = name;
  endtask

  task automatic cmd_end();
    if (!arity(0, 0)) return;
    sb.check(!prompt.pending() && !delayed.pending(), $sformatf(
             "%0d prompt and %0d delayed words never arrived",
             prompt.expected.size(),
             delayed.expected.size()
             ));
    if (!fed()) sb.note("some single words were never taken");
    repeat (DRAIN_CYCLES) @(posedge sys.aclk);
    ended = 1'b1;
  endtask

  task automatic execute();
    case (tokens[0])
      "write":         cmd_write();
      "read":          cmd_read();
      "poll":          cmd_poll();
      "feed":          cmd_feed();
      "wait_fed":      if (arity(0, 0)) while (!fed()) @(posedge sys.aclk);
      "wait_cycles":   cmd_wait_cycles();
      "expect":        cmd_expect();
      "expect_done":   cmd_expect_done();
      "stall":         cmd_stall();
      "reset":         cmd_reset();
      "deposit":       cmd_deposit();
      "measure_start": cmd_measure_start();
      "measure_stop":  cmd_measure_stop();
      "split":         cmd_split();
      "end":           cmd_end();
      default:         syntax($sformatf("unknown command '%s'", tokens[0]));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Script
  // ---------------------------------------------------------------------------
  // A split runs another file of the case folder in place of its line. The
  // open files are kept on a stack rather than by recursion, because the
  // coverage simulator corrupts its heap on a recursive task.
  task automatic run(string path);
    int          slash;
    int          fd;
    int          outer_fd   [$];
    string       outer_file [$];
    int unsigned outer_line [$];

    slash = -1;
    for (int i = 0; i < path.len(); i++) if (path.getc(i) == 8'h2f) slash = i;
    dir = slash < 0 ? "." : (slash == 0 ? "" : path.substr(0, slash - 1));
    split_next = slash < 0 ? path : path.substr(slash + 1, path.len() - 1);
    fd = 0;

    while (!ended && !broken) begin
      // Descend into a split's file
      if (split_next != "") begin
        if (fd != 0) begin
          outer_fd.push_back(fd);
          outer_file.push_back(file);
          outer_line.push_back(line_no);
        end
        file       = split_next;
        split_next = "";
        line_no    = 0;
        sb.where   = file;
        fd         = $fopen(path_of(file), "r");
        if (fd == 0) begin
          sb.fail($sformatf("cannot open script %s", path_of(file)));
          broken = 1'b1;
          break;
        end
      end

      // Return to the outer file at the end of an inner one
      if ($fgets(line, fd) == 0) begin
        $fclose(fd);
        fd = 0;
        if (outer_fd.size() == 0) break;
        fd      = outer_fd.pop_back();
        file    = outer_file.pop_back();
        line_no = outer_line.pop_back();
        continue;
      end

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

    if (fd != 0) $fclose(fd);
    foreach (outer_fd[i]) $fclose(outer_fd[i]);
    if (!ended && !broken) sb.fail("script ends without 'end'");
  endtask
endclass
