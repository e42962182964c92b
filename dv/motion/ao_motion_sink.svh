// =============================================================================
// ao_motion_sink.svh : output stream sink and word comparison
// =============================================================================
class ao_motion_sink;
  virtual ao_stream_if                 vif;
  virtual ao_sys_if                    sys;
  ao_scoreboard                        sb;
  int unsigned                         stall_pct;
  logic                        [127:0] expected       [$];
  longint unsigned                     received;
  longint unsigned                     listed;
  int unsigned                         mismatches;
  int unsigned                         mismatch_limit;
  logic                        [  7:0] seq;

  // Cycles in which a new word first showed tvalid, kept for the latency check
  bit                                  stamping;
  longint unsigned                     stamps         [$];
  bit                                  showing;

  function new(virtual ao_stream_if vif, virtual ao_sys_if sys, ao_scoreboard sb);
    this.vif       = vif;
    this.sys       = sys;
    this.sb        = sb;
    stall_pct      = 20;
    received       = 0;
    listed         = 0;
    mismatches     = 0;
    mismatch_limit = 8;
    seq            = '0;
    stamping       = 1'b0;
    showing        = 1'b0;
  endfunction

  function void push(logic [127:0] word);
    expected.push_back(word);
    listed++;
  endfunction

  function bit pending();
    return expected.size() != 0;
  endfunction

  // Words compared so far were checked in order, so what was received is a
  // prefix of the list; the rest of the list is dropped.
  function int unsigned drop();
    int unsigned left;
    left = expected.size();
    expected.delete();
    return left;
  endfunction

  static function string describe(logic [127:0] word);
    if (word[127:126] == 2'b01)
      return $sformatf("mark code %0d time %012h seq %02h", word[125:122], word[63:16], word[15:8]);
    return $sformatf(
        "event A %0d/%0d B %0d/%0d tof %0d seq %02h",
        word[125:119],
        word[118:109],
        word[108:102],
        word[101:92],
        $signed(
            word[91:82]
        ),
        word[15:8]
    );
  endfunction

  // Checks of the specification that hold for every word, whatever the list
  function void check_word(logic [127:0] word);
    sb.check(crc8_event(word) === word[7:0], $sformatf(
             "output word %0d has CRC %02h, expected %02h", received, word[7:0], crc8_event(word)));
    sb.check(word[15:8] === seq, $sformatf(
             "output word %0d has sequence count %02h, expected %02h", received, word[15:8], seq));
    seq = word[15:8] + 8'd1;
  endfunction

  function void compare(logic [127:0] word);
    logic [127:0] want;

    check_word(word);
    if (expected.size() == 0) begin
      sb.fail($sformatf("output word %0d not expected: %032h (%s)", received, word, describe(word)
              ));
      return;
    end
    want = expected.pop_front();
    if (word === want) begin
      sb.pass();
      return;
    end
    mismatches++;
    if (mismatches > mismatch_limit) begin
      sb.fail($sformatf("output word %0d differs", received));
      return;
    end
    sb.fail($sformatf(
            "output word %0d differs\n    got      %032h (%s)\n    expected %032h (%s)",
            received,
            word,
            describe(
                word
            ),
            want,
            describe(
                want
            )
            ));
  endfunction

  task automatic run();
    vif.tready <= 1'b0;
    forever begin
      vif.tready <= stall_pct >= 100 ? 1'b0 : !chance(stall_pct);
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        seq     = '0;
        showing = 1'b0;
        continue;
      end
      if (vif.tvalid && !showing && stamping) stamps.push_back(sys.cycle);
      showing = vif.tvalid && !vif.tready;
      if (vif.tvalid && vif.tready) begin
        compare(vif.tdata[127:0]);
        received++;
      end
    end
  endtask
endclass
