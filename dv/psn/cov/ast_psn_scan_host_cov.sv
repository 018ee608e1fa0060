// ============================================================================
// ast_psn_scan_host_cov.sv : scan host command and refusal cover points
// ============================================================================

module ast_psn_scan_host_cov (
    clk,
    rst_n,
    cmd_clear,
    cmd_refused,
    wr_refused,
    shift_frame_end,
    field_fits,
    seq_block,
    seq_active_q,
    enable_d,
    capture_en,
    valid_cs,
    compare_cs,
    fail_cs
);

  input logic clk;
  input logic rst_n;
  input logic cmd_clear;
  input logic cmd_refused;
  input logic wr_refused;
  input logic shift_frame_end;
  input logic field_fits;
  input logic seq_block;
  input logic seq_active_q;
  input logic enable_d;
  input logic capture_en;
  input logic valid_cs;
  input logic compare_cs;
  input logic fail_cs;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Commands and refusals
  // ==========================================================================
  cov_sh_clear :
  cover property (disable iff (!rst_n) cmd_clear);

  cov_sh_cmd_err :
  cover property (disable iff (!rst_n) cmd_refused);

  cov_sh_write_err :
  cover property (disable iff (!rst_n) wr_refused);

  cov_sh_field_err :
  cover property (disable iff (!rst_n) shift_frame_end && !field_fits);

  cov_sh_capture_err :
  cover property (disable iff (!rst_n) shift_frame_end && seq_block);

  // ==========================================================================
  // Shift results and the capture sequence
  // ==========================================================================
  cov_sh_unload :
  cover property (disable iff (!rst_n) valid_cs && !compare_cs);

  cov_sh_compare_pass :
  cover property (disable iff (!rst_n) valid_cs && compare_cs && !fail_cs);

  cov_sh_compare_fail :
  cover property (disable iff (!rst_n) fail_cs);

  cov_sh_capture :
  cover property (disable iff (!rst_n) capture_en);

  cov_sh_disable_in_sequence :
  cover property (disable iff (!rst_n) seq_active_q && !enable_d);

endmodule

bind ast_psn_scan_host ast_psn_scan_host_cov u_scan_host_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_clear      (cmd_clear),
    .cmd_refused    (cmd_refused),
    .wr_refused     (wr_refused),
    .shift_frame_end(shift_frame_end),
    .field_fits     (field_fits),
    .seq_block      (seq_block),
    .seq_active_q   (seq_active_q),
    .enable_d       (enable_d),
    .capture_en     (capture_en),
    .valid_cs       (valid_cs),
    .compare_cs     (compare_cs),
    .fail_cs        (fail_cs)
);
