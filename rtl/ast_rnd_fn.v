// ============================================================================
// ast_rnd_fn.v : random data bit of an address
// ============================================================================

module ast_rnd_fn (
    addr,
    seed,
    rnd
);

  `include "ast_defs.vh"
  `include "ast_ca_rules.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire [AST_ADDR_W-1:0] addr;
  input wire [AST_ADDR_W-1:0] seed;
  output wire rnd;

  // ==========================================================================
  // One forward step of the 16-cell automaton, weighted by the rotated state
  // ==========================================================================
  // The AND with the state rotated by five cells makes the bit quadratic in
  // the address. A plain parity of the step is linear and collapses to a few
  // address bits.
  localparam [4:0] CELLS = 5'd16;
  localparam [AST_CA_MAX_W-1:0] RULE = ast_ca_rule(CELLS);
  localparam integer ROTATE = 5;

  wire [AST_CA_MAX_W-1:0] cells = addr ^ seed;
  wire [AST_CA_MAX_W-1:0] stepped = (cells << 1) ^ (cells >> 1) ^ (RULE & cells);
  wire [AST_CA_MAX_W-1:0] rotated = {cells[ROTATE-1:0], cells[AST_CA_MAX_W-1:ROTATE]};

  assign rnd = ^(stepped & rotated);

endmodule
