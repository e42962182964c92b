// =============================================================================
// ao_sorter_cover.sv : sorter test plan cover points at the ports
// =============================================================================
module ao_sorter_cover #(
    parameter integer INPUTS = 4
) (
    input wire                 clk,
    input wire                 aresetn,
    input wire [INPUTS*64-1:0] single_data,
    input wire [   INPUTS-1:0] single_valid,
    input wire [   INPUTS-1:0] single_ready,
    input wire [        127:0] prompt_data,
    input wire                 prompt_valid,
    input wire                 prompt_ready,
    input wire                 delayed_valid,
    input wire                 delayed_ready,
    input wire [         11:0] aw_addr,
    input wire                 aw_valid,
    input wire                 aw_ready,
    input wire [         31:0] w_data,
    input wire                 w_valid,
    input wire                 w_ready,
    input wire [          1:0] b_resp,
    input wire                 b_valid,
    input wire                 b_ready,
    input wire [         11:0] ar_addr,
    input wire                 ar_valid,
    input wire                 ar_ready,
    input wire [         31:0] r_data,
    input wire [          1:0] r_resp,
    input wire                 r_valid,
    input wire                 r_ready,
    input wire                 irq
);

  `include "ao_sorter_defs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer TIME_W = AO_SO_TIME_W;
  localparam integer COUNTERS = 146;

  // Global counter indices
  localparam integer K_PROMPT = AO_SO_GLOBAL_BASE + AO_CG_PROMPT_BASE;
  localparam integer K_DELAYED = AO_SO_GLOBAL_BASE + AO_CG_DELAYED_BASE;
  localparam integer K_MARKS = AO_SO_GLOBAL_BASE + AO_CG_TIME_MARKS;

  // ===========================================================================
  // Single words taken
  // ===========================================================================
  function automatic [7:0] crc_single(input [63:0] word);
    reg     [7:0] crc;
    integer       k;
    begin
      crc = AO_SO_CRC_INIT;
      for (k = 63; k >= 8; k = k - 1) begin
        crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[k]) ? AO_SO_CRC_POLY : 8'h00);
      end
      crc_single = crc;
    end
  endfunction

  reg [TIME_W-1:0] last_time[INPUTS];
  reg [TIME_W-1:0] last_single[INPUTS];
  reg [INPUTS-1:0] time_seen;
  reg [INPUTS-1:0] single_seen;
  reg equal_keys;
  reg window_edge;
  reg delay_edge;
  reg time_wrap;
  reg input_stall;
  integer singles_open;

  // Register shadows of accepted writes
  reg [11:0] write_addr;
  reg [31:0] write_data;
  reg run;
  reg [15:0] window;
  reg [19:0] delay;
  reg [1:0] policy;

  integer n;
  integer m;

  wire write_taken = b_valid && b_ready;
  wire flush_taken = write_taken && b_resp == RESP_OKAY && write_addr == AO_SR_CTRL &&
      write_data[AO_SC_FLUSH];
  wire refused = write_taken && b_resp == RESP_SLVERR;
  reg flush_open;

  always @(posedge clk or negedge aresetn) begin
    if (!aresetn) begin
      time_seen    <= '0;
      single_seen  <= '0;
      equal_keys   <= 1'b0;
      window_edge  <= 1'b0;
      delay_edge   <= 1'b0;
      time_wrap    <= 1'b0;
      input_stall  <= 1'b0;
      singles_open <= 0;
    end else begin
      equal_keys  <= 1'b0;
      window_edge <= 1'b0;
      delay_edge  <= 1'b0;
      time_wrap   <= 1'b0;
      input_stall <= 1'b0;
      for (n = 0; n < INPUTS; n = n + 1) begin
        input_stall <= input_stall | (run && single_valid[n] && !single_ready[n]);
        if (single_valid[n] && single_ready[n] && crc_single(
                single_data[64*n+:64]
            ) == single_data[64*n+:8] && !single_data[64*n+63]) begin
          for (m = 0; m < INPUTS; m = m + 1) begin
            if (m != n && time_seen[m] && last_time[m] == single_data[64*n+8+:TIME_W])
              equal_keys <= 1'b1;
            if (single_seen[m] && !single_data[64*n+62]) begin
              if (single_data[64*n+8+:TIME_W] - last_single[m] == TIME_W'(window))
                window_edge <= 1'b1;
              if (single_data[64*n+8+:TIME_W] - last_single[m] == TIME_W'(delay) ||
                  single_data[64*n+8+:TIME_W] - last_single[m] == TIME_W'(delay + window))
                delay_edge <= 1'b1;
            end
          end
          if (time_seen[n] && single_data[64*n+8+:TIME_W] < last_time[n] &&
              !single_data[64*n+8+TIME_W-1] && last_time[n][TIME_W-1])
            time_wrap <= 1'b1;
          time_seen[n] <= 1'b1;
          last_time[n] <= single_data[64*n+8+:TIME_W];
          if (!single_data[64*n+62]) begin
            single_seen[n] <= 1'b1;
            last_single[n] <= single_data[64*n+8+:TIME_W];
          end
        end
      end
      if (flush_taken) singles_open <= 0;
      else singles_open <= singles_open + $countones(single_valid & single_ready);
    end
  end

  // ===========================================================================
  // Register accesses
  // ===========================================================================

  always @(posedge clk or negedge aresetn) begin
    if (!aresetn) begin
      run    <= 1'b0;
      window <= AO_SO_WINDOW_RESET;
      delay  <= AO_SO_DELAY_RESET;
      policy <= AO_POLICY_DISCARD;
    end else begin
      if (aw_valid && aw_ready) write_addr <= aw_addr;
      if (w_valid && w_ready) write_data <= w_data;
      if (write_taken && b_resp == RESP_OKAY) begin
        case (write_addr)
          AO_SR_CTRL:   run <= write_data[AO_SC_RUN];
          AO_SR_WINDOW: window <= write_data[15:0];
          AO_SR_DELAY:  delay <= write_data[19:0];
          AO_SR_POLICY: policy <= write_data[1:0];
          default:      ;
        endcase
      end
    end
  end

  always @* flush_open = flush_taken && singles_open != 0;

  // Counter reads: a nonzero low word shows that the event happened, and a
  // rise since the last read of a multiple counter is charged to the policy
  // in force.
  reg     [11:0] read_addr;
  reg     [11:0] last_read;
  reg            last_read_valid;
  reg     [31:0] previous        [COUNTERS];
  integer        counter;
  reg            counter_low;
  reg            counter_read;
  reg            latch_read;
  reg            counter_rise;

  always @* begin
    counter = (32'(read_addr) - 32'(AO_SR_COUNTER_BASE)) >>> 3;
    counter_low = !read_addr[2];
    counter_read = r_valid && r_ready && r_resp == RESP_OKAY && read_addr >= AO_SR_COUNTER_BASE &&
        counter < COUNTERS;
    latch_read = counter_read && !counter_low && last_read_valid && last_read == read_addr - 12'd4;
    counter_rise = counter_read && counter_low && r_data != 32'd0 && r_data != previous[counter];
  end

  always @(posedge clk or negedge aresetn) begin
    if (!aresetn) begin
      last_read_valid <= 1'b0;
      for (n = 0; n < COUNTERS; n = n + 1) previous[n] <= 32'd0;
    end else begin
      if (ar_valid && ar_ready) read_addr <= ar_addr;
      if (r_valid && r_ready) begin
        last_read       <= read_addr;
        last_read_valid <= counter_read && counter_low;
      end
      if (counter_read && counter_low) previous[counter] <= r_data;
    end
  end

  wire               counter_class_hit = counter_rise && counter < AO_SO_GLOBAL_BASE;
  wire        [ 3:0] counter_class = 4'(counter % AO_SO_INPUT_STRIDE);
  wire               global_hit = counter_rise && counter >= AO_SO_GLOBAL_BASE;
  wire signed [31:0] global_index = counter - AO_SO_GLOBAL_BASE;

  // ===========================================================================
  // Cover groups
  // ===========================================================================
  covergroup cg_sorter_inputs @(posedge clk);
    cp_equal_keys: coverpoint equal_keys iff (aresetn) {bins seen = {1'b1};}
    cp_window_edge: coverpoint window_edge iff (aresetn) {bins seen = {1'b1};}
    cp_delay_edge: coverpoint delay_edge iff (aresetn) {bins seen = {1'b1};}
    cp_time_wrap: coverpoint time_wrap iff (aresetn) {bins seen = {1'b1};}
    cp_input_stall: coverpoint input_stall iff (aresetn) {bins seen = {1'b1};}
  endgroup

  covergroup cg_sorter_outputs @(posedge clk);
    cp_prompt_stall: coverpoint (prompt_valid && !prompt_ready) iff (aresetn) {bins seen = {1'b1};}
    cp_delayed_stall: coverpoint (delayed_valid && !delayed_ready) iff (aresetn) {
      bins seen = {1'b1};
    }
    cp_time_mark: coverpoint prompt_data[127:126] iff (aresetn && prompt_valid && prompt_ready) {
      bins pair = {AO_OW_KIND_EVENT}; bins mark = {AO_OW_KIND_MARKER};
    }
    cp_delayed_word: coverpoint (delayed_valid && delayed_ready) iff (aresetn) {bins seen = {1'b1};}
  endgroup

  covergroup cg_sorter_counters @(posedge clk);
    cp_input_class: coverpoint counter_class iff (aresetn && counter_class_hit) {
      bins crc = {AO_CI_CRC};
      bins kind = {AO_CI_KIND};
      bins range = {AO_CI_RANGE};
      bins order = {AO_CI_ORDER};
      bins energy = {AO_CI_ENERGY};
      bins timeout = {AO_CI_TIMEOUTS};
      bins resync = {AO_CI_RESYNCS};
      bins late = {AO_CI_LATE};
    }
    cp_global: coverpoint global_index iff (aresetn && global_hit) {
      bins prompt_lone = {AO_CG_PROMPT_BASE + AO_CG_LONE};
      bins prompt_overflow = {AO_CG_PROMPT_BASE + AO_CG_OVERFLOWS};
      bins prompt_geometry = {AO_CG_PROMPT_BASE + AO_CG_GEOMETRY};
      bins prompt_tof = {AO_CG_PROMPT_BASE + AO_CG_TOF};
      bins delayed_lone = {AO_CG_DELAYED_BASE + AO_CG_LONE};
      bins delayed_overflow = {AO_CG_DELAYED_BASE + AO_CG_OVERFLOWS};
      bins delayed_geometry = {AO_CG_DELAYED_BASE + AO_CG_GEOMETRY};
      bins delayed_tof = {AO_CG_DELAYED_BASE + AO_CG_TOF};
      bins time_marks = {AO_CG_TIME_MARKS};
    }
    cp_discard: coverpoint (global_index == AO_CG_PROMPT_BASE + AO_CG_MULT_DISCARD ||
                            global_index == AO_CG_DELAYED_BASE + AO_CG_MULT_DISCARD)
        iff (aresetn && global_hit) {
      bins seen = {1'b1};
    }
    cp_paired_policy: coverpoint policy iff (aresetn && global_hit && (
        global_index == AO_CG_PROMPT_BASE + AO_CG_MULT_PAIRED ||
        global_index == AO_CG_DELAYED_BASE + AO_CG_MULT_PAIRED)) {
      bins all = {AO_POLICY_ALL}; bins energy = {AO_POLICY_ENERGY};
    }
  endgroup

  covergroup cg_sorter_control @(posedge clk);
    cp_refused_write: coverpoint refused iff (aresetn) {bins seen = {1'b1};}
    cp_flush_open: coverpoint flush_open iff (aresetn) {bins seen = {1'b1};}
    cp_latch_read: coverpoint latch_read iff (aresetn) {bins seen = {1'b1};}
    cp_irq: coverpoint irq iff (aresetn) {bins seen = {1'b1};}
  endgroup

  // Edges since aresetn rose; the third samples the release cycle
  reg [1:0] since_rise;

  always @(posedge clk or negedge aresetn) begin
    if (!aresetn) since_rise <= 2'd0;
    else if (since_rise != 2'd3) since_rise <= since_rise + 2'd1;
  end

  covergroup cg_sorter_release @(posedge clk);
    cp_release_offer: coverpoint (aw_valid || w_valid || ar_valid || single_valid != '0)
        iff (aresetn && since_rise == 2'd2) {
      bins seen = {1'b1};
    }
  endgroup

  covergroup cg_sorter_reset @(negedge aresetn);
    cp_reset_busy: coverpoint (singles_open != 0) {bins seen = {1'b1};}
  endgroup

  cg_sorter_inputs   inputs_cover = new;
  cg_sorter_outputs  outputs_cover = new;
  cg_sorter_counters counters_cover = new;
  cg_sorter_control  control_cover = new;
  cg_sorter_release  release_cover = new;
  cg_sorter_reset    reset_cover = new;

endmodule

// =============================================================================
// Bind
// =============================================================================
bind ao_sorter ao_sorter_cover #(
    .INPUTS(INPUTS)
) u_sorter_cover (
    .clk          (aclk),
    .aresetn      (aresetn),
    .single_data  (s_axis_single_tdata),
    .single_valid (s_axis_single_tvalid),
    .single_ready (s_axis_single_tready),
    .prompt_data  (m_axis_prompt_tdata),
    .prompt_valid (m_axis_prompt_tvalid),
    .prompt_ready (m_axis_prompt_tready),
    .delayed_valid(m_axis_delayed_tvalid),
    .delayed_ready(m_axis_delayed_tready),
    .aw_addr      (s_axil_awaddr),
    .aw_valid     (s_axil_awvalid),
    .aw_ready     (s_axil_awready),
    .w_data       (s_axil_wdata),
    .w_valid      (s_axil_wvalid),
    .w_ready      (s_axil_wready),
    .b_resp       (s_axil_bresp),
    .b_valid      (s_axil_bvalid),
    .b_ready      (s_axil_bready),
    .ar_addr      (s_axil_araddr),
    .ar_valid     (s_axil_arvalid),
    .ar_ready     (s_axil_arready),
    .r_data       (s_axil_rdata),
    .r_resp       (s_axil_rresp),
    .r_valid      (s_axil_rvalid),
    .r_ready      (s_axil_rready),
    .irq          (irq)
);

// =============================================================================
// Opener queue
// =============================================================================
// The queue's full flag is taken under the name that the delayed window's
// checker binds.
module ao_sorter_delayed_cover (
    input wire clk,
    input wire rst_n,
    input wire queue_full
);

  covergroup cg_sorter_delayed @(posedge clk);
    cp_opener_full: coverpoint queue_full iff (rst_n) {bins seen = {1'b1};}
  endgroup

  cg_sorter_delayed delayed_cover = new;

endmodule

bind ao_sorter_delayed ao_sorter_delayed_cover u_delayed_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .queue_full(dly_oq_full)
);
