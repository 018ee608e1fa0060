// ============================================================================
// ast_apb_regs_chk.sv : register file and program check assertions
// ============================================================================

module ast_apb_regs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       bus_valid,
    input logic [11:2] bus_addr,
    input logic       sel_ctrl,
    input logic       sel_status,
    input logic       sel_pause0,
    input logic       sel_order,
    input logic       sel_fail_pop,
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

  // The register selects are flops decoded from the next bus address, so in
  // every access cycle they must equal a decode of the bus address itself.
  a_select_ctrl :
  assert property (disable iff (!rst_n) bus_valid |-> sel_ctrl == (bus_addr == 10'h001));

  a_select_status :
  assert property (disable iff (!rst_n) bus_valid |-> sel_status == (bus_addr == 10'h002));

  a_select_pause0 :
  assert property (disable iff (!rst_n) bus_valid |-> sel_pause0 == (bus_addr == 10'h008));

  a_select_order :
  assert property (disable iff (!rst_n) bus_valid |-> sel_order == (bus_addr[11:6] == 6'h01));

  a_select_fail_pop :
  assert property (disable iff (!rst_n) bus_valid |-> sel_fail_pop == (bus_addr == 10'h02B));

endmodule

bind ast_apb_regs ast_apb_regs_chk u_ast_apb_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bus_valid      (bus_valid),
    .bus_addr       (bus_addr),
    .sel_ctrl       (sel_ctrl),
    .sel_status     (sel_status),
    .sel_pause0     (sel_pause0),
    .sel_order      (sel_order),
    .sel_fail_pop   (sel_fail_pop),
    .bus_write      (bus_write),
    .check_err_base (check_err_base),
    .check_rerun_ok (check_rerun_ok),
    .check_transp_ok(check_transp_ok),
    .err_base_q     (err_base_q),
    .rerun_ok_q     (rerun_ok_q),
    .transp_ok_q    (transp_ok_q)
);
