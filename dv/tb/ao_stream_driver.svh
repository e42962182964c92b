// =============================================================================
// ao_stream_driver.svh : background stream source with random gaps
// =============================================================================
class ao_stream_driver;
  virtual ao_stream_if vif;
  string               name;
  int unsigned         gap_pct;
  ao_beat_t            queue   [$];
  int unsigned         sent;
  int unsigned         dropped;

  function new(string name, virtual ao_stream_if vif);
    this.name = name;
    this.vif = vif;
    gap_pct = 25;
    sent = 0;
    dropped = 0;
  endfunction

  function void push(logic [255:0] data, logic last);
    ao_beat_t beat;
    beat.data = data;
    beat.last = last;
    queue.push_back(beat);
  endfunction

  function bit busy();
    return queue.size() != 0;
  endfunction

  function void clear();
    queue.delete();
  endfunction

  // A beat on the bus when reset is asserted is lost with the transfer
  task automatic run();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    forever begin
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        if (vif.tvalid && queue.size() != 0) begin
          void'(queue.pop_front());
          dropped++;
        end
        vif.tvalid <= 1'b0;
        continue;
      end

      if (vif.tvalid && vif.tready) begin
        void'(queue.pop_front());
        sent++;
      end else if (vif.tvalid) begin
        continue;
      end

      if (queue.size() != 0 && !chance(gap_pct)) begin
        vif.tvalid <= 1'b1;
        vif.tdata  <= queue[0].data;
        vif.tlast  <= queue[0].last;
      end else begin
        vif.tvalid <= 1'b0;
      end
    end
  endtask
endclass
