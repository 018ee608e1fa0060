// ============================================================================
// ast_misr.v : 72-bit MISR forward and inverse step
// ============================================================================

module ast_misr (
    state,
    data,
    forward,
    inverse
);

  `include "ast_defs.vh"

  // low terms of x^72 + x^66 + x^25 + x^19 + 1
  localparam [AST_DATA_W-1:0] POLY = (72'd1 << 66) | (72'd1 << 25) | (72'd1 << 19) | 72'd1;
  localparam integer TOP_BIT = AST_DATA_W - 1;

  input wire [AST_DATA_W-1:0] state;
  input wire [AST_DATA_W-1:0] data;
  output wire [AST_DATA_W-1:0] forward;
  output wire [AST_DATA_W-1:0] inverse;

  // forward step
  wire [AST_DATA_W-1:0] shifted = {state[TOP_BIT-1:0], 1'b0};

  assign forward = shifted ^ (state[TOP_BIT] ? POLY : {AST_DATA_W{1'b0}}) ^ data;

  // inverse step
  wire [AST_DATA_W-1:0] unfed = state ^ data;
  wire [TOP_BIT:1] unfolded = unfed[TOP_BIT:1] ^ (unfed[0] ? POLY[TOP_BIT:1] : {TOP_BIT{1'b0}});

  assign inverse = {unfed[0], unfolded};

endmodule
