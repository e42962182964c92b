// =============================================================================
// ao_motion_defs.vh : motion corrector fields, formats and addresses
// =============================================================================

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
localparam integer AO_MC_EVENT_W        = 128;
localparam integer AO_MC_POSE_W         = 256;
localparam integer AO_MC_AXIL_ADDR_W    = 12;
localparam integer AO_MC_AXIL_DATA_W    = 32;
localparam integer AO_MC_COUNTER_W      = 48;
localparam integer AO_MC_CRC_W          = 8;
localparam integer AO_MC_SEQ_W          = 8;
localparam integer AO_MC_TIME_W         = 48;
localparam integer AO_MC_RING_W         = 7;
localparam integer AO_MC_INDEX_W        = 10;
localparam integer AO_MC_TOF_W          = 10;
localparam integer AO_MC_RINGS_MAX      = 128;
localparam integer AO_MC_CRYSTALS_MAX   = 1024;
localparam integer AO_MC_PASS_W         = 112;  // word bits 127:16 down the pipeline

// CRC-8 of the kernel, over bits 127:8 of an event word and 255:8 of a pose
localparam [7:0] AO_MC_CRC_POLY         = 8'h07;
localparam [7:0] AO_MC_CRC_INIT         = 8'hFF;

// -----------------------------------------------------------------------------
// Pose word fields (msb, lsb)
// -----------------------------------------------------------------------------
localparam integer AO_PW_KIND_MSB       = 255;
localparam integer AO_PW_KIND_LSB       = 254;
localparam integer AO_PW_QW_MSB         = 237;
localparam integer AO_PW_QW_LSB         = 214;
localparam integer AO_PW_QX_MSB         = 213;
localparam integer AO_PW_QX_LSB         = 190;
localparam integer AO_PW_QY_MSB         = 189;
localparam integer AO_PW_QY_LSB         = 166;
localparam integer AO_PW_QZ_MSB         = 165;
localparam integer AO_PW_QZ_LSB         = 142;
localparam integer AO_PW_TX_MSB         = 141;
localparam integer AO_PW_TX_LSB         = 116;
localparam integer AO_PW_TY_MSB         = 115;
localparam integer AO_PW_TY_LSB         = 90;
localparam integer AO_PW_TZ_MSB         = 89;
localparam integer AO_PW_TZ_LSB         = 64;
localparam integer AO_PW_TIME_MSB       = 63;
localparam integer AO_PW_TIME_LSB       = 16;
localparam integer AO_PW_SEQ_MSB        = 15;
localparam integer AO_PW_SEQ_LSB        = 8;
localparam integer AO_PW_CRC_MSB        = 7;
localparam integer AO_PW_CRC_LSB        = 0;

localparam [1:0] AO_PW_KIND_POSE        = 2'b00;

// -----------------------------------------------------------------------------
// Event and marker word fields (the kernel's)
// -----------------------------------------------------------------------------
localparam integer AO_MW_KIND_MSB       = 127;
localparam integer AO_MW_KIND_LSB       = 126;
localparam integer AO_MW_CODE_MSB       = 125;
localparam integer AO_MW_CODE_LSB       = 122;
localparam integer AO_MW_RING_A_MSB     = 125;
localparam integer AO_MW_RING_A_LSB     = 119;
localparam integer AO_MW_INDEX_A_MSB    = 118;
localparam integer AO_MW_INDEX_A_LSB    = 109;
localparam integer AO_MW_RING_B_MSB     = 108;
localparam integer AO_MW_RING_B_LSB     = 102;
localparam integer AO_MW_INDEX_B_MSB    = 101;
localparam integer AO_MW_INDEX_B_LSB    = 92;
localparam integer AO_MW_TOF_MSB        = 91;
localparam integer AO_MW_TOF_LSB        = 82;
localparam integer AO_MW_TIME_MSB       = 63;
localparam integer AO_MW_TIME_LSB       = 16;
localparam integer AO_MW_SEQ_MSB        = 15;
localparam integer AO_MW_SEQ_LSB        = 8;
localparam integer AO_MW_CRC_MSB        = 7;
localparam integer AO_MW_CRC_LSB        = 0;

localparam [1:0] AO_MW_KIND_EVENT       = 2'b00;
localparam [1:0] AO_MW_KIND_MARKER      = 2'b01;
localparam [3:0] AO_MW_CODE_SUBSET      = 4'd0;
localparam [3:0] AO_MW_CODE_TIME        = 4'd1;

// -----------------------------------------------------------------------------
// Numeric formats: total width and fraction bits
// -----------------------------------------------------------------------------
// Pose
localparam integer AO_MC_QUAT_W         = 24;   // signed Q1.22
localparam integer AO_MC_QUAT_FRAC      = 22;
localparam integer AO_MC_TRANS_W        = 26;   // signed Q9.16 mm
localparam integer AO_MC_MAT_W          = 26;   // signed Q1.24
localparam integer AO_MC_MAT_FRAC       = 24;
localparam integer AO_MC_NORM_W         = 48;   // w^2 + x^2 + y^2 + z^2, unsigned Q3.44
localparam integer AO_MC_NORM_FRAC      = 44;

// Positions and lengths in mm
localparam integer AO_MC_POS_W          = 29;   // signed Q12.16
localparam integer AO_MC_POS_FRAC       = 16;
localparam integer AO_MC_SUM_W          = 30;   // A' + B', signed Q13.16
localparam integer AO_MC_LENGTH_SQ_W    = 53;   // L^2, unsigned Q21.32
localparam integer AO_MC_LENGTH_W       = 27;   // L, unsigned Q11.16

// Angles in turns
localparam integer AO_MC_ANGLE_W        = 32;   // unsigned Q0.32, modulo one turn
localparam integer AO_MC_CORDIC_W       = 37;   // x and y, signed Q14.22
localparam integer AO_MC_CORDIC_FRAC    = 22;
localparam integer AO_MC_CORDIC_GUARD   = 6;
localparam integer AO_MC_CORDIC_ITER    = 24;
localparam integer AO_MC_CORDIC_Z_W     = 32;   // residual angle, signed Q0.32

// Line and cylinder, mm^2 and mm^4
localparam integer AO_MC_QUAD_FRAC      = 8;
localparam integer AO_MC_A_W            = 29;   // a, unsigned Q21.8
localparam integer AO_MC_H_W            = 30;   // h, signed Q21.8
localparam integer AO_MC_C_W            = 30;   // c for RADIUS and FOV_RADIUS, signed Q21.8
localparam integer AO_MC_DISC_W         = 60;   // D and the guard, signed Q43.16
localparam integer AO_MC_DISC_FRAC      = 16;
localparam integer AO_MC_ROOT_W         = 30;   // sqrt(D), unsigned Q22.8
localparam integer AO_MC_A_MIN          = 1 << 20;  // 4096 mm^2 in Q21.8

// Reciprocal and square root leaves
localparam integer AO_MC_SEED_FRAC      = 31;
localparam integer AO_MC_RECIP_Y_W      = 32;   // unsigned Q1.31
localparam integer AO_MC_RECIP_EXP_W    = 5;    // msb(a)
localparam integer AO_MC_RECIP_SEED_N   = 64;
localparam integer AO_MC_RSQRT_SEED_LO  = 32;   // inverse square root seed index range
localparam integer AO_MC_RSQRT_SEED_HI  = 127;
localparam integer AO_MC_NEWTON_STEPS   = 2;

// Line parameters and endpoints
localparam integer AO_MC_U_W            = 30;   // u1, u2, h / a, sqrt(D) / a, signed Q5.24
localparam integer AO_MC_U_FRAC         = 24;
localparam integer AO_MC_OFFSET_W       = 32;   // TOF offset, signed Q15.16 mm, saturated

// Re-binning
localparam integer AO_MC_INDEX_VAL_W    = 43;   // (theta - PHI0) N, unsigned Q11.32
localparam integer AO_MC_RECIP_FRAC     = 28;
localparam integer AO_MC_BIN_FRAC       = AO_MC_POS_FRAC + AO_MC_RECIP_FRAC;

// -----------------------------------------------------------------------------
// Latencies in cycles
// -----------------------------------------------------------------------------
// Stage 0 is the cycle in which a word leaves the screen. Each unit's
// latency runs from its input stage to its output stage.
localparam integer AO_MC_SCREEN_LATENCY    = 2;    // input transfer to stage 0
localparam integer AO_MC_ENDPOINT_LATENCY  = 30;
localparam integer AO_MC_INTERSECT_LATENCY = 32;
localparam integer AO_MC_REBIN_LATENCY     = 28;
localparam integer AO_MC_FORMAT_LATENCY    = 2;    // to the FIFO write
localparam integer AO_MC_FIFO_LATENCY      = 2;    // FIFO write to output valid
localparam integer AO_MC_CREDIT_LATENCY    = 2;    // FIFO read or drop to credit
localparam integer AO_MC_PIPE_LATENCY      = AO_MC_ENDPOINT_LATENCY
                                            + AO_MC_INTERSECT_LATENCY
                                            + AO_MC_REBIN_LATENCY
                                            + AO_MC_FORMAT_LATENCY;
localparam integer AO_MC_LATENCY           = AO_MC_SCREEN_LATENCY
                                            + AO_MC_PIPE_LATENCY
                                            + AO_MC_FIFO_LATENCY;

// Arithmetic leaves
localparam integer AO_MC_MUL_LATENCY       = 2;
localparam integer AO_MC_RECIP_LATENCY     = 11;
localparam integer AO_MC_SQRT_LATENCY      = 18;
localparam integer AO_MC_CORDIC_LATENCY    = AO_MC_CORDIC_ITER;

// Stage in which the endpoint unit reads the pose bank
localparam integer AO_MC_BANK_READ_STAGE   = 27;

// Output FIFO: at least the words that credit can have in flight
localparam integer AO_MC_FIFO_MIN_DEPTH    = AO_MC_PIPE_LATENCY
                                            + AO_MC_CREDIT_LATENCY
                                            + AO_MC_FIFO_LATENCY;
localparam integer AO_MC_FIFO_DEPTH        = 128;
localparam integer AO_MC_FIFO_ADDR_W       = 7;

// Pose intake
localparam integer AO_MC_POSE_DEPTH        = 8;
localparam integer AO_MC_POSE_LEVEL_W      = 4;
localparam integer AO_MC_POSE_INTERVAL     = 4;    // cycles between pose transfers
localparam integer AO_MC_POSE_LATENCY      = 8;    // pose transfer to queue entry

// -----------------------------------------------------------------------------
// Drop classes, rebin to format
// -----------------------------------------------------------------------------
localparam [1:0] AO_MC_DROP_NONE        = 2'd0;
localparam [1:0] AO_MC_DROP_MISS        = 2'd1;
localparam [1:0] AO_MC_DROP_AXIAL       = 2'd2;
localparam [1:0] AO_MC_DROP_TOF         = 2'd3;

// -----------------------------------------------------------------------------
// Register widths
// -----------------------------------------------------------------------------
localparam integer AO_MC_RADIUS_W       = 25;   // unsigned Q9.16 mm
localparam integer AO_MC_CCOUNT_W       = 11;   // CRYSTALS_PER_RING, 1 to 1024
localparam integer AO_MC_RCOUNT_W       = 8;    // RING_COUNT, 1 to 128
localparam integer AO_MC_PITCH_W        = 19;   // unsigned Q3.16 mm
localparam integer AO_MC_RECIP_W        = 29;   // unsigned Q1.28 per mm
localparam integer AO_MC_BIN_WIDTH_W    = 22;   // unsigned Q6.16 mm
localparam integer AO_MC_TOF_LIMIT_W    = 9;
localparam integer AO_MC_RESYNC_W       = 8;
localparam integer AO_MC_WAIT_W         = 24;
localparam integer AO_MC_NORM_TOL_W     = 24;   // unsigned Q0.32, at most 2^-8

// -----------------------------------------------------------------------------
// Register addresses
// -----------------------------------------------------------------------------
localparam [11:0] AO_MR_ID              = 12'h000;
localparam [11:0] AO_MR_VERSION         = 12'h004;
localparam [11:0] AO_MR_HW_CONFIG       = 12'h008;
localparam [11:0] AO_MR_CTRL            = 12'h00C;
localparam [11:0] AO_MR_STATUS          = 12'h010;
localparam [11:0] AO_MR_STICKY          = 12'h014;
localparam [11:0] AO_MR_IRQ_ENABLE      = 12'h018;
localparam [11:0] AO_MR_RADIUS          = 12'h020;
localparam [11:0] AO_MR_FOV_RADIUS      = 12'h024;
localparam [11:0] AO_MR_CRYSTALS        = 12'h028;
localparam [11:0] AO_MR_RING_COUNT      = 12'h02C;
localparam [11:0] AO_MR_RING_PITCH      = 12'h030;
localparam [11:0] AO_MR_RING_RECIP      = 12'h034;
localparam [11:0] AO_MR_PHI0            = 12'h038;
localparam [11:0] AO_MR_ANGLE_STEP      = 12'h03C;
localparam [11:0] AO_MR_TOF_BIN_WIDTH   = 12'h040;
localparam [11:0] AO_MR_TOF_BIN_RECIP   = 12'h044;
localparam [11:0] AO_MR_TOF_LIMIT       = 12'h048;
localparam [11:0] AO_MR_RESYNC_LENGTH   = 12'h04C;
localparam [11:0] AO_MR_POSE_WAIT       = 12'h050;
localparam [11:0] AO_MR_NORM_TOL        = 12'h054;
localparam [11:0] AO_MR_CONFIG_FIRST    = AO_MR_RADIUS;
localparam [11:0] AO_MR_CONFIG_LAST     = AO_MR_NORM_TOL;
localparam [11:0] AO_MR_MARK_TIME_LO    = 12'h080;
localparam [11:0] AO_MR_MARK_TIME_HI    = 12'h084;
localparam [11:0] AO_MR_POSE_TIME_LO    = 12'h088;
localparam [11:0] AO_MR_POSE_TIME_HI    = 12'h08C;
localparam [11:0] AO_MR_POSE_W          = 12'h090;
localparam [11:0] AO_MR_POSE_X          = 12'h094;
localparam [11:0] AO_MR_POSE_Y          = 12'h098;
localparam [11:0] AO_MR_POSE_Z          = 12'h09C;
localparam [11:0] AO_MR_POSE_TX         = 12'h0A0;
localparam [11:0] AO_MR_POSE_TY         = 12'h0A4;
localparam [11:0] AO_MR_POSE_TZ         = 12'h0A8;
localparam [11:0] AO_MR_COUNTER_BASE    = 12'h400;

localparam [31:0] AO_MC_ID_VALUE        = 32'h414F_4D43;   // "AOMC"
localparam [31:0] AO_MC_VERSION_VALUE   = 32'h0001_0002;   // 1.2

// CTRL, STATUS and STICKY bits
localparam integer AO_MX_RUN            = 0;
localparam integer AO_MX_COUNTER_CLEAR  = 1;
localparam integer AO_MX_RESYNC         = 2;
localparam integer AO_MX_POSE_CLEAR     = 3;
localparam integer AO_MS_IDLE           = 0;
localparam integer AO_MS_WAITING        = 1;
localparam integer AO_MS_BANK           = 2;
localparam integer AO_MS_EVENT_SEEDED   = 3;
localparam integer AO_MS_POSE_SEEDED    = 4;
localparam integer AO_MS_LEVEL_LSB      = 8;
localparam integer AO_MK_EVENT_ERROR    = 0;
localparam integer AO_MK_POSE_ERROR     = 1;
localparam integer AO_MK_POSE_LATE      = 2;
localparam integer AO_MK_SATURATED      = 3;
localparam integer AO_MK_CONFIG_ERROR   = 4;
localparam integer AO_MK_W              = 5;

// HW_CONFIG fields
localparam integer AO_MH_POSE_DEPTH_LSB = 0;
localparam integer AO_MH_FIFO_DEPTH_LSB = 8;
localparam integer AO_MH_LATENCY_LSB    = 20;

// Reset values
localparam [AO_MC_RADIUS_W-1:0]    AO_MC_RADIUS_RESET   = 25'h190_0000;   // 400 mm
localparam [AO_MC_RADIUS_W-1:0]    AO_MC_FOV_RESET      = 25'h168_0000;   // 360 mm
localparam [AO_MC_CCOUNT_W-1:0]    AO_MC_CCOUNT_RESET   = 11'd1024;
localparam [AO_MC_RCOUNT_W-1:0]    AO_MC_RCOUNT_RESET   = 8'd128;
localparam [AO_MC_PITCH_W-1:0]     AO_MC_PITCH_RESET    = 19'h4_0000;     // 4 mm
localparam [AO_MC_RECIP_W-1:0]     AO_MC_RING_RECIP_RESET = 29'h400_0000; // 1 / 4 mm
localparam [AO_MC_ANGLE_W-1:0]     AO_MC_PHI0_RESET     = 32'h0000_0000;
localparam [AO_MC_ANGLE_W-1:0]     AO_MC_STEP_RESET     = 32'h0040_0000;  // 1 / 1024 turn
localparam [AO_MC_BIN_WIDTH_W-1:0] AO_MC_BIN_RESET      = 22'h02_0000;    // 2 mm
localparam [AO_MC_RECIP_W-1:0]     AO_MC_BIN_RECIP_RESET = 29'h800_0000;  // 1 / 2 mm
localparam [AO_MC_TOF_LIMIT_W-1:0] AO_MC_TOF_LIMIT_RESET = 9'd511;
localparam [AO_MC_RESYNC_W-1:0]    AO_MC_RESYNC_RESET   = 8'd8;
localparam [AO_MC_WAIT_W-1:0]      AO_MC_WAIT_RESET     = 24'd4096;
localparam [AO_MC_NORM_TOL_W-1:0]  AO_MC_NORM_TOL_RESET = 24'h01_0000;    // 2^-16

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------
// Counter k has its low word at COUNTER_BASE + 8k and its high word at +4.
localparam integer AO_CM_WORDS_RECEIVED = 0;
localparam integer AO_CM_EVENTS_WRITTEN = 1;
localparam integer AO_CM_MARKERS_WRITTEN = 2;
localparam integer AO_CM_CRC            = 3;
localparam integer AO_CM_STALE          = 4;
localparam integer AO_CM_FORMAT         = 5;
localparam integer AO_CM_CRYSTAL        = 6;
localparam integer AO_CM_MISS           = 7;
localparam integer AO_CM_AXIAL          = 8;
localparam integer AO_CM_TOF            = 9;
localparam integer AO_CM_WORDS_LOST     = 10;
localparam integer AO_CM_RESYNCS        = 11;
localparam integer AO_CM_TIME_MARKS     = 12;
localparam integer AO_CM_POSES_RECEIVED = 13;
localparam integer AO_CM_POSES_ACCEPTED = 14;
localparam integer AO_CM_POSE_CRC       = 15;
localparam integer AO_CM_POSE_FORMAT    = 16;
localparam integer AO_CM_POSE_ORDER     = 17;
localparam integer AO_CM_POSE_NORM      = 18;
localparam integer AO_CM_POSES_LOST     = 19;
localparam integer AO_CM_POSES_APPLIED  = 20;
localparam integer AO_CM_POSE_LATE      = 21;
localparam integer AO_CM_COUNT          = 22;

// -----------------------------------------------------------------------------
// Counter pulse buses, units to registers
// -----------------------------------------------------------------------------
// Screen, 15 bits
localparam integer AO_SC_WORDS          = 0;
localparam integer AO_SC_CRC            = 1;
localparam integer AO_SC_STALE          = 2;
localparam integer AO_SC_FORMAT         = 3;
localparam integer AO_SC_CRYSTAL        = 4;
localparam integer AO_SC_RESYNCS        = 5;
localparam integer AO_SC_TIME_MARKS     = 6;
localparam integer AO_SC_LOST_LSB       = 7;    // WORDS_LOST amount, 8 bits
localparam integer AO_SC_W              = 15;

// Pose unit, 16 bits
localparam integer AO_PC_RECEIVED       = 0;
localparam integer AO_PC_ACCEPTED       = 1;
localparam integer AO_PC_CRC            = 2;
localparam integer AO_PC_FORMAT         = 3;
localparam integer AO_PC_ORDER          = 4;
localparam integer AO_PC_NORM           = 5;
localparam integer AO_PC_APPLIED        = 6;
localparam integer AO_PC_LATE           = 7;
localparam integer AO_PC_LOST_LSB       = 8;    // POSES_LOST amount, 8 bits
localparam integer AO_PC_W              = 16;

// Format, 5 bits
localparam integer AO_FC_EVENTS         = 0;
localparam integer AO_FC_MARKERS        = 1;
localparam integer AO_FC_MISS           = 2;
localparam integer AO_FC_AXIAL          = 3;
localparam integer AO_FC_TOF            = 4;
localparam integer AO_FC_W              = 5;

// -----------------------------------------------------------------------------
// Pose buses
// -----------------------------------------------------------------------------
// Matrix element Mij sits at AO_MC_MAT_W * (3i + j), translation x, y, z at
// AO_MC_TRANS_W * 0, 1, 2.
localparam integer AO_MC_MATRIX_W       = 9 * AO_MC_MAT_W;       // 234
localparam integer AO_MC_TRANS_BUS_W    = 3 * AO_MC_TRANS_W;     // 78
localparam integer AO_MC_QUAT_BUS_W     = 4 * AO_MC_QUAT_W;      // w, x, y, z from the top

// Pose in force: {time, w, x, y, z, tx, ty, tz}
localparam integer AO_PF_TZ_LSB         = 0;
localparam integer AO_PF_TY_LSB         = AO_PF_TZ_LSB + AO_MC_TRANS_W;
localparam integer AO_PF_TX_LSB         = AO_PF_TY_LSB + AO_MC_TRANS_W;
localparam integer AO_PF_QZ_LSB         = AO_PF_TX_LSB + AO_MC_TRANS_W;
localparam integer AO_PF_QY_LSB         = AO_PF_QZ_LSB + AO_MC_QUAT_W;
localparam integer AO_PF_QX_LSB         = AO_PF_QY_LSB + AO_MC_QUAT_W;
localparam integer AO_PF_QW_LSB         = AO_PF_QX_LSB + AO_MC_QUAT_W;
localparam integer AO_PF_TIME_LSB       = AO_PF_QW_LSB + AO_MC_QUAT_W;
localparam integer AO_PF_W              = AO_PF_TIME_LSB + AO_MC_TIME_W;  // 222

// Identity pose
localparam [AO_MC_QUAT_W-1:0] AO_MC_QUAT_ONE = 24'h40_0000;       // 1.0 in Q1.22
localparam [AO_MC_MAT_W-1:0]  AO_MC_MAT_ONE  = 26'h100_0000;      // 1.0 in Q1.24
