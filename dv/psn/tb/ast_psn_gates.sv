// ============================================================================
// ast_psn_gates.sv : parameter shell around the synthesized netlist
// ============================================================================
// The netlist is built for one configuration row, has no CONFIG parameter
// and is read under the name ast_psn_netlist. This shell takes the
// testbench's parameter, so tb_psn instantiates the netlist exactly as it
// does the RTL.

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

  // --------------------------------------------------------------------------
  // Pins
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire [AST_PSN_W-1:0] in_data;
  output wire out_valid;
  output wire [AST_PSN_W-1:0] out_data;
  output wire repair_done;

  output wire [AST_PSN_SCAN_PINS-1:0] scan_en;
  output wire [AST_PSN_SCAN_PINS-1:0] scan_shift;
  output wire [AST_PSN_SCAN_PINS-1:0] capture_en;
  output wire [AST_PSN_SCAN_PINS*AST_PSN_CHAIN_W-1:0] scan_in;
  input wire [AST_PSN_SCAN_PINS*AST_PSN_CHAIN_W-1:0] scan_out;

  input wire [AST_PSN_REP_PINS-1:0] fail_valid;
  input wire [AST_PSN_REP_PINS*AST_PSN_ADDR_W-1:0] fail_addr;
  input wire [AST_PSN_REP_PINS*AST_PSN_DATA_W-1:0] fail_bits;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES-1:0] rep_row_en;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES*AST_PSN_ROW_ADDR_W-1:0] rep_row_addr;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES-1:0] rep_col_en;
  output wire [AST_PSN_REP_PINS*AST_PSN_SPARES*AST_PSN_IO_IDX_W-1:0] rep_col_io;

  output wire fuse_rd_en;
  output wire [AST_PSN_FUSE_WA-1:0] fuse_rd_addr;
  input wire [31:0] fuse_rd_data;
  output wire fuse_pgm_en;
  output wire [AST_PSN_FUSE_BA-1:0] fuse_pgm_addr;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  ast_psn_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .repair_done  (repair_done),
      .scan_en      (scan_en),
      .scan_shift   (scan_shift),
      .capture_en   (capture_en),
      .scan_in      (scan_in),
      .scan_out     (scan_out),
      .fail_valid   (fail_valid),
      .fail_addr    (fail_addr),
      .fail_bits    (fail_bits),
      .rep_row_en   (rep_row_en),
      .rep_row_addr (rep_row_addr),
      .rep_col_en   (rep_col_en),
      .rep_col_io   (rep_col_io),
      .fuse_rd_en   (fuse_rd_en),
      .fuse_rd_addr (fuse_rd_addr),
      .fuse_rd_data (fuse_rd_data),
      .fuse_pgm_en  (fuse_pgm_en),
      .fuse_pgm_addr(fuse_pgm_addr)
  );

endmodule
