// ============================================================================
// lbist_clock_gate_bench.sv : clock gate and clock controller pulses
// ============================================================================

module lbist_clock_gate_bench #(
    parameter int CYCLES = 4000
) (
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int HALF = 10;

  // ==========================================================================
  // Clock and devices under test
  // ==========================================================================
  // Every edge of clk falls on a multiple of HALF, and every glitch of an
  // enable falls strictly between edges.
  logic clk = 1'b0;
  logic run = 1'b1;

  initial begin
    while (run) #HALF clk = ~clk;
  end

  // enables registered on clk, and glitches added on top of them
  logic gate_en_q = 1'b0;
  logic gate_glitch = 1'b0;
  logic test_mode_q = 1'b0;
  logic test_en_q = 1'b0;
  logic func_en_q = 1'b0;
  logic test_glitch = 1'b0;
  logic func_glitch = 1'b0;
  logic gate_en;
  logic test_clk_en;
  logic func_clk_en;
  logic gclk;
  logic core_clk;

  assign gate_en     = gate_en_q ^ gate_glitch;
  assign test_clk_en = test_en_q ^ test_glitch;
  assign func_clk_en = func_en_q ^ func_glitch;

  ast_lbist_clock_gate u_gate (
      .clk (clk),
      .en  (gate_en),
      .gclk(gclk)
  );

  ast_lbist_occ u_occ (
      .clk        (clk),
      .test_mode  (test_mode_q),
      .test_clk_en(test_clk_en),
      .func_clk_en(func_clk_en),
      .core_clk   (core_clk)
  );

  // ==========================================================================
  // Enable registers
  // ==========================================================================
  always @(posedge clk) begin
    gate_en_q   <= $urandom_range(1);
    test_mode_q <= ($urandom_range(9) < 8) ? test_mode_q : ~test_mode_q;
    test_en_q   <= $urandom_range(1);
    func_en_q   <= $urandom_range(1);
  end

  // ==========================================================================
  // Same-edge capture
  // ==========================================================================
  // A flop on the gated clock samples a register of clk that changes at the
  // same edge, and must see the value from before the edge.
  logic source_q = 1'b0;
  logic gate_capture_q;
  logic occ_capture_q;

  always @(posedge clk) source_q <= ~source_q;
  always @(posedge gclk) gate_capture_q <= source_q;
  always @(posedge core_clk) occ_capture_q <= source_q;

  // ==========================================================================
  // Glitches
  // ==========================================================================
  // Each cycle an enable may toggle and return at random times between the
  // rising edge and the next one, in either phase of clk but never on an
  // edge of clk.
  task automatic glitch_train(ref logic glitch);
    int at;
    int width;
    at = $urandom_range(2 * HALF - 2, 1);
    if (at == HALF) at++;
    width = $urandom_range(2 * HALF - 1 - at, 1);
    if (at + width == HALF) width++;
    #(at);
    glitch = 1'b1;
    #(width);
    glitch = 1'b0;
  endtask

  always @(posedge clk) begin
    if ($urandom_range(1)) glitch_train(gate_glitch);
  end

  always @(posedge clk) begin
    if ($urandom_range(1)) glitch_train(test_glitch);
  end

  always @(posedge clk) begin
    if ($urandom_range(1)) glitch_train(func_glitch);
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  logic gate_expect;
  logic occ_expect;
  logic source_before;
  int   gate_pulses;
  int   occ_pulses;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("clock gate: %s at %0t", what, $time);
  endtask

  // a gated clock changes only at an edge of clk
  always @(gclk) begin
    checks++;
    if ($time % HALF != 0) fail("gclk changed between clk edges");
  end

  always @(core_clk) begin
    checks++;
    if ($time % HALF != 0) fail("core_clk changed between clk edges");
  end

  // The pulse at an edge follows the enable registered at the previous
  // edge, which is what the registers hold just before this one.
  always @(posedge clk) begin
    gate_expect   = gate_en_q;
    occ_expect    = test_mode_q ? test_en_q : func_en_q;
    source_before = source_q;
  end

  task automatic check_edge();
    #1;
    checks += 2;
    if (gclk !== gate_expect) fail($sformatf("gclk %b, expected %b", gclk, gate_expect));
    if (core_clk !== occ_expect) fail($sformatf("core_clk %b, expected %b", core_clk, occ_expect));
    if (gate_expect) begin
      gate_pulses++;
      checks++;
      if (gate_capture_q !== source_before) fail("gclk flop took the value after the edge");
    end
    if (occ_expect) begin
      occ_pulses++;
      checks++;
      if (occ_capture_q !== source_before) fail("core_clk flop took the value after the edge");
    end
  endtask

  initial begin
    done        = 1'b0;
    errors      = 0;
    checks      = 0;
    gate_pulses = 0;
    occ_pulses  = 0;

    // the latch is open in the first low phase, so checks start at edge 2
    @(posedge clk);
    repeat (CYCLES) begin
      @(posedge clk);
      check_edge();
      @(negedge clk);
      #1;
      checks += 2;
      if (gclk !== 1'b0) fail("gclk high while clk is low");
      if (core_clk !== 1'b0) fail("core_clk high while clk is low");
    end

    if (gate_pulses == 0 || gate_pulses == CYCLES) fail("gclk pulses not mixed with gaps");
    if (occ_pulses == 0 || occ_pulses == CYCLES) fail("core_clk pulses not mixed with gaps");
    $display("clock gate: %0d checks, %0d errors, %0d and %0d pulses", checks, errors, gate_pulses,
             occ_pulses);
    run  = 1'b0;
    done = 1'b1;
  end

endmodule
