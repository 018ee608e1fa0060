// ============================================================================
// ast_access_chk.sv : APB4 completer protocol assertions
// ============================================================================

module ast_access_chk (
    input logic        clk,
    input logic        rst_done,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        bus_valid,
    input logic        tdr_grant
);

  logic transfer;
  assign transfer = psel && penable && pready;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Completer response
  // ==========================================================================
  // pready is sampled low in reset and high outside it, so no transfer ends
  // in reset and no transfer waits otherwise
  a_pready_low_in_reset :
  assert property (!rst_done |-> !pready)
  else $error("pready high while the clk domain is in reset");

  a_pready_high_out_of_reset :
  assert property (rst_done |-> pready)
  else $error("pready low outside reset");

  a_no_transfer_in_reset :
  assert property (!rst_done |-> !transfer && !bus_valid)
  else $error("a transfer completed in reset");

  // the TDR takes the bus only in a cycle without an APB access phase
  a_bus_follows_transfer :
  assert property (bus_valid == (transfer || tdr_grant) && !(transfer && tdr_grant))
  else $error("register bus access without an APB transfer or TDR grant, or both at once");

  a_pslverr_in_transfer :
  assert property (pslverr |-> transfer)
  else $error("pslverr outside a completing access phase");

  a_prdata_known :
  assert property (transfer && !pwrite |-> !$isunknown(prdata) && !$isunknown(pslverr))
  else $error("prdata or pslverr unknown in a read transfer");

  // ==========================================================================
  // Requester rules
  // ==========================================================================
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  a_penable_with_psel :
  assert property (penable |-> psel)
  else $error("penable without psel");

  a_stable_into_access :
  assert property (psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("address or data changed between setup and access");

  a_stable_while_waiting :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("transfer changed or dropped while pready was low");

  a_access_ends :
  assert property (transfer |=> !penable)
  else $error("access phase held after the transfer completed");

  a_control_known :
  assert property (psel |-> !$isunknown({penable, pwrite, paddr, pstrb}))
  else $error("unknown APB control while selected");

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_wait_in_reset :
  cover property (psel && penable && !rst_done ##1 rst_done && transfer);

  c_error_write :
  cover property (transfer && pwrite && pslverr);

  c_error_read :
  cover property (transfer && !pwrite && pslverr);

  c_back_to_back :
  cover property (transfer ##1 psel && !penable ##1 transfer);

endmodule

bind ast_mbist ast_access_chk u_access_chk (
    .clk      (clk),
    .rst_done (rst_sync_n),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .paddr    (paddr),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .prdata   (prdata),
    .pready   (pready),
    .pslverr  (pslverr),
    .bus_valid(bus_valid),
    .tdr_grant(tdr_grant)
);
