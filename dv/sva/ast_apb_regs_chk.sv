// ============================================================================
// ast_apb_regs_chk.sv : register file and program check assertions
// ============================================================================

module ast_apb_regs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       bus_valid,
    input logic       bus_write,
    input logic [3:0] check_err_base,
    input logic       check_rerun_ok,
    input logic       check_transp_ok,
    input logic [3:0] err_base_q,
    input logic       rerun_ok_q,
    input logic       transp_ok_q
);

  default clocking cb @(posedge clk);
  endclocking

  // The registered check carries constant reset values. They must equal the
  // check of the reset configuration, so the first cycle out of reset is
  // compared with the live check when the bus fields hold no write, because
  // the live check then sees the untouched registers.
  a_reset_check_matches :
  assert property (disable iff (!rst_n) $rose(rst_n) && bus_write === 1'b0 |->
      err_base_q == check_err_base && rerun_ok_q == check_rerun_ok &&
      transp_ok_q == check_transp_ok)
  else $error("program check reset values differ from the power-on configuration's check");

  // Afterwards the registers take the check at every access and hold it
  // otherwise, because only an access changes the configuration
  a_check_follows :
  assert property (disable iff (!rst_n) $past(rst_n) && $past(bus_valid) |->
      err_base_q == $past(check_err_base) && rerun_ok_q == $past(check_rerun_ok) &&
      transp_ok_q == $past(check_transp_ok))
  else $error("registered program check is stale");

  a_check_holds :
  assert property (disable iff (!rst_n) $past(rst_n) && !$past(bus_valid) |->
      $stable(err_base_q) && $stable(rerun_ok_q) && $stable(transp_ok_q))
  else $error("registered program check changed without an access");

endmodule

bind ast_apb_regs ast_apb_regs_chk u_ast_apb_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bus_valid      (bus_valid),
    .bus_write      (bus_write),
    .check_err_base (check_err_base),
    .check_rerun_ok (check_rerun_ok),
    .check_transp_ok(check_transp_ok),
    .err_base_q     (err_base_q),
    .rerun_ok_q     (rerun_ok_q),
    .transp_ok_q    (transp_ok_q)
);
