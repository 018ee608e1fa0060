// ============================================================================
// ast_stc_defs.vh : self-test controller widths, register map and codes
// ============================================================================
// Included inside module bodies, so it carries no include guard.

// ----------------------------------------------------------------------------
// Block limits
// ----------------------------------------------------------------------------
localparam integer AST_STC_MAX_NE = 16;
localparam integer AST_STC_STEPS = 16;
localparam integer AST_STC_STEP_IDX_W = 4;
localparam integer AST_STC_MIN_G = 4;
localparam integer AST_STC_MAX_G = 64;
localparam integer AST_STC_MIN_ACCEPT = 4;
localparam integer AST_STC_MAX_ACCEPT = 255;
localparam integer AST_STC_MAX_SLOWEST = 62;
localparam integer AST_STC_MAX_LATENCY = 250;
localparam integer AST_STC_MAX_SHIFT = 20;
localparam integer AST_STC_SYNC_STAGES = 2;
localparam [15:0] AST_STC_KEY = 16'hC35A;

// ----------------------------------------------------------------------------
// Field widths
// ----------------------------------------------------------------------------
localparam integer AST_STC_REG_W = 32;
localparam integer AST_STC_ADDR_W = 8;
localparam integer AST_STC_TIMEOUT_W = 12;
localparam integer AST_STC_SHIFT_W = 5;
localparam integer AST_STC_PERIOD_W = 32;
localparam integer AST_STC_HOLD_W = 24;
localparam integer AST_STC_COUNT_W = 16;
localparam integer AST_STC_G_W = 8;
localparam integer AST_STC_ACCEPT_W = 8;
localparam integer AST_STC_OUTCOME_W = 3;
localparam integer AST_STC_RESULT_W = 2;
localparam integer AST_STC_CAUSE_W = 3;
localparam integer AST_STC_STATUS_SEQ_W = 18;

// ----------------------------------------------------------------------------
// Step entry
// ----------------------------------------------------------------------------
localparam integer AST_STC_ENTRY_W = 30;
localparam integer AST_STC_TABLE_W = AST_STC_STEPS * AST_STC_ENTRY_W;
localparam integer AST_STC_ENTRY_ENGINES_LSB = 0;
localparam integer AST_STC_ENTRY_TIMEOUT_LSB = 16;
localparam integer AST_STC_ENTRY_CRIT = 28;
localparam integer AST_STC_ENTRY_SOF = 29;

// ----------------------------------------------------------------------------
// APB register map (byte addresses)
// ----------------------------------------------------------------------------
localparam [7:0] AST_STC_R_CTRL = 8'h00;
localparam [7:0] AST_STC_R_STATUS = 8'h04;
localparam [7:0] AST_STC_R_SCHED = 8'h08;
localparam [7:0] AST_STC_R_PERIOD = 8'h0C;
localparam [7:0] AST_STC_R_HOLD_WAIT = 8'h10;
localparam [7:0] AST_STC_R_RESULTS = 8'h14;
localparam [7:0] AST_STC_R_HUNG = 8'h18;
localparam [7:0] AST_STC_R_COUNTS = 8'h1C;
localparam [7:0] AST_STC_R_OUTCOME_LO = 8'h20;
localparam [7:0] AST_STC_R_OUTCOME_HI = 8'h24;
localparam [7:0] AST_STC_R_CONFIG = 8'h28;
localparam [7:0] AST_STC_R_STEP0 = 8'h40;

// ----------------------------------------------------------------------------
// CTRL bits
// ----------------------------------------------------------------------------
localparam integer AST_STC_CTRL_START = 0;
localparam integer AST_STC_CTRL_ABORT = 1;
localparam integer AST_STC_CTRL_CLEAR = 2;
localparam integer AST_STC_CTRL_LOCK = 3;
localparam integer AST_STC_CTRL_STOP = 4;
localparam integer AST_STC_CTRL_KEY_LSB = 16;

// ----------------------------------------------------------------------------
// SCHED fields
// ----------------------------------------------------------------------------
localparam integer AST_STC_SCHED_FIELD_FIRST_LSB = 0;
localparam integer AST_STC_SCHED_FIELD_LAST_LSB = 4;
localparam integer AST_STC_SCHED_POR_FIRST_LSB = 8;
localparam integer AST_STC_SCHED_POR_LAST_LSB = 12;
localparam integer AST_STC_SCHED_SHIFT_LSB = 16;
localparam integer AST_STC_SCHED_PERIODIC = 24;
localparam integer AST_STC_SCHED_END_IE = 28;
localparam integer AST_STC_SCHED_MISSED_IE = 29;
localparam [31:0] AST_STC_SCHED_RW_MASK = 32'h311F_00FF;

// ----------------------------------------------------------------------------
// STATUS bits
// ----------------------------------------------------------------------------
localparam integer AST_STC_ST_BUSY = 0;
localparam integer AST_STC_ST_FIELD = 1;
localparam integer AST_STC_ST_DONE = 2;
localparam integer AST_STC_ST_PASS = 3;
localparam integer AST_STC_ST_ABORTED = 4;
localparam integer AST_STC_ST_REFUSED = 5;
localparam integer AST_STC_ST_NO_GRANT = 6;
localparam integer AST_STC_ST_RELEASED = 7;
localparam integer AST_STC_ST_STEP_LSB = 8;
localparam integer AST_STC_ST_CAUSE_LSB = 12;
localparam integer AST_STC_ST_LOCKED = 15;
localparam integer AST_STC_ST_END = 16;
localparam integer AST_STC_ST_MISSED = 17;
localparam integer AST_STC_ST_START_IGNORED = 18;
localparam integer AST_STC_ST_WRITE_LOCKED = 19;
localparam integer AST_STC_ST_KEY_ERROR = 20;
localparam integer AST_STC_ST_ACK_DROP = 21;
localparam integer AST_STC_ST_FAULT_CRIT = 22;
localparam integer AST_STC_ST_FAULT_NONCRIT = 23;

// status_seq carries STATUS bits 14:0 in its bits 14:0 and STATUS bits
// 23:21 in its bits 17:15
localparam integer AST_STC_SEQ_ACK_DROP = 15;
localparam integer AST_STC_SEQ_FAULT_CRIT = 16;
localparam integer AST_STC_SEQ_FAULT_NONCRIT = 17;

// ----------------------------------------------------------------------------
// COUNTS and CONFIG fields
// ----------------------------------------------------------------------------
localparam integer AST_STC_COUNTS_RUNS_LSB = 0;
localparam integer AST_STC_COUNTS_MISSED_LSB = 16;
localparam integer AST_STC_CONFIG_NE_LSB = 0;
localparam integer AST_STC_CONFIG_G_LSB = 8;
localparam integer AST_STC_CONFIG_ACCEPT_LSB = 16;

// ----------------------------------------------------------------------------
// Step results
// ----------------------------------------------------------------------------
localparam [1:0] AST_STC_RES_NOT_RUN = 2'd0;
localparam [1:0] AST_STC_RES_PASS = 2'd1;
localparam [1:0] AST_STC_RES_FAIL = 2'd2;
localparam [1:0] AST_STC_RES_TIMEOUT = 2'd3;

// ----------------------------------------------------------------------------
// Engine outcomes
// ----------------------------------------------------------------------------
localparam [2:0] AST_STC_OUT_NONE = 3'd0;
localparam [2:0] AST_STC_OUT_PASS = 3'd1;
localparam [2:0] AST_STC_OUT_FAIL = 3'd2;
localparam [2:0] AST_STC_OUT_BUSY = 3'd3;
localparam [2:0] AST_STC_OUT_REFUSED = 3'd4;
localparam [2:0] AST_STC_OUT_TIMEOUT = 3'd5;
localparam [2:0] AST_STC_OUT_HUNG = 3'd6;

// ----------------------------------------------------------------------------
// Refusal causes, lowest code reported first
// ----------------------------------------------------------------------------
localparam [2:0] AST_STC_CAUSE_NONE = 3'd0;
localparam [2:0] AST_STC_CAUSE_RANGE = 3'd1;
localparam [2:0] AST_STC_CAUSE_NO_ENGINE = 3'd2;
localparam [2:0] AST_STC_CAUSE_SHORT = 3'd3;
localparam [2:0] AST_STC_CAUSE_NO_WAIT = 3'd4;
