// ============================================================================
// ast_psn.v : packetized scan network with memory repair, top level
// ============================================================================

module ast_psn #(
    parameter integer CONFIG = 0
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    out_valid,
    out_data,
    repair_done,
    scan_en,
    scan_shift,
    capture_en,
    scan_in,
    scan_out,
    fail_valid,
    fail_addr,
    fail_bits,
    rep_row_en,
    rep_row_addr,
    rep_col_en,
    rep_col_io,
    fuse_rd_en,
    fuse_rd_addr,
    fuse_rd_data,
    fuse_pgm_en,
    fuse_pgm_addr
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // tester stream
  input wire in_valid;
  input wire [AST_PSN_W-1:0] in_data;
  output wire out_valid;
  output wire [AST_PSN_W-1:0] out_data;
  output wire repair_done;

  // scan hosts
  output wire [AST_PSN_SCAN_PINS-1:0] scan_en;
  output wire [AST_PSN_SCAN_PINS-1:0] scan_shift;
  output wire [AST_PSN_SCAN_PINS-1:0] capture_en;
  output wire [AST_PSN_SCAN_PINS*AST_PSN_CHAIN_W-1:0] scan_in;
  input wire [AST_PSN_SCAN_PINS*AST_PSN_CHAIN_W-1:0] scan_out;

  // repair hosts
  input wire [AST_PSN_REP_PINS-1:0] fail_valid;
  input wire [AST_PSN_REP_PINS*AST_PSN_ADDR_W-1:0] fail_addr;
  input wire [AST_PSN_REP_PINS*AST_PSN_DATA_W-1:0] fail_bits;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES-1:0] rep_row_en;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES*AST_PSN_ROW_ADDR_W-1:0] rep_row_addr;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES-1:0] rep_col_en;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES*AST_PSN_IO_IDX_W-1:0] rep_col_io;

  // fuse array
  output wire fuse_rd_en;
  output wire [AST_PSN_FUSE_WA-1:0] fuse_rd_addr;
  input wire [31:0] fuse_rd_data;
  output wire fuse_pgm_en;
  output wire [AST_PSN_FUSE_BA-1:0] fuse_pgm_addr;

  // ==========================================================================
  // Configuration check
  // ==========================================================================
  // Verilog-2005 has no elaboration-time error, so a refused row
  // instantiates a module that does not exist and names the fault.
  generate
    if (AST_PSN_CFG_OK == 0) begin : g_cfg_refused
      ast_psn_config_row_breaks_a_network_limit u_refused ();
    end
  endgenerate

endmodule
