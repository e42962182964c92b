// =============================================================================
// ao_sorter_queue.v : first-word-fall-through queue in flops or RAM
// =============================================================================

module ao_sorter_queue #(
    parameter integer WIDTH   = 64,
    parameter integer DEPTH   = 16,
    // derived, leave at their defaults
    parameter integer COUNT_W = $clog2(DEPTH + 1),
    parameter integer ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    rst_n,
    q_push,
    q_push_data,
    q_full,
    q_pop,
    q_valid,
    q_head,
    q_pop_second,
    q_valid_second,
    q_head_second,
    q_two,
    q_empty
);

  // ---------------------------------------------------------------------------
  // Storage choice
  // ---------------------------------------------------------------------------
  // Arrays over 4,096 bits go behind the RAM wrapper. Its read takes a cycle,
  // so a small prefetch buffer in flops holds the head.
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_RAM = (WIDTH * DEPTH > FLOP_BITS_MAX) ? 1 : 0;
  localparam integer PREFETCH_DEPTH = 3;
  localparam integer PREFETCH_W = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire q_push;
  input wire [WIDTH-1:0] q_push_data;
  output wire q_full;

  input wire q_pop;
  output wire q_valid;
  output wire [WIDTH-1:0] q_head;

  // The word behind the head, which may leave in the same cycle
  input wire q_pop_second;
  output wire q_valid_second;
  output wire [WIDTH-1:0] q_head_second;
  output wire q_two;

  output wire q_empty;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  reg [COUNT_W-1:0] q_level;

  wire q_write;
  wire q_read;
  wire q_read_second;
  wire [1:0] q_reads;

  assign q_write = q_push & ~q_full;
  assign q_read = q_pop & q_valid;
  assign q_read_second = q_read & q_pop_second & q_valid_second;
  assign q_reads = {1'b0, q_read} + {1'b0, q_read_second};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_level <= {COUNT_W{1'b0}};
    end else begin
      q_level <= q_level + {{(COUNT_W - 1) {1'b0}}, q_write} - {{(COUNT_W - 2) {1'b0}}, q_reads};
    end
  end

  assign q_full  = q_level == DEPTH[COUNT_W-1:0];
  assign q_empty = q_level == {COUNT_W{1'b0}};
  assign q_two   = q_level > {{(COUNT_W - 1) {1'b0}}, 1'b1};

  generate
    if (USE_RAM == 0) begin : g_flops
      // =======================================================================
      // Flop array, head read straight from it
      // =======================================================================
      reg [WIDTH-1:0] q_array[0:DEPTH-1];
      reg [ADDR_W-1:0] q_wr_ptr;
      reg [ADDR_W-1:0] q_rd_ptr;

      wire [ADDR_W-1:0] q_rd_next;
      wire [ADDR_W-1:0] q_rd_after;

      assign q_rd_next = (q_rd_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : q_rd_ptr + 1'b1;
      assign q_rd_after = (q_rd_next == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} :
          q_rd_next + 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_wr_ptr <= {ADDR_W{1'b0}};
          q_rd_ptr <= {ADDR_W{1'b0}};
        end else begin
          if (q_write) begin
            q_wr_ptr <= (q_wr_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : q_wr_ptr + 1'b1;
          end
          if (q_read_second) begin
            q_rd_ptr <= q_rd_after;
          end else if (q_read) begin
            q_rd_ptr <= q_rd_next;
          end
        end
      end

      always @(posedge clk) begin
        if (q_write) begin
          q_array[q_wr_ptr] <= q_push_data;
        end
      end

      assign q_valid = ~q_empty;
      assign q_head = q_array[q_rd_ptr];
      assign q_valid_second = q_two;
      assign q_head_second = q_array[q_rd_next];

    end else begin : g_ram
      // =======================================================================
      // RAM with a prefetch buffer
      // =======================================================================
      reg [COUNT_W-1:0] q_ram_level;
      reg [ADDR_W-1:0] q_wr_ptr;
      reg [ADDR_W-1:0] q_rd_ptr;
      reg q_in_flight;
      reg [PREFETCH_W-1:0] q_pf_level;
      reg [WIDTH-1:0] q_pf_data[0:PREFETCH_DEPTH-1];

      wire [WIDTH-1:0] q_ram_data;
      wire q_ram_empty;
      wire q_direct;
      wire q_ram_write;
      wire q_ram_read;
      wire q_pf_push;
      wire [WIDTH-1:0] q_pf_push_data;
      wire [PREFETCH_W-1:0] q_pf_kept;

      // A word bypasses the RAM only when nothing older is in it or on the way
      assign q_ram_empty = q_ram_level == {COUNT_W{1'b0}};
      assign q_direct = q_write & q_ram_empty & ~q_in_flight &
          (q_pf_kept < PREFETCH_DEPTH[PREFETCH_W-1:0]);
      assign q_ram_write = q_write & ~q_direct;

      // Reads are issued while the buffer and the read in flight leave a slot
      assign q_ram_read = ~q_ram_empty &
          (({1'b0, q_pf_level} + {{PREFETCH_W{1'b0}}, q_in_flight}) <
           PREFETCH_DEPTH[PREFETCH_W:0]);

      assign q_pf_push = q_in_flight | q_direct;
      assign q_pf_push_data = q_in_flight ? q_ram_data : q_push_data;
      assign q_pf_kept = q_pf_level - q_reads;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_ram_level <= {COUNT_W{1'b0}};
          q_wr_ptr    <= {ADDR_W{1'b0}};
          q_rd_ptr    <= {ADDR_W{1'b0}};
          q_in_flight <= 1'b0;
          q_pf_level  <= {PREFETCH_W{1'b0}};
        end else begin
          q_ram_level <= q_ram_level + {{(COUNT_W - 1) {1'b0}}, q_ram_write} -
              {{(COUNT_W - 1) {1'b0}}, q_ram_read};
          if (q_ram_write) begin
            q_wr_ptr <= (q_wr_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : q_wr_ptr + 1'b1;
          end
          if (q_ram_read) begin
            q_rd_ptr <= (q_rd_ptr == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : q_rd_ptr + 1'b1;
          end
          q_in_flight <= q_ram_read;
          q_pf_level  <= q_pf_kept + {{(PREFETCH_W - 1) {1'b0}}, q_pf_push};
        end
      end

      // Prefetch buffer, head in slot 0
      integer slot;

      always @(posedge clk) begin
        for (slot = 0; slot < PREFETCH_DEPTH; slot = slot + 1) begin
          if (q_pf_push && (slot[PREFETCH_W-1:0] == q_pf_kept)) begin
            q_pf_data[slot] <= q_pf_push_data;
          end else if (q_read_second && (slot + 2 < PREFETCH_DEPTH)) begin
            q_pf_data[slot] <= q_pf_data[(slot+2)%PREFETCH_DEPTH];
          end else if (q_read && (slot + 1 < PREFETCH_DEPTH)) begin
            q_pf_data[slot] <= q_pf_data[(slot+1)%PREFETCH_DEPTH];
          end
        end
      end

      ao_ram_1r1w #(
          .WIDTH  (WIDTH),
          .DEPTH  (DEPTH),
          .LATENCY(1)
      ) u_ram (
          .clk        (clk),
          .ram_rd_en  (q_ram_read),
          .ram_rd_addr(q_rd_ptr),
          .ram_rd_data(q_ram_data),
          .ram_wr_en  (q_ram_write),
          .ram_wr_addr(q_wr_ptr),
          .ram_wr_data(q_push_data),
          .ram_wr_mask({WIDTH{1'b1}})
      );

      assign q_valid = q_pf_level != {PREFETCH_W{1'b0}};
      assign q_head = q_pf_data[0];
      assign q_valid_second = q_pf_level > {{(PREFETCH_W - 1) {1'b0}}, 1'b1};
      assign q_head_second = q_pf_data[1];
    end
  endgenerate

endmodule
