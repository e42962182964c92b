// =============================================================================
// ao_size_full.vh : full size configuration
// =============================================================================
localparam integer CFG_NX              = 128;
localparam integer CFG_NY              = 128;
localparam integer CFG_NZ              = 96;
localparam integer CFG_LANES           = 4;
localparam integer CFG_BANKS           = 16;
localparam integer CFG_RAM_LATENCY     = 2;
localparam integer CFG_QUEUE_DEPTH     = 4;
localparam integer CFG_MATCH_ITER      = 2;
localparam integer CFG_TOF_ENTRIES     = 128;
