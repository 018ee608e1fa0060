// ============================================================================
// ast_defs.vh : shared widths, codes and register offsets
// ============================================================================
// Included inside module bodies, so it carries no include guard.

// ----------------------------------------------------------------------------
// Block limits
// ----------------------------------------------------------------------------
localparam integer AST_MAX_PORTS = 8;
localparam integer AST_PORT_W = 3;
localparam integer AST_ADDR_W = 16;
localparam integer AST_DATA_W = 72;
localparam integer AST_WORDS_W = 17;
localparam integer AST_CMUX_LOG2_W = 3;
localparam integer AST_LAT_W = 2;
localparam integer AST_GROUP_W = 3;
localparam integer AST_MAX_GROUPS = 8;

// cluster table fields
localparam integer AST_CFG_WORDS_W = 17;
localparam integer AST_CFG_CMUX_W = 6;
localparam integer AST_CFG_WIDTH_W = 7;
localparam integer AST_CFG_LAT_W = 2;
localparam integer AST_CFG_GROUP_W = 3;

// ----------------------------------------------------------------------------
// Register bus
// ----------------------------------------------------------------------------
localparam integer AST_PADDR_W = 12;
localparam integer AST_REG_W = 32;
localparam integer AST_STRB_W = 4;

// ----------------------------------------------------------------------------
// Op tag and fail record
// ----------------------------------------------------------------------------
localparam integer AST_OPNUM_W = 40;
localparam integer AST_ENTRY_W = 4;
localparam integer AST_OPIDX_W = 3;
localparam integer AST_LOOP0_W = 4;
localparam integer AST_LOOP1_W = 5;
localparam integer AST_POS_W = AST_OPNUM_W + AST_PORT_W;
localparam integer AST_FIFO_DEPTH = 16;
localparam integer AST_FIFO_CNT_W = 5;

// ----------------------------------------------------------------------------
// Order file
// ----------------------------------------------------------------------------
localparam integer AST_ORDER_DEPTH = 16;
localparam integer AST_ENTRY_BITS = 32;

localparam [1:0] AST_KIND_ELEMENT = 2'd0;
localparam [1:0] AST_KIND_LOOP = 2'd1;
localparam [1:0] AST_KIND_PAUSE = 2'd2;
localparam [1:0] AST_KIND_END = 2'd3;

// entry fields
localparam integer AST_ENT_KIND_LSB = 30;
localparam integer AST_ENT_ELEM_LSB = 0;
localparam integer AST_ENT_ELEM_W = 5;
localparam integer AST_ENT_DOWN_BIT = 5;
localparam integer AST_ENT_INV_BIT = 6;
localparam integer AST_ENT_ORD_LSB = 8;
localparam integer AST_ENT_ORD_W = 3;
localparam integer AST_ENT_BG_LSB = 12;
localparam integer AST_ENT_BG_W = 3;
localparam integer AST_ENT_LVL_BIT = 0;
localparam integer AST_ENT_TGT_LSB = 4;
localparam integer AST_ENT_TGT_W = 4;
localparam integer AST_ENT_PSEL_BIT = 0;

// address orders
localparam [2:0] AST_ORD_LINEAR = 3'd0;
localparam [2:0] AST_ORD_ROWFAST = 3'd1;
localparam [2:0] AST_ORD_COMPLEMENT = 3'd2;
localparam [2:0] AST_ORD_POW2 = 3'd3;
localparam [2:0] AST_ORD_GRAY = 3'd4;
localparam [2:0] AST_ORD_CA = 3'd5;
localparam [2:0] AST_ORD_LOOPVAR = 3'd7;

// backgrounds
localparam [2:0] AST_BG_SOLID = 3'd0;
localparam [2:0] AST_BG_CHECKER = 3'd1;
localparam [2:0] AST_BG_ROWSTRIPE = 3'd2;
localparam [2:0] AST_BG_COLSTRIPE = 3'd3;
localparam [2:0] AST_BG_RANDOM = 3'd4;
localparam [2:0] AST_BG_LOOPVAR = 3'd7;

// ----------------------------------------------------------------------------
// Element ROM
// ----------------------------------------------------------------------------
localparam integer AST_ROM_DEPTH = 32;
localparam integer AST_ROM_USED = 21;
localparam integer AST_MAX_OPS = 6;
localparam integer AST_OPCNT_W = 3;
localparam integer AST_OP_W = 5;
localparam integer AST_ROM_W = AST_OPCNT_W + AST_MAX_OPS * AST_OP_W;

// op fields, op j at [AST_OPCNT_W + j*AST_OP_W +: AST_OP_W]
localparam integer AST_OP_PB_BIT = 0;
localparam integer AST_OP_PA_BIT = 1;
localparam integer AST_OP_CLS_LSB = 2;
localparam integer AST_OP_RD_BIT = 4;

// bit classes
localparam [1:0] AST_CLS_ALL = 2'd0;
localparam [1:0] AST_CLS_EVEN = 2'd1;
localparam [1:0] AST_CLS_ODD = 2'd2;
localparam [1:0] AST_CLS_MASK = 2'd3;

// ----------------------------------------------------------------------------
// Run modes and start errors
// ----------------------------------------------------------------------------
localparam [1:0] AST_MODE_NORMAL = 2'd0;
localparam [1:0] AST_MODE_STOP = 2'd1;
localparam [1:0] AST_MODE_RERUN = 2'd2;

localparam integer AST_ERR_W = 4;
localparam [3:0] AST_ERR_NONE = 4'd0;
localparam [3:0] AST_ERR_BUSY = 4'd1;
localparam [3:0] AST_ERR_PORTS = 4'd2;
localparam [3:0] AST_ERR_ENTRY = 4'd3;
localparam [3:0] AST_ERR_LOOP = 4'd4;
localparam [3:0] AST_ERR_PAUSE = 4'd5;
localparam [3:0] AST_ERR_ORDER = 4'd6;
localparam [3:0] AST_ERR_MODE = 4'd7;
localparam [3:0] AST_ERR_TRANSP = 4'd8;

// ----------------------------------------------------------------------------
// Register offsets (byte addresses)
// ----------------------------------------------------------------------------
localparam [11:0] AST_REG_ID = 12'h000;
localparam [11:0] AST_REG_CTRL = 12'h004;
localparam [11:0] AST_REG_STATUS = 12'h008;
localparam [11:0] AST_REG_PORT_EN = 12'h010;
localparam [11:0] AST_REG_UNTESTED = 12'h014;
localparam [11:0] AST_REG_BLOCKED = 12'h018;
localparam [11:0] AST_REG_GRANT_TIMEOUT = 12'h01C;
localparam [11:0] AST_REG_PAUSE0 = 12'h020;
localparam [11:0] AST_REG_PAUSE1 = 12'h024;
localparam [11:0] AST_REG_LOOP0 = 12'h028;
localparam [11:0] AST_REG_LOOP1 = 12'h02C;
localparam [11:0] AST_REG_MASK0 = 12'h030;
localparam [11:0] AST_REG_MASK1 = 12'h034;
localparam [11:0] AST_REG_MASK2 = 12'h038;
localparam [11:0] AST_REG_SEED = 12'h03C;
localparam [11:0] AST_REG_ORDER0 = 12'h040;
localparam [11:0] AST_REG_SKIP_LO = 12'h080;
localparam [11:0] AST_REG_SKIP_HI = 12'h084;
localparam [11:0] AST_REG_RESUME_LO = 12'h088;
localparam [11:0] AST_REG_RESUME_HI = 12'h08C;
localparam [11:0] AST_REG_FAIL_INFO = 12'h090;
localparam [11:0] AST_REG_FAIL_ADDR = 12'h094;
localparam [11:0] AST_REG_FAIL_BITS0 = 12'h098;
localparam [11:0] AST_REG_FAIL_BITS1 = 12'h09C;
localparam [11:0] AST_REG_FAIL_BITS2 = 12'h0A0;
localparam [11:0] AST_REG_FAIL_POS_LO = 12'h0A4;
localparam [11:0] AST_REG_FAIL_POS_HI = 12'h0A8;
localparam [11:0] AST_REG_FAIL_POP = 12'h0AC;
localparam [11:0] AST_REG_FAIL_TOTAL0 = 12'h100;
localparam [11:0] AST_REG_FAIL_ROWS0 = 12'h120;
localparam [11:0] AST_REG_IO_SELECT = 12'h140;
localparam [11:0] AST_REG_COUNT_CLEAR = 12'h144;
localparam [11:0] AST_REG_MISR0 = 12'h150;
localparam [11:0] AST_REG_MISR1 = 12'h154;
localparam [11:0] AST_REG_MISR2 = 12'h158;
localparam [11:0] AST_REG_TR_CTRL = 12'h180;
localparam [11:0] AST_REG_TR_BASE = 12'h184;
localparam [11:0] AST_REG_TR_WINDOW = 12'h188;
localparam [11:0] AST_REG_TR_STATUS = 12'h18C;
localparam [11:0] AST_REG_IO_COUNT0 = 12'h200;

// ----------------------------------------------------------------------------
// Reset values
// ----------------------------------------------------------------------------
localparam [31:0] AST_GRANT_TIMEOUT_RST = 32'd1024;
localparam [31:0] AST_PAUSE_RST = 32'd1;
localparam [15:0] AST_SEED_RST = 16'h0001;
localparam [15:0] AST_ID_TAG = 16'hA57B;
localparam [7:0] AST_ID_VERSION = 8'h01;
