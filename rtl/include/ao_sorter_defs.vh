// =============================================================================
// ao_sorter_defs.vh : coincidence sorter fields, codes and addresses
// =============================================================================

// -----------------------------------------------------------------------------
// Widths
// -----------------------------------------------------------------------------
localparam integer AO_SO_TIME_W         = 27;   // 1/64 ns units, wraps at 2^27
localparam integer AO_SO_TIME48_W       = 48;
localparam integer AO_SO_WRAP_W         = AO_SO_TIME48_W - AO_SO_TIME_W;
localparam integer AO_SO_RING_W         = 7;
localparam integer AO_SO_INDEX_W        = 10;
localparam integer AO_SO_ENERGY_W       = 10;   // keV
localparam integer AO_SO_INPUT_W        = 3;    // up to eight inputs
localparam integer AO_SO_INPUTS_MAX     = 8;
localparam integer AO_SO_SINGLE_W       = 64;
localparam integer AO_SO_EVENT_W        = 128;
localparam integer AO_SO_AXIL_ADDR_W    = 12;
localparam integer AO_SO_AXIL_DATA_W    = 32;
localparam integer AO_SO_COUNTER_W      = 48;
localparam integer AO_SO_TOF_W          = 10;
localparam integer AO_SO_CRC_W          = 8;

// -----------------------------------------------------------------------------
// Single word fields (msb, lsb)
// -----------------------------------------------------------------------------
localparam integer AO_SW_KIND_MSB       = 63;
localparam integer AO_SW_KIND_LSB       = 62;
localparam integer AO_SW_RING_MSB       = 61;
localparam integer AO_SW_RING_LSB       = 55;
localparam integer AO_SW_INDEX_MSB      = 54;
localparam integer AO_SW_INDEX_LSB      = 45;
localparam integer AO_SW_ENERGY_MSB     = 44;
localparam integer AO_SW_ENERGY_LSB     = 35;
localparam integer AO_SW_TIME_MSB       = 34;
localparam integer AO_SW_TIME_LSB       = 8;
localparam integer AO_SW_CRC_MSB        = 7;
localparam integer AO_SW_CRC_LSB        = 0;

localparam [1:0] AO_SW_KIND_SINGLE      = 2'b00;
localparam [1:0] AO_SW_KIND_TIME        = 2'b01;

// CRC-8 of the kernel's event word, over bits 63:8 here
localparam [7:0] AO_SO_CRC_POLY         = 8'h07;
localparam [7:0] AO_SO_CRC_INIT         = 8'hFF;

// -----------------------------------------------------------------------------
// Screened element, input screen to merge
// -----------------------------------------------------------------------------
// Members share the element layout below bit 54.
localparam integer AO_EL_TIME_LSB       = 0;
localparam integer AO_EL_ENERGY_LSB     = AO_EL_TIME_LSB + AO_SO_TIME_W;
localparam integer AO_EL_INDEX_LSB      = AO_EL_ENERGY_LSB + AO_SO_ENERGY_W;
localparam integer AO_EL_RING_LSB       = AO_EL_INDEX_LSB + AO_SO_INDEX_W;
localparam integer AO_MEMBER_W          = AO_EL_RING_LSB + AO_SO_RING_W;
localparam integer AO_EL_KIND_LSB       = AO_MEMBER_W;
localparam integer AO_EL_W              = AO_EL_KIND_LSB + 2;

// Merged element adds the input index above the element
localparam integer AO_ME_INPUT_LSB      = AO_EL_W;
localparam integer AO_ME_W              = AO_ME_INPUT_LSB + AO_SO_INPUT_W;

// Element kinds; END is made by the merge at the end of a flush
localparam [1:0] AO_EL_KIND_SINGLE      = 2'b00;
localparam [1:0] AO_EL_KIND_TIME        = 2'b01;
localparam [1:0] AO_EL_KIND_END         = 2'b10;

// -----------------------------------------------------------------------------
// Group item, window to pair former
// -----------------------------------------------------------------------------
// A prompt group lists its singles in merged order. A delayed group holds its
// opener as member 0 and the partners after it. The member field width
// follows MULT_MAX, so it is given as a function of it.
localparam integer AO_GI_KIND_LSB       = 0;
localparam integer AO_GI_OVERFLOW       = 2;
localparam integer AO_GI_COUNT_LSB      = 3;
localparam integer AO_GI_COUNT_W        = 4;    // members held, 1 to MULT_MAX
localparam integer AO_GI_MARK_LSB       = AO_GI_COUNT_LSB + AO_GI_COUNT_W;
localparam integer AO_GI_MEMBER_LSB     = AO_GI_MARK_LSB + AO_SO_TIME48_W;

localparam [1:0] AO_GI_KIND_GROUP       = 2'b00;
localparam [1:0] AO_GI_KIND_MARK        = 2'b01;
localparam [1:0] AO_GI_KIND_END         = 2'b10;

// -----------------------------------------------------------------------------
// Pair item, pair former to formatter
// -----------------------------------------------------------------------------
localparam integer AO_PI_KIND_LSB       = 0;
localparam integer AO_PI_RING_A_LSB     = 2;
localparam integer AO_PI_INDEX_A_LSB    = AO_PI_RING_A_LSB + AO_SO_RING_W;
localparam integer AO_PI_RING_B_LSB     = AO_PI_INDEX_A_LSB + AO_SO_INDEX_W;
localparam integer AO_PI_INDEX_B_LSB    = AO_PI_RING_B_LSB + AO_SO_RING_W;
localparam integer AO_PI_TOF_LSB        = AO_PI_INDEX_B_LSB + AO_SO_INDEX_W;
localparam integer AO_PI_MARK_LSB       = AO_PI_TOF_LSB + AO_SO_TOF_W;
localparam integer AO_PI_W              = AO_PI_MARK_LSB + AO_SO_TIME48_W;

localparam [1:0] AO_PI_KIND_PAIR        = 2'b00;
localparam [1:0] AO_PI_KIND_MARK        = 2'b01;
localparam [1:0] AO_PI_KIND_END         = 2'b10;

// -----------------------------------------------------------------------------
// Output event word (the kernel's)
// -----------------------------------------------------------------------------
localparam integer AO_OW_KIND_MSB       = 127;
localparam integer AO_OW_KIND_LSB       = 126;
localparam integer AO_OW_CODE_MSB       = 125;
localparam integer AO_OW_CODE_LSB       = 122;
localparam integer AO_OW_RING_A_MSB     = 125;
localparam integer AO_OW_RING_A_LSB     = 119;
localparam integer AO_OW_INDEX_A_MSB    = 118;
localparam integer AO_OW_INDEX_A_LSB    = 109;
localparam integer AO_OW_RING_B_MSB     = 108;
localparam integer AO_OW_RING_B_LSB     = 102;
localparam integer AO_OW_INDEX_B_MSB    = 101;
localparam integer AO_OW_INDEX_B_LSB    = 92;
localparam integer AO_OW_TOF_MSB        = 91;
localparam integer AO_OW_TOF_LSB        = 82;
localparam integer AO_OW_MULT_MSB       = 81;
localparam integer AO_OW_MULT_LSB       = 58;
localparam integer AO_OW_ADD_MSB        = 57;
localparam integer AO_OW_ADD_LSB        = 34;
localparam integer AO_OW_GATE_MSB       = 33;
localparam integer AO_OW_GATE_LSB       = 30;
localparam integer AO_OW_TIME_MSB       = 63;
localparam integer AO_OW_TIME_LSB       = 16;
localparam integer AO_OW_SEQ_MSB        = 15;
localparam integer AO_OW_SEQ_LSB        = 8;
localparam integer AO_OW_CRC_MSB        = 7;
localparam integer AO_OW_CRC_LSB        = 0;

localparam [1:0] AO_OW_KIND_EVENT       = 2'b00;
localparam [1:0] AO_OW_KIND_MARKER      = 2'b01;
localparam [3:0] AO_OW_CODE_TIME        = 4'd1;

// -----------------------------------------------------------------------------
// Register widths
// -----------------------------------------------------------------------------
localparam integer AO_SO_WINDOW_W       = 16;
localparam integer AO_SO_DELAY_W        = 20;
localparam integer AO_SO_RECIP_W        = 20;   // TOF_RECIP, unsigned Q4.16
localparam integer AO_SO_RECIP_FRAC     = 16;
localparam integer AO_SO_MULT_W         = 24;
localparam integer AO_SO_ADD_W          = 24;
localparam integer AO_SO_GATE_W         = 4;
localparam integer AO_SO_SHIFT_W        = 5;
localparam integer AO_SO_TIMEOUT_W      = 24;
localparam integer AO_SO_JUMP_W         = 26;
localparam integer AO_SO_RESYNC_W       = 8;
localparam integer AO_SO_RCOUNT_W       = 8;    // RING_COUNT, 1 to 128
localparam integer AO_SO_CCOUNT_W       = 11;   // CRYSTALS_PER_RING, 1 to 1024
localparam integer AO_SO_POLICY_W       = 2;

// Multiple-coincidence policies
localparam [1:0] AO_POLICY_DISCARD      = 2'd0;
localparam [1:0] AO_POLICY_ALL          = 2'd1;
localparam [1:0] AO_POLICY_ENERGY       = 2'd2;

// -----------------------------------------------------------------------------
// Register addresses
// -----------------------------------------------------------------------------
localparam [11:0] AO_SR_ID              = 12'h000;
localparam [11:0] AO_SR_VERSION         = 12'h004;
localparam [11:0] AO_SR_HW_CONFIG       = 12'h008;
localparam [11:0] AO_SR_CTRL            = 12'h00C;
localparam [11:0] AO_SR_STATUS          = 12'h010;
localparam [11:0] AO_SR_STICKY          = 12'h014;
localparam [11:0] AO_SR_IRQ_ENABLE      = 12'h018;
localparam [11:0] AO_SR_WINDOW          = 12'h020;
localparam [11:0] AO_SR_DELAY           = 12'h024;
localparam [11:0] AO_SR_E_LOW           = 12'h028;
localparam [11:0] AO_SR_E_HIGH          = 12'h02C;
localparam [11:0] AO_SR_RING_COUNT      = 12'h030;
localparam [11:0] AO_SR_CRYSTALS        = 12'h034;
localparam [11:0] AO_SR_NEAR_MIN        = 12'h038;
localparam [11:0] AO_SR_RING_DIFF_MAX   = 12'h03C;
localparam [11:0] AO_SR_POLICY          = 12'h040;
localparam [11:0] AO_SR_TOF_RECIP       = 12'h044;
localparam [11:0] AO_SR_MULT            = 12'h048;
localparam [11:0] AO_SR_ADD             = 12'h04C;
localparam [11:0] AO_SR_GATE            = 12'h050;
localparam [11:0] AO_SR_MARK_SHIFT      = 12'h054;
localparam [11:0] AO_SR_TIMEOUT         = 12'h058;
localparam [11:0] AO_SR_JUMP_MAX        = 12'h05C;
localparam [11:0] AO_SR_RESYNC_LENGTH   = 12'h060;
localparam [11:0] AO_SR_COUNTER_BASE    = 12'h400;

localparam [31:0] AO_SO_ID_VALUE        = 32'h414F_5343;   // "AOSC"
localparam [31:0] AO_SO_VERSION_VALUE   = 32'h0001_0001;   // 1.1

// CTRL, STATUS and STICKY bits
localparam integer AO_SC_RUN            = 0;
localparam integer AO_SC_FLUSH          = 1;
localparam integer AO_SC_COUNTER_CLEAR  = 2;
localparam integer AO_SS_EMPTY          = 0;
localparam integer AO_SS_FLUSHING       = 1;
localparam integer AO_SS_QUIET_LSB      = 8;
localparam integer AO_SK_FLUSH_DONE     = 0;
localparam integer AO_SK_TIMEOUT        = 1;
localparam integer AO_SK_LATE           = 2;
localparam integer AO_SK_SATURATED      = 3;
localparam integer AO_SK_CONFIG_ERROR   = 4;
localparam integer AO_SK_W              = 5;

// Reset values
localparam [AO_SO_WINDOW_W-1:0]  AO_SO_WINDOW_RESET  = 16'd301;      // 4.7 ns
localparam [AO_SO_DELAY_W-1:0]   AO_SO_DELAY_RESET   = 20'd6400;     // 100 ns
localparam [AO_SO_ENERGY_W-1:0]  AO_SO_E_LOW_RESET   = 10'd350;
localparam [AO_SO_ENERGY_W-1:0]  AO_SO_E_HIGH_RESET  = 10'd650;
localparam [AO_SO_RCOUNT_W-1:0]  AO_SO_RCOUNT_RESET  = 8'd128;
localparam [AO_SO_CCOUNT_W-1:0]  AO_SO_CCOUNT_RESET  = 11'd1024;
localparam [AO_SO_INDEX_W-1:0]   AO_SO_NEAR_RESET    = 10'd0;
localparam [AO_SO_RING_W-1:0]    AO_SO_RDIFF_RESET   = 7'd127;
localparam [AO_SO_RECIP_W-1:0]   AO_SO_RECIP_RESET   = 20'h10000;    // 1.0
localparam [AO_SO_MULT_W-1:0]    AO_SO_MULT_RESET    = 24'h100000;   // 1.0
localparam [AO_SO_TIMEOUT_W-1:0] AO_SO_TIMEOUT_RESET = 24'd65536;
localparam [AO_SO_JUMP_W-1:0]    AO_SO_JUMP_RESET    = 26'h100000;
localparam [AO_SO_RESYNC_W-1:0]  AO_SO_RESYNC_RESET  = 8'd4;

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------
// Counter k has its low word at COUNTER_BASE + 8k and its high word at +4.
// Input i owns k = 16i + class, and the global counters start at k = 128.
localparam integer AO_SO_INPUT_STRIDE   = 16;
localparam integer AO_SO_GLOBAL_BASE    = 128;

// Per input classes
localparam integer AO_CI_SINGLES        = 0;
localparam integer AO_CI_TIME_WORDS     = 1;
localparam integer AO_CI_CRC            = 2;
localparam integer AO_CI_KIND           = 3;
localparam integer AO_CI_RANGE          = 4;
localparam integer AO_CI_ORDER          = 5;
localparam integer AO_CI_ENERGY         = 6;
localparam integer AO_CI_TIMEOUTS       = 7;
localparam integer AO_CI_RESYNCS        = 8;
localparam integer AO_CI_LATE           = 9;
localparam integer AO_CI_COUNT          = 10;
// Classes 0 to 8 come from the input screen, class 9 from the merge
localparam integer AO_CI_SCREEN_COUNT   = 9;

// Global counters, the prompt block then the same block for delayed groups
localparam integer AO_CG_GROUPS         = 0;
localparam integer AO_CG_LONE           = 1;
localparam integer AO_CG_MULT_DISCARD   = 2;
localparam integer AO_CG_MULT_PAIRED    = 3;
localparam integer AO_CG_OVERFLOWS      = 4;
localparam integer AO_CG_GEOMETRY       = 5;
localparam integer AO_CG_TOF            = 6;
localparam integer AO_CG_WORDS          = 7;
localparam integer AO_CG_BLOCK          = 8;    // pair former and formatter pulses
localparam integer AO_CG_PROMPT_BASE    = 0;
localparam integer AO_CG_DELAYED_BASE   = 8;
localparam integer AO_CG_TIME_MARKS     = 16;
localparam integer AO_CG_WINDOW_SINGLES = 17;
localparam integer AO_CG_COUNT          = 18;

// Pulse bit of one pair former and formatter pair within its block
localparam integer AO_PP_GROUPS         = AO_CG_GROUPS;
localparam integer AO_PP_LONE           = AO_CG_LONE;
localparam integer AO_PP_MULT_DISCARD   = AO_CG_MULT_DISCARD;
localparam integer AO_PP_MULT_PAIRED    = AO_CG_MULT_PAIRED;
localparam integer AO_PP_OVERFLOWS      = AO_CG_OVERFLOWS;
localparam integer AO_PP_GEOMETRY       = AO_CG_GEOMETRY;
localparam integer AO_PP_TOF            = AO_CG_TOF;
localparam integer AO_PP_W              = 7;
