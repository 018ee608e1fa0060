// ============================================================================
// ast_psn_root_regs.v : root registers and fuse register routing
// ============================================================================

module ast_psn_root_regs #(
    parameter integer W         = 16,
    parameter integer NUM_NODES = 1,
    parameter integer NUM_SCAN  = 0
) (
    clk,
    rst_n,
    reg_wr,
    reg_rd,
    reg_idx,
    reg_wdata,
    reg_rdata,
    err_crc,
    err_opcode,
    err_bcast_read,
    err_length,
    err_absent,
    err_drop,
    frame_last_word,
    frame_shift_last,
    frame_pattern_last,
    fuse_reg_wr,
    fuse_reg_rd,
    fuse_reg_idx,
    fuse_reg_wdata,
    fuse_reg_rdata
);

  `include "ast_psn_defs.vh"

  localparam integer STATUS_W = AST_PSN_ROOT_STATUS_W;
  localparam integer PATTERN_W = AST_PSN_L_W + 1;

  // ROOT_ID holds N, NS, W and the tag
  localparam [AST_PSN_ID_W-1:0] ID_NODES = NUM_NODES[AST_PSN_ID_W-1:0];
  localparam [3:0] ID_SCAN = NUM_SCAN[3:0];
  localparam [5:0] ID_WIDTH = W[5:0];
  localparam [AST_PSN_REG_W-1:0] ROOT_ID_VALUE = {
    AST_PSN_ID_TAG, 2'b00, ID_WIDTH, 4'b0000, ID_SCAN, 3'b000, ID_NODES
  };

  // FRAME limits
  localparam [AST_PSN_P_W-1:0] P_MIN = 7'd1;
  localparam [AST_PSN_P_W-1:0] P_MAX = AST_PSN_P_MAX[AST_PSN_P_W-1:0];
  localparam [AST_PSN_C_W-1:0] C_MIN = AST_PSN_C_MIN[AST_PSN_C_W-1:0];
  localparam [AST_PSN_C_W-1:0] C_MAX = AST_PSN_C_MAX[AST_PSN_C_W-1:0];

  // fuse controller indices have bit 4 set
  localparam integer FUSE_SEL_BIT = AST_PSN_IDX_W - 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // node 0 register interface
  input wire reg_wr;
  input wire reg_rd;
  input wire [AST_PSN_IDX_W-1:0] reg_idx;
  input wire [AST_PSN_REG_W-1:0] reg_wdata;
  output wire [AST_PSN_REG_W-1:0] reg_rdata;

  // error pulses from the ingress
  input wire err_crc;
  input wire err_opcode;
  input wire err_bcast_read;
  input wire err_length;
  input wire err_absent;
  input wire err_drop;

  // frame format to the ingress
  output wire [AST_PSN_SB_FWORD_W-1:0] frame_last_word;
  output wire [AST_PSN_L_W-1:0] frame_shift_last;
  output wire [PATTERN_W-1:0] frame_pattern_last;

  // fuse controller registers
  output wire fuse_reg_wr;
  output wire fuse_reg_rd;
  output wire [AST_PSN_IDX_W-1:0] fuse_reg_idx;
  output wire [AST_PSN_REG_W-1:0] fuse_reg_wdata;
  input wire [AST_PSN_REG_W-1:0] fuse_reg_rdata;

  // ==========================================================================
  // Decode
  // ==========================================================================
  wire fuse_sel = reg_idx[FUSE_SEL_BIT];
  wire wr_root = reg_wr & ~fuse_sel;
  wire wr_status = wr_root & (reg_idx == AST_PSN_R_ROOT_STATUS);
  wire wr_frame = wr_root & (reg_idx == AST_PSN_R_FRAME);
  wire wr_refused = wr_root & ~(reg_idx == AST_PSN_R_ROOT_STATUS) & ~(reg_idx == AST_PSN_R_FRAME);

  // ==========================================================================
  // FRAME
  // ==========================================================================
  // Bits outside the P, C and L fields are not stored and read as 0.
  localparam [AST_PSN_REG_W-1:0] FRAME_MASK = 32'hFFFF_1F7F;

  reg [AST_PSN_REG_W-1:0] frame_q;

  wire [AST_PSN_P_W-1:0] new_p = reg_wdata[AST_PSN_P_LSB+:AST_PSN_P_W];
  wire [AST_PSN_C_W-1:0] new_c = reg_wdata[AST_PSN_C_LSB+:AST_PSN_C_W];
  wire [AST_PSN_L_W-1:0] new_l = reg_wdata[AST_PSN_L_LSB+:AST_PSN_L_W];
  wire frame_ok = (new_p >= P_MIN) & (new_p <= P_MAX) & (new_c >= C_MIN) & (new_c <= C_MAX) &
      (new_l != {AST_PSN_L_W{1'b0}});
  wire format_err = wr_frame & ~frame_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) frame_q <= AST_PSN_FRAME_RESET;
    else if (wr_frame && frame_ok) frame_q <= reg_wdata & FRAME_MASK;
  end

  // P = 64 wraps to the last word index 63
  assign frame_last_word = frame_q[AST_PSN_P_LSB+:AST_PSN_SB_FWORD_W] - 1'b1;

  // The last shift frame (L - 1) and the last frame of a pattern (L + C - 1)
  // are kept with FRAME, so that the ingress only compares at a SCAN header.
  localparam [AST_PSN_L_W-1:0] RESET_L = AST_PSN_FRAME_RESET[AST_PSN_L_LSB+:AST_PSN_L_W];
  localparam [AST_PSN_C_W-1:0] RESET_C = AST_PSN_FRAME_RESET[AST_PSN_C_LSB+:AST_PSN_C_W];
  localparam [AST_PSN_L_W-1:0] RESET_SHIFT_LAST = RESET_L - 1'b1;
  localparam [PATTERN_W-1:0] RESET_PATTERN_LAST = {1'b0, RESET_L} + {
    {(PATTERN_W - AST_PSN_C_W) {1'b0}}, RESET_C
  } - 1'b1;

  reg  [AST_PSN_L_W-1:0] shift_last_q;
  reg  [  PATTERN_W-1:0] pattern_last_q;

  wire [  PATTERN_W-1:0] new_pattern = {1'b0, new_l} + {{(PATTERN_W - AST_PSN_C_W) {1'b0}}, new_c};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_last_q   <= RESET_SHIFT_LAST;
      pattern_last_q <= RESET_PATTERN_LAST;
    end else if (wr_frame && frame_ok) begin
      shift_last_q   <= new_l - 1'b1;
      pattern_last_q <= new_pattern - 1'b1;
    end
  end

  assign frame_shift_last   = shift_last_q;
  assign frame_pattern_last = pattern_last_q;

  // ==========================================================================
  // ROOT_STATUS
  // ==========================================================================
  reg [STATUS_W-1:0] status_q;
  reg [STATUS_W-1:0] status_set;

  always @(*) begin
    status_set = {STATUS_W{1'b0}};
    status_set[AST_PSN_ST_CRC] = err_crc;
    status_set[AST_PSN_ST_OPCODE] = err_opcode;
    status_set[AST_PSN_ST_BCAST_READ] = err_bcast_read;
    status_set[AST_PSN_ST_LENGTH] = err_length;
    status_set[AST_PSN_ST_ABSENT] = err_absent;
    status_set[AST_PSN_ST_DROP] = err_drop;
    status_set[AST_PSN_ST_FORMAT] = format_err;
    status_set[AST_PSN_ST_WRITE] = wr_refused;
  end

  // a bit set in the cycle of its clearing write stays set
  wire [STATUS_W-1:0] status_clear = wr_status ? reg_wdata[STATUS_W-1:0] : {STATUS_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_q <= {STATUS_W{1'b0}};
    else status_q <= (status_q & ~status_clear) | status_set;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg [AST_PSN_REG_W-1:0] root_rdata;

  always @(*) begin
    case (reg_idx)
      AST_PSN_R_ROOT_ID:     root_rdata = ROOT_ID_VALUE;
      AST_PSN_R_ROOT_STATUS: root_rdata = {{(AST_PSN_REG_W - STATUS_W) {1'b0}}, status_q};
      AST_PSN_R_FRAME:       root_rdata = frame_q;
      default:               root_rdata = {AST_PSN_REG_W{1'b0}};
    endcase
  end

  assign reg_rdata = fuse_sel ? fuse_reg_rdata : root_rdata;

  // ==========================================================================
  // Fuse controller
  // ==========================================================================
  assign fuse_reg_wr = reg_wr & fuse_sel;
  assign fuse_reg_rd = reg_rd & fuse_sel;
  assign fuse_reg_idx = reg_idx;
  assign fuse_reg_wdata = reg_wdata;

endmodule
