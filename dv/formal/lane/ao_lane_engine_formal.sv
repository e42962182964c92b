// =============================================================================
// ao_lane_engine_formal.sv : in-order service of one lane pass
// =============================================================================
module ao_lane_engine_formal #(
    parameter int NX       = 4,
    parameter int NY       = 4,
    parameter int NZ       = 2,
    parameter int BANKS    = 4,
    parameter int BANK_W   = $clog2(BANKS),
    parameter int BANK_AW  = $clog2(NX * NY * NZ / BANKS),
    parameter int LANES    = 2,
    parameter int BACKWARD = 0,
    parameter int BOUND    = 0,
    // Record width of the shared formats, checked below
    parameter int REC_W    = 317
) (
    input logic             clk,
    input logic             rst_n,
    input logic             start_request,
    input logic [REC_W-1:0] start_rec,
    input logic [      1:0] start_tag,
    input logic             tof_en,
    input logic [     24:0] tof_value,
    input logic [     24:0] tof_next,
    input logic [BANKS-1:0] bank_full,
    input logic [     24:0] inc_mant,
    input logic [      5:0] inc_shift
);

  `include "ao_defs.vh"

  localparam int SERVED_W = 3;

  // The stage lists below name every stepper and increment stage.
  if (REC_W != AO_REC_W || AO_STEP_LATENCY != 10 || AO_INC_LATENCY != 4) begin : g_format_check
    $error("harness record width or stage lists do not match ao_defs.vh");
  end

  // ---------------------------------------------------------------------------
  // Stepper and its step buffer
  // ---------------------------------------------------------------------------
  logic stp_ready;
  logic stp_issue;
  logic stp_busy;
  logic stp_go;
  logic [6:0] stp_tof_index;
  logic stp_out_valid;
  logic [AO_TAG_W-1:0] stp_out_tag;
  logic stp_out_last;
  logic [AO_PORTS-1:0] stp_out_mask;
  logic [AO_PORTS*BANK_W-1:0] stp_out_bank;
  logic [AO_PORTS*BANK_AW-1:0] stp_out_addr;
  logic [AO_PORTS*AO_WEIGHT_W-1:0] stp_out_weight;
  logic [AO_PORTS-1:0] push_valid;
  logic [AO_TAG_W-1:0] push_tag;
  logic done_valid;
  logic [AO_TAG_W-1:0] done_tag;
  logic done_last;
  logic engine_empty;

  // The lane has four slots, so at most four records are in service
  logic [SERVED_W-1:0] served_count;
  wire start = stp_ready && start_request && served_count < SERVED_W'(AO_SLOTS);

  ao_stepper #(
      .NX     (NX),
      .NY     (NY),
      .NZ     (NZ),
      .BANKS  (BANKS),
      .BANK_W (BANK_W),
      .BANK_AW(BANK_AW)
  ) u_stepper (
      .clk           (clk),
      .rst_n         (rst_n),
      .stp_start     (start),
      .stp_rec       (start_rec),
      .stp_tag       (start_tag),
      .stp_go        (stp_go),
      .stp_tof_en    (tof_en),
      .stp_ready     (stp_ready),
      .stp_issue     (stp_issue),
      .stp_busy      (stp_busy),
      .stp_tof_index (stp_tof_index),
      .stp_tof_value (tof_value),
      .stp_tof_next  (tof_next),
      .stp_out_valid (stp_out_valid),
      .stp_out_tag   (stp_out_tag),
      .stp_out_last  (stp_out_last),
      .stp_out_mask  (stp_out_mask),
      .stp_out_bank  (stp_out_bank),
      .stp_out_addr  (stp_out_addr),
      .stp_out_weight(stp_out_weight)
  );

  // Steps in flight, oldest first: buffer head, buffer, increment stages,
  // stepper stages
  localparam int DEPTH = (BACKWARD == 0) ? AO_FWD_STEP_DEPTH : AO_BWD_STEP_DEPTH;
  localparam int PIPE = (BACKWARD == 0) ? AO_STEP_LATENCY : AO_STEP_LATENCY + AO_INC_LATENCY;
  localparam int ITEMS = 1 + DEPTH + PIPE;

  logic [          ITEMS-1:0] item_valid;
  logic [       AO_TAG_W-1:0] item_tag     [ITEMS];
  logic [          ITEMS-1:0] item_last;
  logic [                5:0] buffer_count;
  logic [                4:0] buffer_read;
  logic [                4:0] buffer_write;
  logic [                4:0] credits_used;
  logic [                3:0] head_rem;
  logic [AO_PORTS*BANK_W-1:0] head_bank;

  if (BACKWARD == 0) begin : g_forward
    logic [     AO_PORTS*BANK_W-1:0] push_bank;
    logic [    AO_PORTS*BANK_AW-1:0] push_addr;
    logic [AO_PORTS*AO_WEIGHT_W-1:0] push_data;

    ao_lane_issue #(
        .BANKS  (BANKS),
        .BANK_W (BANK_W),
        .BANK_AW(BANK_AW),
        .DATA_W (AO_WEIGHT_W),
        .DEPTH  (DEPTH)
    ) u_issue (
        .clk           (clk),
        .rst_n         (rst_n),
        .iss_reserve   (stp_issue),
        .iss_room      (stp_go),
        .iss_in_valid  (stp_out_valid),
        .iss_in_tag    (stp_out_tag),
        .iss_in_last   (stp_out_last),
        .iss_in_mask   (stp_out_mask),
        .iss_in_bank   (stp_out_bank),
        .iss_in_addr   (stp_out_addr),
        .iss_in_data   (stp_out_weight),
        .iss_full      (bank_full),
        .iss_push_valid(push_valid),
        .iss_push_bank (push_bank),
        .iss_push_addr (push_addr),
        .iss_push_data (push_data),
        .iss_push_tag  (push_tag),
        .iss_done_valid(done_valid),
        .iss_done_tag  (done_tag),
        .iss_done_last (done_last),
        .iss_empty     (engine_empty)
    );

    always_comb begin
      item_valid[0] = u_issue.iss_head_valid;
      item_tag[0]   = u_issue.iss_head_tag;
      item_last[0]  = u_issue.iss_head_last;
      for (int e = 0; e < DEPTH; e++) begin
        automatic int slot = (int'(u_issue.u_fifo.fifo_read_ptr) + e) % DEPTH;
        item_valid[1+e] = 6'(e) < 6'(u_issue.u_fifo.fifo_count);
        item_tag[1+e]   = '0;
        item_last[1+e]  = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          if (k == slot) begin
            item_tag[1+e]  = u_issue.u_fifo.fifo_mem[k][1:0];
            item_last[1+e] = u_issue.u_fifo.fifo_mem[k][2];
          end
        end
      end
      buffer_count = 6'(u_issue.u_fifo.fifo_count);
      buffer_read  = 5'(u_issue.u_fifo.fifo_read_ptr);
      buffer_write = 5'(u_issue.u_fifo.fifo_write_ptr);
      credits_used = 5'(u_issue.iss_used);
      head_rem     = u_issue.iss_head_rem;
      head_bank    = u_issue.iss_head_bank;
    end
  end else begin : g_backward
    logic [            AO_PORTS*BANK_W-1:0] push_bank;
    logic [AO_PORTS*(BANK_AW+AO_ACC_W)-1:0] push_entry;

    ao_lane_inc #(
        .BANKS  (BANKS),
        .BANK_W (BANK_W),
        .BANK_AW(BANK_AW),
        .DEPTH  (DEPTH)
    ) u_inc (
        .clk           (clk),
        .rst_n         (rst_n),
        .inc_reserve   (stp_issue),
        .inc_room      (stp_go),
        .inc_in_valid  (stp_out_valid),
        .inc_in_tag    (stp_out_tag),
        .inc_in_last   (stp_out_last),
        .inc_in_mask   (stp_out_mask),
        .inc_in_bank   (stp_out_bank),
        .inc_in_addr   (stp_out_addr),
        .inc_in_weight (stp_out_weight),
        .inc_mant      (inc_mant),
        .inc_shift     (inc_shift),
        .inc_full      (bank_full),
        .inc_push_valid(push_valid),
        .inc_push_bank (push_bank),
        .inc_push_entry(push_entry),
        .inc_done_valid(done_valid),
        .inc_done_tag  (done_tag),
        .inc_done_last (done_last),
        .inc_empty     (engine_empty)
    );

    // Accumulator pushes carry no tag
    assign push_tag = u_inc.u_issue.iss_push_tag;

    always_comb begin
      item_valid[0] = u_inc.u_issue.iss_head_valid;
      item_tag[0]   = u_inc.u_issue.iss_head_tag;
      item_last[0]  = u_inc.u_issue.iss_head_last;
      for (int e = 0; e < DEPTH; e++) begin
        automatic int slot = (int'(u_inc.u_issue.u_fifo.fifo_read_ptr) + e) % DEPTH;
        item_valid[1+e] = 6'(e) < 6'(u_inc.u_issue.u_fifo.fifo_count);
        item_tag[1+e]   = '0;
        item_last[1+e]  = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          if (k == slot) begin
            item_tag[1+e]  = u_inc.u_issue.u_fifo.fifo_mem[k][1:0];
            item_last[1+e] = u_inc.u_issue.u_fifo.fifo_mem[k][2];
          end
        end
      end
      item_valid[1+DEPTH] = u_inc.valid_b3;
      item_tag[1+DEPTH]   = u_inc.tag_b3;
      item_last[1+DEPTH]  = u_inc.last_b3;
      item_valid[2+DEPTH] = u_inc.valid_b2;
      item_tag[2+DEPTH]   = u_inc.tag_b2;
      item_last[2+DEPTH]  = u_inc.last_b2;
      item_valid[3+DEPTH] = u_inc.valid_b1;
      item_tag[3+DEPTH]   = u_inc.tag_b1;
      item_last[3+DEPTH]  = u_inc.last_b1;
      item_valid[4+DEPTH] = u_inc.valid_b0;
      item_tag[4+DEPTH]   = u_inc.tag_b0;
      item_last[4+DEPTH]  = u_inc.last_b0;
      buffer_count        = 6'(u_inc.u_issue.u_fifo.fifo_count);
      buffer_read         = 5'(u_inc.u_issue.u_fifo.fifo_read_ptr);
      buffer_write        = 5'(u_inc.u_issue.u_fifo.fifo_write_ptr);
      credits_used        = 5'(u_inc.u_issue.iss_used);
      head_rem            = u_inc.u_issue.iss_head_rem;
      head_bank           = u_inc.u_issue.iss_head_bank;
    end
  end

  // Stepper stages, oldest first
  always_comb begin
    item_valid[ITEMS-10] = u_stepper.valid_s10;
    item_tag[ITEMS-10]   = u_stepper.tag_s10;
    item_last[ITEMS-10]  = u_stepper.last_s10;
    item_valid[ITEMS-9] = u_stepper.valid_s9;
    item_tag[ITEMS-9]   = u_stepper.tag_s9;
    item_last[ITEMS-9]  = u_stepper.last_s9;
    item_valid[ITEMS-8] = u_stepper.valid_s8;
    item_tag[ITEMS-8]   = u_stepper.tag_s8;
    item_last[ITEMS-8]  = u_stepper.last_s8;
    item_valid[ITEMS-7] = u_stepper.valid_s7;
    item_tag[ITEMS-7]   = u_stepper.tag_s7;
    item_last[ITEMS-7]  = u_stepper.last_s7;
    item_valid[ITEMS-6] = u_stepper.valid_s6;
    item_tag[ITEMS-6]   = u_stepper.tag_s6;
    item_last[ITEMS-6]  = u_stepper.last_s6;
    item_valid[ITEMS-5] = u_stepper.valid_s5;
    item_tag[ITEMS-5]   = u_stepper.tag_s5;
    item_last[ITEMS-5]  = u_stepper.last_s5;
    item_valid[ITEMS-4] = u_stepper.valid_s4;
    item_tag[ITEMS-4]   = u_stepper.tag_s4;
    item_last[ITEMS-4]  = u_stepper.last_s4;
    item_valid[ITEMS-3] = u_stepper.valid_s3;
    item_tag[ITEMS-3]   = u_stepper.tag_s3;
    item_last[ITEMS-3]  = u_stepper.last_s3;
    item_valid[ITEMS-2] = u_stepper.valid_s2;
    item_tag[ITEMS-2]   = u_stepper.tag_s2;
    item_last[ITEMS-2]  = u_stepper.last_s2;
    item_valid[ITEMS-1] = u_stepper.valid_s1;
    item_tag[ITEMS-1]   = u_stepper.tag_s1;
    item_last[ITEMS-1]  = u_stepper.last_s1;
  end

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (start) assume (start_rec[AO_REC_STEPS_LSB+:AO_PLANE_W] != '0);
  end

  wire                 checking = started && rst_n;

  // ---------------------------------------------------------------------------
  // Records in service, oldest first
  // ---------------------------------------------------------------------------
  logic [AO_TAG_W-1:0] served                           [AO_SLOTS];
  wire                 finish = done_valid && done_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) served_count <= '0;
    else served_count <= served_count + SERVED_W'(start) - SERVED_W'(finish && served_count != '0);
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e + 1 < AO_SLOTS; e++) begin
      if (finish) served[e] <= served[e+1];
    end
    if (start) served[SERVED_W'(served_count)-SERVED_W'(finish)] <= start_tag;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Pushes and done flags belong to the oldest record in service, and a
  // record leaves service with its last done flag.
  always_comb begin
    if (checking) begin
      if (push_valid != '0) assert (served_count != '0 && push_tag == served[0]);
      if (done_valid) assert (served_count != '0 && done_tag == served[0]);
      assert ((engine_empty && !stp_busy) == (served_count == '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Service invariants, which let induction close
  // ---------------------------------------------------------------------------
  // Walking the steps from oldest to youngest, each step belongs to the record
  // in service after as many last steps as came before it, and the stepper
  // holds the youngest record. Every step in flight holds one buffer credit.
  logic                order_ok;
  logic [SERVED_W-1:0] order_records;
  logic [         4:0] pipe_steps;

  always_comb begin
    order_ok      = 1'b1;
    order_records = '0;
    pipe_steps    = '0;
    for (int e = 0; e < ITEMS; e++) begin
      if (item_valid[e]) begin
        for (int r = 0; r < AO_SLOTS; r++) begin
          if (order_records == SERVED_W'(r) && item_tag[e] != served[r]) order_ok = 1'b0;
        end
        if (order_records >= served_count) order_ok = 1'b0;
        if (item_last[e]) order_records = order_records + 1'b1;
        if (e > DEPTH) pipe_steps = pipe_steps + 1'b1;
      end
    end
    if (u_stepper.stp_active) begin
      for (int r = 0; r < AO_SLOTS; r++) begin
        if (order_records == SERVED_W'(r) && u_stepper.stp_tag_q != served[r]) order_ok = 1'b0;
      end
      if (order_records >= served_count) order_ok = 1'b0;
      order_records = order_records + 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      assert (order_ok);
      assert (order_records == served_count);
      assert (served_count <= SERVED_W'(AO_SLOTS));
      assert (!u_stepper.stp_active || u_stepper.stp_left != '0);
      assert (buffer_count <= 6'(DEPTH));
      assert (int'(buffer_read) < DEPTH && int'(buffer_write) < DEPTH);
      assert ((int'(buffer_read) + int'(buffer_count)) % DEPTH == int'(buffer_write));
      assert (credits_used == pipe_steps + buffer_count);
      assert (credits_used <= 5'(DEPTH));
      for (int e = 1; e <= DEPTH; e++) begin
        assert (item_valid[e] == (6'(e - 1) < buffer_count));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Service time bound
  // ---------------------------------------------------------------------------
  // With BOUND set, a bank full flag stays high for at most HEAD_WAIT cycles in
  // a row, which the arbiter proof gives, and a record has at most one step per
  // plane of its axis. The oldest record in service then ends within END_BOUND
  // cycles of becoming the oldest, and the stepper is ready whenever no record
  // is in service.
  localparam int CLASS_BANKS = BANKS / AO_PORTS;
  localparam int HEAD_WAIT = LANES + CLASS_BANKS - 1
      + (CLASS_BANKS - 1) * (LANES - 1) * (LANES + 2) / 2;
  localparam int STEPS_MAX = (NX > NY) ? ((NX > NZ) ? NX : NZ) : ((NY > NZ) ? NY : NZ);
  localparam int STEP_TIME = AO_PORTS * (HEAD_WAIT + 1);
  localparam int END_BOUND = PIPE + 2 + STEPS_MAX * (STEP_TIME + 1);
  localparam int AGE_W = $clog2(END_BOUND + 2);

  if (BOUND != 0) begin : g_bound
    logic [AGE_W-1:0] full_run[BANKS];
    logic [AGE_W-1:0] oldest_age;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int b = 0; b < BANKS; b++) full_run[b] <= '0;
        oldest_age <= '0;
      end else begin
        for (int b = 0; b < BANKS; b++) begin
          full_run[b] <= bank_full[b] ? full_run[b] + 1'b1 : '0;
        end
        oldest_age <= (served_count == '0 || finish) ? '0 : oldest_age + 1'b1;
      end
    end

    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_full[b]) assume (full_run[b] < AGE_W'(HEAD_WAIT));
      end
      if (start) assume (start_rec[AO_REC_STEPS_LSB+:AO_PLANE_W] <= AO_PLANE_W'(STEPS_MAX));
    end

    // Remaining time of the oldest record: the cycles until its last step
    // reaches the step buffer, plus STEP_TIME for each of its steps behind
    // the head step and what the head step still needs. An empty head costs
    // one cycle to load. The first pending corner of the head waits only for
    // its bank's full flag.
    localparam int LEFT_W = 16;

    logic [LEFT_W-1:0] arrive_left;
    logic [LEFT_W-1:0] steps_left;
    logic [LEFT_W-1:0] head_left;
    logic [LEFT_W-1:0] time_left;
    logic [LEFT_W-1:0] region_steps [AO_SLOTS];
    logic [       2:0] region;
    logic [       2:0] first_corner;
    logic [BANK_W-1:0] first_bank;

    always_comb begin
      arrive_left = '0;
      steps_left  = '0;
      region      = '0;
      for (int r = 0; r < AO_SLOTS; r++) region_steps[r] = '0;
      for (int e = 0; e < ITEMS; e++) begin
        if (item_valid[e]) begin
          for (int r = 0; r < AO_SLOTS; r++) begin
            if (region == 3'(r)) region_steps[r] = region_steps[r] + 1'b1;
          end
          if (region == '0 && e > 0) steps_left = steps_left + 1'b1;
          if (region == '0 && item_last[e] && e > DEPTH) arrive_left = LEFT_W'(e - DEPTH);
          if (item_last[e]) region = region + 1'b1;
        end
      end
      if (u_stepper.stp_active) begin
        for (int r = 0; r < AO_SLOTS; r++) begin
          if (region == 3'(r)) region_steps[r] = region_steps[r] + LEFT_W'(u_stepper.stp_left);
        end
        if (region == '0) begin
          steps_left  = steps_left + LEFT_W'(u_stepper.stp_left);
          arrive_left = LEFT_W'(u_stepper.stp_left) + LEFT_W'(PIPE);
        end
      end

      first_corner = 3'(AO_PORTS);
      for (int c = AO_PORTS - 1; c >= 0; c--) begin
        if (head_rem[c]) first_corner = 3'(c);
      end
      first_bank = '0;
      for (int c = 0; c < AO_PORTS; c++) begin
        if (first_corner == 3'(c)) first_bank = head_bank[c*BANK_W+:BANK_W];
      end
      if (!item_valid[0]) begin
        head_left = (steps_left != '0) ? LEFT_W'(1) : '0;
      end else if (head_rem == '0) begin
        head_left = LEFT_W'(1);
      end else begin
        head_left = LEFT_W'($countones(head_rem) - 1) * LEFT_W'(HEAD_WAIT + 1) +
            (bank_full[first_bank] ? LEFT_W'(HEAD_WAIT + 1) - LEFT_W'(full_run[first_bank]) :
             LEFT_W'(1));
      end
      time_left = LEFT_W'(oldest_age) + arrive_left + head_left + steps_left * LEFT_W'(STEP_TIME);
    end

    always_comb begin
      if (checking) begin
        if (served_count == '0) assert (stp_ready);
        assert (oldest_age < AGE_W'(END_BOUND));
        if (served_count != '0) assert (time_left <= LEFT_W'(END_BOUND - 1));
        for (int r = 0; r < AO_SLOTS; r++) assert (region_steps[r] <= LEFT_W'(STEPS_MAX));
        if (u_stepper.stp_active) assert (u_stepper.stp_left <= AO_PLANE_W'(STEPS_MAX));
        assert (STEPS_MAX < DEPTH);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      cover (finish && served_count == SERVED_W'(2));
      cover (push_valid != '0 && served_count == SERVED_W'(2));
    end
  end

endmodule
