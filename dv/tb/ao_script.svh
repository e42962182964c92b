// =============================================================================
// ao_script.svh : test script interpreter
// =============================================================================
class ao_script;
  ao_scoreboard             sb;
  ao_axil_master            axil;
  ao_axi_master             axi;
  ao_stream_driver          events;
  ao_stream_driver          invsens;
  ao_stream_sink            sink;
  virtual ao_sys_if         sys;

  string                    dir;
  string                    file;
  int unsigned              line_no;
  string                    line;
  string                    tokens           [$];
  logic             [255:0] values           [$];
  bit                       lasts            [$];
  bit                       ended;
  bit                       broken;
  int unsigned              poll_gap;
  bit                       reset_pending;
  bit                       write_pending;
  bit                       read_pending;
  logic             [  7:0] first_offers;
  int unsigned              releases;
  int unsigned              releases_checked;
  bit                       deposit_pending;
  int unsigned              deposit_index;
  logic             [ 31:0] deposit_value;

  localparam int unsigned REG_STATUS = 32'h0014;
  localparam int unsigned REG_COUNTER_BASE = 32'h0100;
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned COUNTER_SETTLE = 16;
  localparam int unsigned RELEASE_CYCLES = 2;
  localparam int unsigned COUNTERS = 21;
  localparam int unsigned PACE_MAX = 90;

  function new(ao_scoreboard sb, ao_axil_master axil, ao_axi_master axi, ao_stream_driver events,
               ao_stream_driver invsens, ao_stream_sink sink, virtual ao_sys_if sys);
    this.sb = sb;
    this.axil = axil;
    this.axi = axi;
    this.events = events;
    this.invsens = invsens;
    this.sink = sink;
    this.sys = sys;
    ended = 1'b0;
    broken = 1'b0;
    reset_pending = 1'b0;
    write_pending = 1'b0;
    read_pending = 1'b0;
    first_offers = '0;
    releases = 0;
    releases_checked = 0;
    deposit_pending = 1'b0;
    line_no = 0;
    poll_gap = 4;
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

  static function bit parse_hex(string text, int unsigned digits_max, output logic [255:0] value);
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
      value = {value[251:0], nibble};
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
    if (name.len() != 0 && name.getc(0) == 8'h2f) return name;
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

  // ---------------------------------------------------------------------------
  // Data files
  // ---------------------------------------------------------------------------
  // Every line holds DIGITS hex digits, followed by tlast when FRAMED
  function bit load(string name, int unsigned digits, bit framed);
    int                  fd;
    int unsigned         number;
    string               text;
    string               fields [$];
    logic        [255:0] value;
    logic        [255:0] last;
    string               full;

    values.delete();
    lasts.delete();
    full = path_of(name);
    fd   = $fopen(full, "r");
    if (fd == 0) begin
      syntax($sformatf("cannot open data file %s", full));
      return 1'b0;
    end
    number = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      number++;
      split(text, fields);
      if (fields.size() == 0) continue;
      if (fields.size() != (framed ? 2 : 1) || fields[0].len() != digits || !parse_hex(
              fields[0], digits, value
          ) || (framed && (!parse_hex(
              fields[1], 1, last
          ) || last > 1))) begin
        syntax($sformatf(
               "%s:%0d is not a line of %0d hex digits%s",
               full,
               number,
               digits,
               framed ? " and a tlast" : ""
               ));
        $fclose(fd);
        return 1'b0;
      end
      values.push_back(value);
      lasts.push_back(framed ? last[0] : 1'b0);
    end
    $fclose(fd);
    if (values.size() == 0) begin
      syntax($sformatf("data file %s is empty", full));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Register commands
  // ---------------------------------------------------------------------------
  task automatic cmd_write(bit want_error);
    logic [255:0] addr;
    logic [255:0] data;
    logic [255:0] strb;
    logic [  1:0] resp;
    logic [  1:0] want;
    bit           aborted;

    if (!arity(2, 3) || !arg_hex(1, 4, addr) || !arg_hex(2, 8, data)) return;
    strb = 'hf;
    if (tokens.size() > 3 && !arg_hex(3, 1, strb)) return;
    want = want_error ? RESP_SLVERR : RESP_OKAY;
    axil.write(addr[15:0], data[31:0], strb[3:0], resp, aborted);
    sb.check(!aborted && resp === want, $sformatf(
             "write %04h <- %08h answered %s, expected %s",
             addr[15:0],
             data[31:0],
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
    logic [ 31:0] data;
    logic [  1:0] resp;
    bit           aborted;

    if (!arity(2, 3) || !arg_hex(1, 4, addr) || !arg_hex(2, 8, want)) return;
    mask = 256'hffff_ffff;
    if (tokens.size() > 3 && !arg_hex(3, 8, mask)) return;
    axil.read(addr[15:0], data, resp, aborted);
    if (aborted) sb.fail($sformatf("read %04h lost to reset", addr[15:0]));
    else
      sb.check(resp === RESP_OKAY && (data & mask[31:0]) === (want[31:0] & mask[31:0]), $sformatf(
               "read %04h gave %08h %s, expected %08h mask %08h OKAY",
               addr[15:0],
               data,
               resp_name(
                   resp
               ),
               want[31:0],
               mask[31:0]
               ));
  endtask

  // An address that is not listed reads zero with SLVERR
  task automatic cmd_read_error();
    logic [255:0] addr;
    logic [ 31:0] data;
    logic [  1:0] resp;
    bit           aborted;

    if (!arity(1, 1) || !arg_hex(1, 4, addr)) return;
    axil.read(addr[15:0], data, resp, aborted);
    if (aborted) sb.fail($sformatf("read %04h lost to reset", addr[15:0]));
    else
      sb.check(resp === RESP_SLVERR && data === 32'h0, $sformatf(
               "read %04h gave %08h %s, expected 00000000 SLVERR", addr[15:0], data, resp_name(resp)
               ));
  endtask

  task automatic cmd_counter();
    longint unsigned         index;
    logic            [255:0] want;
    logic            [ 31:0] data;
    logic            [  1:0] resp;
    logic            [ 15:0] addr;
    bit                      aborted;

    if (!arity(2, 2) || !arg_dec(1, index) || !arg_hex(2, 8, want)) return;
    if (index > 255) begin
      syntax("counter index out of range");
      return;
    end
    addr = 16'(REG_COUNTER_BASE + 4 * index);
    axil.read(addr, data, resp, aborted);
    if (aborted) sb.fail($sformatf("counter %0d read lost to reset", index));
    else
      sb.check(resp === RESP_OKAY && data === want[31:0], $sformatf(
               "counter %0d is %08h %s, expected %08h", index, data, resp_name(resp), want[31:0]));
  endtask

  // The testbench top writes the counter flops at the next falling edge
  task automatic cmd_deposit();
    longint unsigned         index;
    logic            [255:0] value;

    if (!arity(2, 2) || !arg_dec(1, index) || !arg_hex(2, 8, value)) return;
    if (index >= COUNTERS) begin
      syntax("counter index out of range");
      return;
    end
    deposit_index   = int'(index);
    deposit_value   = value[31:0];
    deposit_pending = 1'b1;
    while (deposit_pending) @(posedge sys.aclk);
    sb.pass();
  endtask

  task automatic cmd_wait_state();
    longint unsigned        state;
    logic            [31:0] data;
    logic            [ 1:0] resp;
    bit                     aborted;

    if (!arity(1, 1) || !arg_dec(1, state)) return;
    if (state > 7) begin
      syntax("state out of range");
      return;
    end
    forever begin
      axil.read(16'(REG_STATUS), data, resp, aborted);
      if (aborted || resp !== RESP_OKAY) begin
        sb.fail($sformatf(
                "STATUS read answered %s while waiting for state %0d",
                aborted ? "nothing (reset)" : resp_name(
                    resp
                ),
                state
                ));
        return;
      end
      if (data[2:0] == 3'(state)) break;
      repeat (poll_gap) @(posedge sys.aclk);
    end
    sb.pass();
  endtask

  task automatic cmd_irq();
    longint unsigned level;
    if (!arity(1, 1) || !arg_dec(1, level)) return;
    sb.check(sys.irq === (level != 0), $sformatf("irq is %b, expected %0d", sys.irq, level));
  endtask

  // ---------------------------------------------------------------------------
  // Memory commands
  // ---------------------------------------------------------------------------
  // Burst length within the remaining beats and the 4 KB page
  static function int unsigned burst_beats(logic [23:0] addr, int unsigned remaining);
    int unsigned beats;
    int unsigned room;
    beats = $urandom_range(BURST_MAX, 1);
    room  = (PAGE_BYTES - (int'(addr) % PAGE_BYTES) + BEAT_BYTES - 1) / BEAT_BYTES;
    if (beats > remaining) beats = remaining;
    if (beats > room) beats = room;
    return beats;
  endfunction

  task automatic cmd_mem_write();
    logic [255:0] addr;
    if (!arity(2, 2) || !arg_hex(1, 6, addr) || !load(tokens[2], 64, 1'b0)) return;
    write_beats(addr[23:0], values);
  endtask

  task automatic cmd_mem_read();
    logic [255:0] addr;
    if (!arity(2, 2) || !arg_hex(1, 6, addr) || !load(tokens[2], 64, 1'b0)) return;
    read_beats(addr[23:0], values);
  endtask

  // Every beat of VALUES from ADDR in random bursts, expect OKAY
  task automatic write_beats(logic [23:0] addr, logic [255:0] values[$]);
    logic        [23:0] next;
    int unsigned        first;
    int unsigned        beats;
    logic        [ 3:0] id;
    logic        [ 3:0] bid;
    logic        [ 1:0] resp;
    bit                 aborted;

    next  = addr;
    first = 0;
    while (first < values.size()) begin
      beats = burst_beats(next, values.size() - first);
      id    = 4'($urandom);
      axi.write_burst(id, next, 8'(beats - 1), SIZE_BEAT, BURST_INCR, values, first, resp, bid,
                      aborted);
      if (aborted) begin
        sb.fail($sformatf("write burst at %06h lost to reset", next));
        return;
      end
      sb.check(resp === RESP_OKAY && bid === id, $sformatf(
               "write burst at %06h of %0d beats answered %s ID %h, expected OKAY ID %h",
               next,
               beats,
               resp_name(
                   resp
               ),
               bid,
               id
               ));
      first += beats;
      next += 24'(beats * BEAT_BYTES);
    end
  endtask

  // Read from ADDR in random bursts and compare every beat with VALUES
  task automatic read_beats(logic [23:0] addr, logic [255:0] values[$]);
    logic        [ 23:0] next;
    int unsigned         first;
    int unsigned         beats;
    logic        [  3:0] id;
    logic        [255:0] data    [$];
    logic        [  1:0] resp    [$];
    logic        [  3:0] rid     [$];
    bit                  last    [$];
    bit                  aborted;

    next  = addr;
    first = 0;
    while (first < values.size()) begin
      beats = burst_beats(next, values.size() - first);
      id    = 4'($urandom);
      axi.read_burst(id, next, 8'(beats - 1), SIZE_BEAT, BURST_INCR, data, resp, rid, last,
                     aborted);
      if (aborted) begin
        sb.fail($sformatf("read burst at %06h lost to reset", next));
        return;
      end
      if (data.size() != beats)
        sb.fail($sformatf(
                "read burst at %06h of %0d beats ended after %0d", next, beats, data.size()));
      for (int unsigned k = 0; k < data.size(); k++) begin
        logic [23:0] beat_addr;
        beat_addr = next + 24'(k * BEAT_BYTES);
        if (resp[k] !== RESP_OKAY || rid[k] !== id || last[k] != (k == beats - 1))
          sb.fail($sformatf(
                  "read beat at %06h answered %s ID %h RLAST %0b, expected OKAY ID %h RLAST %0b",
                  beat_addr,
                  resp_name(
                      resp[k]
                  ),
                  rid[k],
                  last[k],
                  id,
                  k == beats - 1
                  ));
        else
          sb.check(data[k] === values[first+k], $sformatf(
                   "read beat %0d at %06h\n    got      %h\n    expected %h",
                   first + k,
                   beat_addr,
                   data[k],
                   values[first+k]
                   ));
      end
      first += beats;
      next += 24'(beats * BEAT_BYTES);
    end
  endtask

  // Optional SIZE and BURST arguments give a burst that breaks the port rules
  function bit error_burst_args(output logic [23:0] addr, output logic [7:0] len,
                                output logic [2:0] size, output logic [1:0] burst);
    logic [255:0] value;
    addr  = '0;
    len   = '0;
    size  = SIZE_BEAT;
    burst = BURST_INCR;
    if (tokens.size() != 3 && tokens.size() != 5) begin
      syntax($sformatf("'%s' takes ADDR BEATS [SIZE BURST]", tokens[0]));
      return 1'b0;
    end
    if (!arg_hex(1, 6, value)) return 1'b0;
    addr = value[23:0];
    if (!arg_hex(2, 3, value)) return 1'b0;
    if (value < 1 || value > 256) begin
      syntax("burst length outside 1 to 256 beats");
      return 1'b0;
    end
    len = 8'(value - 1);
    if (tokens.size() == 5) begin
      if (!arg_hex(3, 1, value)) return 1'b0;
      size = value[2:0];
      if (!arg_hex(4, 1, value)) return 1'b0;
      burst = value[1:0];
    end
    return 1'b1;
  endfunction

  task automatic cmd_mem_write_error();
    logic [ 23:0] addr;
    logic [  7:0] len;
    logic [  2:0] size;
    logic [  1:0] burst;
    logic [  3:0] id;
    logic [  3:0] bid;
    logic [  1:0] resp;
    logic [255:0] data    [$];
    bit           aborted;

    if (!error_burst_args(addr, len, size, burst)) return;
    for (int k = 0; k <= int'(len); k++)
      data.push_back({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
                     });
    id = 4'($urandom);
    axi.write_burst(id, addr, len, size, burst, data, 0, resp, bid, aborted);
    if (aborted) sb.fail($sformatf("write burst at %06h lost to reset", addr));
    else
      sb.check(resp === RESP_SLVERR && bid === id, $sformatf(
               "write burst at %06h of %0d beats answered %s ID %h, expected SLVERR ID %h",
               addr,
               len + 1,
               resp_name(
                   resp
               ),
               bid,
               id
               ));
  endtask

  task automatic cmd_mem_read_error();
    logic [ 23:0] addr;
    logic [  7:0] len;
    logic [  2:0] size;
    logic [  1:0] burst;
    logic [  3:0] id;
    logic [255:0] data    [$];
    logic [  1:0] resp    [$];
    logic [  3:0] rid     [$];
    bit           last    [$];
    bit           aborted;

    if (!error_burst_args(addr, len, size, burst)) return;
    id = 4'($urandom);
    axi.read_burst(id, addr, len, size, burst, data, resp, rid, last, aborted);
    if (aborted) begin
      sb.fail($sformatf("read burst at %06h lost to reset", addr));
      return;
    end
    if (data.size() != int'(len) + 1)
      sb.fail($sformatf(
              "error burst at %06h of %0d beats ended after %0d", addr, len + 1, data.size()));
    for (int k = 0; k < data.size(); k++)
      sb.check(
          resp[k] === RESP_SLVERR && rid[k] === id && last[k] == (k == int'(len)) && data[k] === '0,
          $sformatf(
          "error burst at %06h beat %0d answered %s ID %h RLAST %0b data %h, expected SLVERR ID %h RLAST %0b and zero",
          addr,
          k,
          resp_name(
              resp[k]
          ),
          rid[k],
          last[k],
          data[k],
          id,
          k == int'(len)
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Background bursts
  // ---------------------------------------------------------------------------
  // A foreground burst waits for both background channels. The waits are
  // level sensitive, so a command after a burst or a reset starts in the
  // cycle it ends and not one edge later.
  task automatic wait_burst();
    wait (!write_pending && !read_pending);
  endtask

  // One burst over every beat of FILE, run beside the script. OUTCOME is
  // okay, slverr or lost (cut by a reset).
  task automatic cmd_background_burst(bit write);
    logic            [255:0] addr;
    longint unsigned         hold;
    string                   outcome;
    string                   origin;
    logic            [255:0] beats   [$];
    int unsigned             room;

    if (!arity(2, 4) || !arg_hex(1, 6, addr) || !load(tokens[2], 64, 1'b0)) return;
    hold = 0;
    if (tokens.size() > 3 && !arg_dec(3, hold)) return;
    outcome = tokens.size() > 4 ? tokens[4] : "okay";
    if (outcome != "okay" && outcome != "slverr" && outcome != "lost") begin
      syntax($sformatf("outcome '%s' is not okay, slverr or lost", outcome));
      return;
    end
    room = (PAGE_BYTES - (int'(addr[23:0]) % PAGE_BYTES) + BEAT_BYTES - 1) / BEAT_BYTES;
    if (values.size() > 256 || values.size() > room) begin
      syntax("background burst longer than 256 beats or crossing a 4 KB page");
      return;
    end
    beats  = values;
    origin = sb.where;
    if (write) begin
      wait (!write_pending);
      write_pending = 1'b1;
    end else begin
      wait (!read_pending);
      read_pending = 1'b1;
    end
    fork
      begin
        background_burst(write, addr[23:0], beats, int'(hold), outcome, origin);
        if (write) write_pending = 1'b0;
        else read_pending = 1'b0;
      end
    join_none
  endtask

  task automatic background_burst(bit write, logic [23:0] addr, logic [255:0] beats[$],
                                  int unsigned hold, string outcome, string origin);
    logic  [  3:0] id;
    logic  [  7:0] len;
    logic  [  3:0] bid;
    logic  [  1:0] bresp;
    logic  [255:0] data    [$];
    logic  [  1:0] resp    [$];
    logic  [  3:0] rid     [$];
    bit            last    [$];
    bit            aborted;
    logic  [  1:0] want;
    string         kind;
    string         what;

    id = 4'($urandom);
    len = 8'(beats.size() - 1);
    want = outcome == "slverr" ? RESP_SLVERR : RESP_OKAY;
    kind = write ? "write" : "read";
    what = $sformatf("background %s burst from %s at %06h of %0d beats", kind, origin, addr,
                     beats.size());
    if (write) begin
      axi.write_burst(id, addr, len, SIZE_BEAT, BURST_INCR, beats, 0, bresp, bid, aborted, hold);
      if (outcome == "lost") sb.check(aborted, {what, " completed, expected it lost to reset"});
      else if (aborted) sb.fail({what, " lost to reset"});
      else
        sb.check(bresp === want && bid === id, $sformatf(
                 "%s answered %s ID %h, expected %s ID %h",
                 what,
                 resp_name(
                     bresp
                 ),
                 bid,
                 resp_name(
                     want
                 ),
                 id
                 ));
      return;
    end

    axi.read_burst(id, addr, len, SIZE_BEAT, BURST_INCR, data, resp, rid, last, aborted, hold);
    if (outcome == "lost") begin
      sb.check(aborted, {what, " completed, expected it lost to reset"});
      return;
    end
    if (aborted) begin
      sb.fail({what, " lost to reset"});
      return;
    end
    if (data.size() != beats.size())
      sb.fail($sformatf("%s ended after %0d beats", what, data.size()));
    for (int unsigned k = 0; k < data.size(); k++) begin
      logic [255:0] expected;
      expected = outcome == "slverr" ? '0 : beats[k];
      sb.check(
          resp[k] === want && rid[k] === id && last[k] == (k == beats.size() - 1) &&
          data[k] === expected,
          $sformatf(
          "%s beat %0d answered %s ID %h RLAST %0b\n    got      %h\n    expected %h %s ID %h",
          what,
          k,
          resp_name(
              resp[k]
          ),
          rid[k],
          last[k],
          data[k],
          expected,
          resp_name(
              want
          ),
          id
          ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Concurrent host accesses
  // ---------------------------------------------------------------------------
  // A write file and a read file at once, each in its own random bursts
  task automatic cmd_mem_mix();
    logic [255:0] write_addr;
    logic [255:0] read_addr;
    logic [255:0] written    [$];
    logic [255:0] expected   [$];

    if (!arity(4, 4) || !arg_hex(1, 6, write_addr) || !load(tokens[2], 64, 1'b0)) return;
    written = values;
    if (!arg_hex(3, 6, read_addr) || !load(tokens[4], 64, 1'b0)) return;
    expected = values;
    fork
      write_beats(write_addr[23:0], written);
      read_beats(read_addr[23:0], expected);
    join
  endtask

  // One write burst and one read burst over the same beats at once. The read
  // returns OLD when its address was taken first and NEW otherwise.
  task automatic cmd_mem_rw();
    logic        [255:0] addr;
    logic        [255:0] fresh         [$];
    logic        [255:0] stale         [$];
    logic        [  7:0] len;
    logic        [  3:0] write_id;
    logic        [  3:0] read_id;
    logic        [  3:0] bid;
    logic        [  1:0] bresp;
    logic        [255:0] data          [$];
    logic        [  1:0] resp          [$];
    logic        [  3:0] rid           [$];
    bit                  last          [$];
    bit                  write_aborted;
    bit                  read_aborted;
    bit                  read_first;
    int unsigned         room;

    if (!arity(3, 3) || !arg_hex(1, 6, addr) || !load(tokens[2], 64, 1'b0)) return;
    fresh = values;
    if (!load(tokens[3], 64, 1'b0)) return;
    stale = values;
    room  = (PAGE_BYTES - (int'(addr[23:0]) % PAGE_BYTES) + BEAT_BYTES - 1) / BEAT_BYTES;
    if (fresh.size() != stale.size() || fresh.size() > 256 || fresh.size() > room) begin
      syntax("files of different lengths, over 256 beats or crossing a 4 KB page");
      return;
    end
    wait_burst();
    len      = 8'(fresh.size() - 1);
    write_id = 4'($urandom);
    read_id  = 4'($urandom);
    fork
      axi.write_burst(write_id, addr[23:0], len, SIZE_BEAT, BURST_INCR, fresh, 0, bresp, bid,
                      write_aborted);
      axi.read_burst(read_id, addr[23:0], len, SIZE_BEAT, BURST_INCR, data, resp, rid, last,
                     read_aborted);
    join
    if (write_aborted || read_aborted) begin
      sb.fail($sformatf("write and read burst at %06h lost to reset", addr[23:0]));
      return;
    end
    sb.check(bresp === RESP_OKAY && bid === write_id, $sformatf(
             "write burst at %06h answered %s ID %h, expected OKAY ID %h",
             addr[23:0],
             resp_name(
                 bresp
             ),
             bid,
             write_id
             ));
    read_first = axi.ar_time < axi.aw_time;
    if (data.size() != fresh.size())
      sb.fail(
          $sformatf(
          "read burst at %06h of %0d beats ended after %0d", addr[23:0], fresh.size(), data.size()
          ));
    for (int unsigned k = 0; k < data.size(); k++) begin
      logic [255:0] want;
      want = read_first ? stale[k] : fresh[k];
      sb.check(
          resp[k] === RESP_OKAY && rid[k] === read_id && last[k] == (k == fresh.size() - 1) &&
          data[k] === want,
          $sformatf(
          "read beat %0d at %06h (%s first) answered %s ID %h RLAST %0b\n    got      %h\n    expected %h",
          k,
          addr[23:0],
          read_first ? "read" : "write",
          resp_name(
              resp[k]
          ),
          rid[k],
          last[k],
          data[k],
          want
          ));
    end
  endtask

  // A register write and read at once. A read whose address is taken on the
  // write's edge or before it returns OLD, and one taken on any later edge
  // returns NEW, whether or not B has been sent.
  task automatic cmd_register_pair(bit want_error);
    logic [255:0] write_addr;
    logic [255:0] write_data;
    logic [255:0] read_addr;
    logic [255:0] previous;
    logic [255:0] updated;
    logic [255:0] mask;
    logic [  1:0] write_resp;
    logic [  1:0] read_resp;
    logic [ 31:0] data;
    logic [  1:0] want;
    bit           write_aborted;
    bit           read_aborted;
    bit           early;
    logic [ 31:0] expected;

    if (!arity(5, 6) || !arg_hex(1, 4, write_addr) || !arg_hex(2, 8, write_data)) return;
    if (!arg_hex(3, 4, read_addr) || !arg_hex(4, 8, previous) || !arg_hex(5, 8, updated)) return;
    mask = 256'hffff_ffff;
    if (tokens.size() > 6 && !arg_hex(6, 8, mask)) return;
    want = want_error ? RESP_SLVERR : RESP_OKAY;
    fork
      axil.write(write_addr[15:0], write_data[31:0], 4'hf, write_resp, write_aborted);
      axil.read(read_addr[15:0], data, read_resp, read_aborted);
    join
    if (write_aborted || read_aborted) begin
      sb.fail($sformatf(
              "register write %04h and read %04h lost to reset", write_addr[15:0], read_addr[15:0]
              ));
      return;
    end
    sb.check(write_resp === want, $sformatf(
             "write %04h <- %08h beside a read answered %s, expected %s",
             write_addr[15:0],
             write_data[31:0],
             resp_name(
                 write_resp
             ),
             resp_name(
                 want
             )
             ));
    early    = axil.ar_time <= axil.write_time;
    expected = early ? previous[31:0] : updated[31:0];
    sb.note($sformatf(
            "register read %04h at %0t beside a write %04h at %0t (AW at %0t, W at %0t)",
            read_addr[15:0],
            axil.ar_time,
            write_addr[15:0],
            axil.write_time,
            axil.aw_time,
            axil.w_time
            ));
    sb.check(read_resp === RESP_OKAY && (data & mask[31:0]) === (expected & mask[31:0]), $sformatf(
             "read %04h beside a write gave %08h %s, expected %08h mask %08h OKAY (AR at %0t, AW at %0t, W at %0t)",
             read_addr[15:0],
             data,
             resp_name(
                 read_resp
             ),
             expected,
             mask[31:0],
             axil.ar_time,
             axil.aw_time,
             axil.w_time
             ));
  endtask

  // At least COUNT bursts were taken while a write and a read both waited
  task automatic cmd_contended();
    longint unsigned count;
    if (!arity(1, 1) || !arg_dec(1, count)) return;
    sb.note($sformatf("%0d AXI4 bursts taken while both kinds waited", axi.contended));
    sb.check(
        axi.contended >= count, $sformatf(
        "%0d AXI4 bursts taken while both kinds waited, expected at least %0d", axi.contended, count
        ));
  endtask

  // ---------------------------------------------------------------------------
  // First cycle after reset
  // ---------------------------------------------------------------------------
  localparam int unsigned PORT_AXIL_AW = 0;
  localparam int unsigned PORT_AXIL_W = 1;
  localparam int unsigned PORT_AXIL_AR = 2;
  localparam int unsigned PORT_AXI_AW = 3;
  localparam int unsigned PORT_AXI_W = 4;
  localparam int unsigned PORT_AXI_AR = 5;
  localparam int unsigned PORT_EVENT = 6;
  localparam int unsigned PORT_INVSENS = 7;
  localparam int unsigned PORTS = 8;

  function logic [PORTS-1:0] port_valids();
    logic [PORTS-1:0] valid;
    valid[PORT_AXIL_AW] = axil.vif.awvalid;
    valid[PORT_AXIL_W]  = axil.vif.wvalid;
    valid[PORT_AXIL_AR] = axil.vif.arvalid;
    valid[PORT_AXI_AW]  = axi.vif.awvalid;
    valid[PORT_AXI_W]   = axi.vif.wvalid;
    valid[PORT_AXI_AR]  = axi.vif.arvalid;
    valid[PORT_EVENT]   = events.vif.tvalid;
    valid[PORT_INVSENS] = invsens == null ? 1'b0 : invsens.vif.tvalid;
    return valid;
  endfunction

  function logic [PORTS-1:0] port_readies();
    logic [PORTS-1:0] ready;
    ready[PORT_AXIL_AW] = axil.vif.awready;
    ready[PORT_AXIL_W]  = axil.vif.wready;
    ready[PORT_AXIL_AR] = axil.vif.arready;
    ready[PORT_AXI_AW]  = axi.vif.awready;
    ready[PORT_AXI_W]   = axi.vif.wready;
    ready[PORT_AXI_AR]  = axi.vif.arready;
    ready[PORT_EVENT]   = events.vif.tready;
    ready[PORT_INVSENS] = invsens == null ? 1'b0 : invsens.vif.tready;
    return ready;
  endfunction

  // The block leaves reset on the second edge after aresetn rises, and the
  // edge after that samples its first cycle out of reset. No ready may be high
  // up to and including that edge. The first edge of the run is skipped, as
  // the assertions skip it.
  task automatic watch_resets();
    int unsigned             since;
    logic        [PORTS-1:0] ready;

    since = 0;
    @(negedge sys.aclk);
    forever begin
      @(posedge sys.aclk);
      if (!sys.aresetn) since = 0;
      else if (since <= RELEASE_CYCLES) since++;
      else continue;
      ready = port_readies();
      if (ready !== '0)
        sb.fail($sformatf(
                "ready %b high %s",
                ready,
                since == 0 ? "in reset" : $sformatf(
                    "%0d edges after aresetn rose", since
                )
                ));
      if (since == RELEASE_CYCLES + 1) begin
        first_offers = port_valids();
        releases++;
      end
    end
  endtask

  // Every listed port offered a transfer in the first cycle after the last
  // reset ended
  task automatic cmd_first_offer();
    logic [PORTS-1:0] want;
    if (releases == releases_checked) begin
      sb.fail("no reset has ended since the last first_offer");
      return;
    end
    releases_checked = releases;
    want = '0;
    if (tokens.size() == 1) want = invsens == null ? 8'h7f : 8'hff;
    for (int k = 1; k < tokens.size(); k++) begin
      case (tokens[k])
        "axil":    want |= 8'h07;
        "axi":     want |= 8'h38;
        "event":   want |= 8'h40;
        "invsens": want |= 8'h80;
        default: begin
          syntax($sformatf("unknown port group '%s'", tokens[k]));
          return;
        end
      endcase
    end
    sb.check((first_offers & want) === want, $sformatf(
             "valid %b in the first cycle after reset, expected %b under mask %b",
             first_offers & want,
             want,
             want
             ));
  endtask

  // ---------------------------------------------------------------------------
  // Stream commands
  // ---------------------------------------------------------------------------
  task automatic cmd_queue(ao_stream_driver driver, int unsigned digits, bit framed);
    if (driver == null) begin
      syntax("the sens build has no inverse sensitivity stream");
      return;
    end
    if (!arity(1, 1) || !load(tokens[1], digits, framed)) return;
    foreach (values[k]) driver.push(values[k], lasts[k]);
  endtask

  // Every word on the way is dropped while the ports are quiet in reset
  function void drop_queues();
    int unsigned words;
    int unsigned beats;
    int unsigned expected;
    words    = events.queue.size();
    beats    = invsens == null ? 0 : invsens.queue.size();
    expected = sink.expected.size();
    events.clear();
    if (invsens != null) invsens.clear();
    sink.clear();
    sb.note($sformatf(
            "reset dropped %0d event words, %0d inverse sensitivity beats, %0d expected beats",
            words,
            beats,
            expected
            ));
  endfunction

  task automatic cmd_expect();
    if (!arity(1, 1) || !load(tokens[1], 64, 1'b1)) return;
    foreach (values[k]) sink.push(values[k], lasts[k]);
  endtask

  // ---------------------------------------------------------------------------
  // Control commands
  // ---------------------------------------------------------------------------
  function bit drop_arg(int unsigned index, output bit drop);
    drop = 1'b0;
    if (tokens.size() <= index) return 1'b1;
    if (tokens[index] != "drop") begin
      syntax($sformatf("expected 'drop', found '%s'", tokens[index]));
      return 1'b0;
    end
    drop = 1'b1;
    return 1'b1;
  endfunction

  task automatic cmd_reset();
    longint unsigned cycles;
    bit              drop;
    if (!arity(1, 2) || !arg_dec(1, cycles) || !drop_arg(2, drop)) return;
    if (reset_pending) begin
      syntax("a scheduled reset has not ended");
      return;
    end
    sys.aresetn <= 1'b0;
    repeat (int'(cycles)) @(posedge sys.aclk);
    if (drop) drop_queues();
    sys.aresetn <= 1'b1;
    repeat (RELEASE_CYCLES) @(posedge sys.aclk);
  endtask

  // Reset in the background. aresetn falls at the falling clock edge after
  // DELAY rising edges, so it is asserted between two edges.
  task automatic cmd_reset_at();
    longint unsigned cycles;
    longint unsigned delay;
    bit              drop;
    if (!arity(2, 3) || !arg_dec(1, cycles) || !arg_dec(2, delay) || !drop_arg(3, drop)) return;
    if (cycles == 0) begin
      syntax("reset of zero cycles");
      return;
    end
    if (reset_pending) begin
      syntax("a scheduled reset has not ended");
      return;
    end
    reset_pending = 1'b1;
    fork
      begin
        repeat (int'(delay)) @(posedge sys.aclk);
        @(negedge sys.aclk);
        sys.aresetn <= 1'b0;
        repeat (int'(cycles)) @(posedge sys.aclk);
        if (drop) drop_queues();
        sys.aresetn <= 1'b1;
        repeat (RELEASE_CYCLES) @(posedge sys.aclk);
        reset_pending = 1'b0;
      end
    join_none
  endtask

  task automatic wait_background();
    wait (!reset_pending && !write_pending && !read_pending);
  endtask

  // Counters may show a word up to COUNTER_SETTLE cycles after it was taken
  task automatic cmd_wait_events();
    if (!arity(0, 0)) return;
    while (events.busy()) @(posedge sys.aclk);
    repeat (COUNTER_SETTLE) @(posedge sys.aclk);
  endtask

  task automatic cmd_wait();
    longint unsigned cycles;
    if (!arity(1, 1) || !arg_dec(1, cycles)) return;
    repeat (int'(cycles)) @(posedge sys.aclk);
  endtask

  // Pacing of the two input streams and the image stream from here on
  task automatic cmd_pace();
    longint unsigned gap;
    longint unsigned stall;
    if (!arity(2, 2) || !arg_dec(1, gap) || !arg_dec(2, stall)) return;
    if (gap > PACE_MAX || stall > PACE_MAX) begin
      syntax($sformatf("pace above %0d percent", PACE_MAX));
      return;
    end
    events.gap_pct = int'(gap);
    if (invsens != null) invsens.gap_pct = int'(gap);
    sink.stall_pct = int'(stall);
  endtask

  task automatic execute();
    case (tokens[0])
      "reset":       cmd_reset();
      "wr":          cmd_write(1'b0);
      "wr_err":      cmd_write(1'b1);
      "rd":          cmd_read();
      "rd_err":      cmd_read_error();
      "reset_at":    cmd_reset_at();
      "mem_wr": begin
        wait_burst();
        cmd_mem_write();
      end
      "mem_rd": begin
        wait_burst();
        cmd_mem_read();
      end
      "mem_wr_err": begin
        wait_burst();
        cmd_mem_write_error();
      end
      "mem_rd_err": begin
        wait_burst();
        cmd_mem_read_error();
      end
      "mem_mix": begin
        wait_burst();
        cmd_mem_mix();
      end
      "mem_rw":      cmd_mem_rw();
      "rw":          cmd_register_pair(1'b0);
      "rw_err":      cmd_register_pair(1'b1);
      "contended":   cmd_contended();
      "first_offer": cmd_first_offer();
      "bg_mem_wr":   cmd_background_burst(1'b1);
      "bg_mem_rd":   cmd_background_burst(1'b0);
      "wait_bg":     if (arity(0, 0)) wait_background();
      "events":      cmd_queue(events, 32, 1'b0);
      "invsens":     cmd_queue(invsens, 64, 1'b1);
      "expect":      cmd_expect();
      "wait_events": cmd_wait_events();
      "wait_out":    if (arity(0, 0)) while (sink.pending()) @(posedge sys.aclk);
      "wait_state":  cmd_wait_state();
      "wait":        cmd_wait();
      "pace":        cmd_pace();
      "counter":     cmd_counter();
      "deposit":     cmd_deposit();
      "irq":         cmd_irq();
      "end": begin
        if (arity(0, 0)) begin
          wait_background();
          ended = 1'b1;
        end
      end
      default:       syntax($sformatf("unknown command '%s'", tokens[0]));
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
    fork
      watch_resets();
    join_none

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
