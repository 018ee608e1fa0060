// ============================================================================
// ast_data_fn.v : background and class data for one word
// ============================================================================

module ast_data_fn (
    addr,
    cmux_log2,
    bg,
    cls,
    pa,
    pb,
    inv,
    rnd,
    mask,
    data,
    class_a
);

  `include "ast_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire [AST_ADDR_W-1:0] addr;
  input wire [AST_CMUX_LOG2_W-1:0] cmux_log2;
  input wire [AST_ENT_BG_W-1:0] bg;
  input wire [1:0] cls;
  input wire pa;
  input wire pb;
  input wire inv;
  input wire rnd;
  input wire [AST_DATA_W-1:0] mask;
  output reg [AST_DATA_W-1:0] data;
  output reg [AST_DATA_W-1:0] class_a;

  // ==========================================================================
  // Fixed bit patterns
  // ==========================================================================
  localparam [AST_DATA_W-1:0] EVEN_BITS = {(AST_DATA_W / 2) {2'b01}};
  localparam [AST_DATA_W-1:0] ODD_BITS = {(AST_DATA_W / 2) {2'b10}};
  localparam [AST_DATA_W-1:0] ALL_BITS = {AST_DATA_W{1'b1}};

  // ==========================================================================
  // Physical row and column parity
  // ==========================================================================
  // Bit j of column c sits in physical column j*C + c. For C of 2 or more the
  // parity of that column is the parity of c, and for C of 1 it is that of j.
  wire row_odd = addr[{1'b0, cmux_log2}];
  wire [AST_DATA_W-1:0] col_odd = (cmux_log2 == {AST_CMUX_LOG2_W{1'b0}}) ? ODD_BITS
                                : {AST_DATA_W{addr[0]}};

  // ==========================================================================
  // Background, class and polarity
  // ==========================================================================
  reg [AST_DATA_W-1:0] background;

  always @(*) begin
    case (bg)
      AST_BG_CHECKER:   background = col_odd ^ {AST_DATA_W{row_odd}};
      AST_BG_ROWSTRIPE: background = {AST_DATA_W{row_odd}};
      AST_BG_COLSTRIPE: background = col_odd;
      AST_BG_RANDOM:    background = {AST_DATA_W{rnd}};
      default:          background = {AST_DATA_W{1'b0}};
    endcase

    case (cls)
      AST_CLS_EVEN: class_a = EVEN_BITS;
      AST_CLS_ODD:  class_a = ODD_BITS;
      AST_CLS_MASK: class_a = mask;
      default:      class_a = ALL_BITS;
    endcase

    data = background
         ^ (class_a & {AST_DATA_W{pa}})
         ^ (~class_a & {AST_DATA_W{pb}})
         ^ {AST_DATA_W{inv & rnd}};
  end

endmodule
