// ============================================================================
// sys_psn.sv : scan network with a blank fuse array
// ============================================================================

module sys_psn #(
    parameter integer CONFIG = 5
) (
    input  logic clk,
    input  logic rst_n,
    output logic repair_done
);

  `include "ast_psn_defs.vh"
  `include "ast_psn_cfg_fn.vh"
  `include "ast_psn_cfg.vh"

  localparam integer W = AST_PSN_W;
  localparam integer NR = AST_PSN_REP_PINS;
  localparam integer NS = AST_PSN_SCAN_PINS;

  wire                                              out_valid;
  wire [                                     W-1:0] out_data;
  wire [                                    NS-1:0] scan_en;
  wire [                                    NS-1:0] scan_shift;
  wire [                                    NS-1:0] capture_en;
  wire [                        NS*AST_PSN_CHAIN_W-1:0] scan_in;
  wire [                        NR*AST_PSN_SPARES-1:0] rep_row_en;
  wire [NR*AST_PSN_SPARES*AST_PSN_ROW_ADDR_W-1:0] rep_row_addr;
  wire [                        NR*AST_PSN_SPARES-1:0] rep_col_en;
  wire [ NR*AST_PSN_SPARES*AST_PSN_IO_IDX_W-1:0] rep_col_io;
  wire                                              fuse_rd_en;
  wire [                           AST_PSN_FUSE_WA-1:0] fuse_rd_addr;
  wire [                                        31:0] fuse_rd_data;
  wire                                              fuse_pgm_en;
  wire [                           AST_PSN_FUSE_BA-1:0] fuse_pgm_addr;

  // No fail events and no tester words, so the reset load of the blank
  // array is all the network does.
  ast_psn #(
      .CONFIG(CONFIG)
  ) u_psn (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (1'b0),
      .in_data      ({W{1'b0}}),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .repair_done  (repair_done),
      .scan_en      (scan_en),
      .scan_shift   (scan_shift),
      .capture_en   (capture_en),
      .scan_in      (scan_in),
      .scan_out     ({(NS * AST_PSN_CHAIN_W) {1'b0}}),
      .fail_valid   ({NR{1'b0}}),
      .fail_addr    ({(NR * AST_PSN_ADDR_W) {1'b0}}),
      .fail_bits    ({(NR * AST_PSN_DATA_W) {1'b0}}),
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

  psn_fuse_array #(
      .BITS (AST_PSN_FUSE_BITS),
      .RDLAT(AST_PSN_FUSE_RDLAT),
      .WA   (AST_PSN_FUSE_WA),
      .BA   (AST_PSN_FUSE_BA)
  ) u_fuse (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_en   (fuse_rd_en),
      .rd_addr (fuse_rd_addr),
      .rd_data (fuse_rd_data),
      .pgm_en  (fuse_pgm_en),
      .pgm_addr(fuse_pgm_addr)
  );

endmodule
