// =============================================================================
// ao_stream_sink.svh : image stream sink and beat comparison
// =============================================================================
class ao_stream_sink;
  virtual ao_stream_if vif;
  ao_scoreboard        sb;
  int unsigned         stall_pct;
  int unsigned         nx;
  int unsigned         ny;
  ao_beat_t            expected    [$];
  int unsigned         received;
  int unsigned         frame;
  int unsigned         frame_beat;
  int unsigned         mismatches;
  int unsigned         voxel_limit;
  int unsigned         beat_limit;

  function new(virtual ao_stream_if vif, ao_scoreboard sb, int unsigned nx, int unsigned ny);
    this.vif = vif;
    this.sb = sb;
    this.nx = nx;
    this.ny = ny;
    stall_pct = 25;
    received = 0;
    frame = 0;
    frame_beat = 0;
    mismatches = 0;
    voxel_limit = 4;
    beat_limit = 8;
  endfunction

  function void push(logic [255:0] data, logic last);
    ao_beat_t beat;
    beat.data = data;
    beat.last = last;
    expected.push_back(beat);
  endfunction

  function bit pending();
    return expected.size() != 0;
  endfunction

  function void clear();
    expected.delete();
    frame_beat = 0;
  endfunction

  function string voxel_name(int unsigned voxel);
    int unsigned x;
    int unsigned y;
    int unsigned z;
    x = voxel % nx;
    y = (voxel / nx) % ny;
    z = voxel / (nx * ny);
    return $sformatf("voxel %0d (%0d,%0d,%0d)", voxel, x, y, z);
  endfunction

  function void compare(logic [255:0] data, logic last);
    ao_beat_t    want;
    int unsigned shown;
    string       message;

    if (expected.size() == 0) begin
      sb.fail($sformatf(
              "image beat %0d (frame %0d beat %0d) not expected: %h last %0b",
              received,
              frame,
              frame_beat,
              data,
              last
              ));
      return;
    end
    want = expected.pop_front();
    if (data === want.data && last === want.last) begin
      sb.pass();
      return;
    end

    mismatches++;
    if (mismatches > beat_limit) begin
      sb.fail("image beat mismatch");
      return;
    end
    message =
        $sformatf("image beat %0d (frame %0d beat %0d) differs:", received, frame, frame_beat);
    if (last !== want.last)
      message = {message, $sformatf(" tlast %0b expected %0b", last, want.last)};
    shown = 0;
    for (int j = 0; j < 16; j++) begin
      if (data[16*j+:16] !== want.data[16*j+:16]) begin
        if (shown < voxel_limit)
          message = {
            message,
            $sformatf(
                "\n    %s got %04h expected %04h",
                voxel_name(
                    16 * frame_beat + j
                ),
                data[16*j+:16],
                want.data[16*j+:16]
            )
          };
        shown++;
      end
    end
    if (shown > voxel_limit) message = {message, $sformatf("\n    %0d voxels differ", shown)};
    sb.fail(message);
  endfunction

  task automatic run();
    vif.tready <= 1'b0;
    forever begin
      vif.tready <= !chance(stall_pct);
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        frame_beat = 0;
        continue;
      end
      if (vif.tvalid && vif.tready) begin
        compare(vif.tdata, vif.tlast);
        received++;
        if (vif.tlast) begin
          frame++;
          frame_beat = 0;
        end else begin
          frame_beat++;
        end
      end
    end
  endtask
endclass
