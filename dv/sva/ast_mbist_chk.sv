// ============================================================================
// ast_mbist_chk.sv : top-level fail path assertions
// ============================================================================

module ast_mbist_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         run_transparent,
    input logic         tr_fail_ks,
    input logic [  7:0] tr_port_bit,
    input logic [  7:0] tr_port_q,
    input logic [  7:0] fail_ports_ks,
    input logic [  7:0] fail_event_valid,
    input logic [575:0] fail_event_bits
);

  default clocking cb @(posedge clk);
  endclocking

  // The FIFO takes the transparent port from a flop, which must equal the
  // decode of TR_CTRL whenever a transparent record is logged.
  a_tr_port_current :
  assert property (disable iff (!rst_n) run_transparent && tr_fail_ks |-> tr_port_q == tr_port_bit)
  else $error("transparent record logged with a stale port decode");

  // The FIFO ORs the compare and engine fails, so each source must be quiet
  // while the other kind of run owns the FIFO.
  a_no_march_fail_in_transparent :
  assert property (disable iff (!rst_n) run_transparent |-> fail_ports_ks == 8'd0)
  else $error("compare fail during a transparent run");

  a_tr_fail_in_transparent :
  assert property (disable iff (!rst_n) tr_fail_ks |-> run_transparent)
  else $error("transparent fail outside a transparent run");

  // ==========================================================================
  // Fail event pins
  // ==========================================================================
  a_no_event_in_transparent :
  assert property (disable iff (!rst_n) run_transparent |-> fail_event_valid == 8'd0)
  else $error("fail event during a transparent run");

  for (genvar port = 0; port < 8; port++) begin : g_event
    a_event_bits_with_valid :
    assert property (disable iff (!rst_n)
        fail_event_valid[port] == (fail_event_bits[port*72+:72] != 72'd0))
    else $error("fail event bits of port %0d without valid, or valid without bits", port);
  end

  c_tr_record :
  cover property (disable iff (!rst_n) run_transparent && tr_fail_ks);

endmodule

bind ast_mbist ast_mbist_chk u_mbist_chk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .run_transparent (run_transparent),
    .tr_fail_ks      (tr_fail_ks),
    .tr_port_bit     (tr_port_bit),
    .tr_port_q       (tr_port_q),
    .fail_ports_ks   (fail_ports_ks),
    .fail_event_valid(fail_event_valid),
    .fail_event_bits (fail_event_bits)
);
