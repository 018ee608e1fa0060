// ============================================================================
// ast_psn_defs.vh : scan network widths, codes and register indices
// ============================================================================
// Included inside module bodies, so it carries no include guard.

// ----------------------------------------------------------------------------
// Network limits
// ----------------------------------------------------------------------------
localparam integer AST_PSN_MAX_NODES = 30;
localparam integer AST_PSN_DESC_SLOTS = 32;
localparam integer AST_PSN_MAX_SCAN = 8;
localparam integer AST_PSN_MAX_REPAIR = 24;
localparam integer AST_PSN_ID_W = 5;
localparam integer AST_PSN_BCAST_ID = 31;
localparam integer AST_PSN_REG_W = 32;
localparam integer AST_PSN_IDX_W = 5;
localparam integer AST_PSN_POS_W = 2;

// ----------------------------------------------------------------------------
// Scan and repair pins per host
// ----------------------------------------------------------------------------
localparam integer AST_PSN_CHAIN_W = 32;
localparam integer AST_PSN_ADDR_W = 16;
localparam integer AST_PSN_DATA_W = 72;
localparam integer AST_PSN_SPARES = 2;
localparam integer AST_PSN_ROW_ADDR_W = 16;
localparam integer AST_PSN_IO_IDX_W = 7;
localparam integer AST_PSN_REPAIR_W = 64;

// ----------------------------------------------------------------------------
// Header
// ----------------------------------------------------------------------------
localparam integer AST_PSN_HDR_W = 32;
localparam integer AST_PSN_HDR_OP_LSB = 0;
localparam integer AST_PSN_HDR_OP_W = 4;
localparam integer AST_PSN_HDR_NODE_LSB = 4;
localparam integer AST_PSN_HDR_INDEX_LSB = 9;
localparam integer AST_PSN_HDR_LEN_LSB = 14;
localparam integer AST_PSN_HDR_LEN_W = 10;
localparam integer AST_PSN_HDR_CRC_LSB = 24;
localparam integer AST_PSN_CRC_W = 8;
localparam [7:0] AST_PSN_CRC_POLY = 8'h07;

localparam [3:0] AST_PSN_OP_REG_WRITE = 4'h1;
localparam [3:0] AST_PSN_OP_REG_READ = 4'h2;
localparam [3:0] AST_PSN_OP_SCAN = 4'h3;
localparam [3:0] AST_PSN_OP_SYNC = 4'hA;
localparam [31:0] AST_PSN_SYNC_HEADER = 32'hF8A96BFA;

// ----------------------------------------------------------------------------
// Sideband
// ----------------------------------------------------------------------------
localparam [1:0] AST_PSN_KIND_HDR = 2'd0;
localparam [1:0] AST_PSN_KIND_DISC = 2'd1;
localparam [1:0] AST_PSN_KIND_REG = 2'd2;
localparam [1:0] AST_PSN_KIND_SCAN = 2'd3;

localparam integer AST_PSN_SB_KIND_LSB = 0;
localparam integer AST_PSN_SB_ID_LSB = 2;
localparam integer AST_PSN_SB_REG_LSB = 7;
localparam integer AST_PSN_SB_POS_LSB = 12;
localparam integer AST_PSN_SB_WRITE_BIT = 14;
localparam integer AST_PSN_SB_FWORD_LSB = 15;
localparam integer AST_PSN_SB_FWORD_W = 6;
localparam integer AST_PSN_SB_FEND_BIT = 21;
localparam integer AST_PSN_SB_CAPT_BIT = 22;
localparam integer AST_PSN_SB_LSHIFT_BIT = 23;
localparam integer AST_PSN_SB_FUSE_BIT = 24;
localparam integer AST_PSN_SB_W = 25;

// ----------------------------------------------------------------------------
// Frame format
// ----------------------------------------------------------------------------
localparam integer AST_PSN_P_LSB = 0;
localparam integer AST_PSN_P_W = 7;
localparam integer AST_PSN_C_LSB = 8;
localparam integer AST_PSN_C_W = 5;
localparam integer AST_PSN_L_LSB = 16;
localparam integer AST_PSN_L_W = 16;
localparam integer AST_PSN_P_MAX = 64;
localparam integer AST_PSN_C_MIN = 2;
localparam integer AST_PSN_C_MAX = 16;
localparam [31:0] AST_PSN_FRAME_RESET = 32'h00010201;
localparam integer AST_PSN_OFFSET_W = 11;

// ----------------------------------------------------------------------------
// Identification
// ----------------------------------------------------------------------------
localparam [7:0] AST_PSN_ID_TAG = 8'hA5;
localparam [3:0] AST_PSN_ID_KIND_ROOT = 4'd0;
localparam [3:0] AST_PSN_ID_KIND_SCAN = 4'd1;
localparam [3:0] AST_PSN_ID_KIND_REPAIR = 4'd2;

// ----------------------------------------------------------------------------
// Root registers
// ----------------------------------------------------------------------------
localparam [4:0] AST_PSN_R_ROOT_ID = 5'd0;
localparam [4:0] AST_PSN_R_ROOT_STATUS = 5'd1;
localparam [4:0] AST_PSN_R_FRAME = 5'd2;
localparam [4:0] AST_PSN_R_FUSE_CMD = 5'd16;
localparam [4:0] AST_PSN_R_FUSE_STATUS = 5'd17;
localparam [4:0] AST_PSN_R_FUSE_PULSE = 5'd18;
localparam [4:0] AST_PSN_R_FUSE_NODE = 5'd19;
localparam [4:0] AST_PSN_R_FUSE_REC_LO = 5'd20;
localparam [4:0] AST_PSN_R_FUSE_REC_HI = 5'd21;
localparam [4:0] AST_PSN_R_FUSE_END = 5'd22;
localparam [4:0] AST_PSN_R_FUSE_SLOT = 5'd23;

// ROOT_STATUS bits
localparam integer AST_PSN_ST_CRC = 0;
localparam integer AST_PSN_ST_OPCODE = 1;
localparam integer AST_PSN_ST_BCAST_READ = 2;
localparam integer AST_PSN_ST_LENGTH = 3;
localparam integer AST_PSN_ST_ABSENT = 4;
localparam integer AST_PSN_ST_DROP = 5;
localparam integer AST_PSN_ST_FORMAT = 6;
localparam integer AST_PSN_ST_WRITE = 7;
localparam integer AST_PSN_ROOT_STATUS_W = 8;

// FUSE_CMD and FUSE_STATUS bits
localparam integer AST_PSN_FC_RELOAD = 0;
localparam integer AST_PSN_FC_PROGRAM = 1;
localparam integer AST_PSN_FS_BUSY = 0;
localparam integer AST_PSN_FS_LOADED = 1;
localparam integer AST_PSN_FS_DONE = 2;
localparam integer AST_PSN_FS_VERIFY = 3;
localparam integer AST_PSN_FS_FULL = 4;
localparam integer AST_PSN_FS_REFUSED = 5;
localparam integer AST_PSN_FS_INTERRUPTED = 6;
localparam integer AST_PSN_FS_PARITY = 7;
localparam integer AST_PSN_FS_NODE = 8;
localparam integer AST_PSN_FS_WRITE = 9;
localparam integer AST_PSN_FS_RECORDS_LSB = 16;
localparam integer AST_PSN_FS_RECORDS_W = 8;
localparam [15:0] AST_PSN_PULSE_RESET = 16'd100;

// fuse slot fields
localparam integer AST_PSN_SLOT_VALID_BIT = 0;
localparam integer AST_PSN_SLOT_PARITY_BIT = 1;
localparam integer AST_PSN_SLOT_NODE_LSB = 2;
localparam integer AST_PSN_SLOT_WORD_LSB = 7;

// ----------------------------------------------------------------------------
// Scan host registers
// ----------------------------------------------------------------------------
localparam [4:0] AST_PSN_R_SH_ID = 5'd0;
localparam [4:0] AST_PSN_R_SH_CTRL = 5'd1;
localparam [4:0] AST_PSN_R_SH_OFFSET = 5'd2;
localparam [4:0] AST_PSN_R_SH_CAPTURE = 5'd3;
localparam [4:0] AST_PSN_R_SH_CMD = 5'd4;
localparam [4:0] AST_PSN_R_SH_STATUS = 5'd5;
localparam [4:0] AST_PSN_R_SH_SHIFTS = 5'd6;
localparam [4:0] AST_PSN_R_SH_FAIL_COUNT = 5'd7;
localparam [4:0] AST_PSN_R_SH_FIRST_SHIFT = 5'd8;
localparam [4:0] AST_PSN_R_SH_FIRST_MASK = 5'd9;

localparam integer AST_PSN_SHC_ENABLE = 0;
localparam integer AST_PSN_SHC_COMPARE = 1;
localparam integer AST_PSN_SHCMD_CLEAR = 0;
localparam integer AST_PSN_SHS_FAIL = 0;
localparam integer AST_PSN_SHS_CAPTURE = 1;
localparam integer AST_PSN_SHS_FIELD = 2;
localparam integer AST_PSN_SHS_WRITE = 3;
localparam integer AST_PSN_SHS_CMD = 4;
localparam integer AST_PSN_SHS_BUSY = 5;
localparam [31:0] AST_PSN_CAPTURE_RESET = 32'h00000402;
localparam integer AST_PSN_SETTLE_W = 8;
localparam integer AST_PSN_WAIT_W = 8;
localparam integer AST_PSN_FAIL_COUNT_W = 16;

// ----------------------------------------------------------------------------
// Repair host registers
// ----------------------------------------------------------------------------
localparam [4:0] AST_PSN_R_RH_ID = 5'd16;
localparam [4:0] AST_PSN_R_RH_CTRL = 5'd17;
localparam [4:0] AST_PSN_R_RH_CMD = 5'd18;
localparam [4:0] AST_PSN_R_RH_STATUS = 5'd19;
localparam [4:0] AST_PSN_R_RH_SOL_LO = 5'd20;
localparam [4:0] AST_PSN_R_RH_SOL_HI = 5'd21;
localparam [4:0] AST_PSN_R_RH_REP_LO = 5'd22;
localparam [4:0] AST_PSN_R_RH_REP_HI = 5'd23;
localparam [4:0] AST_PSN_R_RH_LOAD_LO = 5'd24;
localparam [4:0] AST_PSN_R_RH_LOAD_HI = 5'd25;

localparam integer AST_PSN_RHC_ENABLE = 0;
localparam integer AST_PSN_RHCMD_CLEAR = 0;
localparam integer AST_PSN_RHCMD_TRANSFER = 1;
localparam integer AST_PSN_RHCMD_LOAD_CLEAR = 2;
localparam integer AST_PSN_RHCMD_APPLY = 3;
localparam integer AST_PSN_RHS_CLEAN = 0;
localparam integer AST_PSN_RHS_REPAIRABLE = 1;
localparam integer AST_PSN_RHS_UNREPAIRABLE = 2;
localparam integer AST_PSN_RHS_ANALYZING = 3;
localparam integer AST_PSN_RHS_TRANSFER = 4;
localparam integer AST_PSN_RHS_WRITE = 5;
localparam integer AST_PSN_RHS_CMD = 6;
localparam integer AST_PSN_RHS_ROWS_LSB = 8;
localparam integer AST_PSN_RHS_COLS_LSB = 10;
localparam integer AST_PSN_RHS_COUNT_LSB = 16;
localparam integer AST_PSN_EVENT_COUNT_W = 16;
