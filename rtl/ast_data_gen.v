// ============================================================================
// ast_data_gen.v : issue stage write data and bit enables
// ============================================================================

module ast_data_gen (
    addr_is,
    bg,
    cls,
    pa,
    pb,
    inv,
    cmux_log2,
    mask,
    seed,
    rnd_is,
    wdata_is,
    wmask_is
);

  `include "ast_defs.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire [AST_ADDR_W-1:0] addr_is;
  input wire [AST_ENT_BG_W-1:0] bg;
  input wire [1:0] cls;
  input wire pa;
  input wire pb;
  input wire inv;
  input wire [AST_CMUX_LOG2_W-1:0] cmux_log2;
  input wire [AST_DATA_W-1:0] mask;
  input wire [AST_ADDR_W-1:0] seed;
  output wire rnd_is;
  output wire [AST_DATA_W-1:0] wdata_is;
  output wire [AST_DATA_W-1:0] wmask_is;

  // ==========================================================================
  // Random bit and data function
  // ==========================================================================
  ast_rnd_fn u_rnd_fn (
      .addr(addr_is),
      .seed(seed),
      .rnd (rnd_is)
  );

  ast_data_fn u_data_fn (
      .addr     (addr_is),
      .cmux_log2(cmux_log2),
      .bg       (bg),
      .cls      (cls),
      .pa       (pa),
      .pb       (pb),
      .inv      (inv),
      .rnd      (rnd_is),
      .mask     (mask),
      .data     (wdata_is),
      .class_a  (wmask_is)
  );

endmodule
