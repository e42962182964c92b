// =============================================================================
// ao_defs.vh : shared fields, formats, codes and addresses
// =============================================================================

// -----------------------------------------------------------------------------
// Fixed crystal geometry and stream widths
// -----------------------------------------------------------------------------
localparam integer AO_RINGS_MAX        = 128;
localparam integer AO_CRYSTALS_MAX     = 1024;
localparam integer AO_RING_W           = 7;
localparam integer AO_INDEX_W          = 10;
localparam integer AO_EVENT_W          = 128;
localparam integer AO_BEAT_W           = 256;
localparam integer AO_BEAT_VOXELS      = 16;
localparam integer AO_AXIL_ADDR_W      = 16;
localparam integer AO_AXIL_DATA_W      = 32;
localparam integer AO_AXI_ADDR_W       = 24;
localparam integer AO_AXI_ID_W         = 4;

// -----------------------------------------------------------------------------
// Event word fields (msb, lsb)
// -----------------------------------------------------------------------------
localparam integer AO_EV_KIND_MSB      = 127;
localparam integer AO_EV_KIND_LSB      = 126;
localparam integer AO_EV_RING_A_MSB    = 125;
localparam integer AO_EV_RING_A_LSB    = 119;
localparam integer AO_EV_INDEX_A_MSB   = 118;
localparam integer AO_EV_INDEX_A_LSB   = 109;
localparam integer AO_EV_RING_B_MSB    = 108;
localparam integer AO_EV_RING_B_LSB    = 102;
localparam integer AO_EV_INDEX_B_MSB   = 101;
localparam integer AO_EV_INDEX_B_LSB   = 92;
localparam integer AO_EV_TOF_MSB       = 91;
localparam integer AO_EV_TOF_LSB       = 82;
localparam integer AO_EV_MULT_MSB      = 81;
localparam integer AO_EV_MULT_LSB      = 58;
localparam integer AO_EV_ADD_MSB       = 57;
localparam integer AO_EV_ADD_LSB       = 34;
localparam integer AO_EV_GATE_MSB      = 33;
localparam integer AO_EV_GATE_LSB      = 30;
localparam integer AO_EV_SEQ_MSB       = 15;
localparam integer AO_EV_SEQ_LSB       = 8;
localparam integer AO_EV_CRC_MSB       = 7;
localparam integer AO_EV_CRC_LSB       = 0;

// Marker word fields
localparam integer AO_MK_CODE_MSB      = 125;
localparam integer AO_MK_CODE_LSB      = 122;
localparam integer AO_MK_SUBSET_MSB    = 31;
localparam integer AO_MK_SUBSET_LSB    = 16;
localparam integer AO_MK_TIME_MSB      = 63;
localparam integer AO_MK_TIME_LSB      = 16;

// Kinds and marker codes
localparam [1:0] AO_KIND_EVENT         = 2'b00;
localparam [1:0] AO_KIND_MARKER        = 2'b01;
localparam [3:0] AO_MARK_SUBSET_END    = 4'd0;
localparam [3:0] AO_MARK_TIME          = 4'd1;

// CRC-8 over bits 127:8, msb first, no final inversion
localparam [7:0] AO_CRC_POLY           = 8'h07;
localparam [7:0] AO_CRC_INIT           = 8'hFF;

// -----------------------------------------------------------------------------
// Numeric formats (width, fraction bits)
// -----------------------------------------------------------------------------
localparam integer AO_COORD_W          = 26;   // crystal coordinate, signed Q11.14
localparam integer AO_COORD_FRAC       = 14;
localparam integer AO_POS_W            = 44;   // stepper position, signed Q11.32
localparam integer AO_POS_FRAC         = 32;
localparam integer AO_SLOPE_W          = 35;   // record slope, signed Q2.32
localparam integer AO_SLOPE_EST_FRAC   = 40;   // setup slope estimate and correction
localparam integer AO_SLOPE_COARSE_W   = 27;   // estimate at Q2.24, for the length index
localparam integer AO_SLOPE_FINE_W     = 43;   // corrected slope, signed Q2.40
localparam integer AO_PLANE_W          = 8;    // plane index and step count
localparam integer AO_FRAC_W           = 24;   // bilinear fraction
localparam integer AO_HALF_W           = 33;   // TOF weight times one bilinear factor, Q1.32
localparam integer AO_HALF_FRAC        = 32;
localparam integer AO_TOF_ENTRIES      = 128;
localparam integer AO_TOF_VALUE_W      = 25;   // table value, unsigned Q1.24, at most 2^24
localparam integer AO_TOF_CHORD_W      = 26;   // difference of two entries, signed
localparam integer AO_TOF_INTERP_W     = 20;   // interpolation fraction
localparam integer AO_TOFW_W           = 25;   // TOF weight, Q1.24, at most 2^24
localparam integer AO_TARG_W           = 40;   // TOF argument, signed Q15.24 table units
localparam integer AO_TARG_FRAC        = 24;
localparam integer AO_TSTEP_W          = 36;   // TOF argument step, signed Q11.24
localparam integer AO_WEIGHT_W         = 25;   // corner weight, Q1.24, at most 2^24
localparam integer AO_WEIGHT_FRAC      = 24;
localparam integer AO_VOXEL_W          = 16;
localparam integer AO_ACC_W            = 32;
localparam integer AO_FSUM_W           = 48;
localparam integer AO_MULT_W           = 24;   // unsigned Q4.20
localparam integer AO_ADD_W            = 24;   // unsigned Q4.20
localparam integer AO_LEN_W            = 17;   // length factor, Q1.16
localparam integer AO_LEN_FRAC         = 16;
localparam integer AO_LEN_FINE_W       = 31;   // refined length factor, Q1.30
localparam integer AO_LEN_FINE_FRAC    = 30;
localparam integer AO_TOFREG_W         = 24;   // TOF registers, unsigned Q8.16
localparam integer AO_TOFREG_FRAC      = 16;
localparam integer AO_MANT_W           = 25;   // float mantissa, msb set when nonzero
localparam integer AO_EXP_W            = 10;   // float exponent, signed
localparam integer AO_SHIFT_W          = 6;    // increment right shift
localparam integer AO_RECIP_SEED_W     = 10;
localparam integer AO_RECIP_SEED_BITS  = 6;    // mantissa bits indexing the seed table
localparam integer AO_LTAB_BITS        = 6;    // length table index bits

// Fixed latencies of the shared arithmetic blocks
localparam integer AO_FNORM_LATENCY    = 1;
localparam integer AO_FMUL_LATENCY     = 2;
localparam integer AO_RECIP_LATENCY    = 12;

// Lane pipelines: stepper issue to corner weights, increment stages after the
// stepper, and the forward-sum adder behind a read return
localparam integer AO_STEP_LATENCY     = 10;
localparam integer AO_INC_LATENCY      = 4;
localparam integer AO_FSUM_LATENCY     = 5;

// Step buffers cover the stepper latency and the push round trip, plus the
// increment stages on the backward side, so a lane can issue every cycle.
localparam integer AO_FWD_STEP_DEPTH   = AO_STEP_LATENCY + 3;
localparam integer AO_BWD_STEP_DEPTH   = AO_STEP_LATENCY + AO_INC_LATENCY + 3;

// Lane ports per side, one per bank class (bank mod 4)
localparam integer AO_PORTS            = 4;
localparam integer AO_TAG_W            = 2;
localparam integer AO_SLOTS            = 4;
localparam integer AO_CNT_ADD_W        = 8;

// -----------------------------------------------------------------------------
// Ray record from setup to lanes
// -----------------------------------------------------------------------------
localparam integer AO_REC_AXIS_LSB     = 0;
localparam integer AO_REC_START_LSB    = AO_REC_AXIS_LSB + 2;
localparam integer AO_REC_STEPS_LSB    = AO_REC_START_LSB + AO_PLANE_W;
localparam integer AO_REC_POSV_LSB     = AO_REC_STEPS_LSB + AO_PLANE_W;
localparam integer AO_REC_POSW_LSB     = AO_REC_POSV_LSB + AO_POS_W;
localparam integer AO_REC_SLOPEV_LSB   = AO_REC_POSW_LSB + AO_POS_W;
localparam integer AO_REC_SLOPEW_LSB   = AO_REC_SLOPEV_LSB + AO_SLOPE_W;
localparam integer AO_REC_TARG_LSB     = AO_REC_SLOPEW_LSB + AO_SLOPE_W;
localparam integer AO_REC_TSTEP_LSB    = AO_REC_TARG_LSB + AO_TARG_W;
localparam integer AO_REC_MULT_LSB     = AO_REC_TSTEP_LSB + AO_TSTEP_W;
localparam integer AO_REC_ADD_LSB      = AO_REC_MULT_LSB + AO_MULT_W;
localparam integer AO_REC_LEN_LSB      = AO_REC_ADD_LSB + AO_ADD_W;
localparam integer AO_REC_W            = AO_REC_LEN_LSB + AO_LEN_W;

// Dominant axis codes
localparam [1:0] AO_AXIS_X             = 2'd0;
localparam [1:0] AO_AXIS_Y             = 2'd1;
localparam [1:0] AO_AXIS_Z             = 2'd2;

// -----------------------------------------------------------------------------
// Control states
// -----------------------------------------------------------------------------
localparam [2:0] AO_ST_IDLE            = 3'd0;
localparam [2:0] AO_ST_RUN             = 3'd1;
localparam [2:0] AO_ST_DRAIN           = 3'd2;
localparam [2:0] AO_ST_SWEEP           = 3'd3;
localparam [2:0] AO_ST_CLEAR           = 3'd4;

// Sweep modes
localparam [1:0] AO_SWEEP_UPDATE       = 2'd0;
localparam [1:0] AO_SWEEP_PASS         = 2'd1;
localparam [1:0] AO_SWEEP_CLEAR        = 2'd2;

// -----------------------------------------------------------------------------
// AXI responses
// -----------------------------------------------------------------------------
localparam [1:0] AO_RESP_OKAY          = 2'b00;
localparam [1:0] AO_RESP_SLVERR        = 2'b10;
localparam [1:0] AO_BURST_INCR         = 2'b01;
localparam [2:0] AO_SIZE_BEAT          = 3'd5;

// Host memory windows (byte addresses)
localparam [23:0] AO_MEM_IMAGE_BASE    = 24'h000000;
localparam [23:0] AO_MEM_ACC_BASE      = 24'h800000;

// -----------------------------------------------------------------------------
// Register map (byte addresses)
// -----------------------------------------------------------------------------
localparam [15:0] AO_REG_ID            = 16'h0000;
localparam [15:0] AO_REG_VERSION       = 16'h0004;
localparam [15:0] AO_REG_HW_SIZE       = 16'h0008;
localparam [15:0] AO_REG_HW_UNITS      = 16'h000C;
localparam [15:0] AO_REG_CTRL          = 16'h0010;
localparam [15:0] AO_REG_STATUS        = 16'h0014;
localparam [15:0] AO_REG_STICKY        = 16'h0018;
localparam [15:0] AO_REG_IRQ_ENABLE    = 16'h001C;
localparam [15:0] AO_REG_RING_COUNT    = 16'h0020;
localparam [15:0] AO_REG_CRYSTALS      = 16'h0024;
localparam [15:0] AO_REG_NEAR_MIN      = 16'h0028;
localparam [15:0] AO_REG_TOF_LIMIT     = 16'h002C;
localparam [15:0] AO_REG_GATE_MASK     = 16'h0030;
localparam [15:0] AO_REG_RESYNC_LEN    = 16'h0034;
localparam [15:0] AO_REG_SUBSET_NEXT   = 16'h0038;
localparam [15:0] AO_REG_SUBSET_COUNT  = 16'h003C;
localparam [15:0] AO_REG_OPTIONS       = 16'h0040;
localparam [15:0] AO_REG_TOF_BIN       = 16'h0044;
localparam [15:0] AO_REG_TOF_WINDOW    = 16'h0048;
localparam [15:0] AO_REG_TOF_SCALE     = 16'h004C;
localparam [15:0] AO_REG_IMG_FRAC      = 16'h0050;
localparam [15:0] AO_REG_ACC_FRAC      = 16'h0054;
localparam [15:0] AO_REG_UPDATE_SHIFT  = 16'h0058;
localparam [15:0] AO_REG_FLOOR         = 16'h005C;
localparam [15:0] AO_REG_SENS_SCALE    = 16'h0060;
localparam [15:0] AO_REG_TIME_LO       = 16'h0070;
localparam [15:0] AO_REG_TIME_HI       = 16'h0074;
localparam [15:0] AO_REG_COUNTER_BASE  = 16'h0100;
localparam [15:0] AO_REG_TOF_TABLE     = 16'h1000;
localparam [15:0] AO_REG_INRING_TABLE  = 16'h2000;
localparam [15:0] AO_REG_RING_TABLE    = 16'h4000;

localparam [31:0] AO_ID_VALUE          = 32'h414F_534D;
localparam [31:0] AO_VERSION_VALUE     = 32'h0001_0001;

// CTRL bits
localparam integer AO_CTRL_RUN         = 0;
localparam integer AO_CTRL_CLEAR_ACC   = 1;
localparam integer AO_CTRL_CNT_CLEAR   = 2;
localparam integer AO_CTRL_RESYNC      = 3;
localparam integer AO_CTRL_FLUSH       = 4;

// STATUS bits
localparam integer AO_STATUS_STATE_LSB = 0;
localparam integer AO_STATUS_BURST     = 4;
localparam integer AO_STATUS_FLUSHING  = 5;
localparam integer AO_STATUS_SEEDED    = 6;
localparam integer AO_STATUS_ACC_DIRTY = 7;

// STICKY and IRQ_ENABLE bits
localparam integer AO_STICKY_SWEEP_DONE   = 0;
localparam integer AO_STICKY_ACC_SAT      = 1;
localparam integer AO_STICKY_UPDATE_SAT   = 2;
localparam integer AO_STICKY_FRAME_ERR    = 3;
localparam integer AO_STICKY_SUBSET_ERR   = 4;
localparam integer AO_STICKY_CLEAR_DONE   = 5;
localparam integer AO_STICKY_EMPTY_SUBSET = 6;
localparam integer AO_STICKY_W            = 7;

// OPTIONS bits
localparam integer AO_OPT_TOF_EN       = 0;

// Counter indices (address = AO_REG_COUNTER_BASE + 4 * index)
localparam integer AO_CNT_WORDS        = 0;
localparam integer AO_CNT_ACCEPTED     = 1;
localparam integer AO_CNT_REJ_CRC      = 2;
localparam integer AO_CNT_REJ_STALE    = 3;
localparam integer AO_CNT_REJ_FORMAT   = 4;
localparam integer AO_CNT_REJ_CRYSTAL  = 5;
localparam integer AO_CNT_REJ_TOF      = 6;
localparam integer AO_CNT_REJ_NEAR     = 7;
localparam integer AO_CNT_REJ_GATE     = 8;
localparam integer AO_CNT_LOST         = 9;
localparam integer AO_CNT_SUBSET_MARK  = 10;
localparam integer AO_CNT_TIME_MARK    = 11;
localparam integer AO_CNT_EMPTY_RANGE  = 12;
localparam integer AO_CNT_CLAMP        = 13;
localparam integer AO_CNT_ACC_SAT      = 14;
localparam integer AO_CNT_UPDATE_SAT   = 15;
localparam integer AO_CNT_FRAME_ERR    = 16;
localparam integer AO_CNT_EMPTY_SUBSET = 17;
localparam integer AO_CNT_SWEEPS       = 18;
localparam integer AO_CNT_SUBSET_ERR   = 19;
localparam integer AO_CNT_RESYNC       = 20;
localparam integer AO_CNT_COUNT        = 21;

// Table selects on the table write bus
localparam [1:0] AO_TBL_TOF            = 2'd0;
localparam [1:0] AO_TBL_INRING_X       = 2'd1;
localparam [1:0] AO_TBL_INRING_Y       = 2'd2;
localparam [1:0] AO_TBL_RING           = 2'd3;
