// =============================================================================
// ao_size_pnr.vh : pnr size configuration
// =============================================================================
localparam integer CFG_NX              = 32;
localparam integer CFG_NY              = 32;
localparam integer CFG_NZ              = 16;
localparam integer CFG_LANES           = 4;
localparam integer CFG_BANKS           = 16;
localparam integer CFG_RAM_LATENCY     = 1;
localparam integer CFG_QUEUE_DEPTH     = 4;
localparam integer CFG_MATCH_ITER      = 2;
localparam integer CFG_TOF_ENTRIES     = 128;
