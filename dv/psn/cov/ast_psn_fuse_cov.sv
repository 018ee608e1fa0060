// ============================================================================
// ast_psn_fuse_cov.sv : fuse load, program and reset cover points
// ============================================================================

module ast_psn_fuse_cov (
    clk,
    rst_n,
    load_active,
    load_skip,
    slot_interrupted_ss,
    slot_parity_err_ss,
    slot_node_err_ss,
    rec_take,
    reload_go,
    program_go,
    cmd_refused,
    wr_pulse,
    pulse_zero,
    wr_other,
    set_done,
    set_full,
    set_verify_fail,
    fuse_pgm_en
);

  input logic clk;
  input logic rst_n;
  input logic load_active;
  input logic load_skip;
  input logic slot_interrupted_ss;
  input logic slot_parity_err_ss;
  input logic slot_node_err_ss;
  input logic rec_take;
  input logic reload_go;
  input logic program_go;
  input logic cmd_refused;
  input logic wr_pulse;
  input logic pulse_zero;
  input logic wr_other;
  input logic set_done;
  input logic set_full;
  input logic set_verify_fail;
  input logic fuse_pgm_en;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Load
  // ==========================================================================
  cov_fuse_record :
  cover property (disable iff (!rst_n) rec_take);

  cov_fuse_skip_interrupted :
  cover property (disable iff (!rst_n) load_skip && slot_interrupted_ss);

  cov_fuse_skip_parity :
  cover property (disable iff (!rst_n) load_skip && slot_parity_err_ss);

  cov_fuse_skip_node :
  cover property (disable iff (!rst_n) load_skip && slot_node_err_ss);

  // ==========================================================================
  // Commands and program results
  // ==========================================================================
  cov_fuse_reload :
  cover property (disable iff (!rst_n) reload_go);

  cov_fuse_program :
  cover property (disable iff (!rst_n) program_go);

  cov_fuse_refused :
  cover property (disable iff (!rst_n) cmd_refused);

  cov_fuse_write_err :
  cover property (disable iff (!rst_n) wr_other || (wr_pulse && pulse_zero));

  cov_fuse_done :
  cover property (disable iff (!rst_n) set_done && !set_verify_fail);

  cov_fuse_verify_fail :
  cover property (disable iff (!rst_n) set_verify_fail);

  cov_fuse_full :
  cover property (disable iff (!rst_n) set_full);

  // ==========================================================================
  // Reset in the middle of a load and of a pulse
  // ==========================================================================
  // The reset is asynchronous, so the state of the cycle before it is kept
  // in flops that the reset does not clear. They start at 0 because a
  // random start state would report a hit at the first reset.
  logic load_before = 1'b0;
  logic pulse_before = 1'b0;

  always_ff @(posedge clk) begin
    load_before  <= rst_n && load_active;
    pulse_before <= rst_n && fuse_pgm_en;
  end

  cov_fuse_reset_in_load :
  cover property (!rst_n && load_before);

  cov_fuse_reset_in_pulse :
  cover property (!rst_n && pulse_before);

endmodule

bind ast_psn_fuse ast_psn_fuse_cov u_fuse_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .load_active        (load_active),
    .load_skip          (load_skip),
    .slot_interrupted_ss(slot_interrupted_ss),
    .slot_parity_err_ss (slot_parity_err_ss),
    .slot_node_err_ss   (slot_node_err_ss),
    .rec_take           (rec_take),
    .reload_go          (reload_go),
    .program_go         (program_go),
    .cmd_refused        (cmd_refused),
    .wr_pulse           (wr_pulse),
    .pulse_zero         (pulse_zero),
    .wr_other           (wr_other),
    .set_done           (set_done),
    .set_full           (set_full),
    .set_verify_fail    (set_verify_fail),
    .fuse_pgm_en        (fuse_pgm_en)
);
