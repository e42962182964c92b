// =============================================================================
// ao_rmw_formal.sv : accumulator sum proof on one tracked word
// =============================================================================
module ao_rmw_formal #(
    parameter int BANK_AW     = 2,
    parameter int RAM_LATENCY = 1,
    parameter int ACC_W       = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     arb_bank_valid,
    input logic [BANK_AW+ACC_W-1:0] arb_bank_payload,
    input logic                     dir_sel,
    input logic                     dir_rd_en,
    input logic [      BANK_AW-1:0] dir_rd_addr,
    input logic                     dir_wr_en,
    input logic [      BANK_AW-1:0] dir_wr_addr,
    input logic [        ACC_W-1:0] dir_wr_data,
    input logic [        ACC_W-1:0] dir_wr_mask,
    input logic [      BANK_AW-1:0] track_select
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // An increment issued in cycle t is written at the end of cycle
  // t + RAM_LATENCY + 2, so the direct port may take the RAM one cycle later.
  // Its pulses follow one cycle after the write.
  localparam int WRITE_DELAY = RAM_LATENCY + 2;
  localparam int PULSE_DELAY = WRITE_DELAY + 1;
  localparam int QUIET_MIN = WRITE_DELAY + 1;
  localparam int QUIET_W = $clog2(QUIET_MIN + 1);
  localparam logic [ACC_W-1:0] ACC_MAX = '1;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] rmw_rd_data;
  logic             rmw_sat_pulse;
  logic             rmw_inc_pulse;
  logic             rmw_idle;

  ao_rmw #(
      .BANK_AW    (BANK_AW),
      .RAM_LATENCY(RAM_LATENCY),
      .ACC_W      (ACC_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .arb_bank_valid  (arb_bank_valid),
      .arb_bank_payload(arb_bank_payload),
      .dir_sel         (dir_sel),
      .dir_rd_en       (dir_rd_en),
      .dir_rd_addr     (dir_rd_addr),
      .dir_wr_en       (dir_wr_en),
      .dir_wr_addr     (dir_wr_addr),
      .dir_wr_data     (dir_wr_data),
      .dir_wr_mask     (dir_wr_mask),
      .rmw_rd_data     (rmw_rd_data),
      .rmw_sat_pulse   (rmw_sat_pulse),
      .rmw_inc_pulse   (rmw_inc_pulse),
      .rmw_idle        (rmw_idle)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  `include "ao_formal_start.svh"

  // ---------------------------------------------------------------------------
  // Port ownership
  // ---------------------------------------------------------------------------
  // Increments arrive only while the pipeline owns the RAM, and the direct
  // port takes it only after the last increment has been written.
  logic [QUIET_W-1:0] quiet;

  wire  [BANK_AW-1:0] inc_addr = arb_bank_payload[0+:BANK_AW];
  wire  [  ACC_W-1:0] inc_value = arb_bank_payload[BANK_AW+:ACC_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= QUIET_W'(QUIET_MIN);
    else if (arb_bank_valid) quiet <= '0;
    else if (quiet != QUIET_W'(QUIET_MIN)) quiet <= quiet + 1'b1;
  end

  always_comb begin
    assume (!(arb_bank_valid && dir_sel));
    if (dir_sel) assume (quiet == QUIET_W'(QUIET_MIN));
  end

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------
  // The word is taken from a free input in the first cycle and held, because
  // this front end does not read the anyconst attribute.
  logic [BANK_AW-1:0] track_addr;
  wire                inc_hit = arb_bank_valid && inc_addr == track_addr;

  always_ff @(posedge clk) begin
    if (!started) track_addr <= track_select;
  end


  // ---------------------------------------------------------------------------
  // Tracked word as seen at the RAM ports
  // ---------------------------------------------------------------------------
  // The word model follows every write into the RAM, and each bit counts once
  // written. Each increment to the word must come back as exactly one write,
  // WRITE_DELAY cycles later and in issue order, of the saturated sum of the
  // word and the increment, so the word always holds its start value plus the
  // sum of the increments issued.
  // The RAM holds two words a row, and the tracked word is one half of its
  // row.
  localparam int ROW_AW = BANK_AW - 1;

  wire               ram_wr_en = u_dut.u_ram.ram_wr_en;
  wire  [ROW_AW-1:0] ram_wr_addr = u_dut.u_ram.ram_wr_addr;
  wire  [ROW_AW-1:0] track_row = track_addr[BANK_AW-1:1];
  wire               track_half = track_addr[0];
  wire  [ ACC_W-1:0] ram_wr_data = u_dut.u_ram.ram_wr_data[track_half*ACC_W+:ACC_W];
  wire  [ ACC_W-1:0] ram_wr_mask = u_dut.u_ram.ram_wr_mask[track_half*ACC_W+:ACC_W];
  wire               word_write = ram_wr_en && ram_wr_addr == track_row && ram_wr_mask != '0;

  logic [ ACC_W-1:0] word;
  logic [ ACC_W-1:0] word_known;

  always_ff @(posedge clk) begin
    if (!started) begin
      word_known <= '0;
    end else if (word_write) begin
      word       <= (word & ~ram_wr_mask) | (ram_wr_data & ram_wr_mask);
      word_known <= word_known | ram_wr_mask;
    end
  end

  // The model matches the RAM itself, which lets induction close
  always_comb begin
    if (started) begin
      for (int a = 0; a < (1 << ROW_AW); a++) begin
        if (ROW_AW'(a) == track_row) begin
          assert (((u_dut.u_ram.g_array.array_q[a][track_half*ACC_W+:ACC_W] ^ word) & word_known) == '0);
        end
      end
    end
  end

  logic [WRITE_DELAY-1:0] hit_line;
  logic [      ACC_W-1:0] hit_value[WRITE_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hit_line <= '0;
    else hit_line <= {hit_line[WRITE_DELAY-2:0], inc_hit};
  end

  always_ff @(posedge clk) begin
    hit_value[0] <= inc_value;
    for (int s = 1; s < WRITE_DELAY; s++) hit_value[s] <= hit_value[s-1];
  end

  wire              hit_due = hit_line[WRITE_DELAY-1];
  wire  [ACC_W-1:0] due_value = hit_value[WRITE_DELAY-1];
  logic [  ACC_W:0] word_sum;
  logic [ACC_W-1:0] word_expected;
  logic             reach_max;

  always_comb begin
    word_sum      = {1'b0, word} + {1'b0, due_value};
    word_expected = word_sum[ACC_W] ? ACC_MAX : word_sum[ACC_W-1:0];
    reach_max     = word != ACC_MAX && word_expected == ACC_MAX;
  end

  always_comb begin
    if (checking && !dir_sel) begin
      // A write-back for the neighbour word writes the whole row, and must
      // leave this word as it is.
      if (hit_due) assert (word_write && ram_wr_mask == ACC_MAX);
      if (hit_due && word_known == '1) begin
        assert (ram_wr_data == word_expected);
      end
      if (word_write && !hit_due) begin
        assert (ram_wr_mask == ACC_MAX);
        assert (((ram_wr_data ^ word) & word_known) == '0);
      end
    end
  end

  logic sat_check_q;
  logic reach_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_check_q <= 1'b0;
      reach_max_q <= 1'b0;
    end else begin
      sat_check_q <= !dir_sel && hit_due && word_known == '1;
      reach_max_q <= reach_max;
    end
  end

  always_comb begin
    if (checking && sat_check_q) assert (rmw_sat_pulse == reach_max_q);
  end

  // ---------------------------------------------------------------------------
  // Direct read of the tracked word
  // ---------------------------------------------------------------------------
  logic [RAM_LATENCY-1:0] read_line;
  logic [      ACC_W-1:0] read_expected[RAM_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line <= '0;
    end else begin
      read_line[0] <= dir_sel && dir_rd_en && dir_rd_addr == track_addr && word_known == '1;
      for (int s = 1; s < RAM_LATENCY; s++) read_line[s] <= read_line[s-1];
    end
  end

  always_ff @(posedge clk) begin
    read_expected[0] <= word;
    for (int s = 1; s < RAM_LATENCY; s++) read_expected[s] <= read_expected[s-1];
  end

  always_comb begin
    if (checking && read_line[RAM_LATENCY-1]) begin
      assert (rmw_rd_data == read_expected[RAM_LATENCY-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Write pulses
  // ---------------------------------------------------------------------------
  logic [PULSE_DELAY-1:0] inc_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inc_line <= '0;
    else inc_line <= {inc_line[PULSE_DELAY-2:0], arb_bank_valid};
  end

  always_comb begin
    if (checking) begin
      assert (rmw_inc_pulse == inc_line[PULSE_DELAY-1]);
      assert (rmw_idle == (inc_line == '0));
      if (!rmw_inc_pulse) assert (!rmw_sat_pulse);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic hit_q;
  logic back_to_back;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q        <= 1'b0;
      back_to_back <= 1'b0;
    end else begin
      hit_q <= inc_hit;
      if (dir_sel && dir_wr_en && dir_wr_addr == track_addr) back_to_back <= 1'b0;
      else if (inc_hit && hit_q && word_known == '1) back_to_back <= 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      cover (read_line[RAM_LATENCY-1] && rmw_rd_data == ACC_MAX);
      cover (sat_check_q && rmw_sat_pulse);
      cover (read_line[RAM_LATENCY-1] && back_to_back);
    end
  end

endmodule
