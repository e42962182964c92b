// =============================================================================
// ao_axi_master.svh : AXI4 burst master with random gaps
// =============================================================================
class ao_axi_master;
  virtual ao_axi_if vif;
  ao_scoreboard     sb;
  int unsigned      gap_pct;
  int unsigned      stall_pct;

  // Address order seen by the monitor
  time              aw_time;
  time              ar_time;
  int unsigned      contended;
  bit               turn_known;
  bit               last_write;
  bit               last_contended;

  function new(virtual ao_axi_if vif);
    this.vif       = vif;
    gap_pct        = 25;
    stall_pct      = 25;
    aw_time        = 0;
    ar_time        = 0;
    contended      = 0;
    turn_known     = 1'b0;
    last_write     = 1'b0;
    last_contended = 1'b0;
  endfunction

  function void fail(string message);
    if (sb != null) sb.fail(message);
    else $error("%s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Order of waiting bursts
  // ---------------------------------------------------------------------------
  // A burst counts as contended when AW and AR were both valid in the cycle
  // its address was taken. The turn is checked only after a contended burst or
  // a reset, because the specification leaves open whether a lone burst moves
  // it.
  task automatic monitor();
    bit aw_fire;
    bit ar_fire;
    bit both;
    bit want_write;

    forever begin
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        turn_known = 1'b0;
        last_contended = 1'b0;
        continue;
      end

      aw_fire = vif.awvalid === 1'b1 && vif.awready === 1'b1;
      ar_fire = vif.arvalid === 1'b1 && vif.arready === 1'b1;
      both = vif.awvalid === 1'b1 && vif.arvalid === 1'b1;
      if (aw_fire && ar_fire) fail("AXI4 AW and AR taken in one cycle");
      if (aw_fire) aw_time = $time;
      if (ar_fire) ar_time = $time;

      if (aw_fire != ar_fire) begin
        if (both) begin
          contended++;
          if (!turn_known || last_contended) begin
            want_write = turn_known ? !last_write : 1'b1;
            if (aw_fire != want_write)
              fail($sformatf(
                   "AXI4 %s burst taken while both waited, expected the %s burst",
                   aw_fire ? "write" : "read",
                   want_write ? "write" : "read"
                   ));
            else if (sb != null) sb.pass();
          end
        end
        turn_known = 1'b1;
        last_write = aw_fire;
        last_contended = both;
      end
    end
  endtask

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.wlast   <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
  endfunction

  function int unsigned delay();
    return chance(gap_pct) ? $urandom_range(3, 1) : 0;
  endfunction

  // One write burst of LEN + 1 beats taken from BEATS starting at FIRST. With
  // HOLD above zero no W beat is offered until HOLD cycles after AW was taken.
  task automatic write_burst(input logic [3:0] id, input logic [23:0] addr, input logic [7:0] len,
                             input logic [2:0] size, input logic [1:0] burst,
                             ref logic [255:0] beats[$], input int unsigned first,
                             output logic [1:0] resp, output logic [3:0] bid, output bit aborted,
                             input int unsigned hold = 0);
    bit          aw_done;
    bit          w_hold;
    int unsigned aw_wait;
    int unsigned beat;
    int unsigned w_wait;

    aborted = 1'b0;
    resp    = 2'bxx;
    bid     = 'x;
    aw_done = 1'b0;
    w_hold  = 1'b0;
    beat    = 0;
    aw_wait = delay();
    w_wait  = hold;
    vif.awid    <= id;
    vif.awaddr  <= addr;
    vif.awlen   <= len;
    vif.awsize  <= size;
    vif.awburst <= burst;
    vif.wstrb   <= '1;

    while (!(aw_done && beat > 32'(len))) begin
      vif.awvalid <= !aw_done && aw_wait == 0;
      if (beat <= 32'(len) && (hold == 0 || (aw_done && w_wait == 0)) && (w_hold || !chance(
              gap_pct
          ))) begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= beats[first+beat];
        vif.wlast  <= beat == 32'(len);
        w_hold = 1'b1;
      end else begin
        vif.wvalid <= 1'b0;
      end
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        idle();
        aborted = 1'b1;
        return;
      end
      if (aw_done && w_wait > 0) w_wait--;
      if (vif.awvalid && vif.awready) aw_done = 1'b1;
      if (vif.wvalid && vif.wready) begin
        beat++;
        w_hold = 1'b0;
      end
      if (aw_wait > 0) aw_wait--;
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.wlast   <= 1'b0;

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
        bid  = vif.bid;
        break;
      end
    end
    vif.bready <= 1'b0;
  endtask

  // One read burst, every beat returned with its response, ID and RLAST.
  // An early RLAST ends the burst, so the caller sees fewer beats. With HOLD
  // above zero RREADY stays low for HOLD cycles after AR was taken.
  task automatic read_burst(
      input logic [3:0] id, input logic [23:0] addr, input logic [7:0] len, input logic [2:0] size,
      input logic [1:0] burst, ref logic [255:0] data[$], ref logic [1:0] resp[$],
      ref logic [3:0] rid[$], ref bit last[$], output bit aborted, input int unsigned hold = 0);
    int unsigned ar_wait;
    int unsigned beat;
    int unsigned r_wait;

    aborted = 1'b0;
    beat    = 0;
    data.delete();
    resp.delete();
    rid.delete();
    last.delete();
    ar_wait = delay();
    vif.arid    <= id;
    vif.araddr  <= addr;
    vif.arlen   <= len;
    vif.arsize  <= size;
    vif.arburst <= burst;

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
    r_wait = hold;

    while (beat <= 32'(len)) begin
      vif.rready <= r_wait == 0 && !chance(stall_pct);
      if (r_wait > 0) r_wait--;
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        idle();
        aborted = 1'b1;
        return;
      end
      if (vif.rvalid && vif.rready) begin
        data.push_back(vif.rdata);
        resp.push_back(vif.rresp);
        rid.push_back(vif.rid);
        last.push_back(vif.rlast);
        beat++;
        if (vif.rlast) break;
      end
    end
    vif.rready <= 1'b0;
  endtask
endclass
