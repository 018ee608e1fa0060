// ============================================================================
// ast_psn_root_regs_cov.sv : root register refusal cover points
// ============================================================================

module ast_psn_root_regs_cov (
    clk,
    rst_n,
    format_err,
    wr_refused,
    wr_frame
);

  input logic clk;
  input logic rst_n;
  input logic format_err;
  input logic wr_refused;
  input logic wr_frame;

  default clocking cb @(posedge clk);
  endclocking

  cov_err_format :
  cover property (disable iff (!rst_n) format_err);

  cov_err_write :
  cover property (disable iff (!rst_n) wr_refused);

  cov_frame_write :
  cover property (disable iff (!rst_n) wr_frame && !format_err);

endmodule

bind ast_psn_root_regs ast_psn_root_regs_cov u_root_regs_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .format_err(format_err),
    .wr_refused(wr_refused),
    .wr_frame  (wr_frame)
);
