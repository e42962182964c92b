// =============================================================================
// ao_sorter_driver.svh : one single stream with random gaps
// =============================================================================
class ao_sorter_driver;
  virtual ao_sorter_single_if vif;
  int unsigned                index;
  int unsigned                gap_pct;
  ao_single_t                 queue      [$];
  longint unsigned            taken;
  longint unsigned            feed_start;

  function new(virtual ao_sorter_single_if vif, int unsigned index);
    this.vif   = vif;
    this.index = index;
    gap_pct    = 20;
    taken      = 0;
    feed_start = 0;
  endfunction

  function void push(logic [63:0] word, bit nogap);
    ao_single_t single;
    single.word  = word;
    single.nogap = nogap;
    queue.push_back(single);
  endfunction

  // Words taken of the last feed, whose first word is number feed_start
  function void mark_feed();
    feed_start = taken + queue.size();
  endfunction

  function longint unsigned taken_of_feed();
    return taken < feed_start ? 0 : taken - feed_start;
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

  // The word on the bus stays there until it is taken. While aresetn is low
  // nothing is offered, and the script drops the queue before the release.
  task automatic run();
    vif.tvalid[index] <= 1'b0;
    vif.tdata[index]  <= '0;
    forever begin
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        vif.tvalid[index] <= 1'b0;
        continue;
      end

      if (vif.tvalid[index] && vif.tready[index]) begin
        void'(queue.pop_front());
        taken++;
      end else if (vif.tvalid[index]) begin
        continue;
      end

      if (queue.size() != 0 && (queue[0].nogap || !chance(gap_pct))) begin
        vif.tvalid[index] <= 1'b1;
        vif.tdata[index]  <= queue[0].word;
      end else begin
        vif.tvalid[index] <= 1'b0;
      end
    end
  endtask
endclass
