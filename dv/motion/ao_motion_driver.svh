// =============================================================================
// ao_motion_driver.svh : input stream replay with random gaps
// =============================================================================
class ao_motion_driver;
  virtual ao_stream_if         vif;
  virtual ao_sys_if            sys;
  string                       name;
  int unsigned                 gap_pct;
  ao_word_t                    queue       [$];
  longint unsigned             taken;

  // Cycles of transfers, kept while the latency check asks for them
  bit                          stamping;
  longint unsigned             stamps      [$];

  // Consecutive cycles with a word offered and tready low
  longint unsigned             held_cycles;

  function new(string name, virtual ao_stream_if vif, virtual ao_sys_if sys);
    this.name   = name;
    this.vif    = vif;
    this.sys    = sys;
    gap_pct     = 20;
    taken       = 0;
    stamping    = 1'b0;
    held_cycles = 0;
  endfunction

  function void push(logic [255:0] data, bit nogap);
    ao_word_t word;
    word.data  = data;
    word.nogap = nogap;
    queue.push_back(word);
  endfunction

  function bit busy();
    return queue.size() != 0;
  endfunction

  function int unsigned clear();
    int unsigned left;
    left = queue.size();
    queue.delete();
    return left;
  endfunction

  // The word on the bus stays there until it is taken. tvalid falls as soon
  // as aresetn does, and nothing is offered while it is low; the script drops
  // the queue before the release.
  task automatic run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tlast  <= 1'b0;
    forever begin
      @(posedge vif.aclk or negedge vif.aresetn);
      if (!vif.aresetn) begin
        vif.tvalid <= 1'b0;
        held_cycles = 0;
        continue;
      end

      if (vif.tvalid && vif.tready) begin
        void'(queue.pop_front());
        taken++;
        held_cycles = 0;
        if (stamping) stamps.push_back(sys.cycle);
      end else if (vif.tvalid) begin
        held_cycles++;
        continue;
      end

      if (queue.size() != 0 && (queue[0].nogap || !chance(gap_pct))) begin
        vif.tvalid <= 1'b1;
        vif.tdata  <= queue[0].data;
      end else begin
        vif.tvalid <= 1'b0;
      end
    end
  endtask
endclass
