// ============================================================================
// tb_top_xstart.svh : known control outputs from an unknown start
// ============================================================================

  // --------------------------------------------------------------------------
  // Output watch
  // --------------------------------------------------------------------------
  // rst_n is low from time 1, so the power-on test below extends that first
  // reset instead of giving a second one. A netlist run therefore leaves
  // reset from the unknown state of its cells.
  bit xstart_watch = 1'b0;
  int xstart_cycles = 0;

  always @(negedge clk) begin
    if (xstart_watch) begin
      xstart_cycles++;
      check(!$isunknown(
            {done, pass, hold_req, mem_req, mem_we, pready, pslverr, tdo, fail_event_valid}
            ), $sformatf(
            "unknown control output: done %b pass %b hold_req %b mem_req %b mem_we %b pready %b pslverr %b tdo %b fail_event_valid %b",
            done, pass, hold_req, mem_req, mem_we, pready, pslverr, tdo, fail_event_valid));
    end
  end

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  task automatic test_reset_known();
    check(rst_n === 1'b0 && edge_n < 8, "reset_known: the first reset is no longer held");
    xstart_watch = 1'b1;
    test_por();
    repeat (8) @(posedge clk);
    xstart_watch = 1'b0;
    $display("reset_known: outputs watched on %0d cycles", xstart_cycles);
    check(xstart_cycles > 100, $sformatf("reset_known: only %0d cycles watched", xstart_cycles));
  endtask
