// =============================================================================
// ao_sorter_input_formal.sv : input screen count and delivery proof
// =============================================================================
module ao_sorter_input_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tvalid,
    input logic        cfg_run,
    input logic        cfg_flush,
    input logic [ 7:0] cfg_ring_count,
    input logic [10:0] cfg_crystals,
    input logic [ 9:0] cfg_e_low,
    input logic [ 9:0] cfg_e_high,
    input logic [25:0] cfg_jump_max,
    input logic [ 7:0] cfg_resync_length,
    input logic [23:0] cfg_timeout,
    input logic        in_ready,
    input logic        mg_wait,
    input logic        track_pick
);

  `include "ao_sorter_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int TIME_W = AO_SO_TIME_W;
  localparam int COUNT_W = AO_CI_SCREEN_COUNT;
  localparam int CLASSES = AO_CI_ENERGY + 1;
  localparam int PLACE_W = 4;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic               s_axis_tready;
  logic               in_valid;
  logic [AO_EL_W-1:0] in_elem;
  logic               in_quiet;
  logic [COUNT_W-1:0] in_count;
  logic               in_idle;

  ao_sorter_input u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .cfg_run          (cfg_run),
      .cfg_flush        (cfg_flush),
      .cfg_ring_count   (cfg_ring_count),
      .cfg_crystals     (cfg_crystals),
      .cfg_e_low        (cfg_e_low),
      .cfg_e_high       (cfg_e_high),
      .cfg_jump_max     (cfg_jump_max),
      .cfg_resync_length(cfg_resync_length),
      .cfg_timeout      (cfg_timeout),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_elem          (in_elem),
      .in_quiet         (in_quiet),
      .mg_wait          (mg_wait),
      .in_count         (in_count),
      .in_idle          (in_idle)
  );

  wire [2:0] out_count = u_dut.in_out_count;
  wire [1:0] out_rd_ptr = u_dut.in_out_rd_ptr;
  wire [1:0] out_wr_ptr = u_dut.in_out_wr_ptr;
  wire valid_s1 = u_dut.in_valid_s1;
  wire valid_s2 = u_dut.in_valid_s2;
  wire push = u_dut.in_push;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  `include "ao_formal_start.svh"

  logic released = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released <= 1'b0;
    else released <= 1'b1;
  end

  wire take = s_axis_tvalid && s_axis_tready;
  wire deliver = in_valid && in_ready;
  wire [CLASSES-1:0] word_class = in_count[CLASSES-1:0];

  // ---------------------------------------------------------------------------
  // No word is taken in reset or in the release cycle, nor while RUN is zero
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!rst_n || !released) assert (!s_axis_tready);
    if (s_axis_tready) assert (cfg_run);
  end

  // ---------------------------------------------------------------------------
  // Every word taken is counted once, three cycles later
  // ---------------------------------------------------------------------------
  logic [2:0] take_line;
  logic push_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_line <= 1'b0;
    else push_line <= push;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_line <= '0;
    else take_line <= {take_line[1:0], take};
  end

  always_comb begin
    if (checking) begin
      if (take_line[2])
        assert ((word_class != '0) && ((word_class & (word_class - 1'b1)) == '0));
        else assert (word_class == '0);
      if (in_count[AO_CI_RESYNCS]) assert (in_count[AO_CI_ORDER]);
      assert ((word_class[AO_CI_SINGLES] || word_class[AO_CI_TIME_WORDS]) == push_line);
      assert (valid_s1 == take_line[0]);
      assert (valid_s2 == take_line[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Words that pass are delivered in order with their own fields
  // ---------------------------------------------------------------------------
  // The solver picks one word at its take. It is followed to its class; if it
  // passes it must be delivered in its place, and if not it must never be.
  logic [PLACE_W-1:0] passed;
  logic [PLACE_W-1:0] delivered;
  logic tracked;
  logic tracked_passed;
  logic [1:0] tracked_age;
  logic [63:0] tracked_word;
  logic [PLACE_W-1:0] tracked_place;

  wire tracked_counted = tracked && !tracked_passed && (tracked_age == 2'd3);
  wire passes_now = word_class[AO_CI_SINGLES] || word_class[AO_CI_TIME_WORDS];
  wire tracked_single = tracked_word[AO_SW_KIND_MSB:AO_SW_KIND_LSB] == AO_SW_KIND_SINGLE;
  wire [AO_EL_W-1:0] tracked_elem = tracked_single ?
      {AO_EL_KIND_SINGLE, tracked_word[AO_SW_RING_MSB:AO_SW_TIME_LSB]} :
      {AO_EL_KIND_TIME, {(AO_MEMBER_W - TIME_W) {1'b0}},
       tracked_word[AO_SW_TIME_MSB:AO_SW_TIME_LSB]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed         <= '0;
      delivered      <= '0;
      tracked        <= 1'b0;
      tracked_passed <= 1'b0;
      tracked_age    <= '0;
      tracked_word   <= '0;
      tracked_place  <= '0;
    end else begin
      passed    <= passed + PLACE_W'(push);
      delivered <= delivered + PLACE_W'(deliver);
      if (!tracked && track_pick && take) begin
        tracked      <= 1'b1;
        tracked_age  <= 2'd1;
        tracked_word <= s_axis_tdata;
      end
      if (tracked && !tracked_passed && tracked_age != 2'd3) tracked_age <= tracked_age + 1'b1;
      if (tracked && !tracked_passed && tracked_age == 2'd2 && push) begin
        tracked_passed <= 1'b1;
        tracked_place  <= passed;
      end
      if (tracked_counted) tracked <= 1'b0;
      if (tracked_passed && deliver && (delivered == tracked_place)) begin
        tracked        <= 1'b0;
        tracked_passed <= 1'b0;
      end
    end
  end

  always_comb begin
    if (checking) begin
      // The class three cycles after the take says whether it passed
      if (tracked && !tracked_passed && tracked_age == 2'd3) assert (!passes_now);
      if (tracked_passed && deliver && (delivered == tracked_place))
        assert (in_elem == tracked_elem);
      if (tracked_passed) assert ((tracked_place - delivered) < (passed - delivered));
      if (tracked_passed && (tracked_place == delivered)) assert (in_elem == tracked_elem);
      // Buffer occupancy and pointers
      assert (out_count <= 3'd4);
      assert (PLACE_W'(out_count) == passed - delivered);
      assert (out_wr_ptr - out_rd_ptr == out_count[1:0]);
      assert (in_valid == (out_count != 0));
      assert (3'(out_count) + 3'(valid_s1) + 3'(valid_s2) <= 3'd4);
      if (push) assert ((out_count < 3'd4) || deliver);
      assert (in_idle == (!valid_s1 && !valid_s2 && out_count == 0 && in_count == '0));
      if (tracked && !tracked_passed) assert (tracked_age != 2'd0);
      if (tracked_passed) assert (tracked && tracked_age == 2'd3);
      if (tracked && !tracked_passed && tracked_age == 2'd1) assert (valid_s1);
      if (tracked && !tracked_passed && tracked_age == 2'd2) assert (valid_s2);
      if (tracked && !tracked_passed && tracked_age == 2'd1)
        assert (u_dut.in_word_s1 == tracked_word);
      if (tracked && !tracked_passed && tracked_age == 2'd2)
        assert (u_dut.in_elem_s2 == tracked_elem);
    end
  end

  // Induction: the tracked word in the buffer
  wire [AO_EL_W-1:0] buffer_entry[4];
  assign buffer_entry[0] = u_dut.in_out_mem[0];
  assign buffer_entry[1] = u_dut.in_out_mem[1];
  assign buffer_entry[2] = u_dut.in_out_mem[2];
  assign buffer_entry[3] = u_dut.in_out_mem[3];

  always_comb begin
    if (checking && tracked_passed)
      assert (buffer_entry[2'(out_rd_ptr+2'(tracked_place-delivered))] == tracked_elem);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checking) begin
      cover (tracked_passed && deliver && (delivered == tracked_place) && tracked_single);
      cover (in_count[AO_CI_RESYNCS]);
      cover (in_count[AO_CI_TIMEOUTS]);
      cover (out_count == 3'd4);
    end
  end

endmodule
