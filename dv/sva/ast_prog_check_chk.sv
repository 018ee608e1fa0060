// ============================================================================
// ast_prog_check_chk.sv : program check pipeline assertions
// ============================================================================

module ast_prog_check_chk #(
    parameter integer INPUT_W  = 1,
    parameter integer STAGE1_W = 1,
    parameter integer STAGE2_W = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ INPUT_W-1:0] check_inputs,
    input logic [STAGE1_W-1:0] stage1_q,
    input logic [STAGE1_W-1:0] stage1_next,
    input logic [STAGE2_W-1:0] stage2_q,
    input logic [STAGE2_W-1:0] stage2_next
);

  default clocking cb @(posedge clk);
  endclocking

  // Inputs held over one edge leave stage 1 holding their own results, and
  // over two edges leave stage 2 holding them too. Out of reset the inputs
  // were held through reset, so the reset values of both stages must be the
  // check of the reset configuration.
  a_stage1_settled :
  assert property (disable iff (!rst_n) $stable(check_inputs) |-> stage1_q == stage1_next)
  else $error("stage 1 of the program check does not hold the check of its inputs");

  a_stage2_settled :
  assert property (disable iff (!rst_n) $stable(check_inputs) && $past($stable(check_inputs)) |->
      stage2_q == stage2_next)
  else $error("stage 2 of the program check does not hold the check of its inputs");

endmodule

bind ast_prog_check ast_prog_check_chk #(
    .INPUT_W ($bits({order, loop0_first, loop0_count, loop1_first, loop1_count, pause0, pause1,
                     port_en, tr_port, tr_size, tr_base})),
    .STAGE1_W($bits({active_q, entry_bad_q, loop_bad_q, pause_bad_q, bg_var_q, ord_var_q, pow2_q,
                     gray_q, form_bad_q, last_pa_q, ports_err_q, count_err_q, var_high_q,
                     rerun_ok_q, tr_size_ok_q})),
    .STAGE2_W($bits({err_base, err_base_tr, rerun_ok, transp_ok, tr_size_ok}))
) u_ast_prog_check_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .check_inputs({
      order,
      loop0_first,
      loop0_count,
      loop1_first,
      loop1_count,
      pause0,
      pause1,
      port_en,
      tr_port,
      tr_size,
      tr_base
    }),
    .stage1_q({
      active_q,
      entry_bad_q,
      loop_bad_q,
      pause_bad_q,
      bg_var_q,
      ord_var_q,
      pow2_q,
      gray_q,
      form_bad_q,
      last_pa_q,
      ports_err_q,
      count_err_q,
      var_high_q,
      rerun_ok_q,
      tr_size_ok_q
    }),
    .stage1_next({
      active_next,
      entry_bad_next,
      loop_bad_next,
      pause_bad_next,
      bg_var_next,
      ord_var_next,
      pow2_next,
      gray_next,
      form_bad_next,
      last_pa_next,
      ports_err_next,
      count_err_next,
      var_high_next,
      rerun_ok_next,
      tr_size_ok_next
    }),
    .stage2_q({err_base, err_base_tr, rerun_ok, transp_ok, tr_size_ok}),
    .stage2_next({err_base_next, err_base_tr_next, rerun_ok_q, form_ok && !content, tr_size_ok_q})
);
