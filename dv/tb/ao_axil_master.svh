// =============================================================================
// ao_axil_master.svh : AXI4-Lite master with random delays
// =============================================================================
class ao_axil_master;
  virtual ao_axil_if vif;
  int unsigned       gap_pct;
  int unsigned       stall_pct;

  // Handshake times of the last write and read. The write time is the
  // later of its AW and W handshakes.
  time               aw_time;
  time               w_time;
  time               write_time;
  time               ar_time;

  function new(virtual ao_axil_if vif);
    this.vif   = vif;
    gap_pct    = 25;
    stall_pct  = 25;
    aw_time    = 0;
    w_time     = 0;
    write_time = 0;
    ar_time    = 0;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
  endfunction

  function int unsigned delay();
    return chance(gap_pct) ? $urandom_range(3, 1) : 0;
  endfunction

  // Write with AW and W offered independently. It can run beside a read.
  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp, output bit aborted);
    bit          aw_done;
    bit          w_done;
    int unsigned aw_wait;
    int unsigned w_wait;

    aborted = 1'b0;
    resp    = 2'bxx;
    aw_done = 1'b0;
    w_done  = 1'b0;
    aw_wait = delay();
    w_wait  = delay();
    vif.awaddr <= addr;
    vif.wdata  <= data;
    vif.wstrb  <= strb;

    while (!(aw_done && w_done)) begin
      vif.awvalid <= !aw_done && aw_wait == 0;
      vif.wvalid  <= !w_done && w_wait == 0;
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        idle();
        aborted = 1'b1;
        return;
      end
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        aw_time = $time;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        w_time = $time;
      end
      if (aw_done && w_done) write_time = $time;
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;

    forever begin
      vif.bready <= !chance(stall_pct);
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        idle();
        aborted = 1'b1;
        return;
      end
      if (vif.bvalid && vif.bready) begin
        resp = vif.bresp;
        break;
      end
    end
    vif.bready <= 1'b0;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      output bit aborted);
    int unsigned ar_wait;

    aborted = 1'b0;
    data    = 'x;
    resp    = 2'bxx;
    ar_wait = delay();
    vif.araddr <= addr;

    forever begin
      vif.arvalid <= ar_wait == 0;
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        idle();
        aborted = 1'b1;
        return;
      end
      if (vif.arvalid && vif.arready) break;
      if (ar_wait > 0) ar_wait--;
    end
    vif.arvalid <= 1'b0;
    ar_time = $time;

    forever begin
      vif.rready <= !chance(stall_pct);
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        idle();
        aborted = 1'b1;
        return;
      end
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        resp = vif.rresp;
        break;
      end
    end
    vif.rready <= 1'b0;
  endtask
endclass
