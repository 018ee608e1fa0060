// ============================================================================
// ast_element_rom.v : march element constant table
// ============================================================================

module ast_element_rom (
    input  wire [ 4:0] index,
    output reg  [32:0] element
);

  `include "ast_defs.vh"

  // --------------------------------------------------------------------------
  // Op codes {RD, CLS, PA, PB}
  // --------------------------------------------------------------------------
  localparam [AST_OP_W-1:0] OP_NONE = 5'b0_00_0_0;
  localparam [AST_OP_W-1:0] OP_W0 = 5'b0_00_0_0;
  localparam [AST_OP_W-1:0] OP_W1 = 5'b0_00_1_0;
  localparam [AST_OP_W-1:0] OP_R0 = 5'b1_00_0_0;
  localparam [AST_OP_W-1:0] OP_R1 = 5'b1_00_1_0;
  localparam [AST_OP_W-1:0] OP_W1_EVEN = 5'b0_01_1_0;
  localparam [AST_OP_W-1:0] OP_W0_EVEN = 5'b0_01_0_0;
  localparam [AST_OP_W-1:0] OP_W1_ODD = 5'b0_10_1_0;
  localparam [AST_OP_W-1:0] OP_W0_ODD = 5'b0_10_0_0;
  localparam [AST_OP_W-1:0] OP_R_E1_O0 = 5'b1_01_1_0;
  localparam [AST_OP_W-1:0] OP_R_E0_O1 = 5'b1_01_0_1;
  localparam [AST_OP_W-1:0] OP_W1_MASK = 5'b0_11_1_0;
  localparam [AST_OP_W-1:0] OP_W0_MASK = 5'b0_11_0_0;
  localparam [AST_OP_W-1:0] OP_R_M1_U0 = 5'b1_11_1_0;

  // --------------------------------------------------------------------------
  // Table, op 0 in the low slot
  // --------------------------------------------------------------------------
  always @* begin
    case (index)
      5'd0: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_W0, 3'd1};
      5'd1: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_W1, 3'd1};
      5'd2: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_R0, 3'd1};
      5'd3: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_R1, 3'd1};
      5'd4: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_W1, OP_R0, 3'd2};
      5'd5: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_W0, OP_R1, 3'd2};
      5'd6: element = {OP_NONE, OP_NONE, OP_NONE, OP_R1, OP_W1, OP_R0, 3'd3};
      5'd7: element = {OP_NONE, OP_NONE, OP_NONE, OP_R0, OP_W0, OP_R1, 3'd3};
      5'd8: element = {OP_NONE, OP_NONE, OP_W1, OP_W0, OP_W1, OP_R0, 3'd4};
      5'd9: element = {OP_NONE, OP_NONE, OP_NONE, OP_W1, OP_W0, OP_R1, 3'd3};
      5'd10: element = {OP_NONE, OP_NONE, OP_W0, OP_W1, OP_W0, OP_R1, 3'd4};
      5'd11: element = {OP_NONE, OP_NONE, OP_NONE, OP_W0, OP_W1, OP_R0, 3'd3};
      5'd12: element = {OP_W1, OP_R0, OP_W0, OP_R1, OP_W1, OP_R0, 3'd6};
      5'd13: element = {OP_NONE, OP_W1, OP_R0, OP_W0, OP_R0, OP_R0, 3'd5};
      5'd14: element = {OP_NONE, OP_W0, OP_R1, OP_W1, OP_R1, OP_R1, 3'd5};
      5'd15: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_R_E1_O0, OP_W1_EVEN, 3'd2};
      5'd16: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_R1, OP_W1_ODD, 3'd2};
      5'd17: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_R_E0_O1, OP_W0_EVEN, 3'd2};
      5'd18: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_R0, OP_W0_ODD, 3'd2};
      5'd19: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_R_M1_U0, OP_W1_MASK, 3'd2};
      5'd20: element = {OP_NONE, OP_NONE, OP_NONE, OP_NONE, OP_R0, OP_W0_MASK, 3'd2};
      default: element = {AST_ROM_W{1'b0}};
    endcase
  end

endmodule
