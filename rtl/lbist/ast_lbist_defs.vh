// ============================================================================
// ast_lbist_defs.vh : logic BIST widths, register map and codes
// ============================================================================
// Included inside module bodies, so it carries no include guard.

// ----------------------------------------------------------------------------
// Block limits
// ----------------------------------------------------------------------------
localparam integer AST_LBIST_RING_W = 32;
localparam integer AST_LBIST_MISR_W = 32;
localparam integer AST_LBIST_TAP_W = 5;
localparam integer AST_LBIST_PS_TAPS = 3;
localparam integer AST_LBIST_MAX_CH = 128;
localparam integer AST_LBIST_MAX_E = 8;
localparam integer AST_LBIST_MAX_K = 8;
localparam integer AST_LBIST_MIN_CH = 8;
localparam integer AST_LBIST_MIN_LMAX = 16;
localparam integer AST_LBIST_MAX_LMAX = 4096;
localparam integer AST_LBIST_MASK_WORDS = 4;

// ----------------------------------------------------------------------------
// Setting fields
// ----------------------------------------------------------------------------
localparam integer AST_LBIST_N_W = 24;
localparam integer AST_LBIST_LOAD_W = 25;
localparam integer AST_LBIST_L_W = 13;
localparam integer AST_LBIST_D_W = 5;
localparam integer AST_LBIST_I_W = 4;
localparam integer AST_LBIST_S_W = 4;
localparam integer AST_LBIST_P_W = 3;
localparam integer AST_LBIST_D_MAX = 16;
localparam integer AST_LBIST_P_MAX = 4;
localparam integer AST_LBIST_CAUSE_W = 4;

// SHIFT register
localparam integer AST_LBIST_SHIFT_L_LSB = 0;
localparam integer AST_LBIST_SHIFT_D_LSB = 16;
localparam integer AST_LBIST_SHIFT_I_LSB = 24;

// CAPTURE register
localparam integer AST_LBIST_CAPTURE_S_LSB = 0;
localparam integer AST_LBIST_CAPTURE_P_LSB = 8;

// ----------------------------------------------------------------------------
// APB register map (byte addresses)
// ----------------------------------------------------------------------------
localparam integer AST_LBIST_ADDR_W = 8;
localparam [7:0] AST_LBIST_R_CTRL = 8'h00;
localparam [7:0] AST_LBIST_R_STATUS = 8'h04;
localparam [7:0] AST_LBIST_R_SEED = 8'h08;
localparam [7:0] AST_LBIST_R_PATTERNS = 8'h0C;
localparam [7:0] AST_LBIST_R_SHIFT = 8'h10;
localparam [7:0] AST_LBIST_R_CAPTURE = 8'h14;
localparam [7:0] AST_LBIST_R_GOLDEN = 8'h18;
localparam [7:0] AST_LBIST_R_MISR = 8'h1C;
localparam [7:0] AST_LBIST_R_PRPG = 8'h20;
localparam [7:0] AST_LBIST_R_PATTERN = 8'h24;
localparam [7:0] AST_LBIST_R_CONFIG = 8'h28;
localparam [7:0] AST_LBIST_R_CHAINS = 8'h2C;
localparam [7:0] AST_LBIST_R_MASK0 = 8'h40;

// ----------------------------------------------------------------------------
// CTRL bits
// ----------------------------------------------------------------------------
localparam integer AST_LBIST_CTRL_START = 0;
localparam integer AST_LBIST_CTRL_MODE = 1;
localparam integer AST_LBIST_CTRL_ABORT = 2;
localparam integer AST_LBIST_CTRL_CLEAR = 3;

localparam integer AST_LBIST_MODE_SELFTEST = 0;
localparam integer AST_LBIST_MODE_COMPRESS = 1;

// ----------------------------------------------------------------------------
// STATUS bits
// ----------------------------------------------------------------------------
localparam integer AST_LBIST_ST_BUSY = 0;
localparam integer AST_LBIST_ST_DONE = 1;
localparam integer AST_LBIST_ST_PASS = 2;
localparam integer AST_LBIST_ST_FAIL = 3;
localparam integer AST_LBIST_ST_ABORTED = 4;
localparam integer AST_LBIST_ST_REFUSED = 5;
localparam integer AST_LBIST_ST_MODE = 6;
localparam integer AST_LBIST_ST_POR_RUN = 7;
localparam integer AST_LBIST_ST_CAUSE_LSB = 8;
localparam integer AST_LBIST_ST_START_IGNORED = 16;
localparam integer AST_LBIST_ST_WRITE_LOCKED = 17;
localparam integer AST_LBIST_ST_COLLISION = 18;
localparam integer AST_LBIST_ST_OVERRUN = 19;

// ----------------------------------------------------------------------------
// CONFIG and CHAINS fields
// ----------------------------------------------------------------------------
localparam integer AST_LBIST_CFG_CH_LSB = 0;
localparam integer AST_LBIST_CFG_E_LSB = 8;
localparam integer AST_LBIST_CFG_K_LSB = 12;
localparam integer AST_LBIST_CFG_LMAX_LSB = 16;
localparam integer AST_LBIST_CHAINS_LCHAIN_LSB = 0;
localparam integer AST_LBIST_CHAINS_WORDS_LSB = 16;

// ----------------------------------------------------------------------------
// Refusal causes, lowest code reported first
// ----------------------------------------------------------------------------
localparam [3:0] AST_LBIST_CAUSE_NONE = 4'd0;
localparam [3:0] AST_LBIST_CAUSE_N_ZERO = 4'd1;
localparam [3:0] AST_LBIST_CAUSE_L_SHORT = 4'd2;
localparam [3:0] AST_LBIST_CAUSE_L_LONG = 4'd3;
localparam [3:0] AST_LBIST_CAUSE_D_RANGE = 4'd4;
localparam [3:0] AST_LBIST_CAUSE_S_ZERO = 4'd5;
localparam [3:0] AST_LBIST_CAUSE_P_RANGE = 4'd6;
localparam [3:0] AST_LBIST_CAUSE_SEED_ZERO = 4'd7;
