// =============================================================================
// ao_size_formal.vh : formal size configuration
// =============================================================================
localparam integer CFG_NX              = 4;
localparam integer CFG_NY              = 4;
localparam integer CFG_NZ              = 2;
localparam integer CFG_LANES           = 2;
localparam integer CFG_BANKS           = 4;
localparam integer CFG_RAM_LATENCY     = 1;
localparam integer CFG_QUEUE_DEPTH     = 4;
localparam integer CFG_MATCH_ITER      = 2;
localparam integer CFG_TOF_ENTRIES     = 128;
